# ============================================================================
# Makefile : Bisoke-ATTN lint, test, elaboration and implementation
# ============================================================================

include tools/tools.mk

BUILD_DIR    ?= build
SEEDS        ?= 1 2 3
BUILDS       := small large
TOP          := bsk_attn_top
KNOWN_ISSUES := doc/known_issues.rst

UNIT_TESTS   := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_TESTS    := $(shell awk '!/^\#/ && NF && $$3 == "pass" && !seen[$$1]++ {print $$1}' dv/tests/tests.txt 2>/dev/null)
PERF_TESTS   := $(shell awk '!/^\#/ && NF && $$3 == "perf" && !seen[$$1]++ {print $$1}' dv/tests/tests.txt 2>/dev/null)
TOP_FILES    := rtl/bsk_small.f -f dv/chk/chk.f -f dv/tb/tb_top.f
LARGE_TESTS  := $(filter %_large,$(TOP_TESTS) $(PERF_TESTS))

# A case whose name ends in _large runs on the large build
bench_files   = rtl/bsk_$(1).f -f dv/chk/chk.f -f dv/tb/tb_top.f
top_files     = $(call bench_files,$(if $(filter %_large,$(1)),large,small))
CASE_DIR     := dv/tests/cases
CASE_SOURCES := $(wildcard dv/model/*.py)

.PHONY: all lint test elab synth model model-check sched-model perf mutants mutant-equiv unit top cases $(addprefix model-,bsk_xlate_msgs bsk_xlate_pipe) \
        $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) \
        $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_TESTS))

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: Verilator and slang on each shipped build
# ----------------------------------------------------------------------------

# Both builds at once, because the target is one step of the CI command
lint:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -f rtl/bsk_$*.f
	slang --quiet --top $(TOP) -f rtl/bsk_$*.f

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(call elab_run,$(TOP),rtl/bsk_$*.f,$(BUILD_DIR)/elab/$*)

# ----------------------------------------------------------------------------
# Tests: unit benches and top-level cases, judged against known issues
# ----------------------------------------------------------------------------

JOBS      ?= $(shell nproc)
SIM_JOBS  ?= 1
TOP_SMALL := $(filter-out %_large,$(TOP_TESTS))
TOP_LARGE := $(filter %_large,$(TOP_TESTS))

# The top-level cases run first as one batch for each build, and the suite
# then judges each case by the runs of that batch (TOP_SHARED)
test:
	@$(MAKE) --no-print-directory top-shared
	SUITE_JOBS=$(JOBS) TOP_SHARED=1 dv/bin/run_suite.sh $(BUILD_DIR)/suite $(KNOWN_ISSUES) \
	  model-check $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_TESTS))

model-check:
	python3 dv/model/bsk_model.py
	python3 dv/model/bsk_append.py

# ----------------------------------------------------------------------------
# Bandwidth: schedule model and bound, perf runs beside the model (outside CI)
# ----------------------------------------------------------------------------

sched-model:
	python3 dv/model/sched_model.py
	python3 dv/model/sched_model.py --policies

# Every seed of a perf row runs on its own draw of the case's data
# (draw<seed>/<case>), and every run is kept for the report, which judges
# them together. Stale draws are written eight to a model process.
PERF_DIR    := $(BUILD_DIR)/perf
PERF_JOBS   ?= 4
PERF_SMALL  := $(filter-out %_large,$(PERF_TESTS))
PERF_LARGE  := $(filter %_large,$(PERF_TESTS))

perf:
	@mkdir -p $(PERF_DIR)
	@dv/bin/top_runs.sh --draws $(PERF_DIR) $(TOP) $(PERF_SMALL) > $(PERF_DIR)/small.runs
	@dv/bin/top_runs.sh --draws $(PERF_DIR) $(TOP) $(PERF_LARGE) > $(PERF_DIR)/large.runs
	@sed -n 's|.* +case=$(CASE_DIR)/\([^ ]*\).*|\1|p' $(PERF_DIR)/small.runs $(PERF_DIR)/large.runs | \
	sort -u | while read -r name; do \
	  summary=$(CASE_DIR)/$$name/summary.txt; \
	  if [ ! -f $$summary ] || [ -n "$$(find $(CASE_SOURCES) -newer $$summary)" ]; then echo $$name; fi; \
	done | xargs -r -n 8 -P $(PERF_JOBS) python3 dv/model/gen_cases.py --out $(CASE_DIR) > /dev/null || true
	@for build in small large; do \
	  if [ -s $(PERF_DIR)/$$build.runs ]; then \
	    $(call sim_batch,$(call bench_files,$$build),tb_top,$(PERF_DIR)/$$build.runs,$(PERF_DIR)/$$build.batch,$(PERF_JOBS)) || true; \
	  fi; \
	done
	python3 dv/bin/perf_report.py --jobs $(PERF_JOBS) $(PERF_DIR)/small.runs $(PERF_DIR)/large.runs

unit: $(addprefix unit-,$(UNIT_TESTS))

$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	@rm -rf $(BUILD_DIR)/unit/$* && mkdir -p $(BUILD_DIR)/unit/$*
	@{ for seed in $(SEEDS); do echo "$(BUILD_DIR)/unit/$*/seed$$seed.log $$seed bsk_$*"; done; \
	   echo "$(BUILD_DIR)/unit/$*/four_state.log 1 -"; } > $(BUILD_DIR)/unit/$*/runs.txt
	@$(call sim_batch,dv/unit/$*/tb.f,tb_$*,$(BUILD_DIR)/unit/$*/runs.txt,$(BUILD_DIR)/unit/$*/batch,$(SIM_JOBS)) > /dev/null || true
	@dv/bin/check_runs.sh "unit $*" $(BUILD_DIR)/unit/$*/runs.txt

top: $(addprefix top-,$(TOP_TESTS))

# Vectors are written by the reference model when a case is first run and
# again whenever the model changes; they are not kept in the repository
.PRECIOUS: $(CASE_DIR)/%/summary.txt

$(CASE_DIR)/%/summary.txt: $(CASE_SOURCES)
	python3 dv/model/gen_cases.py --out $(CASE_DIR) $* > /dev/null

cases: $(patsubst %,$(CASE_DIR)/%/summary.txt,$(TOP_TESTS) $(PERF_TESTS))

# A case that runs alone builds its bench for itself
$(addprefix top-,$(TOP_TESTS) $(PERF_TESTS)): top-%: $(CASE_DIR)/%/summary.txt
ifndef TOP_SHARED
	@dv/bin/top_runs.sh $(BUILD_DIR)/top $(TOP) $* > /dev/null
	@$(call sim_batch,$(call top_files,$*),tb_top,$(BUILD_DIR)/top/$*/runs.txt,$(BUILD_DIR)/top/$*/batch,$(SIM_JOBS)) > /dev/null || true
endif
	@dv/bin/check_runs.sh "top $*" $(BUILD_DIR)/top/$*/runs.txt

# Every case of a build from one batch. Stale vectors are written eight cases
# to a model process, to spare its start-up. A case whose vectors cannot be
# written is left to fail on its own, so the batch goes on without it.
.PHONY: top-shared
top-shared:
	@for name in $(TOP_TESTS); do \
	  summary=$(CASE_DIR)/$$name/summary.txt; \
	  if [ ! -f $$summary ] || [ -n "$$(find $(CASE_SOURCES) -newer $$summary)" ]; then echo $$name; fi; \
	done | xargs -r -n 8 -P $(JOBS) python3 dv/model/gen_cases.py --out $(CASE_DIR) > /dev/null || true
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(patsubst %,$(CASE_DIR)/%/summary.txt,$(TOP_TESTS)) || true
	@mkdir -p $(BUILD_DIR)/top
	@dv/bin/top_runs.sh $(BUILD_DIR)/top $(TOP) $(TOP_SMALL) > $(BUILD_DIR)/top/small.runs
	@dv/bin/top_runs.sh $(BUILD_DIR)/top $(TOP) $(TOP_LARGE) > $(BUILD_DIR)/top/large.runs
	@$(call sim_batch,$(call bench_files,small),tb_top,$(BUILD_DIR)/top/small.runs,$(BUILD_DIR)/top/small.batch,$(JOBS)) || true
	@$(call sim_batch,$(call bench_files,large),tb_top,$(BUILD_DIR)/top/large.runs,$(BUILD_DIR)/top/large.batch,$(JOBS)) || true


# ----------------------------------------------------------------------------
# Reconfiguration: drain times, and the other queues against a calm rerun
# ----------------------------------------------------------------------------

RECONFIG_TESTS := $(shell awk '!/^\#/ && NF && $$3 == "reconfig" && !seen[$$1]++ {print $$1}' dv/tests/tests.txt 2>/dev/null)
RECONFIG_DIR   := $(BUILD_DIR)/reconfig

.PHONY: reconfig $(addprefix reconfig-,$(RECONFIG_TESTS))

reconfig: $(addprefix reconfig-,$(RECONFIG_TESTS))
	dv/bin/reconfig_report.py $(RECONFIG_DIR) $(RECONFIG_TESTS)

# A case with disturbance lines (D) runs again with +calm, and both runs dump
# the other queues' rows and records; failures are judged by the report
$(addprefix reconfig-,$(RECONFIG_TESTS)): reconfig-%: $(CASE_DIR)/%/summary.txt
	@rm -rf $(RECONFIG_DIR)/$* && mkdir -p $(RECONFIG_DIR)/$*
	@modes=busy; grep -q '^D ' $(CASE_DIR)/$*/regs.txt && modes="busy calm"; \
	awk -v name=$* '!/^#/ && $$1 == name && $$3 == "reconfig"' dv/tests/tests.txt | \
	while read -r name seeds outcome args; do \
	  for seed in $$(echo $$seeds | tr , ' '); do \
	    for mode in $$modes; do \
	      echo "reconfig $$name seed $$seed $$mode"; \
	      run=$(RECONFIG_DIR)/$$name/seed$$seed.$$mode; \
	      flags="+dump=$$run.dump"; [ $$mode = calm ] && flags="$$flags +calm"; \
	      $(call sim_run,$(call top_files,$*),tb_top,$$seed,$(call sim_random_state,$$seed,$(TOP)) +case=dv/tests/cases/$$name $$flags $$args) \
	        > $$run.log 2>&1 || true; \
	    done; \
	  done; \
	done

# ----------------------------------------------------------------------------
# Synthesis and timing of the full-size builds, with a table per unit
# ----------------------------------------------------------------------------

SYNTH_DIR     := $(BUILD_DIR)/synth
SYNTH_THREADS ?= 4
SYNTH_WRAP    ?= prlimit --as=14000000000
SYNTH_UNITS   := bsk_cmd_proc bsk_fetch_sched bsk_bt_xlate bsk_writeback \
                 bsk_query_loader bsk_lane_array bsk_threshold bsk_scoreboard \
                 bsk_softmax bsk_v_unit
RTL_SOURCES   := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*/*.sv)

.PHONY: synth-small synth-large synth-units

synth: synth-small

# The whole-design run needs most of the machine's memory, so it runs under a
# cap and with few threads; start it alone
synth-small synth-large: synth-%:
	@mkdir -p $(SYNTH_DIR)
	$(call synth_run,$(TOP),rtl/bsk_$*.f,syn/bsk_attn.sdc,$(SYNTH_DIR)/$*,$(SYNTH_THREADS),$(SYNTH_UNITS))
	@cat $(SYNTH_DIR)/$*.units.txt

$(SYNTH_DIR)/small.units.txt: $(RTL_SOURCES) syn/bsk_attn.sdc tools/synth.tcl tools/unit_table.py
	$(MAKE) synth-small

synth-units: $(SYNTH_DIR)/small.units.txt
	@cat $<

# ----------------------------------------------------------------------------
# Gate-level simulation of the small-build netlist, from X, without timing
# ----------------------------------------------------------------------------

GLS_DIR     := $(BUILD_DIR)/gls
GLS_NETLIST ?= $(SYNTH_DIR)/small.v
GLS_CELLS   ?= $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GLS_CASE    ?= top_main_offset_max
GLS_SOURCES := rtl/pkg/bsk_pkg.sv $(wildcard rtl/common/macros/*.sv) $(GLS_CELLS) $(GLS_NETLIST)
GLS_BUILD   ?= 0

.PHONY: gls gls-large gls-reset gls-case

gls: gls-reset gls-case

# The large build's netlist of make synth-large, with its own case
gls-large:
	$(MAKE) --no-print-directory gls GLS_NETLIST=$(SYNTH_DIR)/large.v GLS_BUILD=1 \
	  GLS_CASE=top_main_offset_max_large GLS_DIR=$(BUILD_DIR)/gls_large

# The reset check also runs once without reset, where it must fail, so that
# an unknown output is seen to be caught on this netlist
gls-reset:
	@test -f $(GLS_NETLIST) || { echo "gls: netlist $(GLS_NETLIST) missing, run make synth"; exit 1; }
	@test -n "$(GLS_CELLS)" || { echo "gls: no cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@echo "gls reset check on $(GLS_NETLIST)"
	@/usr/bin/time -v -o $(GLS_DIR)/reset.time \
	  $(call gls_run,$(GLS_SOURCES) -f dv/gls/tb_gls_reset.f -GBUILD=$(GLS_BUILD),tb_gls_reset,1,) \
	  > $(GLS_DIR)/reset.log 2>&1 || { tail -30 $(GLS_DIR)/reset.log; exit 1; }
	@grep -q '^PASS gls reset' $(GLS_DIR)/reset.log || { tail -30 $(GLS_DIR)/reset.log; exit 1; }
	@grep -h '^GLS reset' $(GLS_DIR)/reset.log
	@dv/gls/gls_times.sh $(GLS_DIR)/reset.time
	@echo "gls reset check without reset, must fail"
	@if $(call gls_run,$(GLS_SOURCES) -f dv/gls/tb_gls_reset.f -GBUILD=$(GLS_BUILD),tb_gls_reset,1,+no_reset) \
	  > $(GLS_DIR)/no_reset.log 2>&1; then \
	  echo "gls: the reset check passed without reset"; exit 1; fi
	@grep -q 'FAIL gls reset' $(GLS_DIR)/no_reset.log \
	  || { tail -30 $(GLS_DIR)/no_reset.log; exit 1; }

gls-case: $(CASE_DIR)/$(GLS_CASE)/summary.txt
	@test -f $(GLS_NETLIST) || { echo "gls: netlist $(GLS_NETLIST) missing, run make synth"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@echo "gls case $(GLS_CASE) on $(GLS_NETLIST)"
	@/usr/bin/time -v -o $(GLS_DIR)/case.time \
	  $(call gls_run,$(GLS_SOURCES) -f dv/gls/tb_gls_top.f -GBUILD=$(GLS_BUILD),tb_top,1,+case=$(CASE_DIR)/$(GLS_CASE)) \
	  > $(GLS_DIR)/case.log 2>&1 || { tail -30 $(GLS_DIR)/case.log; exit 1; }
	@grep -q '^PASS ' $(GLS_DIR)/case.log || { tail -30 $(GLS_DIR)/case.log; exit 1; }
	@grep -h '^PASS \|^CHECK ' $(GLS_DIR)/case.log
	@dv/gls/gls_times.sh $(GLS_DIR)/case.time

# ----------------------------------------------------------------------------
# Layout and equivalence, unit by unit
# ----------------------------------------------------------------------------

# PNR_BUILD=large lays out the units with the large build's parameters, each
# as pnr-large-<unit> equiv-large-<unit>
PNR_BUILD   ?= small
PNR_DIR     := $(BUILD_DIR)/pnr$(if $(filter large,$(PNR_BUILD)),_large)
PNR_SDC     := syn/bsk_unit.sdc
PNR_SDC_DIR := syn/units
PNR_CONFIG  := pnr/config.mk
PNR_THREADS ?= 3
PNR_UNITS   ?= bsk_bt_xlate bsk_softmax bsk_cmd_proc bsk_scoreboard bsk_threshold \
               bsk_writeback bsk_v_unit bsk_fetch_sched bsk_lane_core bsk_attn_glue

# Parameters that the small build's top gives a unit apart from its defaults
PNR_PARAMS_small_bsk_writeback := WRITE_IDS=15

# Units of the large build whose parameters differ from the small build's,
# which is every unit. The V unit's CLUSTER parameter changes no logic, so
# one layout stands for the four clusters.
PNR_LARGE_UNITS := bsk_bt_xlate bsk_softmax bsk_cmd_proc bsk_scoreboard bsk_threshold \
                   bsk_writeback bsk_v_unit bsk_fetch_sched bsk_lane_core bsk_attn_glue
PNR_LARGE_GROUP := 16

PNR_PARAMS_large_bsk_bt_xlate    := CLUSTERS=4 RD_PORTS=2
PNR_PARAMS_large_bsk_softmax     := GROUP=$(PNR_LARGE_GROUP)
PNR_PARAMS_large_bsk_cmd_proc    := CLUSTERS=4 RD_PORTS=2 BUILD=1
PNR_PARAMS_large_bsk_scoreboard  := GROUP=$(PNR_LARGE_GROUP)
PNR_PARAMS_large_bsk_threshold   := GROUP=$(PNR_LARGE_GROUP)
PNR_PARAMS_large_bsk_writeback   := CLUSTERS=4 WRITE_IDS=15
PNR_PARAMS_large_bsk_v_unit      := GROUP=$(PNR_LARGE_GROUP)
PNR_PARAMS_large_bsk_fetch_sched := CLUSTERS=4 RD_PORTS=2 GROUP=$(PNR_LARGE_GROUP)
PNR_PARAMS_large_bsk_lane_core   := GROUP=$(PNR_LARGE_GROUP)
PNR_PARAMS_large_bsk_attn_glue   := BUILD=1

# The glue unit is the top with every other unit kept as a black box. It
# holds the append unit, the write arbiter, the fault and job-error merges
# and the cluster's own logic. Its layout takes the box pins as ports, and
# the equivalence check puts the boxes back around the routed glue.
PNR_TOP_bsk_attn_glue   := bsk_attn_top
PNR_BOXES_bsk_attn_glue := bsk_cmd_proc bsk_fetch_sched bsk_bt_xlate bsk_writeback \
                           bsk_lane_core bsk_query_loader bsk_lane_array bsk_threshold \
                           bsk_scoreboard bsk_softmax bsk_v_unit
PNR_LEFS                 = $(wildcard $(FLOW_HOME)/platforms/asap7/lef/*.lef)

# Units whose equivalence reference must hold no x constant. For them an x
# finding of synthesis fails the check instead of letting the netlist take
# any value where the reference has x.
PNR_X_FREE  := bsk_cmd_proc bsk_attn_glue

# The interface ports of a unit synthesized as the top take the interface's
# default parameters. The large build's units therefore read copies of the
# interfaces whose GROUP defaults to the large build's group.
PNR_GROUP_IFS  := rtl/if/bsk_lb_if.sv rtl/if/bsk_query_if.sv rtl/if/bsk_surv_if.sv \
                  rtl/if/bsk_tile_ctrl_if.sv rtl/if/bsk_weight_if.sv
PNR_LARGE_LIST := $(BUILD_DIR)/pnr_large/rtl/bsk_rtl.f

pnr_list    = $(if $(filter large,$(PNR_BUILD)),$(PNR_LARGE_LIST),rtl/bsk_rtl.f)
pnr_params  = $(PNR_PARAMS_$(PNR_BUILD)_$(1))
pnr_units   = $(if $(filter large,$(PNR_BUILD)),$(PNR_LARGE_UNITS),$(PNR_UNITS))
pnr_top     = $(or $(PNR_TOP_$(1)),$(1))
pnr_netlist = $(PNR_DIR)/$(1)/synth/$(if $(PNR_BOXES_$(1)),glue.v,netlist.v)
pnr_routed  = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base/6_final.v
pnr_sdc     = $(PNR_DIR)/$(1)/unit.sdc
pnr_sdc_unit = $(PNR_SDC_DIR)/$(1).sdc

.PHONY: pnr pnr-results pnr-large pnr-large-results $(addprefix pnr-,$(PNR_UNITS)) \
        $(addprefix pnr-synth-,$(PNR_UNITS)) $(addprefix retime-,$(PNR_UNITS)) \
        $(addprefix equiv-,$(PNR_UNITS)) $(addprefix pnr-large-,$(PNR_LARGE_UNITS)) \
        $(addprefix equiv-large-,$(PNR_LARGE_UNITS))

# Layouts run one at a time. A unit that fails still leaves the others to
# run, and the table at the end fails the target.
pnr:
	@for unit in $(pnr_units); do \
	  $(MAKE) --no-print-directory pnr-$$unit equiv-$$unit || echo "pnr $$unit failed"; \
	done
	@$(MAKE) --no-print-directory pnr-results

pnr-results:
	python3 pnr/results.py $(PNR_DIR) $(pnr_units)

pnr-large pnr-large-results: pnr-large%:
	@$(MAKE) --no-print-directory pnr$* PNR_BUILD=large

$(addprefix pnr-large-,$(PNR_LARGE_UNITS)) $(addprefix equiv-large-,$(PNR_LARGE_UNITS)):
	@$(MAKE) --no-print-directory $(subst -large-,-,$@) PNR_BUILD=large

$(PNR_LARGE_LIST): rtl/bsk_rtl.f $(PNR_GROUP_IFS)
	@mkdir -p $(@D)/if
	@for file in $(PNR_GROUP_IFS); do \
	  copy=$(@D)/if/$$(basename $$file); \
	  sed 's/^\(  parameter int unsigned GROUP *= *\)8\b/\1$(PNR_LARGE_GROUP)/' $$file > $$copy; \
	  grep -q '^  parameter int unsigned GROUP *= *$(PNR_LARGE_GROUP)\b' $$copy \
	    || { echo "pnr: no GROUP default of 8 in $$file"; exit 1; }; \
	done
	@sed $(foreach file,$(PNR_GROUP_IFS),-e 's|^$(file)$$|$(@D)/if/$(notdir $(file))|') rtl/bsk_rtl.f > $@
	@test $$(grep -c '^$(@D)/if/' $@) -eq $(words $(PNR_GROUP_IFS)) \
	  || { echo "pnr: interfaces missing from rtl/bsk_rtl.f"; rm -f $@; exit 1; }

# The synthesis stage alone, as pnr-synth-<unit>. A unit's constraints are
# the shared port budget followed by the unit's own feed-through budget, and
# synth/through.txt lists the unit's feed-through paths. A feed-through that
# the fragment does not name keeps 60% outside on both ports and misses the
# clock by a fifth of the period, so the layout fails on it.
$(addprefix pnr-synth-,$(pnr_units)): pnr-synth-%: $(pnr_list) $(PNR_SDC) $(PNR_SDC_DIR)/%.sdc
	@echo "pnr $* synthesis ($(PNR_BUILD) build)"
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$* && cat $(PNR_SDC) $(call pnr_sdc_unit,$*) > $(call pnr_sdc,$*)
	@{ echo "commit $$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn || echo -modified)"; \
	   echo "threads $(PNR_CORES)"; } > $(PNR_DIR)/$*/source.txt
	@$(call unit_synth_run,$(call pnr_top,$*),$(pnr_list),$(call pnr_sdc,$*),$(PNR_DIR)/$*/synth,$(PNR_THREADS),$(call pnr_params,$*),$(PNR_BOXES_$*))
	@$(if $(PNR_BOXES_$*),python3 pnr/glue_netlist.py split $(PNR_DIR)/$*/synth/netlist.v \
	  $(PNR_DIR)/$*/synth/ref.v.boxes $* $(call pnr_netlist,$*) $(PNR_DIR)/$*/synth/glue.map $(PNR_LEFS),true)
	@$(call through_run,$(call pnr_netlist,$*),$*,$(PNR_DIR)/$*/synth/through.txt)

# The unit's macros are those that its netlist places
$(addprefix pnr-,$(pnr_units)): pnr-%: pnr-synth-%
	@echo "pnr $* layout"
	@macros="$$(grep -o 'fakeregfile_[0-9x]*' $(call pnr_netlist,$*) | sort -u | tr '\n' ' ')"; \
	$(call pnr_run,$*,$(call pnr_netlist,$*),$(call pnr_sdc,$*),$(PNR_DIR)/$*/flow,$$macros,$(PNR_CONFIG),pnr/signoff.tcl)

# A routed unit timed again under the present constraints, into retime.txt
$(addprefix retime-,$(pnr_units)): retime-%:
	@cat $(PNR_SDC) $(call pnr_sdc_unit,$*) > $(PNR_DIR)/$*/retime.sdc
	@$(call retime_run,$(PNR_DIR)/$*/flow/results/asap7/$*/base,$(PNR_DIR)/$*/retime.sdc,$(PNR_DIR)/$*/retime.txt)
	@cat $(PNR_DIR)/$*/retime.txt

$(addprefix equiv-,$(pnr_units)): equiv-%:
	@echo "equivalence check $* ($(PNR_BUILD) build)"
	@$(if $(PNR_BOXES_$*),python3 pnr/glue_netlist.py wrap $(PNR_DIR)/$*/synth/netlist.v \
	  $(PNR_DIR)/$*/synth/ref.v.boxes $(PNR_DIR)/$*/synth/glue.map $(call pnr_routed,$*) \
	  $(PNR_DIR)/$*/block.v,true)
	@$(call eq_run,$(call pnr_top,$*),$(PNR_DIR)/$*/synth,$(if $(PNR_BOXES_$*),$(PNR_DIR)/$*/block.v,$(call pnr_routed,$*)),$(PNR_DIR)/$*/eq,$(filter $*,$(PNR_X_FREE)))

# ----------------------------------------------------------------------------
# Coverage: line, branch and cover points in Verilator over make test's runs
# ----------------------------------------------------------------------------

COV_DIR     := $(BUILD_DIR)/cov
COV_ALL     := $(filter-out $(LARGE_TESTS),$(TOP_TESTS))
COV_LIST    := $(shell grep -v '^\#' dv/cov/ci_cases.txt 2>/dev/null)
COV_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*/*.sv formal/*/*.sv \
                 dv/tb/* dv/chk/* dv/cov/* dv/unit/*/*)
