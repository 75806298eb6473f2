# Ionia-EMB build

BUILD   ?= build
PYTHON3 ?= python3
VENV    := $(BUILD)/venv
PYTHON  := $(VENV)/bin/python

PYTHON_PACKAGES := numpy==2.4.6 ml-dtypes==0.7.0 softfloatpy==1.2.3.post1

TESTS :=
TESTS_LATE :=

include tools/tools.mk
-include dv/unit/*/test.mk dv/top/test.mk dv/py/test.mk dv/formal/formal.mk model/model.mk
include dv/cov/coverage.mk

.PHONY: all ci lint test elab formal synth mutants coverage venv clean $(TESTS)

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

lint:
	@echo "lint: build S, top ion_top"
	$(call LINT_RUN,rtl/ion_s.f,ion_top,rtl/lint.vlt)

# Run every test in parallel, continuing past failures; TESTS_LATE run after
# TESTS because they read what those wrote
TEST_JOBS ?= $(shell nproc)
TEST_LOGS := $(BUILD)/logs

test: venv
	@if [ -z "$(strip $(TESTS))" ]; then echo "test: no tests are listed"; exit 1; fi
	@rm -rf $(TEST_LOGS) && mkdir -p $(TEST_LOGS)
	@echo "test: $(words $(TESTS)) tests, then $(words $(TESTS_LATE)) replays, $(TEST_JOBS) at a time"
	-@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(foreach name,$(TESTS),$(TEST_LOGS)/$(name).status)
	-@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(foreach name,$(TESTS_LATE),$(TEST_LOGS)/$(name).status)
	@passed=0; failed=0; \
	for name in $(TESTS) $(TESTS_LATE); do \
		if [ "`cat $(TEST_LOGS)/$$name.status 2>/dev/null`" = 0 ]; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); \
			echo "test: $$name failed, last lines of $(TEST_LOGS)/$$name.log:"; \
			tail -n 15 $(TEST_LOGS)/$$name.log 2>/dev/null | sed 's/^/    /'; \
		fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(TEST_LOGS)/%.status:
	@start=`date +%s`; \
	{ $(MAKE) --no-print-directory -s $* > $(TEST_LOGS)/$*.log 2>&1; echo $$? > $@; }; \
	if [ "`cat $@`" = 0 ]; then result=passed; else result=FAILED; fi; \
	echo "test: $* $$result in $$((`date +%s` - start)) s"

elab:
	@echo "elab: build S, top ion_top"
	$(call ELAB_RUN,rtl/ion_s.f,ion_top,$(BUILD)/elab)

# Synthesize build S at full size and report it against the storage plan
synth:
	@echo "synth: build S, top ion_top"
	@$(call SYNTH_RUN,rtl/ion_s.f,ion_top,syn/ion_top.sdc,$(BUILD)/synth)
	$(PYTHON3) syn/synth_report.py $(BUILD)/synth/summary.txt

# Run every mutant of both tables against its unit's own test
mutants: venv
	$(PYTHON3) dv/mutants/run.py --table dv/mutants/mutants.tsv dv/mutants/mutants_focus.tsv \
		--jobs $(TEST_JOBS) --build $(BUILD)/mutants --venv $(VENV)

clean:
	rm -rf $(BUILD)
