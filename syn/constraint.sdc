# Lubango-DPD timing constraints for ASAP7 (times in ps)

# The flow reads the period for ABC from the clk_period line
set clk_period 2034
set io_fraction 0.2
set io_delay [expr {$clk_period * $io_fraction}]

create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
set reset_port [get_ports -quiet rst_n]
set data_inputs [all_inputs -no_clocks]
if {[llength $reset_port] > 0} {
  set data_inputs [delete_from_list $data_inputs $reset_port]
}
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]

# rst_n is asserted asynchronously and released through the reset synchronizer, so no timed
# path starts at the port. In a unit run without the synchronizer this leaves reset untimed.
if {[llength $reset_port] > 0} {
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
