# Unit layout and equivalence of the routed netlist (make pnr)

PNR_CONFIG ?= syn/pnr/config.mk
PNR_CHECK ?= syn/pnr_check.py
PNR_UNITS ?= $(SYNTH_UNITS)
PNR_CORES ?= 4
PNR_EQ_BUDGET ?= 3600
PNR_ROOT = $(abspath $(BUILD))/pnr
PNR_FLOW_TARGET ?= finish
LAYOUT_EXE ?= $(shell command -v laypnr)
UNIT ?=

# Reduced sizes of units too large to lay out whole within a session
PNR_PARAMS_ctr_channelizer ?=
PNR_PARAMS_ctr_correlator ?=
PNR_PARAMS_ctr_track ?=
PNR_PARAMS_ctr_acq_engine ?=
PNR_PARAMS_ctr_scheduler ?=
PNR_PARAMS_ctr_dma ?=
PNR_PARAMS_ctr_regs ?=
PNR_PARAMS_ctr_wcapture ?=
PNR_PARAMS_ctr_wmem ?=
PNR_PARAMS_ctr_bufpool ?=
PNR_PARAMS_ctr_abort_merge ?=

# Flow folders of one unit: $(call PNR_RESULTS,unit)
PNR_RESULTS = $(PNR_ROOT)/$(1)/results/asap7/$(1)/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) UNIT=$(1) WORK_HOME=$(PNR_ROOT)/$(1) \
  SYNTH_NETLIST_FILES=$(PNR_ROOT)/$(1)/synth/$(1).v OPENROAD_EXE=$(LAYOUT_EXE) \
  NUM_CORES=$(PNR_CORES) \
  -o $(call PNR_RESULTS,$(1))/1_2_yosys.v -o $(call PNR_RESULTS,$(1))/1_2_yosys.sdc

.PHONY: pnr $(addprefix pnr-unit-,$(PNR_UNITS)) $(addprefix pnr-resume-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS)) \
  $(addprefix pnr-layout-,$(PNR_UNITS)) $(addprefix pnr-eq-,$(PNR_UNITS)) $(addprefix pnr-tidy-,$(PNR_UNITS)) \
  pnr-check

