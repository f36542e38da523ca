set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

# MARGIN
# Wires are not modelled before placement, so 504 ps of the period is held
# back for wire load and clock skew. Negative slack here means more than
# about 2,100 ps of cell delay between flops.
set_clock_uncertainty -setup 504 [get_clocks clk]

# PORTS
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# RESET
# The reset tree is not buffered before placement, so rst_n is left to the
# layout flow.
set_false_path -from [get_ports rst_n]
