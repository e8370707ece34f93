# Scan engine at the make pnr sizes

# Its 132 macros spread the engine over a 782 um die. Hold repair met every
# path after global routing (+2.4 ps), and the routed wires then left -12.6 ps
# at WC (table_write into a lane's short 1 write register) and -8.0 ps at BC
# (inside the descriptor queue). Repair therefore aims at a hold margin that
# the routed wires can take back. Setup kept 68.3 ps at WC in that run.
export HOLD_SLACK_MARGIN = 20
