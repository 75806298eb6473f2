# Independent replay and error bound

PY_OUT := $(abspath $(BUILD))/py
PY_DIR := dv/py

# Keep the scripts' bytecode out of the source tree
PY_RUN = PYTHONDONTWRITEBYTECODE=1 $(PYTHON)

# Top-level dumps as <run folder>:<test name>, written to <run folder>/<test name>.dump
TOP_DUMP_DIR ?= $(abspath $(BUILD))/top
TOP_DUMP_RUNS := smoke:smoke random-1:random random-2:random random-clean:random_clean \
	order:order corners:corners commit-between-bags:commit_between_bags commits:commits \
	errors:errors abort:abort util:util cancel:cancel ring-ops:ring_ops \
	invalid-behind-long:invalid_behind_long abort-commit:abort_commit desc-err:desc_err \
	write-errs:write_errs reset-outstanding:reset_outstanding reset-mid:reset_mid \
	traffic-1:traffic traffic-2:traffic traffic-util:traffic_util long-bag-follow:long_bag_follow \
	traffic-139:traffic long-bag-meta-err:long_bag_meta_err \
	long-bag-meta-cases:long_bag_meta_cases nonfinite:nonfinite shapes:shapes error-kinds:error_kinds \
	meta-err-unused:meta_err_unused drain-doorbell:drain_doorbell event-head:event_head \
	short-reset:short_reset

# The cancelling stimulus, once the testbench has a test that loads it
ifneq ($(filter top-stim,$(TESTS)),)
TOP_DUMP_RUNS += stim:stim
endif

# Build Q runs, and the build S runs of the Q8 format tests, come from the top-level tests'
# TOP_DUMP_RUNS_Q and TOP_DUMP_RUNS_S_Q, in the same form. That file is
# read before this one, so the list is known when the rules below are made.
TOP_DUMP_RUNS_ALL = $(TOP_DUMP_RUNS) $(filter-out $(TOP_DUMP_RUNS),$(TOP_DUMP_RUNS_Q) $(TOP_DUMP_RUNS_S_Q))

py_run = $(word 1,$(subst :, ,$(1)))
py_dump = $(TOP_DUMP_DIR)/$(word 1,$(subst :, ,$(1)))/$(word 2,$(subst :, ,$(1))).dump
TOP_DUMPS = $(foreach run,$(TOP_DUMP_RUNS_ALL),$(call py_dump,$(run)))

TESTS += py-selftest py-model-cross py-bound-stim
ifneq ($(wildcard dv/top/test.mk),)
TESTS_LATE += $(foreach run,$(TOP_DUMP_RUNS_ALL),py-replay-$(call py_run,$(run))) py-bound-top
endif

.PHONY: py-selftest py-model-cross py-bound-stim py-bound-top

# Check the replay's arithmetic against SoftFloat
py-selftest: $(VENV)/.installed
	$(PY_RUN) $(PY_DIR)/test_replay.py --out $(PY_OUT)

# Cancelling stimulus in the dump's format, written into each test's own folder
# so that no test reads a file that another test is still writing
$(PY_OUT)/%/cancel.stim: $(PY_DIR)/gen_cancel.py $(PY_DIR)/ion_replay.py $(VENV)/.installed
	@mkdir -p $(dir $@)
	$(PY_RUN) $(PY_DIR)/gen_cancel.py --out $@

# Pool the same bags in the replay and in the reference model
py-model-cross: $(PY_OUT)/cross/cancel.stim
	$(PY_RUN) $(PY_DIR)/cross_model.py write --dir $(PY_OUT)/cross --stim $(PY_OUT)/cross/cancel.stim
	rm -f $(PY_OUT)/cross/model.txt
	$(call SIM_RUN,$(PY_DIR)/model_pool.f,tb_model_pool,1,$(PY_OUT)/cross/sim,+bags=$(PY_OUT)/cross/bags.txt +result=$(PY_OUT)/cross/model.txt)
	$(PY_RUN) $(PY_DIR)/cross_model.py compare --dir $(PY_OUT)/cross

# Measure the arithmetic's own error on the cancelling stimulus
py-bound-stim: $(PY_OUT)/bound/cancel.stim
	$(PY_RUN) $(PY_DIR)/ion_bound.py --replay-only $(PY_OUT)/bound/cancel.stim

# Replay each top-level test's dump bit for bit
define PY_REPLAY_RULE
.PHONY: py-replay-$(call py_run,$(1))
py-replay-$(call py_run,$(1)): $$(VENV)/.installed
	$$(PY_RUN) $$(PY_DIR)/ion_replay.py $(call py_dump,$(1))
endef
$(foreach run,$(TOP_DUMP_RUNS_ALL),$(eval $(call PY_REPLAY_RULE,$(run))))

# Check the bound on the design's binary32 results in every dump
py-bound-top: $(VENV)/.installed
	$(PY_RUN) $(PY_DIR)/ion_bound.py $(TOP_DUMPS)
