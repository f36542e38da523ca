set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

# MARGIN
# Wire load is not modelled before placement, so a fifth of the period is
# held back as setup uncertainty for wires and clock skew. A path that meets
# this constraint has at most about 2,080 ps of cell delay.
set_clock_uncertainty -setup [expr {0.20 * $clk_period}] [get_clocks clk]

# PORT BUDGETS
# The same budgets as the layout constraints, so the minimum output delay is
# the negative of the minimum input delay less the skew between units.
set link_skew [expr {0.01 * $clk_period}]
set input_min 0.0
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-$input_min - $link_skew}] [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# PPS comes from the board, retimed to clk, over a longer path than a unit
# neighbour, so it gets half the cycle as in the layout constraints.
set pps [get_ports -quiet pps]
if {[llength $pps] > 0} {
  set_input_delay -clock clk -max [expr {0.50 * $clk_period}] $pps
  set_input_delay -clock clk -min [expr {0.10 * $clk_period}] $pps
}
set_load 3.898 [all_outputs]

# RESET
# The reset tree is unbuffered before placement, so rst_n is left untimed
# here and checked by the layout flow.
set_false_path -from [get_ports rst_n]
