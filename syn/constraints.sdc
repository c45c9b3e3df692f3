# ---------------------------------------------------------------------------
# constraints.sdc : 360 MHz clock and port delays
# ---------------------------------------------------------------------------
# ASAP7 libraries time in picoseconds.

set clk_period 2780
set in_max     [expr {0.30 * $clk_period}]
set in_min     [expr {0.05 * $clk_period}]
set out_max    [expr {0.30 * $clk_period}]
set out_min    [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# rst_n is among the inputs
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -clock clk -max $in_max  $data_inputs
set_input_delay  -clock clk -min $in_min  $data_inputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]
