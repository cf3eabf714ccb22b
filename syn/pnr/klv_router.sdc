# Kelvin-RTR layout constraints, 450 MHz (units in ps)

current_design klv_router

set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Link and APB pins
#
# The partner registers both ends, so a third of the cycle is left on each side
# for the pad and the package. The minimum input delay is the partner's fastest
# clock-to-output with the shortest wire. The negative minimum output delay is
# the partner's hold time plus the clock skew between the two chips.
set_input_delay -max 740 -clock clk $data_inputs
set_input_delay -min 100 -clock clk $data_inputs
set_output_delay -max 740 -clock clk [all_outputs]
set_output_delay -min -50 -clock clk [all_outputs]

# Exception, reset: rst_n asserts asynchronously and is released through the
# reset synchronizer, whose outputs are timed as recovery and removal
set_false_path -from [get_ports rst_n]
