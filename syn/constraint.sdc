# Hakodate-DSM block constraints, one clock at 600 MHz
current_design $::env(DESIGN_NAME)

set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# rst_n keeps the data budget because the pin drives the reset synchronizer,
# and sync_in needs it because a plain register samples it.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.05 * $clk_period}] -clock clk [all_outputs]

# No latency is set on clk. The flow propagates the clock from CTS on, so the
# port budgets stay measured from the clock edge at the clk pin.
