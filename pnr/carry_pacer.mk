# Carry pacer at the make pnr sizes

# Its queue RAM of 64 words becomes a macro 6.9 um wide and 90.5 um tall.
# The 40 % core is 54 um on a side, too short to hold it, so the die is made
# tall enough for the macro and its halo and wide enough for the flop queue
# beside it.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 70 110
export CORE_AREA = 2 2 68 108
