# Buffer cap of the flow's timing repair, for designs named in config.mk.
# The flow's repair stops at a default cap of 20 % of the instances. A piece
# whose input ports drive registers directly needs a hold buffer chain on each
# such bit, as long as the clock tree's insertion delay less the port's
# minimum input delay, which takes more buffers than that cap. The cap is
# raised to HK_MAX_BUFFER_PERCENT; the repair's margins and targets are the
# flow's.
if {[info commands hk_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper hk_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    hk_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HK_MAX_BUFFER_PERCENT)
  }
}
