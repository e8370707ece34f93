# Mangalia-DPI core clock and port budgets, in ps (the unit of the ASAP7 libraries)

set clock_period 2500
set input_delay_max 800
set input_delay_min 50
set output_delay_max 2000
set output_delay_min 0

# Each unit is laid out alone, and the wire to its neighbour lies in no
# layout run. The source's output delay and the sink's input delay therefore
# add up to 2,800 ps, the period plus 300 ps, so that the two halves of a
# connection between units leave the wire at least 300 ps of the cycle. The
# 2,000 ps output delay leaves 500 ps for a register's clock-to-output and
# the buffers to the pin, so unit outputs come from registers. The 800 ps
# input delay leaves 1,700 ps of logic after an input. A path from an input
# straight to an output cannot meet these budgets and must be registered.
# The minimum delays are kept apart for hold and are unchanged.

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
