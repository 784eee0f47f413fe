# ============================================================================
# sta.tcl : block timing of the linked unit netlists
# ============================================================================

set block_dir   $::env(TRV_BLOCK_DIR)
set path_count  12
set path_search 200

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $block_dir/block.v
link_design trv_top
read_sdc $::env(SDC_FILE)

set output [open $block_dir/timing.txt w]
set detail [open $block_dir/paths.txt w]

# ----------------------------------------------------------------------------
# Path helpers
# ----------------------------------------------------------------------------

set units {}
foreach cell [get_cells *] {
  if { [string match trv_* [get_property $cell ref_name]] } {
    dict set units [get_full_name $cell] [get_property $cell ref_name]
  }
}

# The unit of a pin is its top-level instance, and the top's own glue
# counts as trv_top
proc unit_of { pin } {
  set name [get_full_name $pin]
  set slash [string first "/" $name]
  if { $slash < 0 } {
    return port
  }
  set instance [string range $name 0 [expr { $slash - 1 }]]
  if { [dict exists $::units $instance] } {
    return $instance
  }
  return trv_top
}

# Units in the order the path enters them
proc path_units { path_end } {
  set visited {}
  foreach point [get_property $path_end points] {
    set unit [unit_of [get_property $point pin]]
    if { $unit ne [lindex $visited end] } {
      lappend visited $unit
    }
  }
  return [join $visited ">"]
}

proc logic_depth { path_end } {
  set depth 0
  set previous ""
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin is_hierarchical] } {
      continue
    }
    if { [get_property $pin direction] eq "output" && [unit_of $pin] ne "port" } {
      incr depth
    }
  }
  if { [unit_of [get_property $path_end startpoint]] ne "port" } {
    incr depth -1
  }
  return $depth
}

# Bits of one bus are folded together, so that listed paths differ
proc path_stem { name } {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {/[A-Z_a-z0-9]+$} $name {} name
  return $name
}

proc put_path { label path_end } {
  puts $::output [format "%s %.1f %d %s %s %s" $label \
    [get_property $path_end slack] [logic_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] [path_units $path_end]]
}

# Distinct start and end registers, worst first
proc put_paths { label count path_ends } {
  set listed {}
  set shown {}
  foreach path_end $path_ends {
    set key "[path_stem [get_full_name [get_property $path_end startpoint]]]\
      [path_stem [get_full_name [get_property $path_end endpoint]]]"
    if { [lsearch -exact $listed $key] >= 0 } {
      continue
    }
    lappend listed $key
    lappend shown $path_end
    put_path $label $path_end
    if { [llength $listed] == $count } {
      break
    }
  }
  return $shown
}

proc put_detail { title path_ends } {
  foreach path_end $path_ends {
    puts $::detail "$title"
    puts $::detail [report_path_end_to_string $path_end]
  }
}

proc report_path_end_to_string { path_end } {
  sta::with_output_to_variable text {
    report_path_end $path_end
  }
  return $text
}

# ----------------------------------------------------------------------------
# Whole block
# ----------------------------------------------------------------------------

set leaf_cells [get_cells -hierarchical -filter "ref_name !~ trv_*" *]
puts $output "cells [llength $leaf_cells]"
puts $output "units [dict size $units]"

set worst [find_timing_paths -path_delay max -corner WC -group_path_count 1 -sort_by_slack]
puts $output [format "setup_wc %.1f" [get_property [lindex $worst 0] slack]]
set worst [find_timing_paths -path_delay min -corner BC -group_path_count 1 -sort_by_slack]
puts $output [format "hold_bc %.1f" [get_property [lindex $worst 0] slack]]

# ----------------------------------------------------------------------------
# Each unit and the paths between units
# ----------------------------------------------------------------------------

