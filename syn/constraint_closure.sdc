# Constraints of the loop closures: the block constraints, with the port
# budgets measured from the clock at one input register of the harness,
# named by HK_REF_REGISTER in config.mk.
#
# In the block every closure port is driven or read by a flop of hk_lf_xterm,
# hk_lf_cset, hk_seq or the reset synchronizer, on the same clock tree as the
# closure, and every port of the one-lane closure by a flop of hk_osc, hk_seq
# or the reset synchronizer. Measured from the clk pin, the 83 ps minimum
# input delay falls about 300 ps short of the tree's insertion delay, and the
# clock tree stage filled that gap with hold buffers on every input bit and
# reset pin. With a reference pin on the tree, both ends of a port path see
# the tree.
source $::env(HK_ROOT)/syn/constraint.sdc

# A pattern may match copies of one flop that synthesis kept, or cells that
# are not flops; the first flop in sorted name order is taken, so the choice
# does not depend on netlist order.
set tree_pin {}
set ref_cells [dict create]
foreach cell [get_cells -quiet $::env(HK_REF_REGISTER)] {
  dict set ref_cells [get_full_name $cell] $cell
}
foreach name [lsort [dict keys $ref_cells]] {
  set pins [get_pins -quiet -of_objects [dict get $ref_cells $name] \
    -filter "direction == input && is_clock"]
  if {[llength $pins] == 1} {
    set tree_pin $pins
    break
  }
}
if {[llength $tree_pin] != 1} {
  error "constraint_closure.sdc: no flop matches $::env(HK_REF_REGISTER)"
}
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $tree_pin $inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk -reference_pin $tree_pin $inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $tree_pin [all_outputs]
set_output_delay -min [expr {0.05 * $clk_period}] -clock clk -reference_pin $tree_pin [all_outputs]
