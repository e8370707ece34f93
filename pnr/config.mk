# Layout of one block on ASAP7, read by the OpenROAD flow's Makefile.
# PNR_BLOCK names the block's top module and PNR_NETLIST its synthesized
# netlist. PNR_UTILIZATION and PNR_DENSITY size the core per block, and
# PNR_SDC may name other constraints for a trial.

PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_BLOCK)
export DESIGN_NICKNAME = $(PNR_BLOCK)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(or $(PNR_SDC),$(PNR_ROOT)/syn/mgd.sdc)

# Slow and fast corners, both signed off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros, for blocks that hold arrays over 4,096 bits
export ADDITIONAL_LEFS = $(PNR_MACRO_LEFS)
export ADDITIONAL_LIBS = $(PNR_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
# Macros of a block that the macro placer spread too far on its own are
# placed by a script of that block's name, and the placer places the rest.
# A second script undoes what the first set up for the placer alone.
export MACRO_PLACEMENT_TCL = $(wildcard $(PNR_ROOT)/pnr/$(PNR_BLOCK)_macros.tcl)
export POST_MACRO_PLACE_TCL = $(wildcard $(PNR_ROOT)/pnr/$(PNR_BLOCK)_macros_post.tcl)
# The macros are abstracts with no layout of their own, so the GDS merge
# must accept them empty
export GDS_ALLOW_EMPTY = mgd_macro_.*

# Pins on two layers each way, one track apart
# The flow cache's sub-units pass the state of each of 1,024 entries
# between them, 17,000 to 33,000 port bits each. At the default of one
# layer each way and two tracks a pin, the die edge set a die of 500 to 900
# um around a few thousand cells, and the entry muxes of mgd_flow_age missed
# setup on wires from one edge to another.
PNR_DENSE_PIN_BLOCKS = mgd_flow_age mgd_flow_c1 mgd_flow_tags mgd_flow_entries
ifneq ($(filter $(PNR_BLOCK),$(PNR_DENSE_PIN_BLOCKS)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Floorplan
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(or $(PNR_DENSITY),0.60)

# A run whose pins or size the utilization cannot serve sets its own die in
# pnr/RUN.mk, read last
-include $(PNR_ROOT)/pnr/$(PNR_RUN).mk