COV_FLOOR   := 90

# The top-level bench builds the code that runs every cycle at -O1, which ran
# a case four times as fast as -O0 for about 70 s more build time. The unit
# benches run three short seeds each, so they are built at -O0 throughout.
# Grouping the C++ files into one per job took a quarter off a unit build.
COV_FLAGS    := --binary --timing --assert --coverage-line --coverage-user \
                --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
COV_TOP_OPT  := -j $(JOBS) --output-groups $(JOBS) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COV_UNIT_OPT := -j 1 --output-groups 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: coverage coverage-full cov-report $(addprefix cov-unit-,$(UNIT_TESTS)) $(addprefix cov-top-,$(TOP_TESTS))

# CI takes every unit bench and the small-build cases of dv/cov/ci_cases.txt;
# coverage-full takes every small-build case
coverage:
	@test -n "$(COV_LIST)" || { echo "coverage: dv/cov/ci_cases.txt lists no case"; exit 1; }
	@test -z "$(filter-out $(COV_ALL),$(COV_LIST))" || \
	  { echo "coverage: not a passing small-build case: $(filter-out $(COV_ALL),$(COV_LIST))"; exit 1; }
	@$(MAKE) --no-print-directory cov-report COV_TARGETS="$(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(COV_LIST))"

coverage-full:
	@$(MAKE) --no-print-directory cov-report COV_TARGETS="$(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(COV_ALL))"

