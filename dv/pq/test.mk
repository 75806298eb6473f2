# PQ retrieval engine tests

PQ_OUT   := $(abspath $(BUILD))/pq

TESTS += pq-fp-steps pq-model

.PHONY: pq-fp-steps pq-model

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
