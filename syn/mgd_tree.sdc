# Port budgets of a unit laid out with a long clock tree, read after mgd.sdc

# Large RAM macros spread such a unit over a die of several hundred um, and
# its clock tree reaches the registers 280 to 860 ps after the clock port.
# In the block every port of the unit is driven or captured by registers of
# a parent on the same tree, so the data leaves and arrives that much later
# too. The port delays are therefore counted from the clock as one of the
# unit's own registers sees it, which layout propagates at each corner,
# instead of from the port. The period and the delays themselves are those
# of mgd.sdc, so on a connection the source's output delay and the sink's
# input delay still add up to the period plus 300 ps, and the minimum delays
# still meet, each counted from the clock at its own registers. The reset
# budget is counted the same way, since the synchronizer is one more
# register of the parent. Before the clock tree is built the pin has the
# ideal clock, so synthesis times the ports as before.
set register_clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend register_clock_pins [get_full_name $pin]
}
set tree_pin [lindex [lsort $register_clock_pins] 0]

set_input_delay -max $input_delay_max -clock clk -reference_pin [get_pins $tree_pin] $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin [get_pins $tree_pin] $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin [get_pins $tree_pin] [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin [get_pins $tree_pin] [all_outputs]
set_input_delay -max $reset_delay_max -clock clk -reference_pin [get_pins $tree_pin] [get_ports rst_n]
set_input_delay -min $reset_delay_min -clock clk -reference_pin [get_pins $tree_pin] [get_ports rst_n]