# The top-level bench takes longest to build, so its runs go first
cov-report:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix cov-,$(filter top-%,$(COV_TARGETS)) $(filter-out top-%,$(COV_TARGETS)))
	dv/bin/cov_report.py --floor $(COV_FLOOR) --plan-covers dv/cov/bsk_cover_top.sv \
	  $(COV_DIR) $(KNOWN_ISSUES) dv/cov/exclusions.txt $(COV_TARGETS)

# A failed build leaves no binary, so its runs are recorded as failures while
# the other benches still run
$(COV_DIR)/top/bench: $(COV_SOURCES)
	@mkdir -p $(@D)
	@echo "coverage build tb_top"
	@verilator $(COV_FLAGS) $(COV_TOP_OPT) --top-module tb_top -f $(TOP_FILES) -f dv/cov/cover.f \
	  --Mdir $(@D) -o bench > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; rm -f $@; }

$(COV_DIR)/unit/%/bench: $(COV_SOURCES)
	@mkdir -p $(@D)
	@echo "coverage build tb_$*"
	@verilator $(COV_FLAGS) $(COV_UNIT_OPT) --top-module tb_$* -f dv/unit/$*/tb.f \
	  --Mdir $(@D) -o bench > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; rm -f $@; }

$(addprefix cov-unit-,$(UNIT_TESTS)): cov-unit-%: $(COV_DIR)/unit/%/bench
	@rm -rf $(COV_DIR)/runs/unit-$*
	@for seed in $(SEEDS); do \
	  dv/bin/cov_run.sh $< $(COV_DIR)/runs/unit-$*/seed$$seed $$seed; \
	done

