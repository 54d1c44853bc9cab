# One clock at 600 MHz. Every port has separate minimum and maximum delays.
current_design $::env(DESIGN_NAME)

set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.05 * $clk_period}] -clock clk [all_outputs]

# The reset is synchronized inside the block, its pin is timed only to the synchronizer
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk [get_ports rst_n]
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk [get_ports rst_n]
