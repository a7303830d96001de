# Chuxiong-HN timing constraints, one 400 MHz clock, units in ps

set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# The fabric and the memory interconnect register both sides of every link, so we give the
# outside 40% of the cycle for setup.
set io_max [expr {$clk_period * 0.4}]
# The minimum stands for the launching flop's clock tree and clock-to-output delay outside the
# block. With 20 ps, every input of a unit laid out alone failed hold by the depth of its own
# clock tree, and hold repair ran out of buffers.
set io_min [expr {$clk_period * 0.08}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
