set clk_period 2604
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# PORT BUDGETS
# Unit ports meet neighbours that launch and capture on the same edge, so
# each side takes a share of the cycle. For hold the two sides must add up:
# a receiver assumes an input may change at its own clock edge, and a sender
# holds every output until link_skew after its own edge, which covers that
# much clock skew between the reference flops of two units.
set link_skew [expr {0.01 * $clk_period}]
set input_max [expr {0.30 * $clk_period}]
set input_min 0.0
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {-$input_min - $link_skew}]

# Port delays count from the clock at one of the unit's own flops, not a
# macro. The neighbours hang on the same balanced tree, and from the bare
# clock port a unit that registers its inputs fails hold by its whole
# insertion delay.
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference $pin
    break
  }
}
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference -max $input_max $data_inputs
set_input_delay -clock clk -reference_pin $reference -min $input_min $data_inputs
set_output_delay -clock clk -reference_pin $reference -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $output_min [all_outputs]

# PPS
# The board retimes PPS to clk and it is registered once inside, with no
# synchronizer, so it is timed as a data input. Its board path is longer
# than a unit neighbour's, so the maximum is raised.
set pps_port [get_ports -quiet pps]
if {[llength $pps_port] > 0} {
  set_input_delay -clock clk -max [expr {0.50 * $clk_period}] $pps_port
  set_input_delay -clock clk -min [expr {0.10 * $clk_period}] $pps_port
}
