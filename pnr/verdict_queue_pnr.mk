# Verdict queue of the engine slice at the make pnr sizes

# Its RAM of 32 words of 502 bits becomes a macro 3.7 um wide and 195.8 um
# tall, with its pins along one long edge. The 40 % core is 68 um on a side,
# too short to hold it, so the die is made tall enough for the macro and its
# halo and wide enough for the flop queue beside it.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 100 210
export CORE_AREA = 2 2 98 208
