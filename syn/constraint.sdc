# Lubango-DPD timing constraints for ASAP7 (times in ps, capacitances in fF)

# The flow reads the period for ABC from the clk_period line
set clk_period 2034
set io_fraction 0.2
set io_delay [expr {$clk_period * $io_fraction}]
set design_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "lbg_top"}]

create_clock -name clk -period $clk_period [get_ports clk]

# Jitter and the difference between the clock tree seen here and the one the block sits on
set_clock_uncertainty -setup 30 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets, on every port but the clock. The late edge is the budget of the logic outside
# the block. The early edge is the clock edge itself, because a neighbour's flop may drive an
# input straight through a wire and an output may go straight into a neighbour's flop.
set reset_port [get_ports -quiet rst_n]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_delay -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# A small buffer drives each input, and each output sees a neighbour's pin and a short wire
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# In lbg_top rst_n reaches only the reset synchronizer, whose flops it clears asynchronously, so
# no timed path starts at the port. A unit's rst_n stands for the synchronized reset of its
# parent, a flop output, so its recovery and removal are timed with the port budget.
if {[llength $reset_port] > 0 && $design_name eq "lbg_top"} {
  set_false_path -from $reset_port
}

# Recovery and removal are timed on every reset pin. A synthesis run sets LBG_RESET_UNTIMED to
# drop them, because its synchronized reset net is unbuffered until placement.
if {[info exists ::env(LBG_RESET_UNTIMED)] && $::env(LBG_RESET_UNTIMED)} {
  set reset_pins [concat [get_pins -quiet -hierarchical */RESETN] \
      [get_pins -quiet -hierarchical */SETN]]
  if {[llength $reset_pins] > 0} {
    set_false_path -to $reset_pins
  }
}
