# ============================================================================
# unit_sta.tcl : setup timing of one unit netlist
# ============================================================================

set netlist    $::env(TRV_NETLIST)
set report     $::env(TRV_UNIT_REPORT)
set path_count 400

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $netlist
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

set output [open $report w]

# ----------------------------------------------------------------------------
# Path helpers
# ----------------------------------------------------------------------------

# Bits of one bus and the cell suffix of a register are folded together
proc path_stem { name } {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {/[A-Z_a-z0-9]+$} $name {} name
  regsub {_reg(\[[^]]*\])*\$?[_0-9]*$} $name {_reg} name
  return $name
}

proc logic_depth { path_end } {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin is_hierarchical] || [get_property $pin is_port] } {
      continue
    }
    if { [get_property $pin direction] eq "output" } {
      incr depth
    }
  }
  if { ![get_property [get_property $path_end startpoint] is_port] } {
    incr depth -1
  }
  return $depth
}

# ----------------------------------------------------------------------------
# Worst paths, one line per pair of start and end stems
# ----------------------------------------------------------------------------

set path_ends [find_timing_paths -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack]
set worst [lindex $path_ends 0]
puts $output [format "setup_wc %.1f" [get_property $worst slack]]

set failing 0
foreach path_end $path_ends {
  if { [get_property $path_end slack] < 0 } {
    incr failing
  }
}
puts $output "failing_endpoints $failing within the $path_count worst"

set listed {}
foreach path_end $path_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set key "[path_stem $start] [path_stem $end]"
  if { [lsearch -exact $listed $key] >= 0 } {
    continue
  }
  lappend listed $key
  puts $output [format "path %.1f %d %s %s" [get_property $path_end slack] \
    [logic_depth $path_end] $start $end]
  if { [llength $listed] == 40 } {
    break
  }
}

# ----------------------------------------------------------------------------
# Worst slack at each output bus and into each kept sub-module
# ----------------------------------------------------------------------------

proc put_worst { label path_ends key_proc } {
  set worst {}
  foreach path_end $path_ends {
    set key [$key_proc [get_full_name [get_property $path_end endpoint]]]
    set slack [get_property $path_end slack]
    if { ![dict exists $worst $key] || $slack < [dict get $worst $key] } {
      dict set worst $key $slack
    }
  }
  foreach key [lsort [dict keys $worst]] {
    puts $::output [format "%s %s %.1f" $label $key [dict get $worst $key]]
  }
}

proc bus_of { name } {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

# A register pin's instance path, without the register and its pin
proc instance_of { name } {
  set slash [string last "/" $name]
  set name [string range $name 0 [expr { $slash - 1 }]]
  set slash [string last "/" $name]
  if { $slash < 0 } {
    return "(own logic)"
  }
  return [string range $name 0 [expr { $slash - 1 }]]
}

put_worst output [find_timing_paths -path_delay max -to [all_outputs] \
  -group_path_count 10000 -endpoint_path_count 1] bus_of
put_worst instance [find_timing_paths -path_delay max -to [all_registers -data_pins] \
  -group_path_count 100000 -endpoint_path_count 1] instance_of

puts $output "end"
close $output

# The worst paths in full go to the log
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout}
