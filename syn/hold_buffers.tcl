# kfs_sk_control starts its hold repair with about 3,200 failing endpoints,
# the worst at the SK RAM write data and its registers, and the default limit
# of 20% of the instances stopped the repair short.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent 40
}
