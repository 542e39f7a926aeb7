# ============================================================================
# tools.mk : commands of the simulator, synthesis, router and equivalence
# ============================================================================

SIM            := poppy
SIM_SEED       ?= 1

# sim_run(file list, top, seed, extra options)
sim_run = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(4)

# Random start state for the design under test
sim_random_state = --two-state=random:$(1) --two-state-module $(2)
