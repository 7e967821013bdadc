# Tioga-OBB timing constraints, in picoseconds

set clock_period 2560

# Block ports, both bounds on clk at the block's clock pin
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports i_clk]

set inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
