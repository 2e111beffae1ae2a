# Tornio-CE timing constraints (ASAP7, times in ps)

set clk_period 2712
set clock_port clk

# Budget of the neighbouring blocks on every port
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min 50
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min -20

# Create the clock
create_clock -name core_clock -period $clk_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clock]

# Constrain the inputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock core_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock $data_inputs
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs

# Constrain the outputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]
set_load 4 [all_outputs]
