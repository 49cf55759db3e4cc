# Slice timing at 384 MHz

set clk_name core_clock
set clk_period 2604

create_clock -name $clk_name -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The routers, the DDR controller and the register block launch and capture
# every port in flops, so the far side needs only its clock-to-output or its
# setup plus wire. A fifth of the cycle covers that.
set_input_delay -max [expr {$clk_period * 0.2}] -clock $clk_name $data_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock $clk_name $data_outputs

# Hold: the fastest far-side flop changes 40 ps after the edge, and a
# far-side capture flop needs 20 ps of hold with no wire in between.
set_input_delay -min 40 -clock $clk_name $data_inputs
set_output_delay -min -20 -clock $clk_name $data_outputs
