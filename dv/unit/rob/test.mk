# Reorder buffer tests

TESTS += test-rob test-rob-seed2 test-rob-random-start test-rob-q test-rob-q-random-start

test-rob:
	$(call SIM_RUN,dv/unit/rob/files.f,tb_rob,1,$(BUILD)/test-rob,)

test-rob-seed2:
	$(call SIM_RUN,dv/unit/rob/files.f,tb_rob,2,$(BUILD)/test-rob-seed2,)

test-rob-random-start:
	$(call SIM_RUN_RAND,dv/unit/rob/files.f,tb_rob,3,$(BUILD)/test-rob-random-start,,ion_rob)

# Build Q
test-rob-q:
	$(call SIM_RUN,dv/unit/rob/files_q.f,tb_rob,1,$(BUILD)/test-rob-q,)

test-rob-q-random-start:
	$(call SIM_RUN_RAND,dv/unit/rob/files_q.f,tb_rob,3,$(BUILD)/test-rob-q-random-start,,ion_rob)
