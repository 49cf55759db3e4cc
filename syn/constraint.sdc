# Slice timing at 384 MHz

set clk_name core_clock
set clk_period 2604

# Clock insertion delay of the slice's tree, seen in the last layout
set clk_insertion 1000

create_clock -name $clk_name -period $clk_period [get_ports clk]
set_clock_latency $clk_insertion [get_clocks $clk_name]

# Time the ports against a virtual clock whose edge comes as late as the
# leaves of the slice's own tree, because the routers, the DDR controller and
# the register block on the far side hang off the same tree. The latency is
# given as source latency so that it stays after the flow propagates clocks.
create_clock -name io_clock -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks io_clock]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The far side launches and captures every port in flops, so it needs only
# its clock-to-output or its setup plus wire. A fifth of the cycle covers that.
set_input_delay -max [expr {$clk_period * 0.2}] -clock io_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock io_clock $data_outputs

# Hold: the fastest far-side flop changes 40 ps after the edge, and a
# far-side capture flop needs 20 ps of hold with no wire in between.
set_input_delay -min 40 -clock io_clock $data_inputs
set_output_delay -min -20 -clock io_clock $data_outputs
