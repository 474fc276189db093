# Linarite-DBA timing constraints

current_design lr_top

# 400 MHz core clock
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# port delays, as a share of the period outside the block
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -clock clk -max [expr {$clk_period * 0.4}] $inputs
set_input_delay -clock clk -min 50 $inputs
set_output_delay -clock clk -max [expr {$clk_period * 0.4}] $outputs
set_output_delay -clock clk -min -50 $outputs
