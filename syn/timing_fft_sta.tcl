set work $::env(KFS_TIMING_WORK)

foreach lib [concat $::env(KFS_TIMING_LIBS) $::env(KFS_TIMING_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $work/netlist.v
link_design $::env(KFS_TIMING_UNIT)
read_sdc $::env(KFS_TIMING_SDC)

# REPORTS
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end > $work/endpoints.txt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $work/paths.txt
report_worst_slack -max -digits 1 > $work/worst_slack.txt
report_tns -digits 1 > $work/tns.txt
exit
