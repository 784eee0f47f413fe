# ============================================================================
# hold_repair.tcl : buffer limit of the flow's timing repair
# ============================================================================
#
# The flow sources this file before clock tree synthesis and before global
# routing. The repair stops at a buffer count of 20 % of the instances by
# default, which in a run of a few hundred cells is fewer buffers than its
# ports need to hold against the port clock, and the flow then ends the run.
# The limit is raised to the instance count, the largest that the repair
# takes. When a repair still stops at the limit (RSZ-0060), it is started
# again on the design as it stands, whose instance count now includes the
# buffers of the earlier pass, up to four passes in all. Any other error
# ends the run as before.

if { [info commands repair_timing_helper_stock] == "" } {
  rename repair_timing_helper repair_timing_helper_stock
  proc repair_timing_helper { args } {
    set passes 4
    for { set pass 1 } { $pass <= $passes } { incr pass } {
      if { ![catch { repair_timing_helper_stock {*}$args -max_buffer_percent 100 } msg opts] } {
        return
      }
      if { $msg != "RSZ-0060" } {
        return -options $opts $msg
      }
      puts "hold_repair: pass $pass stopped at the buffer limit"
    }
    error "hold_repair: buffer limit reached in each of $passes passes"
  }
}
