# Reset synchronizer

# Two registers would get a core of about 1 um at 40 %, narrower than the
# 5.4 um pitch of the M5 and M6 power stripes, so the die is set by hand.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 16 16
export CORE_AREA = 2 2 14 14
