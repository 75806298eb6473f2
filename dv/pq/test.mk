# PQ retrieval engine tests

PQ_OUT   := $(abspath $(BUILD))/pq
PQ_FILES := dv/pq/files.f
PQ_DUT   := ion_pq_top

# Tests of the whole block, as <name>:<test>:<seed>[:<cycle limit>]
PQ_RUNS := smoke:smoke:1 shapes:shapes:3 k:k:5 segments:segments:7 order:order:11 \
	lut-race:lut_race:13 special:special:17 errors:errors:19 abort:abort:23 \
	held-writes:held_writes:29 reset:reset:31 random:random:37 rate:rate:41:1500000

pq_name  = $(word 1,$(subst :, ,$(1)))
pq_test  = $(word 2,$(subst :, ,$(1)))
pq_seed  = $(word 3,$(subst :, ,$(1)))
pq_limit = $(if $(word 4,$(subst :, ,$(1))),+max_cycles=$(word 4,$(subst :, ,$(1))))

TESTS += pq-fp-steps pq-model pq-scoreboard py-pq-selftest py-pq-model-cross
TESTS += $(foreach run,$(PQ_RUNS),pq-$(call pq_name,$(run))) pq-smoke-plain
TESTS_LATE += $(foreach run,$(PQ_RUNS),py-pq-replay-$(call pq_name,$(run)))

.PHONY: pq-fp-steps pq-model pq-scoreboard py-pq-selftest py-pq-model-cross pq-smoke-plain

# Binary32 steps of the model against hand-computed cases
pq-fp-steps:
	@echo "pq-fp-steps: building the step checks"
	@mkdir -p $(PQ_OUT)
	$(CC) -O2 -std=c11 -Wall -Wextra -o $(PQ_OUT)/ion_pq_fp_check dv/pq/model/ion_pq_fp_check.c \
		dv/pq/model/ion_pq_fp.c
	$(PQ_OUT)/ion_pq_fp_check

# The model and its steps over DPI against hand cases, with no design
pq-model:
	$(call SIM_RUN,dv/pq/model/ref.f,tb_ion_pq_ref,1,$(PQ_OUT)/model,)

# The scoreboard on legal traffic and on traffic with one planted fault, with no design
pq-scoreboard:
	$(call SIM_RUN,dv/pq/sb.f,tb_ion_pq_sb,1,$(PQ_OUT)/scoreboard,)

# The replay's own steps against hand cases
py-pq-selftest: $(VENV)/.installed
	$(PY_RUN) dv/pq/pq_replay.py --selftest

# The replay against random jobs of the model alone, dumped by a run of its own
py-pq-model-cross: $(VENV)/.installed
	$(call SIM_RUN,dv/pq/model/ref.f,tb_ion_pq_ref,1,$(PQ_OUT)/model-cross,+dump=$(PQ_OUT)/model-cross/model.dump)
	$(PY_RUN) dv/pq/pq_replay.py --from-model $(PQ_OUT)/model-cross/model.dump

# Every test of the whole block starts from a random state of the block, and the smoke
# test also from the simulator's own start
define PQ_RUN_RULE
.PHONY: pq-$(call pq_name,$(1)) py-pq-replay-$(call pq_name,$(1))
pq-$(call pq_name,$(1)):
	@mkdir -p $(PQ_OUT)/$(call pq_name,$(1))
	$$(call SIM_RUN_RAND,$(PQ_FILES),tb_ion_pq_top,$(call pq_seed,$(1)),$(PQ_OUT)/$(call pq_name,$(1)),+test=$(call pq_test,$(1)) +seed=$(call pq_seed,$(1)) +out=$(PQ_OUT)/$(call pq_name,$(1)) $(call pq_limit,$(1)),$(PQ_DUT))

py-pq-replay-$(call pq_name,$(1)): $$(VENV)/.installed
	$$(PY_RUN) dv/pq/pq_replay.py $(PQ_OUT)/$(call pq_name,$(1))/$(call pq_test,$(1)).dump
endef
$(foreach run,$(PQ_RUNS),$(eval $(call PQ_RUN_RULE,$(run))))

pq-smoke-plain:
	@mkdir -p $(PQ_OUT)/smoke-plain
	$(call SIM_RUN,$(PQ_FILES),tb_ion_pq_top,2,$(PQ_OUT)/smoke-plain,+test=smoke +seed=2 +out=$(PQ_OUT)/smoke-plain)

