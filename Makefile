# Ionia-EMB build

BUILD   ?= build
PYTHON3 ?= python3
VENV    := $(BUILD)/venv
PYTHON  := $(VENV)/bin/python

PYTHON_PACKAGES := numpy==2.4.6 ml-dtypes==0.7.0 softfloatpy==1.2.3.post1

TESTS :=
TESTS_LATE :=

include tools/tools.mk
-include dv/unit/*/test.mk dv/top/test.mk dv/py/test.mk dv/pq/test.mk dv/formal/formal.mk model/model.mk
include dv/cov/coverage.mk

.PHONY: all ci lint test elab formal synth synth-build mutants coverage pnr pnr-build venv clean $(TESTS)

all: ci

ci: lint test elab formal coverage mutants

# Python environment for models and checkers
venv: $(VENV)/.installed

$(VENV)/.installed:
	@echo "venv: creating $(VENV)"
	$(PYTHON3) -m venv $(VENV)
	PIP_CACHE_DIR=$(abspath $(BUILD))/pip-cache $(PYTHON) -m pip install \
		--disable-pip-version-check --no-input $(PYTHON_PACKAGES)
	touch $@

# Both builds of the gather engine and the PQ retrieval engine are checked,
# and any one failing fails the target. Build Q is elaborated through
# ion_top_q, which sets the top's configuration, because the tools take no
# structure value for a parameter on their command lines.
lint:
	@failed=0; \
	echo "lint: build S, top ion_top"; \
	$(call LINT_RUN,rtl/ion_s.f,ion_top,rtl/lint.vlt) || failed=1; \
	echo "lint: build Q, top ion_top_q"; \
	$(call LINT_RUN,rtl/ion_q.f,ion_top_q,rtl/lint.vlt) || failed=1; \
	echo "lint: PQ retrieval engine, top ion_pq_top"; \
	$(call LINT_RUN,rtl/ion_pq.f,ion_pq_top,rtl/lint.vlt) || failed=1; \
	exit $$failed

# Run every test in parallel, continuing past failures; TESTS_LATE run after
# TESTS because they read what those wrote. A test in TESTS_KNOWN is a listed
# known issue: it runs and its failure is reported, but it does not fail the
# target.
TEST_JOBS ?= $(shell nproc)
TEST_LOGS := $(BUILD)/logs
TESTS_KNOWN ?=

test: venv
	@if [ -z "$(strip $(TESTS))" ]; then echo "test: no tests are listed"; exit 1; fi
	@rm -rf $(TEST_LOGS) && mkdir -p $(TEST_LOGS)
	@echo "test: $(words $(TESTS)) tests, then $(words $(TESTS_LATE)) replays, $(TEST_JOBS) at a time"
	-@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(foreach name,$(TESTS),$(TEST_LOGS)/$(name).status)
	-@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(foreach name,$(TESTS_LATE),$(TEST_LOGS)/$(name).status)
	@passed=0; failed=0; known=0; \
	for name in $(TESTS) $(TESTS_LATE); do \
		case " $(strip $(TESTS_KNOWN)) " in *" $$name "*) listed=1 ;; *) listed=0 ;; esac; \
		if [ "`cat $(TEST_LOGS)/$$name.status 2>/dev/null`" = 0 ]; then \
			passed=$$((passed + 1)); \
			if [ $$listed = 1 ]; then echo "test: $$name passed and is still listed in TESTS_KNOWN"; fi; \
		elif [ $$listed = 1 ]; then \
			known=$$((known + 1)); \
			echo "test: $$name failed, a listed known issue, last lines of $(TEST_LOGS)/$$name.log:"; \
			tail -n 5 $(TEST_LOGS)/$$name.log 2>/dev/null | sed 's/^/    /'; \
		else \
			failed=$$((failed + 1)); \
			echo "test: $$name failed, last lines of $(TEST_LOGS)/$$name.log:"; \
			tail -n 15 $(TEST_LOGS)/$$name.log 2>/dev/null | sed 's/^/    /'; \
		fi; \
	done; \
	echo "test: $$known listed known issues failed"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(TEST_LOGS)/%.status:
	@start=`date +%s`; \
	{ $(MAKE) --no-print-directory -s $* > $(TEST_LOGS)/$*.log 2>&1; echo $$? > $@; }; \
	if [ "`cat $@`" = 0 ]; then result=passed; else result=FAILED; fi; \
	echo "test: $* $$result in $$((`date +%s` - start)) s"

elab:
	@failed=0; \
	echo "elab: build S, top ion_top"; \
	$(call ELAB_RUN,rtl/ion_s.f,ion_top,$(BUILD)/elab) || failed=1; \
	echo "elab: build Q, top ion_top_q"; \
	$(call ELAB_RUN,rtl/ion_q.f,ion_top_q,$(BUILD)/elab-q) || failed=1; \
	echo "elab: PQ retrieval engine, top ion_pq_top"; \
	$(call ELAB_RUN,rtl/ion_pq.f,ion_pq_top,$(BUILD)/elab-pq) || failed=1; \
	exit $$failed

# Build for synthesis and layout
# BUILD_CFG picks the build that synth and pnr take: s reads bf16 tables, q
# also row-wise 8-bit tables, and pq is the PQ retrieval engine. Without
# BUILD_CFG, synth and pnr take all three in turn, go on past a failed build
# and fail at the end if any failed. Each has its file list, its top, its
# constraints and storage report, the units of its top level and the units
# that are also laid out alone. The units take
# build S's configuration by default, so a unit of build Q synthesized or
# proved alone is given the parameters of CFG_PARAMS. Build Q lays out alone
# the dequantizer and the units that its configuration changes. ion_merge and
# ion_memport read no field that differs between the builds, so their layouts
# are those of build S.
BUILD_CFGS := $(if $(filter undefined,$(origin BUILD_CFG)),s q pq,$(BUILD_CFG))
BUILD_CFG ?= s
CFG_FILES_s   := rtl/ion_s.f
CFG_TOP_s     := ion_top
CFG_UNITS_s   := ion_merge ion_accum ion_stream ion_ctrl ion_rob ion_vermgr ion_memport
CFG_LAYOUTS_s := $(CFG_UNITS_s)
CFG_OWN_s     := ion_merge
CFG_OUT_s     :=
CFG_FILES_q   := rtl/ion_q.f
CFG_TOP_q     := ion_top_q
CFG_UNITS_q   := $(CFG_UNITS_s) ion_dequant
CFG_LAYOUTS_q := ion_dequant ion_accum ion_rob ion_stream ion_ctrl ion_vermgr
CFG_OWN_q     := ion_merge
CFG_OUT_q     := -q
CFG_PARAMS_s  :=
CFG_PARAMS_q  := Cfg=ion_pkg::IonCfgQ
CFG_GATE_s    := dv/gate/files.f
CFG_GATE_q    := dv/gate/files_q.f
CFG_RESET_s   := dv/gate/reset.f
CFG_RESET_q   := dv/gate/reset_q.f
CFG_SMOKE_s   := smoke 1
CFG_SMOKE_q   := q8_mixed 131
CFG_FILES_pq  := rtl/ion_pq.f
CFG_TOP_pq    := ion_pq_top
CFG_UNITS_pq  := ion_pq_ctrl ion_pq_reader ion_pq_lut_build ion_pq_scan ion_pq_topk ion_pq_out \
	ion_pq_memport
CFG_LAYOUTS_pq := $(CFG_UNITS_pq)
CFG_OWN_pq    :=
CFG_OUT_pq    := -pq
CFG_PARAMS_pq :=
CFG_GATE_pq   := dv/gate/files_pq.f
CFG_RESET_pq  := dv/gate/reset_pq.f
CFG_SMOKE_pq  := smoke 1
CFG_BENCH_s   := tb_ion_top
CFG_BENCH_q   := tb_ion_top
CFG_BENCH_pq  := tb_ion_pq_top
CFG_SDC_s     := syn/ion_top.sdc
CFG_SDC_q     := syn/ion_top.sdc
CFG_SDC_pq    := syn/ion_pq.sdc
CFG_REPORT_s  := syn/synth_report.py
CFG_REPORT_q  := syn/synth_report.py
CFG_REPORT_pq := syn/synth_report_pq.py
CFG_FILES     := $(CFG_FILES_$(BUILD_CFG))
CFG_TOP       := $(CFG_TOP_$(BUILD_CFG))
CFG_UNITS     := $(CFG_UNITS_$(BUILD_CFG))
CFG_LAYOUTS   := $(CFG_LAYOUTS_$(BUILD_CFG))
CFG_OWN       := $(CFG_OWN_$(BUILD_CFG))
CFG_OUT       := $(CFG_OUT_$(BUILD_CFG))
CFG_PARAMS    := $(CFG_PARAMS_$(BUILD_CFG))
CFG_GATE      := $(CFG_GATE_$(BUILD_CFG))
CFG_RESET     := $(CFG_RESET_$(BUILD_CFG))
CFG_SMOKE     := $(CFG_SMOKE_$(BUILD_CFG))
CFG_BENCH     := $(CFG_BENCH_$(BUILD_CFG))
CFG_SDC       := $(CFG_SDC_$(BUILD_CFG))
CFG_REPORT    := $(CFG_REPORT_$(BUILD_CFG))
ifeq ($(CFG_TOP),)
$(error BUILD_CFG must be s, q or pq, not '$(BUILD_CFG)')
endif

# Synthesize each build at full size and report it against the storage plan
synth:
	@failed=""; \
	for cfg in $(BUILD_CFGS); do \
		$(MAKE) --no-print-directory synth-build BUILD_CFG=$$cfg || failed="$$failed $$cfg"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth: FAILED for build$$failed"; exit 1; fi; \
	echo "synth: passed for $(BUILD_CFGS)"

synth-build:
	@echo "synth: build $(BUILD_CFG), top $(CFG_TOP)"
	@$(call SYNTH_RUN,$(CFG_FILES),$(CFG_TOP),$(CFG_SDC),$(BUILD)/synth$(CFG_OUT))
	$(PYTHON3) $(CFG_REPORT) $(BUILD)/synth$(CFG_OUT)/summary.txt

# Layout, outside CI
# Each design of PNR_DESIGNS (the whole block, then the units laid out alone)
# is synthesized, placed and routed at full size from one config and one SDC,
# checked against the sign-off rules and proved equal to its source. The
# block's synthesized netlist also runs one top-level test (the smoke test in
# build S and the PQ engine, bf16 and Q8 jobs side by side in build Q) and the
# reset check from unknown state.
# The proof of the whole block's routed netlist against its source does not
# finish within the budget, so it is split into steps that each decide. The
# block is synthesized with its units apart, pnr-<top> proves its routed
# netlist equal to that netlist register by register, and pnr-rtl-<top>
# proves each unit of that netlist equal to the unit's source, then the top
# level's logic with the units as black boxes.
# The units of CFG_OWN are taken into the block's netlist from their own
# synthesis runs, whose stages guide their proofs. In the block's own netlist
# the proof of ion_merge finds no partner for the registers that synthesis
# joined and ends undecided, with no stages of its own to guide it.
# PNR_JOBS steps run at a time, each step's output in its own log. Every
# netlist that a step needs is made before the step starts, so that no two
# steps synthesize the same design at once. PNR_DESIGNS can name part of the
# designs for a trial, and such a run fails at the end, because it signs off
# only part of the build.
PNR_ALL     := $(CFG_TOP) $(CFG_LAYOUTS)
PNR_DESIGNS ?= $(PNR_ALL)
PNR_OUT     := $(BUILD)/pnr$(CFG_OUT)
PNR_SDC     := syn/ion_layout.sdc
PNR_JOBS    ?= 2
PNR_EQUIV_BUDGET ?= 3600
PNR_GATE    := pnr-gate-smoke pnr-gate-reset
PNR_STEPS   := $(addprefix pnr-,$(PNR_DESIGNS)) \
	$(if $(filter $(CFG_TOP),$(PNR_DESIGNS)),pnr-rtl-$(CFG_TOP)) $(PNR_GATE)
PNR_SOURCES := $(shell sed -e 's://.*$$::' $(CFG_FILES)) $(CFG_FILES) $(PNR_SDC) tools/synth.tcl \
	tools/tools.mk Makefile
PNR_BLOCK   := $(PNR_OUT)/$(CFG_TOP)/block/$(CFG_TOP).v

pnr:
	@failed=""; \
	for cfg in $(BUILD_CFGS); do \
		$(MAKE) --no-print-directory pnr-build BUILD_CFG=$$cfg || failed="$$failed $$cfg"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED for build$$failed"; exit 1; fi; \
	echo "pnr: passed for $(BUILD_CFGS)"

pnr-build:
	@if [ -z "$(CFG_GATE)" ]; then \
		echo "pnr: FAILED: build $(BUILD_CFG) has no layout set up"; exit 1; \
	fi
	@rm -rf $(PNR_OUT)/status $(PNR_OUT)/logs && mkdir -p $(PNR_OUT)/status
	@echo "pnr: build $(BUILD_CFG), $(words $(PNR_STEPS)) steps, $(PNR_JOBS) at a time: $(PNR_STEPS)"
	@start=`date +%s`; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix $(PNR_OUT)/status/,$(PNR_STEPS)); \
	passed=0; failed=0; \
	for step in $(PNR_STEPS); do \
		if [ "`cat $(PNR_OUT)/status/$$step 2>/dev/null`" = 0 ]; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); \
			echo "pnr: $$step failed, last lines of $(PNR_OUT)/logs/$$step.log:"; \
			tail -n 15 $(PNR_OUT)/logs/$$step.log 2>/dev/null | sed 's/^/    /'; \
		fi; \
	done; \
	echo "pnr: done in $$((`date +%s` - start)) s"; \
	echo "$$passed passed, $$failed failed"; \
	if [ "$(strip $(PNR_DESIGNS))" != "$(strip $(PNR_ALL))" ]; then \
		echo "pnr: FAILED: PNR_DESIGNS lays out only part of build $(BUILD_CFG), whose designs are $(strip $(PNR_ALL))"; \
		failed=$$((failed + 1)); \
	fi; \
	[ $$failed -eq 0 ]

# Build each netlist once, before the steps that read it start
$(addprefix $(PNR_OUT)/status/,$(PNR_GATE) pnr-rtl-$(CFG_TOP) pnr-$(CFG_TOP)): \
	$(PNR_OUT)/$(CFG_TOP)/block/done

# Start the units' layouts after the block's netlist, so that the block's
# layout, which takes longest, is the first to start
$(addprefix $(PNR_OUT)/status/pnr-,$(filter-out $(CFG_TOP),$(PNR_DESIGNS))): \
	$(PNR_OUT)/status/pnr-%: $(PNR_OUT)/%/synth/done \
	$(if $(filter $(CFG_TOP),$(PNR_DESIGNS)),| $(PNR_OUT)/$(CFG_TOP)/block/done)

$(PNR_OUT)/status/%:
	@mkdir -p $(PNR_OUT)/logs
	@start=`date +%s`; \
	{ $(MAKE) --no-print-directory $* > $(PNR_OUT)/logs/$*.log 2>&1; echo $$? > $@; }; \
	if [ "`cat $@`" = 0 ]; then result=passed; else result=FAILED; fi; \
	echo "pnr: $* $$result in $$((`date +%s` - start)) s"; \
	grep -h -e '^pnr report: ' -e '^  ' -e '^equiv: .* in [0-9]* s' -e '^equiv: .* after' \
		-e 'passed, .* failed' $(PNR_OUT)/logs/$*.log | sed 's/^/    /'

# Synthesize one design for layout, keeping the stages for the proof, and
# the units apart in the whole block
.PRECIOUS: $(PNR_OUT)/%/synth/done
$(PNR_OUT)/%/synth/done: $(PNR_SOURCES)
	@rm -f $@
	@$(call SYNTH_RUN,$(CFG_FILES),$*,$(PNR_SDC),$(PNR_OUT)/$*/synth,$(PNR_OUT)/$*/synth/stages,$(if $(filter $(CFG_TOP),$*),$(CFG_UNITS)),$(if $(filter $(CFG_TOP),$*),,$(CFG_PARAMS)))
	@touch $@

