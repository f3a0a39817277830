# One clock at 425 MHz, in picoseconds like the ASAP7 libraries
current_design gl_lsu

# The flow reads "clk_period" from this file for its mapping target
set clk_period 2353
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Port budgets
# Inputs come from the core's issue and dispatch flops and from the L2 link,
# so 20% of the cycle covers their clock-to-output time and wire. Outputs feed
# the core's wakeup, bypass and ROB logic, which needs more of the cycle on
# its side, so 30% is reserved there.
set input_max [expr {0.20 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]

# The minimum delays are the earliest the other side can change an input
# (a fast flop) and the hold time it needs on our outputs.
set input_min 20
set output_min -10

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# The predicted value is a late output. It comes from the value table's data macro
# (about 220 ps clock to output) through the byte select and sign extension in
# D+3, and the core takes it no earlier than 700 ps after the edge. Valid and tag
# leave flops and keep the common budget.
set pred_value_ready 700
set_output_delay -max [expr {$clk_period - $pred_value_ready}] -clock core_clock \
    [get_ports o_pred_value]

# A load dispatched in D+3 hands that late value back in the same cycle, so the
# returned value and its used flag arrive the common input budget after it.
set pred_return_max [expr {$pred_value_ready + $input_max}]
set_input_delay -max $pred_return_max -clock core_clock \
    [get_ports {i_disp_ld_pred_used* i_disp_ld_pred_value*}]

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
