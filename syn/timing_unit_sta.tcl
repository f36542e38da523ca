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
# The paths that cross a unit boundary are checked from these figures by
# syn/timing_links.py: per port, the worst slack from the port to a register
# and from a register to the port, and the worst slack of every path that runs
# through the unit from an input port to an output port. Macros count through
# the registers around them, because the RAM wrappers register every macro pin.
proc port_bus {pin} {
  regsub {\[[0-9]+\]$} [get_full_name $pin] {} bus
  return $bus
}

proc bus_ports {ports} {
  set buses [dict create]
  foreach port $ports {
    dict lappend buses [port_bus $port] $port
  }
  return $buses
}

proc worst_slack {paths} {
  if {[llength $paths] == 0} {
    return none
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set register_inputs [all_registers -data_pins]
set register_outputs [all_registers -clock_pins]
set ports [open $work/port_slack.txt w]
puts $ports "worst input slack [worst_slack [find_timing_paths -from $inputs -path_delay max -group_path_count 1]]"
puts $ports "worst output slack [worst_slack [find_timing_paths -to $outputs -path_delay max -group_path_count 1]]"
dict for {bus members} [bus_ports $inputs] {
  set paths [find_timing_paths -from $members -to $register_inputs -path_delay max -group_path_count 1]
  puts $ports "input $bus [worst_slack $paths]"
}
dict for {bus members} [bus_ports $outputs] {
  set paths [find_timing_paths -from $register_outputs -to $members -path_delay max -group_path_count 1]
  puts $ports "output $bus [worst_slack $paths]"
}
dict for {bus members} [bus_ports $inputs] {
  set through [dict create]
  set paths [find_timing_paths -from $members -to $outputs -path_delay max \
    -group_path_count [llength $outputs] -endpoint_path_count 1]
  foreach path $paths {
    set end [port_bus [get_property $path endpoint]]
    set slack [get_property $path slack]
    if {![dict exists $through $end] || $slack < [dict get $through $end]} {
      dict set through $end $slack
    }
  }
  dict for {end slack} $through {
    puts $ports [format "through %s %s %.1f" $bus $end $slack]
  }
}
close $ports
exit
