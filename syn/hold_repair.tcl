# ============================================================================
# hold_repair.tcl : buffer limit and repeated calls of the timing repair
# ============================================================================
#
# The flow sources this file before clock tree synthesis and before global
# routing. The repair stops at a buffer count of 20 % of the instances by
# default, which in a run of a few hundred cells is fewer buffers than its
# ports need to hold against the port clock, and the flow then ends the run.
# The limit is raised to the instance count, the largest that the repair
# takes. When a repair still stops at the limit (RSZ-0060), it is started
# again on the design as it stands, whose instance count then includes the
# buffers of the earlier call, up to four restarts in all. Any other error
# is passed on and ends the run.
#
# The hold repair also ends after the first pass in which it takes back a
# buffer that broke setup, because it then clears its count of inserted
# buffers and sees no progress. While the worst hold slack is below the
# margin, the hold repair is therefore called again for as long as a call
# gains. HB4xp67 adds about 100 ps at WC and goes on every failing
# load of a net at once, which the paths from inputs to outputs rarely
# have room for, so the last calls leave the hold buffers out and repair
# in the smaller steps of the plain buffers.

if { [info commands repair_timing_helper_stock] == "" } {
  rename repair_timing_helper repair_timing_helper_stock

  proc repair_timing_limited { args } {
    set passes 4
    for { set pass 1 } { $pass <= $passes } { incr pass } {
      if { ![catch { repair_timing_helper_stock {*}$args -max_buffer_percent 100 } msg opts] } {
        return
      }
      if { $msg != "RSZ-0060" } {
        return -options $opts $msg
      }
      puts "hold_repair: call $pass stopped at the buffer limit"
    }
    error "hold_repair: buffer limit reached in each of $passes calls"
  }

  proc repair_hold_again { cells } {
    set margin [expr { [info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0 }]
    set calls 20
    set slack [worst_slack -min]
    for { set call 1 } { $call <= $calls && $slack < $margin } { incr call } {
      repair_timing_limited -hold
      set gain [expr { [worst_slack -min] - $slack }]
      set slack [worst_slack -min]
      puts [format "hold_repair: %s call %d, worst hold slack %.2f ps" $cells $call $slack]
      if { $gain < 0.1 } {
        break
      }
    }
  }

  proc repair_timing_helper { args } {
    repair_timing_limited {*}$args
    repair_hold_again "all buffers"

    set hold_buffers [get_lib_cells HB*]
    set_dont_use $hold_buffers
    repair_hold_again "plain buffers"
    unset_dont_use $hold_buffers
  }
}
