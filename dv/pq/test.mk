# PQ retrieval engine tests

PQ_OUT   := $(abspath $(BUILD))/pq

TESTS += pq-fp-steps pq-model py-pq-selftest py-pq-model-cross

.PHONY: pq-fp-steps pq-model py-pq-selftest py-pq-model-cross

# Binary32 steps of the model against hand-computed cases
pq-fp-steps:
	@echo "pq-fp-steps: building the step checks"
	@mkdir -p $(PQ_OUT)
	$(CC) -O2 -std=c11 -Wall -Wextra -o $(PQ_OUT)/ion_pq_fp_check dv/pq/model/ion_pq_fp_check.c \
		dv/pq/model/ion_pq_fp.c
	$(PQ_OUT)/ion_pq_fp_check

# The model and its steps over DPI against hand cases, with no design; it also dumps
# random jobs of the model alone for the replay
pq-model:
	$(call SIM_RUN,dv/pq/model/ref.f,tb_ion_pq_ref,1,$(PQ_OUT)/model,+dump=$(PQ_OUT)/model/model.dump)

# The replay's own steps against hand cases
py-pq-selftest: $(VENV)/.installed
	$(PY_RUN) dv/pq/pq_replay.py --selftest

# The replay against the model's dump
py-pq-model-cross: pq-model
	$(PY_RUN) dv/pq/pq_replay.py --from-model $(PQ_OUT)/model/model.dump
