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
ASAP7_MACROS    = fakeregfile_64x64 fakeregfile_32x46
ASAP7_MACRO_LIB = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# sim_run(file list, top, seed, extra options)
sim_run = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(4)

# Random start state for the design under test
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# sim_batch(file list, top, run list, work folder, jobs): every run of the
# list from one bench, built once for each seed that the list draws a start
# state from. Each run leaves its log and a PASS or FAIL status file.
SIM_TIMEOUT    ?= 0
sim_batch = python3 tools/sim_batch.py $(3) $(4) $(5) $(SIM_TIMEOUT) -- -f $(1) --top $(2)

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

# ----------------------------------------------------------------------------
# Unit layout and equivalence
# ----------------------------------------------------------------------------

PNR_EXE        ?= /usr/local/bin/laypnr
# The router and the checker take the thread count of the unit's synthesis
PNR_CORES      ?= $(or $(PNR_THREADS),3)
ASAP7_CELL_LIBS = $(foreach lib,$(ASAP7_SLOW_LIBS),'$(lib)')
ASAP7_ALL_LIBS  = $(subst $(space),$(comma),$(strip $(ASAP7_CELL_LIBS) $(foreach lib,$(ASAP7_MACRO_LIB),'$(lib)')))
comma          := ,
space          := $(subst ,, )

# unit_synth_run(unit, file list, constraints, output folder, threads,
# parameters, black boxes): netlist, stages and reference for the equivalence
# check
unit_synth_run = mkdir -p $(4) && \
                 $(SYN) tools/synth_unit.tcl $(1) $(2) $(3) $(4) \
                 "$(ASAP7_SLOW_LIBS)" "$(ASAP7_MACRO_LIB)" $(5) "$(6)" "$(7)" > $(4)/synth.log 2>&1 \
                 || { tail -40 $(4)/synth.log; exit 1; }

# through_run(netlist, top, output file): the input ports that reach each
# output port through logic alone
through_run = THROUGH_NETLIST=$(1) THROUGH_TOP=$(2) THROUGH_OUT=$(3) \
              THROUGH_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIB)" \
              $(PNR_EXE) -exit -no_splash pnr/through.tcl > $(3).log 2>&1 \
              || { tail -20 $(3).log; exit 1; }

# retime_run(routed folder, constraints, output file): the routed unit timed
# at both corners under the constraints given
ASAP7_WC_LIBS   = $(foreach group,AO INVBUF OA SIMPLE, \
                    $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*)) \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(ASAP7_MACRO_LIB)
ASAP7_BC_LIBS   = $(foreach group,AO INVBUF OA SIMPLE, \
                    $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_FF_nldm_*.lib*)) \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib $(ASAP7_MACRO_LIB)
retime_run = RETIME_DB=$(1)/6_final.odb RETIME_SPEF=$(1)/6_final.spef RETIME_SDC=$(2) \
             RETIME_OUT=$(3) RETIME_WC_LIBS="$(ASAP7_WC_LIBS)" RETIME_BC_LIBS="$(ASAP7_BC_LIBS)" \
             $(PNR_EXE) -exit -no_splash tools/pnr_retime.tcl > $(3).log 2>&1 \
             || { tail -20 $(3).log; exit 1; }

# pnr_run(unit, netlist, constraints, work folder, macros, config, report hook):
# the stock flow from the netlist to the final report, with port delays that
# follow the clock tree from the floorplan on
pnr_run = rm -rf $(4) && mkdir -p $(4) && \
          /usr/bin/time -v -o $(4)/time.txt \
          $(MAKE) --no-print-directory -C $(4) -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(abspath $(6)) WORK_HOME=$(abspath $(4)) \
            PNR_UNIT=$(1) PNR_NETLIST=$(abspath $(2)) PNR_SDC=$(abspath $(3)) \
            PNR_MACROS="$(5)" POST_FINAL_REPORT_TCL=$(abspath $(7)) \
            POST_FLOORPLAN_TCL=$(abspath tools/pnr_floorplan.tcl) \
            OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) finish > $(4)/flow.log 2>&1 \
          || { tail -40 $(4)/flow.log; exit 1; }

# eq_run(unit, synthesis folder, routed netlist, work folder, x free): the
# checker refuses inputs in its own folder, so they are copied one level
# below. Only exit 0 is a pass, and the status file records the exit code.
# A reference whose findings name x, z or undriven nets is compared with
# golden_x: dont_care, except for a unit marked x free, where such a finding
# fails the job.
eq_x_findings = '^(x|undriven|full_case|parallel_case|z) '
eq_run = rm -rf $(4) && mkdir -p $(4)/in && \
         cp $(2)/ref.v $(2)/ref.v.boxes $(4)/in/ && cp $(3) $(4)/in/net.v && \
         cp -r $(2)/stages $(4)/in/stages && \
         golden_x=free; \
         if grep -qE $(eq_x_findings) $(2)/ref.findings; then \
           if [ -n "$(5)" ]; then \
             echo "equivalence $(1): the reference of an x free unit has x findings"; \
             grep -E $(eq_x_findings) $(2)/ref.findings; \
             echo "exit 1 golden_x refused" > $(4)/status.txt; exit 1; \
           fi; \
           golden_x=dont_care; \
         fi; \
         { echo "input_paths:"; \
           echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
           echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
           echo "verilog_design1_top: '$(1)'"; \
           echo "verilog_design2_top: '$(1)'"; \
           echo "liberty_files: [$(ASAP7_ALL_LIBS)]"; \
           echo "mode: replace"; \
           echo "golden_x: $$golden_x"; \
           echo "coarse_cells: true"; \
           echo "clock: ['clk']"; \
           echo "hints: ['in/stages']"; \
           echo "budget_wall_s: $(EQ_WALL)"; \
           echo "threads: $(PNR_CORES)"; \
           echo "report_json: 'report.json'"; \
           echo "log_file: 'eq.log'"; } > $(4)/job.yaml && \
         cd $(4) && { $(EQ) --config job.yaml > run.log 2>&1; status=$$?; }; \
         echo "exit $$status golden_x $$golden_x" > status.txt; \
         tail -3 run.log; test $$status -eq 0
EQ_WALL        ?= 3600
