# Cetara-NAV build, lint and test

include tools/tools.mk

BUILD := build
PYTHON ?= python3
JOBS ?= $(shell nproc)
TOP := ctr_top
RTL_F := rtl/ctr.f
LINT_WAIVERS := rtl/lint.vlt
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FLAGS := rtl/format.flags
FORMAT_FILES := $(wildcard rtl/*.sv rtl/*.svh)

BUILDS := default reduced
PARAMS_default := COMBINE_EN=1 CARRIER_PHASE_EN=1
PARAMS_reduced := COMBINE_EN=0 CARRIER_PHASE_EN=0

# CI runs every unit test and the top-level tests marked set=ci, and regress every
# top-level test
TEST_LISTS := dv/tests/unit.txt dv/tests/tests.txt:set=ci
REGRESS_LISTS := dv/tests/tests.txt
ONLY ?=
# Comma-separated deliberate fault ids for make mutants, all if empty
MUTANTS ?=

.PHONY: gate-sim coverage-prebuild
.PHONY: all ci lint elab test test-model test-sim regress accuracy detection fairness load load-verilator mutants \
	mutant-proofs coverage formal clean \
	lint-format $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# Run the short steps side by side, then the simulations beside the mutant proofs,
# then coverage beside the deliberate faults. The top-level coverage builds take
# about 14 CPU minutes each, so they start beside the simulations at a lower
# priority and take the cores that the simulations leave idle. Every stage runs
# even after a failure, so that one run reports every step, and the run fails at
# the end. Each step prints its wall and CPU time.
FORMAL_JOBS ?= $(JOBS)
CI_STAGES = "lint elab test-model formal" \
  "test-sim mutant-proofs coverage-prebuild" \
  "coverage mutants"
# Free disk that make ci asks for at its start, from a clean run's largest
# build folder (tools/README.rst)
CI_DISK_GB ?= 6
CI_LOAD = $$(cut -d" " -f1-3 /proc/loadavg 2>/dev/null || echo unknown)
CI_FREE = $$(df -h --output=avail . 2>/dev/null | tail -1 | tr -d " " || echo unknown)
CI_STEP = TIMEFORMAT="ci: $$0 took %0R s wall, %0U s user and %0S s system CPU"; \
  time $$1 --no-print-directory -j$(JOBS) $$0; code=$$?; \
  echo "ci: $$0 ended at $$(date -u +%T), load average $(CI_LOAD), $(CI_FREE) free on the disk"; \
  [ $$code -eq 0 ] || { echo "ci: $$0 FAILED with $(CI_FREE) free on the disk"; exit 1; }
ci:
	@rm -f $(BUILD)/test/summary.txt; mkdir -p $(BUILD); failed=0; start=$$(date +%s); \
	echo "ci: $$(nproc) cores, JOBS=$(JOBS), commit $$(git rev-parse --short HEAD 2>/dev/null || echo unknown)"; \
	df -h .; \
	free=$$(df -k --output=avail . | tail -1 | tr -d " "); \
	case "$$free" in ''|*[!0-9]*) echo "ci: FAILED, the free disk space could not be read"; exit 1;; esac; \
	if [ "$$free" -lt $$(( $(CI_DISK_GB) * 1024 * 1024 )) ]; then \
	  echo "ci: FAILED, $$(( free / 1024 )) MB free on the disk, and the run needs $(CI_DISK_GB) GB"; \
	  exit 1; \
	fi; \
	for stage in $(CI_STAGES); do \
	  echo "ci: $$stage, side by side, from $$(date -u +%T) at load average $(CI_LOAD)"; \
	  df -h .; \
	  pids=""; \
	  for step in $$stage; do \
	    bash -c '$(CI_STEP)' $$step "$(MAKE)" & pids="$$pids $$!"; \
	  done; \
	  for pid in $$pids; do wait $$pid || failed=1; done; \
	done; \
	echo "ci: $$(( $$(date +%s) - start )) s in all, $$([ $$failed -eq 0 ] && echo passed || echo failed)"; \
	if times > $(BUILD)/ci_times.txt; then \
	  echo "ci: user and system CPU of every step: $$(tail -1 $(BUILD)/ci_times.txt)"; \
	else \
	  echo "ci: FAILED to write $(BUILD)/ci_times.txt, $(CI_FREE) free on the disk"; failed=1; \
	fi; \
	echo "ci: simulations of make test-sim"; \
	cat $(BUILD)/test/summary.txt || { echo "ci: no summary of make test-sim"; failed=1; }; \
	exit $$failed

# Verilator and slang on each build, Verible formatting of the RTL
lint: $(addprefix lint-,$(BUILDS)) lint-format

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator -Wall, build $*"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	  $(foreach p,$(PARAMS_$*),-G$(p)) $(LINT_WAIVERS) -f $(RTL_F)
	@echo "lint: slang, build $*"
	$(SLANG) --quiet --top $(TOP) $(foreach p,$(PARAMS_$*),-G $(p)) -f $(RTL_F)

# Exit code 1 means the file would change; anything else is a failure to check
lint-format: $(FORMAT_FLAGS)
	@echo "lint: verible format check of $(words $(FORMAT_FILES)) RTL files"
	@failed=0; \
	for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --verify $$file >/dev/null 2>&1; \
	  code=$$?; \
	  if [ $$code -eq 1 ]; then echo "lint: format differs: $$file"; failed=1; \
	  elif [ $$code -ne 0 ]; then echo "lint: format check could not run on $$file (exit $$code)"; failed=1; \
	  fi; \
	done; \
	if [ $$failed -eq 0 ]; then echo "lint: format check passed"; fi; \
	exit $$failed

# Whole-design read for latches, loops, undriven and multiply driven nets
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: build $*"
	@mkdir -p $(BUILD)/elab/$*
	$(ELAB_CHECK) --top $(TOP) $(foreach p,$(PARAMS_$*),-G $(p)) \
	  --lists $(BUILD)/elab/$*/ -f $(RTL_F)

# Reference model self-tests, then unit and top-level simulations
test: test-model test-sim

test-model:
	@echo "test: reference model self-tests"
	cd dv/model && $(PYTHON) -m pytest -q tests

# RECORD=1 keeps this run's times in dv/tests/durations.txt. The runners delete
# simulator images, compiled objects and copies once nothing queued reads them,
# and KEEP_INTERMEDIATE=1 keeps them for a later run.
KEEP_INTERMEDIATE ?=
RUN_TESTS = $(PYTHON) dv/scripts/run_tests.py --sim "$(SIM_RUN)" --cache "$(SIM_CACHE)" \
  --random-state "$(SIM_RANDOM_STATE)" --jobs $(JOBS) --only "$(ONLY)" $(if $(RECORD),--record) \
  $(if $(KEEP_INTERMEDIATE),--keep-cache)
test-sim:
	@echo "test: unit tests and the CI set of top-level tests"
	$(RUN_TESTS) --out $(BUILD)/test $(TEST_LISTS)

# Every top-level test on every build of its line, outside CI
regress:
	@echo "regress: every top-level test"
	$(RUN_TESTS) --out $(BUILD)/regress $(REGRESS_LISTS)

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

# Engine share of each client under saturation (T3)
FAIRNESS_WINDOWS ?= 2
FAIRNESS_WEIGHTS ?= 1:1:1:1 1:2:3:4 1:8:8:8
fairness:
	$(PYTHON) dv/unit/scheduler/run_fairness.py --sim "$(SIM_RUN)" --out $(BUILD)/fairness \
	  --windows $(FAIRNESS_WINDOWS) $(FAIRNESS_WEIGHTS)

# Engine shares, records and combine latency of the whole block under
# acquisition load (T3, T4), outside CI
LOAD_WINDOWS ?= 2
LOAD_WINDOW_SAMPLES ?= 2812500
LOAD_WEIGHTS ?= 1:1:1:1 1:2:3:4
load:
	$(PYTHON) dv/scripts/run_load.py --sim "$(SIM_RUN)" --out $(BUILD)/load \
	  --windows $(LOAD_WINDOWS) --window-samples $(LOAD_WINDOW_SAMPLES) $(LOAD_WEIGHTS)

# The same run compiled by Verilator, one weight set at a time on
# LOAD_THREADS threads, for when the simulator is too slow for 100 ms windows.
# The build is the coverage runner's (dv/scripts/verilate.py): Verilator
# inlines every testbench task at each call, so the test sequence of ctr_tb
# becomes one coroutine of about 92,000 lines (7.3 MB of C++), which is
# compiled at -O0 and the rest at -O1. tools/README.rst gives the figures.
LOAD_THREADS ?= 3
load-verilator:
	@mkdir -p $(BUILD)/load
	$(PYTHON) dv/scripts/verilate.py --verilator $(VERILATOR) --top ctr_tb --mdir $(BUILD)/load/obj \
	  --jobs $(LOAD_THREADS) -- --assert -Wno-fatal -Wno-lint -Wno-style --threads $(LOAD_THREADS) \
	  -f rtl/ctr.f -f dv/tb/ctr_tb.f -f dv/tb/ctr_probe.f dv/tb/ctr_tb.vlt
	$(PYTHON) dv/scripts/run_load.py --binary $(BUILD)/load/obj/Vctr_tb --parallel 1 \
	  --out $(BUILD)/load --windows $(LOAD_WINDOWS) --window-samples $(LOAD_WINDOW_SAMPLES) \
	  $(LOAD_WEIGHTS)

# Deliberate one-line faults, each run against its listed test. A mutant is
# killed by its first failed check, so SIM_STOP_AT_FAILURE ends the run there.
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --sim "$(SIM_RUN) $(SIM_STOP_AT_FAILURE)" --out $(BUILD)/mutants \
	  --random-state "$(SIM_RANDOM_STATE)" --jobs $(JOBS) $(if $(KEEP_INTERMEDIATE),--keep) \
	  $(if $(MUTANTS),--ids $(MUTANTS)) dv/mutants/mutants.tsv

# Equivalence proofs of the faults that no test can catch, beside the
# simulations in CI, MUTANT_PROOF_JOBS of them at once. A proof that has not
# ended after 40 minutes fails. The tracking bank's proof (M26) took 4.6 to 5
# minutes at a load average of 60, but 18.8 minutes in a CI run beside a
# regression, against the 20 minutes allowed before.
MUTANT_PROOF_JOBS ?= 2
mutant-proofs:
	$(PYTHON) dv/mutants/equivalent/run_eqy.py --out $(BUILD)/eqy --jobs $(MUTANT_PROOF_JOBS) \
	  --timeout 2400

# Line and branch coverage of the unit and top-level simulations, with the cover points
# Verilator runs the top level at about 1,500 to 2,000 cycles a second with
# coverage, so a model case costs it half an hour of CPU. CI therefore takes
# the short directed top-level tests, which every build runs in the simulator
# with the model cases. COVERAGE_TOP=. runs every top-level test.
COVERAGE_TOP ?= ^(regs_reset|regs_access|regs_limits|first_cycle|pps_latch|irq_set_clear|irq_threshold|sample_count_carry|quota_in_use)\.
COVERAGE_LISTS ?= dv/tests/unit.txt dv/tests/tests.txt:$(COVERAGE_TOP)
# Builds and runs share the JOBS cores, and a build compiles on up to
# COVERAGE_BUILD_JOBS of them. RECORD=1 keeps the times in dv/coverage/durations.txt.
# BUILD_ONLY=1 builds the images and runs nothing, so that they can be made
# beside other steps and found up to date by the coverage run.
COVERAGE_BUILD_JOBS ?= $(JOBS)
coverage:
	@echo 'coverage: Verilator on $(COVERAGE_LISTS), floor 90% of lines and branches'
	$(if $(BUILD_ONLY),,$(PYTHON) dv/coverage/test_run_coverage.py)
	$(PYTHON) dv/coverage/run_coverage.py --verilator $(VERILATOR) --out $(BUILD)/coverage \
	  --jobs $(JOBS) --build-jobs $(COVERAGE_BUILD_JOBS) --only "$(ONLY)" \
	  $(if $(RECORD),--record) $(if $(BUILD_ONLY),--build-only) \
	  $(if $(KEEP_INTERMEDIATE),--keep-objects) \
	  $(foreach list,$(COVERAGE_LISTS),'$(list)')

# The top-level coverage builds alone, at a lower priority, for make ci
coverage-prebuild:
	nice -n 10 $(MAKE) --no-print-directory coverage BUILD_ONLY=1 ONLY='$(COVERAGE_TOP)'

# Proofs of the ring, reservation and buffer pool properties
formal:
	$(PYTHON) dv/formal/run_formal.py --out $(BUILD)/formal --jobs $(FORMAL_JOBS) --only "$(ONLY)"

clean:
	rm -rf $(BUILD)
# Synthesis and timing at the ASAP7 slow corner
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIBS = $(foreach group,AO INVBUF OA SEQ SIMPLE,\
  $(wildcard $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
SYNTH_MACRO_LIBS = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib)
SYNTH_LEFS = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC = syn/ctr.sdc
SYNTH_DEFINES = CTR_RAM_MACROS
SYNTH_LIST ?= $(RTL_F)
SYNTH_UNITS = ctr_ingest ctr_channelizer ctr_correlator ctr_track ctr_acq_engine \
  ctr_scheduler ctr_dma ctr_regs ctr_wcapture ctr_wmem ctr_bufpool ctr_abort_merge
# Modules that the whole-design build keeps, each built alone with its ports
# and then timed in the whole. None by default: with the units kept, the
# paths across their ports failed (tools/README.rst).
SYNTH_KEEP ?=

.PHONY: synth synth-units $(addprefix synth-,$(SYNTH_UNITS))

# Full-size default build
synth:
	@echo "synth: $(TOP), build default"
	@mkdir -p $(BUILD)/synth
	$(call SYNTH_RUN,$(TOP),$(BUILD)/synth,$(PARAMS_default)) -keep "$(SYNTH_KEEP)"

# Each unit alone, with the same constraints
synth-units: $(addprefix synth-,$(SYNTH_UNITS))

$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	@echo "synth: unit $*"
	@mkdir -p $(BUILD)/synth/units/$*
	$(call SYNTH_RUN,$*,$(BUILD)/synth/units/$*,)

# Unit layout and equivalence of the routed netlist
include tools/pnr.mk

# Top-level tests on the synthesized whole design, from unknown values, with
# the cell models and the testbench's own RAM macro models
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_CELLS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
# The shortest top-level test that writes a record, 485,734 cycles long
GATE_TESTS ?= irq_threshold
GATE_CASES ?=
GATE_RUN = $(GATE_SIM_RUN) +define+CTR_NETLIST -f dv/gate/ctr_gate.f \
  $(call GATE_SIM_LIBRARY,$(GATE_CELLS)) $(GATE_NETLIST) -f dv/tb/ctr_tb.f \
  --top ctr_tb --seed 1 +KNOWN_OUTPUTS
gate-sim:
	@test -f $(GATE_NETLIST) || { echo "gate-sim: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(BUILD)/gate
	@failed=0; \
	for test in $(GATE_TESTS) $(addprefix case_,$(GATE_CASES)); do \
	  echo "gate-sim: $$test on $(GATE_NETLIST)"; \
	  case $$test in \
	    case_*) rm -rf $(BUILD)/gate/$$test; \
	      PYTHONPATH=dv/model $(PYTHON) -m ctr_model.cases --case $${test#case_} --build default \
	        --out $(BUILD)/gate/$$test > $(BUILD)/gate/$$test.prep.log 2>&1 \
	        || { echo "gate-sim: $$test model case not written"; failed=1; continue; }; \
	      args="+CASE=$(BUILD)/gate/$$test";; \
	    *) args="+TEST=$$test";; \
	  esac; \
	  start=$$(date +%s); \
	  $(GATE_RUN) $$args > $(BUILD)/gate/$$test.log 2>&1; \
	  code=$$?; tail -3 $(BUILD)/gate/$$test.log; \
	  if [ $$code -ne 0 ] || ! grep -q '^[0-9]* passed, 0 failed' $(BUILD)/gate/$$test.log; then \
	    echo "gate-sim: $$test FAIL (exit $$code)"; failed=1; \
	  else echo "gate-sim: $$test PASS in $$(( $$(date +%s) - start )) s"; fi; \
	done; \
	exit $$failed