# One path group per unit instance, by endpoint, so that a single search
# gives the worst paths into every unit. A search with -from or -to lists of
# a whole unit takes many minutes on the full block. A search also frees the
# path ends of the one before, so each result is read before the next.
dict for {instance unit} $units {
  group_path -name $instance -to [get_cells $instance/*]
}

# A path between units passes through two units or more, wherever it starts
proc crosses { path_end } {
  set inside {}
  foreach unit [split [path_units $path_end] ">"] {
    if { [dict exists $::units $unit] && [lsearch -exact $inside $unit] < 0 } {
      lappend inside $unit
    }
  }
  return [expr { [llength $inside] > 1 }]
}

proc unit_ends { delay corner count } {
  set ends {}
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count $count -endpoint_path_count 1 -sort_by_slack] {
    set unit [unit_of [get_property $path_end endpoint]]
    if { [dict exists $::units $unit] } {
      dict lappend ends $unit $path_end
    }
  }
  return $ends
}

set setup_ends [unit_ends max WC $path_search]
set cross_setup {}
dict for {instance unit} $units {
  if { ![dict exists $setup_ends $instance] } {
    puts $output "unit $instance $unit none"
    continue
  }
  set path_end [lindex [dict get $setup_ends $instance] 0]
  puts $output [format "unit %s %s %.1f %d %s %s %s" $instance $unit \
    [get_property $path_end slack] [logic_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] [path_units $path_end]]
  foreach path_end [dict get $setup_ends $instance] {
    if { [crosses $path_end] } {
      lappend cross_setup [list [get_property $path_end slack] $path_end]
    }
  }
}

set cross_setup [lsort -real -index 0 $cross_setup]
set failing 0
foreach entry $cross_setup {
  if { [lindex $entry 0] < 0 } {
    incr failing
  }
}
set shown [put_paths cross $path_count [lmap entry $cross_setup {lindex $entry 1}]]
put_detail "Between units, setup at WC" $shown
puts $output "cross_failing $failing of [llength $cross_setup] within the $path_search worst endpoints of each unit"

set hold_ends [unit_ends min BC $path_search]
set cross_hold {}
dict for {instance unit} $units {
  if { ![dict exists $hold_ends $instance] } {
    puts $output "unit_hold $instance $unit none"
    continue
  }
  set path_end [lindex [dict get $hold_ends $instance] 0]
  puts $output [format "unit_hold %s %s %.1f" $instance $unit [get_property $path_end slack]]
  foreach path_end [dict get $hold_ends $instance] {
    if { [crosses $path_end] } {
      lappend cross_hold [list [get_property $path_end slack] $path_end]
    }
  }
}
set cross_hold [lsort -real -index 0 $cross_hold]
put_paths cross_hold 3 [lmap entry $cross_hold {lindex $entry 1}]

# ----------------------------------------------------------------------------
# Trigger to transmit stop
# ----------------------------------------------------------------------------

proc unit_pin { instance name } {
  foreach pin [get_pins -of_objects [get_cells $instance]] {
    if { [get_name $pin] eq $name } {
      return $pin
    }
  }
  return ""
}

proc put_chain { label port path_ends } {
  if { [llength $path_ends] == 0 } {
    puts $::output "$label $port none"
  } else {
    put_path "$label $port" [lindex $path_ends 0]
    put_detail "Trigger to transmit stop, port $port ($label)" [lrange $path_ends 0 0]
  }
}

# Per port, the worst path through trig_malformed of the receive unit and
# tx_stop of the containment unit into the transmit gate of trv_ord, and the
# worst path through tx_stop from any trigger
dict for {instance unit} $units {
  if { $unit ne "trv_ctn" } {
    continue
  }
  regexp {g_port\[([0-9]+)\]} $instance match port
  set malformed [unit_pin "g_port\[$port\].u_tlrx" trig_malformed]
  set stop [unit_pin $instance tx_stop]
  if { $malformed eq "" || $stop eq "" } {
    puts $output "chain $port missing"
    continue
  }
  set chain [find_timing_paths -path_delay max -corner WC -through $malformed \
    -through $stop -group_path_count 1 -sort_by_slack]
  put_chain chain $port $chain
  set any [find_timing_paths -path_delay max -corner WC -through $stop \
    -group_path_count 1 -sort_by_slack]
  put_chain chain_any $port $any
}

# ----------------------------------------------------------------------------
# Block ports
# ----------------------------------------------------------------------------

set inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
put_paths port_in 3 [find_timing_paths -path_delay max -corner WC -from $inputs \
  -group_path_count $path_search -endpoint_path_count 1 -sort_by_slack]
put_paths port_reset 3 [find_timing_paths -path_delay max -corner WC -from [get_ports rst_n] \
  -group_path_count $path_search -endpoint_path_count 1 -sort_by_slack]
put_paths port_out 3 [find_timing_paths -path_delay max -corner WC -to [all_outputs] \
  -group_path_count $path_search -endpoint_path_count 1 -sort_by_slack]
put_paths port_hold 1 [find_timing_paths -path_delay min -corner BC -from $inputs \
  -group_path_count 1 -sort_by_slack]

puts $output "end"
close $detail
close $output
