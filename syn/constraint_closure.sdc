# Constraints of the loop closures: the block constraints, with the port
# budgets measured from the clock at a register of the harness.
#
# In the block every closure port is driven or read by a flop of hk_lf_xterm,
# hk_lf_cset, hk_seq or the reset synchronizer, on the same clock tree as the
# closure. Measured from the clk pin, the 83 ps minimum input delay falls
# about 300 ps short of the tree's insertion delay, and the clock tree stage
# filled that gap with hold buffers on every input bit and reset pin. With a
# reference pin on the tree, both ends of a port path see the tree.
source $::env(HK_ROOT)/syn/constraint.sdc

set tree_pin [get_pins -of_objects [get_cells time_phase_q*] -filter "direction == input && is_clock"]
if {[llength $tree_pin] != 1} {
  error "constraint_closure.sdc: expected one clock pin of time_phase_q, found [llength $tree_pin]"
}
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $tree_pin $inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk -reference_pin $tree_pin $inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $tree_pin [all_outputs]
set_output_delay -min [expr {0.05 * $clk_period}] -clock clk -reference_pin $tree_pin [all_outputs]
