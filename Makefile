# Pigeonhole-FH build and test

BUILDS := large small
OUT ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

.PHONY: all lint elab test model mutants test-model test-unit-fx test-unit-store test-top clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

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

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(OUT)
	$(YOSYS) -q -l $(OUT)/elab_$*.log -c syn/elab.tcl -- $* > /dev/null
	@grep -q "Found and reported 0 problems" $(OUT)/elab_$*.log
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

# Model self-check, unit testbenches and top-level tests, side by side
test:
	dv/test_all.sh $(OUT)/test

# One suite at a time
test-model:
	dv/model/run.sh $(OUT)/model_check

test-unit-fx:
	dv/unit/fx/run.sh $(OUT)/unit_fx

test-unit-store:
	dv/unit/store/run.sh $(OUT)/unit_store

test-top:
	dv/run_tests.sh $(OUT)/top

# Mutants of the units whose own tests pass, each run against its test
MUTANT_UNITS ?= fx

mutants:
	UNITS="$(MUTANT_UNITS)" OUT=$(OUT) dv/mutants/run.sh dv/mutants/mutants.tsv

clean:
	rm -rf $(OUT)
