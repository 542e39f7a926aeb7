# ============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence checker
# ============================================================================

SIM            := poppy
SYN            := gatesyn
EQ             := eqcheck
PNR            := laypnr

ASAP7_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = $(foreach group,AO INVBUF OA SIMPLE SEQ, \
                    $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
ASAP7_MACROS    = fakeregfile_128x64 fakeregfile_32x46
ASAP7_MACRO_LIB = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# sim_run(file list, top, seed, extra options)
sim_run = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(4)

# Random start state for the design under test
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# elab_run(top, file list, log prefix): refuse latches, loops, undriven and
# multiply driven nets
elab_run = $(SYN) lint --top $(1) --rules chip --no-latches -f $(2) > $(3).log 2>&1 \
           || { tail -40 $(3).log; exit 1; }

# synth_run(top, file list, constraints, output prefix, threads, kept units):
# the run is wrapped in $(SYNTH_WRAP) (a memory cap) and its peak memory goes
# to the .time file
synth_run = $(SYNTH_WRAP) /usr/bin/time -v -o $(4).time \
            $(SYN) tools/synth.tcl $(1) $(2) $(3) $(4) \
            "$(ASAP7_SLOW_LIBS)" "$(ASAP7_MACRO_LIB)" $(5) "$(6)" > $(4).log 2>&1 \
            || { tail -40 $(4).log; grep -h 'Maximum resident' $(4).time; exit 1; }; \
            python3 tools/unit_table.py $(4).log $(4).time > $(4).units.txt \
            || { tail -20 $(4).units.txt; exit 1; }

# gls_run(files and options, top, seed, extra options): a netlist with the
# cell models, four-state from X, without specify paths or timing checks
gls_run = $(SIM) sim -nospecify $(1) --top $(2) --seed $(3) $(4)
