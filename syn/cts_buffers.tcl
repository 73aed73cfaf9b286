# Hold repair of a unit laid out alone buffers every input that reaches a flop directly, and in
# dkt_sdn and dkt_l2_front that takes more than the resizer's default share of buffers, so the
# share is raised.
rename repair_timing_helper dkt_repair_timing_stock
proc repair_timing_helper { args } {
  dkt_repair_timing_stock {*}$args -max_buffer_percent $::env(DKT_MAX_BUFFER_PERCENT)
}
