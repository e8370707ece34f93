# Mangalia-DPI core clock and port budgets, in ps (the unit of the ASAP7 libraries)

set clock_period 2500
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

# Core clock
create_clock -name clk -period $clock_period -waveform [list 0 [expr {$clock_period / 2}]] [get_ports clk]

# Data ports
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Reset
set_input_delay -max $input_delay_max -clock clk [get_ports rst_n]
set_input_delay -min $input_delay_min -clock clk [get_ports rst_n]

# The reset port only reaches asynchronous clears. At the top it enters the
# reset synchronizer, whose output is an internal register and stays timed,
# and a unit's rst_n stands for that synchronizer output, so no path from the
# port itself is checked. Recovery from the synchronizer is signed off in
# layout, once the reset tree has been buffered.
set_false_path -from [get_ports rst_n]
