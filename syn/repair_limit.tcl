# Sourced by the flow before clock tree synthesis and before global routing.
#
# Every unit input arrives 5% of the cycle after the ideal clock edge, while
# the clock tree delays the flops and register-file macros that capture it,
# so a unit whose inputs load flops or macro write pins directly needs more
# hold buffers than the flow's default limit of 20% of its instances. The
# limit is raised; the hold budget itself is unchanged.
rename repair_timing_helper kmc_repair_timing_helper_flow
proc repair_timing_helper { args } {
  kmc_repair_timing_helper_flow {*}$args -max_buffer_percent 100
}