$(addprefix cov-top-,$(TOP_TESTS)): cov-top-%: $(COV_DIR)/top/bench $(CASE_DIR)/%/summary.txt
	@rm -rf $(COV_DIR)/runs/top-$*
	@dv/bin/top_runs.sh $(COV_DIR)/lists $(TOP) $* | \
	while read -r log seed module args; do \
	  dv/bin/cov_run.sh $< $(COV_DIR)/runs/top-$*/$$(basename $$log .log) $$seed $$args; \
	done

# ----------------------------------------------------------------------------
# Formal: key path proofs, every task must end in PASS
# ----------------------------------------------------------------------------

# formal/tasks.txt gives each task its set and time limit. A task still
# undecided at its limit fails unless the known issues name it. The short
# tasks of CI take as many jobs as there are cores, and the long set stays
# at two jobs.
FORMAL_DIR       := $(BUILD_DIR)/formal
FORMAL_JOBS      ?= $(JOBS)
FORMAL_LONG_JOBS ?= 2
FORMAL_FAULTS    ?= twice stream stale loader_stop loader_error report bank drain stale_fill append_live append_short

.PHONY: formal formal-long formal-faults

formal:
	formal/bin/run_set.sh ci $(FORMAL_JOBS) $(KNOWN_ISSUES) $(FORMAL_DIR)

