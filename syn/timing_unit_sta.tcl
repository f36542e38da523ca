set unit $::env(KFS_TIMING_UNIT)
set work $::env(KFS_TIMING_WORK)
set platform $::env(KFS_TIMING_PLATFORM)

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $::env(KFS_TIMING_MACRO_LIBS) {
  read_lef $platform/lef/[file rootname [file tail $lib]].lef
}
foreach lib [concat $::env(KFS_TIMING_LIBS) $::env(KFS_TIMING_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $work/netlist.v
link_design $unit
read_sdc $::env(KFS_TIMING_SDC)

# FANOUT BUFFERING
# ABC leaves wide selects as long buffer chains and RAM tile addresses on one
# driver. Its buffers are removed and the trees rebuilt, as the layout flow
# does at floorplan, with zero wire length. The flow's dont-use list is
# repeated here, or the resizer picks the weak xp cells that synthesis avoided.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
remove_buffers
set_max_fanout 16 [current_design]
repair_design -pre_placement -buffer_gain 4.0

# REPORTS
check_setup -verbose > $work/check_setup.txt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end > $work/endpoints.txt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout net} -digits 1 > $work/paths.txt
report_worst_slack -max -digits 1 > $work/worst_slack.txt
report_tns -digits 1 > $work/tns.txt

# PORT SLACKS
# The paths that cross a unit boundary are checked from these two figures.
set ports [open $work/port_slack.txt w]
foreach {name from to} [list input [all_inputs -no_clocks] {} output {} [all_outputs]] {
  if {$name eq "input"} {
    set paths [find_timing_paths -from $from -path_delay max -group_path_count 1]
  } else {
    set paths [find_timing_paths -to $to -path_delay max -group_path_count 1]
  }
  if {[llength $paths] == 0} {
    puts $ports "worst $name slack none"
  } else {
    puts $ports [format "worst %s slack %.1f" $name [get_property [lindex $paths 0] slack]]
  }
}
close $ports
exit