# Take the units of CFG_OWN into the block's netlist from their own runs
.PRECIOUS: $(PNR_OUT)/$(CFG_TOP)/block/done
$(PNR_OUT)/$(CFG_TOP)/block/done: syn/netlist_join.py $(PNR_OUT)/$(CFG_TOP)/synth/done \
		$(foreach unit,$(CFG_OWN),$(PNR_OUT)/$(unit)/synth/done)
	@rm -f $@
	@if [ -n "$(CFG_OWN)" ]; then \
		$(PYTHON3) syn/netlist_join.py $(PNR_OUT)/$(CFG_TOP)/synth/$(CFG_TOP).v $(PNR_BLOCK) \
			$(foreach unit,$(CFG_OWN),$(PNR_OUT)/$(unit)/synth/$(unit).v); \
	else \
		mkdir -p $(dir $(PNR_BLOCK)) && cp $(PNR_OUT)/$(CFG_TOP)/synth/$(CFG_TOP).v $(PNR_BLOCK); \
	fi
	@touch $@

# Copy the memory abstracts for layout, outside the repository
PNR_MACROS     := fakeregfile_128x64 fakeregfile_32x46 fakeram7_256x32
PNR_MACRO_LEFS := $(foreach macro,$(PNR_MACROS),$(abspath $(PNR_OUT))/platform/$(macro).lef)

