# Accumulator and merge tests

TESTS += test-accmerge test-accmerge-random-start test-accmerge-q test-accmerge-q-random-start

test-accmerge:
	$(call SIM_RUN,dv/unit/accmerge/files.f,tb_accmerge,2,$(BUILD)/test-accmerge,+scale=1)

test-accmerge-random-start:
	$(call SIM_RUN_RAND,dv/unit/accmerge/files.f,tb_accmerge,5,$(BUILD)/test-accmerge-random-start,+scale=0,ion_merge)

# Build Q: the same phases on bf16 rows, then Q8 rows
test-accmerge-q:
	$(call SIM_RUN,dv/unit/accmerge/files_q.f,tb_accmerge,2,$(BUILD)/test-accmerge-q,+scale=1)

test-accmerge-q-random-start:
	$(call SIM_RUN_RAND,dv/unit/accmerge/files_q.f,tb_accmerge,5,$(BUILD)/test-accmerge-q-random-start,+scale=0,ion_merge)
