# Sign-off figures of a finished layout, one line per item for syn/pnr_check.py
source $::env(SCRIPTS_DIR)/load.tcl
load_design [expr {[info exists ::env(KFS_STA_ODB)] ? $::env(KFS_STA_ODB) : "6_final.odb"}] [expr {[info exists ::env(KFS_STA_SDC)] ? $::env(KFS_STA_SDC) : "6_final.sdc"}]
set_propagated_clock [all_clocks]

# A read_spef without -corner annotates one corner only, and the other would
# be timed without wires.
set spef $::env(RESULTS_DIR)/6_final.spef
foreach name [sta::scenes] {
  if { [file exists $spef] } {
    read_spef -corner $name $spef
    puts "KFS parasitics $name spef"
  } else {
    puts "KFS parasitics $name none"
  }
}

# TIMING PER CORNER
foreach name [sta::scenes] {
  set scene [sta::find_scene $name]
  puts "KFS setup_ws $name [expr {1e12 * [sta::worst_slack_scene $scene max]}]"
  puts "KFS hold_ws $name [expr {1e12 * [sta::worst_slack_scene $scene min]}]"
}
report_checks -path_delay max -group_path_count 3 -format full_clock_expanded
report_checks -path_delay min -group_path_count 3 -format full_clock_expanded

# ROUTED NETS
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "KFS unrouted_nets $unrouted"

# PORTS
foreach port [all_inputs -no_clocks] {
  puts "KFS input [get_full_name $port]"
}
foreach port [all_outputs] {
  puts "KFS output [get_full_name $port]"
}
puts "KFS done"