$(abspath $(PNR_OUT))/platform/%.lef: syn/regfile_lef.py
	$(PYTHON3) syn/regfile_lef.py $(FLOW_HOME)/platforms/asap7/lef/$*.lef $@

# Copy them once, before any layout starts
$(addprefix $(PNR_OUT)/status/pnr-,$(PNR_DESIGNS)): $(PNR_MACRO_LEFS)

# Lay out one design, check the flow's reports and prove the routed netlist,
# for the whole block against the netlist that was laid out
pnr-$(CFG_TOP): $(PNR_OUT)/$(CFG_TOP)/block/done

pnr-%: $(PNR_OUT)/%/synth/done $(PNR_MACRO_LEFS)
	@failed=0; \
	export ION_MACRO_LEFS="$(PNR_MACRO_LEFS)"; \
	$(call PNR_RUN,syn/config.mk,$*,$(if $(filter $*,$(CFG_TOP)),$(PNR_BLOCK),$(PNR_OUT)/$*/synth/$*.v),$(PNR_SDC),$(PNR_OUT)/$*/flow) || failed=1; \
	$(PYTHON3) syn/pnr_report.py $(PNR_OUT)/$*/flow $* || failed=1; \
	if [ "$*" = $(CFG_TOP) ]; then \
		$(call EQUIV_NETLISTS_RUN,$(PNR_BLOCK),$*,$(call PNR_RESULTS,$(PNR_OUT)/$*/flow,$*)/6_final.v,$(PNR_OUT)/$*/equiv,$(PNR_EQUIV_BUDGET)) || failed=1; \
	else \
		$(call EQUIV_RUN,$(CFG_FILES),$*,$(call PNR_RESULTS,$(PNR_OUT)/$*/flow,$*)/6_final.v,$(PNR_OUT)/$*/synth/stages,$(PNR_OUT)/$*/equiv,$(PNR_EQUIV_BUDGET),$(CFG_PARAMS)) || failed=1; \
	fi; \
	exit $$failed

