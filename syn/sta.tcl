# ============================================================================
# sta.tcl : timing of the synthesized netlist at both corners
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(REPORTS_DIR)/synth_timing.txt
set path_count  3
set path_search 2000

# ----------------------------------------------------------------------------
# Path helpers
# ----------------------------------------------------------------------------

# Bits of one bus and the cell suffix of a mapped register are folded
# together, so that the listed paths name different registers.
proc path_stem { name } {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {\$_[A-Z0-9_]+_(/[A-Z]+)?$} $name {} name
  regsub {/[A-Z]+$} $name {} name
  return $name
}

# A top-level pin is named without a hierarchy separator
proc is_port { pin } {
  return [expr { [string first "/" [get_full_name $pin]] < 0 }]
}

proc logic_depth { path_end } {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] eq "output" && ![is_port $pin] } {
      incr depth
    }
  }
  if { ![is_port [get_property $path_end startpoint]] } {
    incr depth -1
  }
  return $depth
}

proc pin_name { object } {
  return [get_full_name $object]
}

# ----------------------------------------------------------------------------
# Setup at WC
# ----------------------------------------------------------------------------

set output [open $report_file w]
puts $output "unit $::env(DESIGN_NAME)"

set setup_ends [find_timing_paths -path_delay max -corner WC \
  -group_path_count $path_search -endpoint_path_count 1 -sort_by_slack]
if { [llength $setup_ends] > 0 } {
  puts $output [format "setup_wc %.1f" [get_property [lindex $setup_ends 0] slack]]
}

set listed {}
foreach path_end $setup_ends {
  set start [pin_name [get_property $path_end startpoint]]
  set end   [pin_name [get_property $path_end endpoint]]
  set key   "[path_stem $start] [path_stem $end]"
  if { [lsearch -exact $listed $key] >= 0 } {
    continue
  }
  lappend listed $key
  puts $output [format "path %.1f %d %s %s" \
    [get_property $path_end slack] [logic_depth $path_end] $start $end]
  if { [llength $listed] == $path_count } {
    break
  }
}

proc put_path { output label path_ends } {
  foreach path_end $path_ends {
    puts $output [format "%s %.1f %d %s %s" $label [get_property $path_end slack] \
      [logic_depth $path_end] [pin_name [get_property $path_end startpoint]] \
      [pin_name [get_property $path_end endpoint]]]
  }
}

# Register to register, free of the port delays
put_path $output internal [find_timing_paths -path_delay max -corner WC \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] -group_path_count 1]

# A combinational path from an input port to an output port shows an
# unregistered unit boundary
put_path $output through [find_timing_paths -path_delay max -corner WC \
  -from [all_inputs -no_clocks] -to [all_outputs] -group_path_count 1]

# ----------------------------------------------------------------------------
# Hold at BC
# ----------------------------------------------------------------------------

set hold_ends [find_timing_paths -path_delay min -corner BC -group_path_count 1]
if { [llength $hold_ends] > 0 } {
  puts $output [format "hold_bc %.1f" [get_property [lindex $hold_ends 0] slack]]
}
close $output

report_checks -path_delay max -corner WC -group_path_count $path_count \
  -fields {slew cap fanout} -digits 1
report_checks -path_delay min -corner BC -digits 1
