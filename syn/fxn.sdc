# Flaxen-NVMe timing constraints

# Liberty time unit is 1 ps
set clock_period 2222
set input_delay_max 650
set input_delay_min 40
set output_delay_max 650
set output_delay_min -40

create_clock -name clk -period $clock_period [get_ports clk]
# Hold takes a smaller uncertainty than setup because it is checked on one clock
# edge, so the period jitter that setup allows for does not apply
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port groups
set clock_port [get_ports clk]
set reset_port [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]

# Input and output delays
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# The reset is asserted asynchronously and released through the reset
# synchronizer, so only the synchronizer's own flops see the port. Its delays
# are given for completeness and the path from the port is not timed.
set_input_delay -max $input_delay_max -clock clk $reset_port
set_input_delay -min $input_delay_min -clock clk $reset_port
set_false_path -from $reset_port

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
