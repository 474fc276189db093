# Linarite-DBA timing constraints

# the flow names the block or unit it lays out
if {[info exists ::env(DESIGN_NAME)]} {
  current_design $::env(DESIGN_NAME)
}

# 400 MHz core clock
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# port delays, as a share of the period outside the block
# A unit laid out alone faces other units at every port, and its job and handshake outputs are
# combinational from its inputs, so each side gets 30% and a path through the unit keeps 40%.
set port_share 0.4
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "lr_top"} {
  set port_share 0.3
}
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -clock clk -max [expr {$clk_period * $port_share}] $inputs
set_input_delay -clock clk -min 50 $inputs
set_output_delay -clock clk -max [expr {$clk_period * $port_share}] $outputs
set_output_delay -clock clk -min -50 $outputs
