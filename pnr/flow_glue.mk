# Flow tracker's glue at the make pnr sizes

# Its 3,199 pins need a die edge of 307 um, and the 20 % core gave 140 um, so
# the die is sized for the pins.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 85 85
export CORE_AREA = 2 2 83 83
