# Mangalia-DPI core clock and port budgets, in ps (the unit of the ASAP7 libraries)

set clock_period 2500
set input_delay_max 800
set input_delay_min 50
set output_delay_max 2000
set output_delay_min -50
set reset_delay_max 1200
set reset_delay_min 50
set hold_uncertainty 30

# Each unit is laid out alone, and the wire to its neighbour lies in no
# layout run. The source's output delay and the sink's input delay therefore
# add up to 2,800 ps, the period plus 300 ps, so that the two halves of a
# connection between units leave the wire at least 300 ps of the cycle. The
# 2,000 ps output delay leaves 500 ps for a register's clock-to-output and
# the buffers to the pin, so unit outputs come from registers. The 800 ps
# input delay leaves 1,700 ps of logic after an input. A path from an input
# straight to an output cannot meet these budgets and must be registered.
#
# The minimum delays meet on every connection: the sink assumes that an
# input holds until 50 ps after the clock, and the source must hold every
# output that long (an output delay of -50 ps). An ASAP7 register can switch
# 32 ps after its clock at the fast corner, so a short wire between two
# units would otherwise break hold in the block while both units meet.

# Core clock
create_clock -name clk -period $clock_period -waveform [list 0 [expr {$clock_period / 2}]] [get_ports clk]

# Skew between units
# The top-level clock tree between two units' clock pins lies in no unit
# run. Every unit takes 30 ps of it on hold, so a connection tolerates 60 ps
# of skew between its two ends. On setup the skew comes out of the 300 ps
# that the port budgets leave between two units, so no setup uncertainty is
# added.
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Data ports
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Reset
# A unit's rst_n is the output of the block's reset synchronizer, a register
# that reaches its own port by 500 ps under the output budget. The 1,200 ps
# input delay leaves the block's reset tree 700 ps from there to each unit,
# and the unit's layout builds and times its own tree from the port to every
# asynchronous clear: recovery at the slow corner, removal at the fast one.
set_input_delay -max $reset_delay_max -clock clk [get_ports rst_n]
set_input_delay -min $reset_delay_min -clock clk [get_ports rst_n]
