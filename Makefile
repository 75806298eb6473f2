# Ionia-EMB build

BUILD   ?= build
PYTHON3 ?= python3
VENV    := $(BUILD)/venv
PYTHON  := $(VENV)/bin/python

PYTHON_PACKAGES := numpy==2.4.6 ml-dtypes==0.7.0 softfloatpy==1.2.3.post1

TESTS :=

include tools/tools.mk
-include dv/unit/*/test.mk dv/top/test.mk model/model.mk

.PHONY: all ci lint test elab synth mutants venv clean $(TESTS)

all: ci

ci: lint test elab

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

# Run every test, continuing past failures
test: venv
	@if [ -z "$(strip $(TESTS))" ]; then echo "test: no tests are listed"; exit 1; fi
	@mkdir -p $(BUILD)/logs; \
	passed=0; failed=0; failed_names=""; \
	for name in $(TESTS); do \
		echo "test: $$name"; \
		{ $(MAKE) --no-print-directory -s $$name 2>&1; echo $$? > $(BUILD)/logs/$$name.status; } \
			| tee $(BUILD)/logs/$$name.log; \
		if [ "`cat $(BUILD)/logs/$$name.status`" = 0 ]; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); failed_names="$$failed_names $$name"; \
		fi; \
	done; \
	if [ -n "$$failed_names" ]; then echo "test: failed:$$failed_names"; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

elab:
	@echo "elab: build S, top ion_top"
	$(call ELAB_RUN,rtl/ion_s.f,ion_top,$(BUILD)/elab)

# Synthesize build S at full size and report it against the storage plan
synth:
	@echo "synth: build S, top ion_top"
	@$(call SYNTH_RUN,rtl/ion_s.f,ion_top,syn/ion_top.sdc,$(BUILD)/synth)
	$(PYTHON3) syn/synth_report.py $(BUILD)/synth/summary.txt

# Run every mutant of the table against its unit's own test
mutants: venv
	$(PYTHON3) dv/mutants/run.py --build $(BUILD)/mutants --venv $(VENV)

clean:
	rm -rf $(BUILD)
