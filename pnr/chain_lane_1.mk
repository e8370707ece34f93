# Chain lane 1 at the make pnr sizes, with the settings of lane 0

include $(PNR_ROOT)/pnr/chain_lane.mk