# Prove the block's netlist equal to the RTL, unit by unit, then the top
# level with the units as black boxes
pnr-rtl-$(CFG_TOP): $(PNR_OUT)/$(CFG_TOP)/block/done
	@failed=0; \
	for unit in $(filter-out $(CFG_OWN),$(CFG_UNITS)); do \
		$(call EQUIV_UNIT_RUN,$(CFG_FILES),$(if $(filter q,$(BUILD_CFG)),$(CFG_TOP)),$$unit,$(PNR_BLOCK),$(PNR_OUT)/$(CFG_TOP)/synth/stages,$(PNR_OUT)/$(CFG_TOP)/rtl/$$unit,$(PNR_EQUIV_BUDGET)) || failed=1; \
	done; \
	for unit in $(CFG_OWN); do \
		$(call EQUIV_RUN,$(CFG_FILES),$$unit,$(PNR_OUT)/$$unit/synth/$$unit.v,$(PNR_OUT)/$$unit/synth/stages,$(PNR_OUT)/$(CFG_TOP)/rtl/$$unit,$(PNR_EQUIV_BUDGET),$(CFG_PARAMS)) || failed=1; \
	done; \
	$(call EQUIV_PARTS_RUN,$(CFG_FILES),$(CFG_TOP),$(CFG_UNITS),$(PNR_BLOCK),$(PNR_OUT)/$(CFG_TOP)/synth/stages,$(PNR_OUT)/$(CFG_TOP)/rtl/$(CFG_TOP),$(PNR_EQUIV_BUDGET)) || failed=1; \
	exit $$failed