# Every unit in turn, then the pass check over all of them. The check also
# fails unless every unit instance of the top is among them, which it skips
# when UNIT names the units.
pnr:
	@failed=0; \
	for unit in $(if $(UNIT),$(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || failed=1; \
	done; \
	$(MAKE) --no-print-directory pnr-check || failed=1; \
	exit $$failed

pnr-check:
	$(PYTHON) $(PNR_CHECK) --root $(PNR_ROOT) --top rtl/$(TOP).sv $(if $(UNIT),--skip-coverage) \
	  $(if $(UNIT),$(UNIT),$(PNR_UNITS))

$(addprefix pnr-unit-,$(PNR_UNITS)): pnr-unit-%:
	$(MAKE) --no-print-directory pnr-synth-$*
	$(MAKE) --no-print-directory pnr-layout-$*
	$(MAKE) --no-print-directory pnr-eq-$*

# Synthesis with the stages and reference that the equivalence check reads
$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%:
	@echo "pnr: synthesis of $* $(PNR_PARAMS_$*)"
	@rm -rf $(PNR_ROOT)/$*/synth && mkdir -p $(PNR_ROOT)/$*/synth
	@echo "$$(git log -1 --format=%h -- rtl)$$(git status --porcelain -- rtl | grep -q . && echo -modified)" \
	  > $(PNR_ROOT)/$*/synth/rtl_commit.txt
	$(call SYNTH_RUN,$*,$(PNR_ROOT)/$*/synth,$(PNR_PARAMS_$*)) \
	  -stages $(PNR_ROOT)/$*/synth/stages -same_polarity 1 \
	  -reference $(PNR_ROOT)/$*/synth/ref.v -fail_on_slack 0

# Layout from the netlist; the copies stand in for the flow's own synthesis
$(addprefix pnr-layout-,$(PNR_UNITS)): pnr-layout-%:
	@echo "pnr: layout of $* on $(PNR_CORES) cores"
	@rm -rf $(PNR_ROOT)/$*/results $(PNR_ROOT)/$*/logs $(PNR_ROOT)/$*/reports $(PNR_ROOT)/$*/objects \
	  $(PNR_ROOT)/$*/eq
	@mkdir -p $(call PNR_RESULTS,$*)
	cp -p $(PNR_ROOT)/$*/synth/$*.v $(call PNR_RESULTS,$*)/1_2_yosys.v
	cp -p $(SYNTH_SDC) $(call PNR_RESULTS,$*)/1_2_yosys.sdc
	@date +%s > $(PNR_ROOT)/$*/layout_start
	$(call PNR_FLOW,$*) $(PNR_FLOW_TARGET)
	@echo $$(( $$(date +%s) - $$(cat $(PNR_ROOT)/$*/layout_start) )) > $(PNR_ROOT)/$*/layout_seconds

# Equivalence of the routed netlist with the unit's RTL, in two checks that
# must both exit 0: the netlist that the layout read against the reference
# with the stages as hints, then the routed netlist against that one with
# registers paired. The routed acquisition engine against the reference alone
# ended without an answer after 27 minutes, while these two checks of it took
# 57 s and 10 s. The checker refuses links and inputs in its own folder, so the
# inputs are copied one folder below it.
PNR_EQ_JOB = sed -e 's|@TOP@|$(1)|g' -e 's|@THREADS@|$(PNR_CORES)|' -e 's|@BUDGET@|$(PNR_EQ_BUDGET)|' \
  -e "s|@LIBS@|$$(cd $(PNR_ROOT)/$(1)/eq && ls in/lib/* | sed "s/.*/'&'/" | paste -sd, -)|"

$(addprefix pnr-eq-,$(PNR_UNITS)): pnr-eq-%:
	@echo "pnr: equivalence of the routed $* with its RTL"
	@rm -rf $(PNR_ROOT)/$*/eq && mkdir -p $(PNR_ROOT)/$*/eq/in
	cp $(PNR_ROOT)/$*/synth/ref.v $(PNR_ROOT)/$*/synth/ref.v.boxes $(PNR_ROOT)/$*/eq/in/
	cp -r $(PNR_ROOT)/$*/synth/stages $(PNR_ROOT)/$*/eq/in/stages
	cp $(call PNR_RESULTS,$*)/1_2_yosys.v $(PNR_ROOT)/$*/eq/in/synth.v
	cp $(call PNR_RESULTS,$*)/6_final.v $(PNR_ROOT)/$*/eq/in/net.v
	@mkdir -p $(PNR_ROOT)/$*/eq/in/lib
	cp $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS) $(PNR_ROOT)/$*/eq/in/lib/
	$(call PNR_EQ_JOB,$*) tools/pnr_eq.yaml > $(PNR_ROOT)/$*/eq/job_rtl.yaml
	$(call PNR_EQ_JOB,$*) tools/pnr_eq_layout.yaml > $(PNR_ROOT)/$*/eq/job_layout.yaml
	@cd $(PNR_ROOT)/$*/eq && code=0; \
	  for step in rtl layout; do \
	    echo "pnr: equivalence check $$step of $*"; \
	    eqcheck --config job_$$step.yaml > run_$$step.log 2>&1; \
	    code=$$?; tail -1 run_$$step.log; echo "pnr: check $$step of $* exit $$code"; \
	    [ $$code -eq 0 ] || break; \
	  done; \
	  echo "exit $$code" > result.txt; exit $$code

# Go on with a unit's layout from where the flow stopped, redoing its final
# report, whose log stays behind when the step fails
$(addprefix pnr-resume-,$(PNR_UNITS)): pnr-resume-%:
	rm -f $(PNR_ROOT)/$*/logs/asap7/$*/base/6_report.log
	$(call PNR_FLOW,$*) $(PNR_FLOW_TARGET)

# Remove the databases, GDS files, parasitics and checker inputs of a finished
# unit, which the check does not read. The DEF, netlists, logs and reports stay.
$(addprefix pnr-tidy-,$(PNR_UNITS)): pnr-tidy-%:
	@echo "pnr: removing the intermediate files of $*"
	rm -f $(call PNR_RESULTS,$*)/*.odb $(call PNR_RESULTS,$*)/*.gds $(call PNR_RESULTS,$*)/*.spef \
	  $(call PNR_RESULTS,$*)/route.guide $(call PNR_RESULTS,$*)/maze.log
	rm -rf $(PNR_ROOT)/$*/eq/in $(PNR_ROOT)/$*/eq/eqcheck.work.*
