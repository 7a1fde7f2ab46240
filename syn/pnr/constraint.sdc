# ============================================================================
# constraint.sdc : clock and port budgets of one unit layout
# ============================================================================

set clk_name   clk
set clk_period 3000

# ============================================================================
# Clock
# ============================================================================

set clk_port [get_ports clk_i]
create_clock -name $clk_name -period $clk_period $clk_port

# ============================================================================
# Port budgets
# ============================================================================

# Each neighbour launches or captures from its own flop, so the unit keeps
# 80 percent of the cycle. The minimum values stand for a clock-to-output
# delay and one gate of the neighbour, so hold is checked at every port.
set input_max  600
set input_min  50
set output_max 600
set output_min 50

set data_in [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock $clk_name $data_in
set_input_delay  -min $input_min  -clock $clk_name $data_in
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 2.0 [all_outputs]
