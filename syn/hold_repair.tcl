# ============================================================================
# hold_repair.tcl : buffer limit of the flow's timing repair
# ============================================================================
#
# The flow sources this file before clock tree synthesis and before global
# routing. The repair stops at a buffer count of 20 % of the instances by
# default, which in a run of a few hundred cells is fewer buffers than its
# ports need to hold against the port clock, and the flow then ends the run.
# The limit is raised to the instance count.

if { [info commands repair_timing_helper_stock] == "" } {
  rename repair_timing_helper repair_timing_helper_stock
  proc repair_timing_helper { args } {
    repair_timing_helper_stock {*}$args -max_buffer_percent 100
  }
}
