# Pigeonhole-FH build and test

BUILDS := large small
OUT ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

.PHONY: all lint elab test coverage formal model mutants test-model test-unit-fx test-unit-store test-top clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# Verilator and slang on each shipped build
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint $*: verilator -Wall"
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/pfh_$*.f --top-module pfh_top
	@echo "lint $*: slang"
	$(SLANG) -f rtl/pfh_$*.f --top pfh_top -q

# Yosys structural checks of each shipped build
elab: $(addprefix elab-,$(BUILDS))

# A conflict between instance ports is only seen with the hierarchy kept, so its warning fails the check
$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(OUT)
	@echo "elab $*: hierarchical and flat checks"
	$(YOSYS) -q -l $(OUT)/elab_$*.log -c syn/elab.tcl -- $* > /dev/null 2>&1 || \
		{ grep -m 20 -A 2 "Warning\|ERROR" $(OUT)/elab_$*.log; exit 1; }
	@! grep -m 20 "multiple conflicting drivers" $(OUT)/elab_$*.log
	@test "$$(grep -c "Found and reported 0 problems" $(OUT)/elab_$*.log)" = 2
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# Murphi protocol models, outside CI
MODELS := messages pipeline

model: $(addprefix model-,$(MODELS))

$(addprefix model-,$(MODELS)): model-%: model/pfh_%.m
	@mkdir -p $(OUT)/model
	rumur --output $(OUT)/model/$*.c $<
	$(CC) -O2 -mcx16 -o $(OUT)/model/$* $(OUT)/model/$*.c -lpthread
	@echo "model $*: checking"
	timeout 300 $(OUT)/model/$* > $(OUT)/model/$*.log 2>&1 || { tail -n 20 $(OUT)/model/$*.log; exit 1; }
	@grep -q "No error found" $(OUT)/model/$*.log || { tail -n 20 $(OUT)/model/$*.log; exit 1; }
	@grep -A2 "State Space Explored" $(OUT)/model/$*.log | tail -n 1

# Model self-check, unit testbenches and top-level tests, side by side.
# The RTL suites are built with line and user coverage, so coverage needs no second run.
test:
	COVERAGE=1 dv/test_all.sh $(OUT)/test

# Line and branch coverage of the shipped RTL and the cover points, from the data of make test
coverage: test
	dv/coverage/run.sh $(OUT)/test

# SymbiYosys proofs at small sizes, each file under dv/formal
formal:
	dv/formal/run.sh $(OUT)/formal

# One suite at a time
test-model:
	dv/model/run.sh $(OUT)/model_check

test-unit-fx:
	dv/unit/fx/run.sh $(OUT)/unit_fx

test-unit-store:
	dv/unit/store/run.sh $(OUT)/unit_store

test-top:
	dv/run_tests.sh $(OUT)/top

# Every row of the mutant table, on its own copy of the tree
MUTANT_JOBS ?= 3

mutants:
	OUT=$(OUT) MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_TIMEOUT=2400 dv/mutants/run.sh dv/mutants/mutants.tsv

clean:
	rm -rf $(OUT)

# ASAP7 synthesis and layout, outside CI
FLOW_HOME ?= /opt/orfs/flow
SYN_OUT ?= $(abspath $(OUT))/syn
SYN_BUILD ?= large
NUM_CORES ?= $(shell nproc)
ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
       DESIGN_CONFIG=$(abspath syn/config.mk) NUM_CORES=$(NUM_CORES)
PATHS = run RUN_SCRIPT=$(abspath syn/paths.tcl)

# Parts of the units past 60,000 cells
PARTS_pfh_fx_engine := pfh_fx_ucode_store pfh_fx_msg_buffers pfh_fx_fetch pfh_fx_converter \
                       pfh_fx_results
PARTS_pfh_seq_tracker := pfh_gap_ctrl pfh_seq_arb pfh_seq_event pfh_seq_queue pfh_seq_order \
                         pfh_seq_abandoned
PARTS_pfh_reorder_store := pfh_store_writer pfh_store_reader pfh_store_banks pfh_store_links \
                           pfh_store_free_list

# Split the units that are past 60,000 cells in the selected build
PNR_SPLIT_large := pfh_fx_engine pfh_seq_tracker pfh_reorder_store
PNR_SPLIT_small := pfh_fx_engine pfh_seq_tracker
PNR_SPLIT := $(PNR_SPLIT_$(SYN_BUILD))

