set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk]

# interface budget
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 900 $inputs
set_input_delay -clock clk -min 100 $inputs
set_output_delay -clock clk -max 900 [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