# Run one top-level test on the block's synthesized netlist
PNR_SMOKE_TEST := $(word 1,$(CFG_SMOKE))
PNR_SMOKE_SEED := $(word 2,$(CFG_SMOKE))
pnr-gate-smoke: $(PNR_OUT)/$(CFG_TOP)/block/done
	@$(call GATE_SIM_RUN,$(CFG_GATE),$(PNR_BLOCK),$(CFG_BENCH),$(PNR_SMOKE_SEED),$(PNR_OUT)/gate-smoke,+test=$(PNR_SMOKE_TEST) +seed=$(PNR_SMOKE_SEED) +out=$(abspath $(PNR_OUT))/gate-smoke)

# Reset the block's synthesized netlist from unknown state
pnr-gate-reset: $(PNR_OUT)/$(CFG_TOP)/block/done
	@$(call GATE_SIM_RUN,$(CFG_RESET),$(PNR_BLOCK),tb_ion_gate_reset,1,$(PNR_OUT)/gate-reset,)

# Run every mutant of the gather engine's three tables against its unit's own
# test, then the PQ retrieval engine's table with its own waivers

mutants: venv
	@failed=0; \
	echo "mutants: gather engine"; \
	$(PYTHON3) dv/mutants/run.py --table dv/mutants/mutants.tsv dv/mutants/mutants_focus.tsv \
		dv/mutants/mutants_q.tsv \
		--jobs $(TEST_JOBS) --build $(BUILD)/mutants --venv $(VENV) || failed=1; \
	echo "mutants: PQ retrieval engine"; \
	$(PYTHON3) dv/mutants/run.py --table dv/mutants/mutants_pq.tsv \
		--waivers dv/mutants/waivers_pq.tsv \
		--jobs $(TEST_JOBS) --build $(BUILD)/mutants-pq --venv $(VENV) || failed=1; \
	exit $$failed

clean:
	rm -rf $(BUILD)
