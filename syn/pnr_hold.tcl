# sourced before clock tree synthesis of a unit whose inputs mostly enter flops directly.
# Each such input needs about two hold buffers against the clock tree delay, which the
# resizer's default cap of 20% of the instances does not allow, so the cap is raised
rename repair_timing jm_repair_timing_stock

proc repair_timing {args} {
  jm_repair_timing_stock -max_buffer_percent $::env(JM_HOLD_BUFFER_PERCENT) {*}$args
}
