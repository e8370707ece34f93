# Commands of the synthesis, layout, simulation and equivalence tools

GATESYN ?= gatesyn
POPPY ?= poppy
POPPY_DIR ?= build/poppy

.PHONY: elab sim-poppy

# Whole-design read that refuses latches, loops, undriven and multiply driven nets
elab:
	@$(call for_each_top,$(ELAB_LISTS),$(GATESYN) lint --top $$top --rules chip --no-latches $$sources)

# One registered test in four-state simulation, with a random start state in
# every instance of DUT: make sim-poppy TEST=name DUT=module
sim-poppy:
	@POPPY="$(POPPY)" POPPY_DIR="$(POPPY_DIR)" tools/sim_poppy.sh "$(TEST)" "$(DUT)"
