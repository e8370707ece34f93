# Full-size chain step

# Its two continuation RAMs are 532 um by 1,065 um each, and at 40 %
# utilization the die came to 1,688 um on a side around some 6,000 cells.
# The detailed router then found no memory for its grid on that die. We size
# the die to the two RAMs side by side with a channel between them for the
# logic, and place them by pnr/mgd_chain_step_macros.tcl.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1140 1096
export CORE_AREA = 2 2 1138 1094
