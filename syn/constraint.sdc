# ============================================================================
# constraint.sdc : 425 MHz core clock and port delays
# ============================================================================

current_design $::env(DESIGN_NAME)

set clock_period   2353
set input_max      700
set input_min      50
set output_max     700
set output_min     50

# Smallest and largest clock insertion delay of clock tree synthesis over
# both corners, measured in make pnr PNR_RUNS="trv_ctn trv_tlrx_port0"
# (trv_ctn at BC on 2432c17, trv_tlrx_port0 at WC on 8a36bb0)
set insertion_early 31.99
set insertion_late  340.84

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_port -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_port}]

# Port clock
# The registers behind the ports, in the other units or in the SoC, are
# clocked by the same balanced tree, so the port delays are taken from a
# virtual clock that carries the tree's insertion delay. Setup sees a late
# launch and an early capture, and hold the reverse. OpenSTA keeps one source
# latency for all corners, so the early figure is the smallest and the late
# figure the largest of both corners. Only -source latency survives the
# propagated clocks after clock tree synthesis. The timing of synthesis has
# ideal clocks on every register and leaves the port clock without latency.
if { ![info exists ::env(TRV_PRELAYOUT)] } {
  set_clock_latency -source -early $insertion_early [get_clocks clk_port]
  set_clock_latency -source -late  $insertion_late  [get_clocks clk_port]
}

# Data ports
# Every port has its own maximum and minimum delay. A unit run puts the same
# delays on the unit's own ports, which leaves 1603 ps to each side of an
# unregistered unit boundary. Paths across units are timed in the block,
# where the units are linked under trv_top and these delays apply to the
# ports of trv_top only.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay  -max $input_max  -clock clk_port $data_inputs
set_input_delay  -min $input_min  -clock clk_port $data_inputs
set_output_delay -max $output_max -clock clk_port [all_outputs]
set_output_delay -min $output_min -clock clk_port [all_outputs]

# Reset to register paths are timed in layout, where the reset is buffered.
# Before placement the reset is one unbuffered net to every register, and its
# delay would hide the data paths that the timing of synthesis is run to
# find, so the block and unit timing of synthesis leave them out.
set_input_delay  -max $input_max  -clock clk_port [get_ports rst_n]
set_input_delay  -min $input_min  -clock clk_port [get_ports rst_n]
if { [info exists ::env(TRV_PRELAYOUT)] } {
  set_false_path -from [get_ports rst_n] -to [all_registers]
}
