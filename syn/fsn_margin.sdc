# times in ps and loads in fF, the units of the asap7 libraries
set clock_period 2222
set input_delay_max 660
set input_delay_min 50
set output_delay_max 660
set output_delay_min 0
set port_load 2

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# port budgets
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock clk_i -max $input_delay_max $inputs
set_input_delay -clock clk_i -min $input_delay_min $inputs
set_output_delay -clock clk_i -max $output_delay_max $outputs
set_output_delay -clock clk_i -min $output_delay_min $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load $port_load $outputs

# rst_ni is asserted asynchronously and reaches only the reset synchronizer,
# so the port has no timing relation to clk_i. The release from the
# synchronizer is still timed by the recovery and removal checks.
set_false_path -from [get_ports rst_ni]

# margin check
# A unit run under these constraints must still meet the clock. The 50 ps stand for the
# fan-out and wires that the whole builds add to a path and a unit run alone does not see.
set_clock_uncertainty -setup 50 [get_clocks clk_i]