# The dispatch has no parts, so it is laid out whole with the small build's sizes
PNR_BUILD_pfh_engine_dispatch := small

PNR_ALL := pfh_ingress_filter pfh_match_table pfh_line_fifo pfh_hdr_decoder pfh_rcv_ingress \
           pfh_seq_tracker pfh_feed_sched pfh_msg_framer pfh_feed_flush pfh_reorder_store \
           pfh_req_out pfh_engine_dispatch pfh_fx_engine pfh_record_seq pfh_csr
PNR_UNITS ?= $(PNR_ALL)
PNR_WHOLE := $(filter-out $(PNR_SPLIT),$(PNR_ALL)) \
             $(foreach unit,$(PNR_SPLIT),$(PARTS_$(unit)))

.PHONY: synth pnr $(addprefix pnr-,$(PNR_ALL) $(PNR_WHOLE))

# Synthesize and time the full-size top
synth:
	@echo "synth: pfh_top $(SYN_BUILD) build"
	$(ORFS) UNIT=pfh_top BUILD=$(SYN_BUILD) WORK_HOME=$(SYN_OUT)/pfh_top_$(SYN_BUILD) synth-report
	@echo "synth: whole-netlist check"
	python3 syn/netlist_check.py $(SYN_BUILD) $(SYN_OUT)/pfh_top_$(SYN_BUILD)
	@echo "synth: first floorplan step"
	$(ORFS) UNIT=pfh_top BUILD=$(SYN_BUILD) WORK_HOME=$(SYN_OUT)/pfh_top_$(SYN_BUILD) do-2_1_floorplan
	@echo "synth: worst paths"
	$(ORFS) UNIT=pfh_top BUILD=$(SYN_BUILD) WORK_HOME=$(SYN_OUT)/pfh_top_$(SYN_BUILD) $(PATHS) \
		PATHS_ODB=2_1_floorplan.odb PATHS_SDC=2_1_floorplan.sdc RUN_LOG_NAME_STEM=paths_floorplan

# Lay out units one by one, and go on past a unit that fails so that every miss is reported
PNR_LEAVES = $(foreach unit,$(PNR_UNITS),$(or $(PARTS_$(filter $(PNR_SPLIT),$(unit))),$(unit)))
pnr_home = $(SYN_OUT)/$(1)_$(or $(PNR_BUILD_$(1)),$(SYN_BUILD))

pnr:
	@status=0; $(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	echo "pnr: summary"; \
	for leaf in $(foreach leaf,$(PNR_LEAVES),$(leaf):$(call pnr_home,$(leaf))); do \
	  if [ -f $${leaf#*:}/pnr.pass ]; then echo "pnr: $${leaf%%:*} passed"; \
	  else echo "pnr: $${leaf%%:*} FAILED"; status=1; fi; \
	done; \
	exit $$status

$(foreach unit,$(PNR_SPLIT),$(eval pnr-$(unit): $(addprefix pnr-,$(PARTS_$(unit)))))

pnr-%: PNR_BUILD = $(or $(PNR_BUILD_$*),$(SYN_BUILD))
pnr-%: PNR_HOME = $(SYN_OUT)/$*_$(PNR_BUILD)

$(addprefix pnr-,$(PNR_WHOLE)): pnr-%:
	@echo "pnr: $* $(PNR_BUILD) build"
	@rm -f $(PNR_HOME)/pnr.pass
	$(ORFS) UNIT=$* BUILD=$(PNR_BUILD) WORK_HOME=$(PNR_HOME)
	@echo "pnr: $* routed timing"
	$(ORFS) UNIT=$* BUILD=$(PNR_BUILD) WORK_HOME=$(PNR_HOME) $(PATHS) \
		PATHS_ODB=6_final.odb PATHS_SDC=6_final.sdc PATHS_SPEF=6_final.spef PATHS_STRICT=1 \
		RUN_LOG_NAME_STEM=paths_final
	@echo "pnr: $* router violations"
	test -f $(PNR_HOME)/reports/asap7/$*_$(PNR_BUILD)/base/5_route_drc.rpt
	test ! -s $(PNR_HOME)/reports/asap7/$*_$(PNR_BUILD)/base/5_route_drc.rpt
	@touch $(PNR_HOME)/pnr.pass
