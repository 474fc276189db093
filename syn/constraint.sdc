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
# Port delays are timed against a virtual clock that stands for the flops of the
# neighbouring units, which sit on the same clock tree. It keeps an estimated
# insertion delay after clock tree synthesis, when clk itself is propagated, so the
# 50 ps minimum input delay starts at the launching flop's clock rather than at the
# clock port, which would leave the insertion delay as false hold to repair at every
# flop fed from an input. Before clock tree synthesis both clocks carry the same
# ideal latency, so setup and hold are timed as before.
set clk_insertion 200
create_clock -name clk_port -period $clk_period
set_clock_latency $clk_insertion [get_clocks {clk clk_port}]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -clock clk_port -max [expr {$clk_period * $port_share}] $inputs
set_input_delay -clock clk_port -min 50 $inputs
set_output_delay -clock clk_port -max [expr {$clk_period * $port_share}] $outputs
set_output_delay -clock clk_port -min -50 $outputs
