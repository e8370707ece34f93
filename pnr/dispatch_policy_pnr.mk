# Scan policy at the make pnr sizes

# Its 1,034 pins sit on M4 and M5 at every second track, 96 nm apart, around
# only 585 cells. At 12 % utilization the die offered 920 places (94.34 um
# of usable edge, 99.26 um needed), so we size the die for the pins instead,
# which gives about 1,600 places.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 40 40
export CORE_AREA = 2 2 38 38
