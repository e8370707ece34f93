# Chain lane at the make pnr sizes

# Its 135 macros spread the lane over a 954 um die, and the routed wires came
# out slower than the estimates that repair worked from after global routing
# (-9.5 ps there, -53.8 ps setup at WC and -26.2 ps hold at BC routed). Repair
# therefore aims at margins that the routed wires can take back.
export SETUP_SLACK_MARGIN = 60
export HOLD_SLACK_MARGIN = 30
