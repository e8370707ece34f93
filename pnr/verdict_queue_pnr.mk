# Verdict queue of the engine slice at the make pnr sizes

# Its RAM of 32 words of 502 bits becomes a macro 3.7 um wide and 195.8 um
# tall, with its pins along one long edge. The 40 % core is 68 um on a side,
# too short to hold it, so the die is made tall enough for the macro and its
# halo and wide enough for the flop queue beside it.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 100 210
export CORE_AREA = 2 2 98 208

# Its in_data comes from the verdict unit's registers on the slice's clock
# tree, so the run reads syn/mgd_tree.sdc (in PNR_RUNS) as the verdict unit
# does. Counted from the clock port instead, each of the 502 input bits needed
# a hold buffer chain into the RAM macro and the five registers of the output
# queue, and hold repair stopped at its buffer limit 23.2 ps short at BC.
