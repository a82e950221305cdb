# Mardin-CR unit constraints: 415 MHz on i_clk (ASAP7 time unit is ps)
current_design $::env(DESIGN_NAME)

set clk_name   core_clock
set clk_period 2409
create_clock -name $clk_name -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks $clk_name]

# Inputs come from, and outputs go to, registers of the neighbouring unit.
# The max delays split the period in halves, so a path that leaves one unit
# and enters the next meets the clock when both units meet their constraints,
# and a path from an input port straight to an output port gets no time at
# all.  For hold an output must not change before the edge, and an input is
# taken to change from the edge on, so the two minimum delays meet at zero.
# The neighbour's registers hang on the same clock tree as ours, so the port
# delays refer to a virtual clock whose latency syn/cts_io_latency.tcl sets to
# the spread of our own tree once it is built.  Against the ideal edge every
# input register would miss hold by the whole insertion delay.
set io_clk_name io_clock
create_clock -name $io_clk_name -period $clk_period
set_clock_uncertainty 50 [get_clocks $io_clk_name]

set in_ports  [all_inputs -no_clocks]
set out_ports [all_outputs]
set_input_delay  -max [expr {0.50 * $clk_period}] -clock $io_clk_name $in_ports
set_input_delay  -min 0 -clock $io_clk_name $in_ports
set_output_delay -max [expr {0.50 * $clk_period}] -clock $io_clk_name $out_ports
set_output_delay -min 0 -clock $io_clk_name $out_ports
