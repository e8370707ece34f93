# Scan policy at full size

# It has the same 1,034 pins as at the make pnr sizes around 588 cells, and
# the 40 % core gave 556 places on its 59 um edge, so it takes the die of
# the make pnr run.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 40 40
export CORE_AREA = 2 2 38 38
