# Dispatcher at the make pnr sizes

# Its seven RAM macros take 96,000 um2 of the 100,000 um2 that synthesis
# gives, so the registers spread over a die of about 500 um and the clock
# reaches them some 400 ps after the port. Every output leaves from a
# register, but that latency, the clock-to-output and the wire to the pin
# overran the 500 ps of the output budget. The tree may therefore give the
# output registers an earlier clock, out of the slack of the paths into them.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -useful_skew 300
