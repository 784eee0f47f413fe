# ============================================================================
# constraint.sdc : 425 MHz core clock and port delays
# ============================================================================

current_design $::env(DESIGN_NAME)

set clock_period   2353
set input_max      700
set input_min      50
set output_max     700
set output_min     50

# Smallest and largest clock insertion delay that clock tree synthesis built
# at each corner in the layout runs: at WC 62.92 ps (trv_ctn, 2432c17, make
# pnr) and 469.49 ps (trv_tlrx_port0, fa98e4b, make pnr-insertion), at BC
# 31.99 ps (trv_ctn) and 342.30 ps (trv_tlrx_port0)
set insertion_wc_early 62.92
set insertion_wc_late  469.49
set insertion_bc_early 31.99
set insertion_bc_late  342.30

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_port -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_port}]

# Port clock
# The registers behind the ports, in the other units or in the SoC, are
# clocked by the same balanced tree, so the port delays are taken from a
# virtual clock that carries the tree's insertion delay. Setup sees a late
# launch and an early capture, and hold the reverse. OpenSTA keeps one set of
# constraints for all corners, and the corner that binds is WC for setup and
# BC for hold. With the single analysis type, setup takes the -max latencies
# and hold the -min ones, so setup gets the WC figures and hold the BC
# figures. The flow writes the constraints out after synthesis without the
# analysis type, so syn/layout_rc.tcl sets it again in every step. Only
# -source latency survives the propagated clocks after clock tree synthesis.
# The timing of synthesis has ideal clocks on every register and leaves the
# port clock without latency.
if { ![info exists ::env(TRV_PRELAYOUT)] } {
  set_operating_conditions -analysis_type single
  set_clock_latency -source -max -early $insertion_wc_early [get_clocks clk_port]
  set_clock_latency -source -max -late  $insertion_wc_late  [get_clocks clk_port]
  set_clock_latency -source -min -early $insertion_bc_early [get_clocks clk_port]
  set_clock_latency -source -min -late  $insertion_bc_late  [get_clocks clk_port]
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

# Port drive, load and limits
# A unit's ports face other units across trv_top, so each input is driven
# as by a BUFx2 of the neighbour and each output carries the input of one
# BUFx2 (0.51 fF) and 20 um of signal wire (3.47 fF at 0.173 fF/um). The
# transition limit is the library's own default, and the capacitance limit
# of an input is what its BUFx2 may drive at the slow corner.
set port_driver   BUFx2_ASAP7_75t_R
set port_load     4.0
set max_slew      320
set max_input_cap 92.16

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]
set_max_transition $max_slew [current_design]
set_max_capacitance $max_input_cap $data_inputs

# Reset
# Every path from rst_n is timed, in synthesis and in layout alike. Before
# placement the reset is one unbuffered net to every register, so it is
# given an ideal drive there in place of the BUFx2, which layout's buffer
# tree stands for.
set_input_delay  -max $input_max  -clock clk_port [get_ports rst_n]
set_input_delay  -min $input_min  -clock clk_port [get_ports rst_n]
if { [info exists ::env(TRV_PRELAYOUT)] } {
  set_drive 0 [get_ports rst_n]
} else {
  set_driving_cell -lib_cell $port_driver -pin Y [get_ports rst_n]
  set_max_capacitance $max_input_cap [get_ports rst_n]
}
