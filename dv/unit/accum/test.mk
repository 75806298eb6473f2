# Accumulator array unit tests

TESTS += test-accum test-accum-random-start test-accum-q test-accum-q-random-start

test-accum:
	$(call SIM_RUN,dv/unit/accum/files.f,tb_accum,1,$(BUILD)/test-accum,)

test-accum-random-start:
	$(call SIM_RUN_RAND,dv/unit/accum/files.f,tb_accum,7,$(BUILD)/test-accum-random-start,+jobs=16 +long=0,ion_accum)

# Build Q: the same phases on bf16 rows, then Q8 rows
test-accum-q:
	$(call SIM_RUN,dv/unit/accum/files_q.f,tb_accum,1,$(BUILD)/test-accum-q,)

test-accum-q-random-start:
	$(call SIM_RUN_RAND,dv/unit/accum/files_q.f,tb_accum,7,$(BUILD)/test-accum-q-random-start,+jobs=16 +long=0,ion_accum)
