# Lubango-DPD timing constraints for ASAP7 (times in ps)

# The flow reads the period for ABC from the clk_period line
set clk_period 2034
set io_fraction 0.2
set io_delay [expr {$clk_period * $io_fraction}]

create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets, on every port but the clock
set reset_port [get_ports -quiet rst_n]
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]

# In lbg_top rst_n reaches only the reset synchronizer, whose flops it clears asynchronously, so
# no timed path starts at the port. A unit's rst_n stands for the synchronized reset of its
# parent, a flop output, so its recovery and removal are timed with the port budget.
if {[llength $reset_port] > 0 && $::env(DESIGN_NAME) eq "lbg_top"} {
  set_false_path -from $reset_port
}

# The synchronized reset net is unbuffered until placement, so its recovery and removal checks
# are meaningless before then. We time data pins only in synthesis, and the layout run sets
# LBG_RESET_TIMED to check the buffered reset tree as well.
if {![info exists ::env(LBG_RESET_TIMED)] || !$::env(LBG_RESET_TIMED)} {
  set reset_pins [concat [get_pins -quiet -hierarchical */RESETN] \
      [get_pins -quiet -hierarchical */SETN]]
  if {[llength $reset_pins] > 0} {
    set_false_path -to $reset_pins
  }
}
