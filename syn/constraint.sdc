# Geldrop-RDMA timing constraints

set clk_period 1875
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Give each side of a port half the period, so two units that meet their own
# constraints also meet each other when joined port to port
set port_share [expr {$clk_period / 2.0}]

# Launch no earlier than a neighbour flop's fast-corner clock-to-output
set input_min 20
set_input_delay -clock clk -max $port_share $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs

# Hold data past a neighbour flop's hold time with no logic in front of it
set output_min -20
set_output_delay -clock clk -max $port_share $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

# Drive and load ports like the platform's mapping assumes
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 $data_outputs
