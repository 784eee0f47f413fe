# ============================================================================
# constraint.sdc : 425 MHz core clock and port delays
# ============================================================================

current_design $::env(DESIGN_NAME)

set clock_period   2353
set input_max      700
set input_min      50
set output_max     700
set output_min     50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports
# Every port has its own maximum and minimum delay. A unit run puts the same
# delays on the unit's own ports, which leaves 1603 ps to each side of an
# unregistered unit boundary. Paths across units are timed in the block,
# where the units are linked under trv_top and these delays apply to the
# ports of trv_top only.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Reset to register paths are timed in layout, where the reset is buffered.
# Before placement the reset is one unbuffered net to every register, and its
# delay would hide the data paths that the timing of synthesis is run to
# find, so the block and unit timing of synthesis leave them out.
set_input_delay  -max $input_max  -clock clk [get_ports rst_n]
set_input_delay  -min $input_min  -clock clk [get_ports rst_n]
if { [info exists ::env(TRV_PRELAYOUT)] } {
  set_false_path -from [get_ports rst_n] -to [all_registers]
}