formal-long:
	formal/bin/run_set.sh long $(FORMAL_LONG_JOBS) $(KNOWN_ISSUES) $(FORMAL_DIR)

# Deliberate faults in a copy of the RTL, each must be caught
formal-faults:
	@status=0; \
	for fault in $(FORMAL_FAULTS); do \
	  formal/bin/plant_fault.sh $$fault $(FORMAL_DIR)/fault_$$fault || status=1; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Murphi models of translation and append ordering (outside CI)
# ----------------------------------------------------------------------------

MODELS      := bsk_xlate_msgs bsk_xlate_pipe
MODEL_DIR   := $(BUILD_DIR)/model
MODEL_LIMIT := 300

model: $(addprefix model-,$(MODELS))

$(addprefix model-,$(MODELS)): model-%: formal/murphi/%.m
	@mkdir -p $(MODEL_DIR)
	rumur --quiet --deadlock-detection stuck --output $(MODEL_DIR)/$*.c $<
	cc -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	@start=$$(date +%s); \
	timeout $(MODEL_LIMIT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1; \
	status=$$?; \
	echo "model $*: $$(grep -E 'states, ' $(MODEL_DIR)/$*.log | tail -1 | sed -e 's/^[[:space:]]*//' -e 's/ in [0-9]*s\.//'), $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 124 ]; then \
	  echo "model $* ran past $(MODEL_LIMIT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/$*.log; then \
	  grep -A2 'error trace for' $(MODEL_DIR)/$*.log; \
	  echo "model $* failed, trace in $(MODEL_DIR)/$*.log"; exit 1; \
	fi

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults of the units whose own tests pass
# ----------------------------------------------------------------------------

MUTANT_UNITS ?= fetch_sched bt_xlate lane_array threshold query_loader scoreboard cmd_proc softmax v_unit writeback kv_append

mutants:
	@test -n "$(MUTANT_UNITS)" || { echo "mutants: no unit has joined"; exit 1; }
	python3 dv/mutants/mutate.py run --unit "$(MUTANT_UNITS)" --jobs $(JOBS)

# Proofs of the equivalent mutant rows, each on a mutated copy of the RTL.
# They run by hand, not in CI, because each takes five to ten minutes and
# up to 4 GB.
MUTANT_EQUIV ?= $(sort $(wildcard dv/mutants/equiv/row*.eqy dv/mutants/equiv/row*.sby dv/mutants/equiv/row*.ys))

mutant-equiv:
	@test -n "$(MUTANT_EQUIV)" || { echo "mutant-equiv: no proof to run"; exit 1; }
	@failed=0; for config in $(MUTANT_EQUIV); do \
	  python3 dv/mutants/equiv/equiv.py $$config $(BUILD_DIR)/mutant-equiv || failed=1; \
	done; exit $$failed
