set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk]

# interface budget
# The budgets are taken from the clock as it arrives at this block's registers, as between
# two blocks on one balanced clock tree. Before the clock tree is built that arrival is zero.
set inputs [all_inputs -no_clocks]
set reference [lindex [all_registers -clock_pins] 0]
if {$reference eq ""} {
  set_input_delay -clock clk -max 900 $inputs
  set_input_delay -clock clk -min 100 $inputs
  set_output_delay -clock clk -max 900 [all_outputs]
  set_output_delay -clock clk -min 0 [all_outputs]
} else {
  set_input_delay -clock clk -max 900 -reference_pin $reference $inputs
  set_input_delay -clock clk -min 100 -reference_pin $reference $inputs
  set_output_delay -clock clk -max 900 -reference_pin $reference [all_outputs]
  set_output_delay -clock clk -min 0 -reference_pin $reference [all_outputs]
}
