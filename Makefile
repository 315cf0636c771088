# Cetara-NAV build, lint and test

include tools/tools.mk

BUILD := build
PYTHON ?= python3
JOBS ?= $(shell nproc)
TOP := ctr_top
RTL_F := rtl/ctr.f
LINT_WAIVERS := rtl/lint.vlt

BUILDS := default reduced
PARAMS_default := COMBINE_EN=1 CARRIER_PHASE_EN=1
PARAMS_reduced := COMBINE_EN=0 CARRIER_PHASE_EN=0

TEST_LISTS := dv/tests/unit.txt dv/tests/tests.txt
ONLY ?=

.PHONY: all ci lint elab test test-model test-sim accuracy detection mutants clean \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

ci: lint elab test

# Verilator and slang on each build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "lint: verilator -Wall, build $*"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	  $(foreach p,$(PARAMS_$*),-G$(p)) $(LINT_WAIVERS) -f $(RTL_F)
	@echo "lint: slang, build $*"
	$(SLANG) --quiet --top $(TOP) $(foreach p,$(PARAMS_$*),-G $(p)) -f $(RTL_F)

# Whole-design read for latches, loops, undriven and multiply driven nets
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "elab: build $*"
	@mkdir -p $(BUILD)/elab/$*
	$(ELAB_CHECK) --top $(TOP) $(foreach p,$(PARAMS_$*),-G $(p)) \
	  --lists $(BUILD)/elab/$*/ -f $(RTL_F)

# Reference model self-tests, then unit and top-level simulations
test: test-model test-sim

test-model:
	@echo "test: reference model self-tests"
	cd dv/model && $(PYTHON) -m pytest -q tests

test-sim:
	@echo "test: simulations"
	$(PYTHON) dv/scripts/run_tests.py --sim "$(SIM_RUN)" --out $(BUILD)/test \
	  --random-state "$(SIM_RANDOM_STATE)" --jobs $(JOBS) --only "$(ONLY)" $(TEST_LISTS)

# Accuracy of the fixed-point path against the floating-point model (T2)
ACCURACY_TRIALS ?= 200
accuracy:
	@mkdir -p $(BUILD)/accuracy
	cd dv/model && $(PYTHON) -m ctr_model.accuracy --trials $(ACCURACY_TRIALS) \
	  --out ../../$(BUILD)/accuracy/t2.txt

# Detection of the ramp-combined search against the floating-point model (T1)
DETECTION_TRIALS ?= 200
detection:
	@mkdir -p $(BUILD)/detection
	$(PYTHON) dv/model/acq_detection.py --trials $(DETECTION_TRIALS) --out $(BUILD)/detection/t1.txt

# Deliberate one-line faults, each run against its listed test
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --sim "$(SIM_RUN)" --out $(BUILD)/mutants \
	  --jobs $(JOBS) dv/mutants/mutants.tsv

clean:
	rm -rf $(BUILD)
