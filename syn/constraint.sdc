# One clock at 425 MHz, in picoseconds like the ASAP7 libraries

# The flow reads "clk_period" from this file for its mapping target
set clk_period 2353
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# A unit laid out alone (make pnr) has its neighbours' flops on the far side
# of its ports, and they hang on the same clock tree as its own. Its port
# delays are therefore taken from the clock at one of its own flops, which
# keeps the relation that the budgets were measured with on ideal clocks.
set unit ""
if {[info exists ::env(GL_UNIT)]} {
  set unit $::env(GL_UNIT)
}
set port_reference {}
if {$unit ne ""} {
  set flop_clocks {}
  foreach pin [all_registers -clock_pins] {
    lappend flop_clocks [get_full_name $pin]
  }
  set port_reference [list -reference_pin [get_pins [lindex [lsort $flop_clocks] 0]]]
}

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
set_input_delay -max $input_max -clock core_clock {*}$port_reference $data_inputs
set_input_delay -min $input_min -clock core_clock {*}$port_reference $data_inputs
set_output_delay -max $output_max -clock core_clock {*}$port_reference [all_outputs]
set_output_delay -min $output_min -clock core_clock {*}$port_reference [all_outputs]

# The predicted value is a late output. It comes from the value table's data macro
# (about 220 ps clock to output) through the byte select and sign extension in
# D+3, and the core takes it no earlier than 700 ps after the edge. Valid and tag
# leave flops and keep the common budget. gl_at drives the port directly and
# takes the same budget when it is laid out alone.
set pred_value_ready 700
set_output_delay -max [expr {$clk_period - $pred_value_ready}] -clock core_clock \
    {*}$port_reference [get_ports -quiet o_pred_value]

# A load dispatched in D+3 hands that late value back in the same cycle, so the
# returned value and its used flag arrive the common input budget after it.
set pred_return_max [expr {$pred_value_ready + $input_max}]
set_input_delay -max $pred_return_max -clock core_clock {*}$port_reference \
    [get_ports -quiet {i_disp_ld_pred_used* i_disp_ld_pred_value*}]

# Unit budgets
# A unit laid out alone (make pnr) takes the delays at its own ports from
# unit_budgets.txt, which syn/unit_budgets.tcl measures on the full-size
# netlist. A unit missing from that table keeps the LSU's budgets above.
if {$unit ne ""} {
  set budget_file [open $::env(GL_BUDGETS)]
  set budget_rows 0
  while {[gets $budget_file line] >= 0} {
    if {[regexp {^\s*(#|$)} $line]} {
      continue
    }
    lassign $line row_unit port direction max_delay min_delay
    if {$row_unit ne $unit} {
      continue
    }
    set bits [get_ports -quiet $port]
    if {[llength $bits] == 0} {
      error "unit_budgets.txt names $unit port $port, which the netlist does not have"
    }
    if {$direction eq "in"} {
      set_input_delay -max $max_delay -clock core_clock {*}$port_reference $bits
      set_input_delay -min $min_delay -clock core_clock {*}$port_reference $bits
    } else {
      set_output_delay -max $max_delay -clock core_clock {*}$port_reference $bits
      set_output_delay -min $min_delay -clock core_clock {*}$port_reference $bits
    }
    incr budget_rows
  }
  close $budget_file
  puts "unit budgets: $budget_rows port groups of $unit from $::env(GL_BUDGETS)"
}

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
