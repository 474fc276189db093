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
# Port delays are timed from the clock pin of one of the block's own flops.
# The flops at the other end of a port sit in a neighbouring unit on the same
# clock tree, so after clock tree synthesis their clock arrives with about the
# same insertion delay. Timed from the clock port instead, the insertion delay
# would be false hold to repair at every flop fed from an input. Before clock
# tree synthesis the clock is ideal and the reference pin adds nothing.
set reference_pin ""
foreach pin [all_registers -clock_pins -edge_triggered] {
  if {![string match "*u_macro*" [get_full_name $pin]]} {
    set reference_pin $pin
    break
  }
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set input_max [expr {$clk_period * $port_share}]
set output_max [expr {$clk_period * $port_share}]
set_input_delay -clock clk -reference_pin $reference_pin -max $input_max $inputs
set_input_delay -clock clk -reference_pin $reference_pin -min 50 $inputs
set_output_delay -clock clk -reference_pin $reference_pin -max $output_max $outputs
set_output_delay -clock clk -reference_pin $reference_pin -min -50 $outputs
