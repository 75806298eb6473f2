TESTS += test-ctrl test-ctrl-seed2 test-ctrl-random-start test-ctrl-q

test-ctrl:
	$(call SIM_RUN,dv/unit/ctrl/files.f,tb_ctrl,1,$(BUILD)/ctrl/test-ctrl,)

test-ctrl-seed2:
	$(call SIM_RUN,dv/unit/ctrl/files.f,tb_ctrl,2,$(BUILD)/ctrl/test-ctrl-seed2,+rounds=10)

test-ctrl-random-start:
	$(call SIM_RUN_RAND,dv/unit/ctrl/files.f,tb_ctrl,3,$(BUILD)/ctrl/test-ctrl-random-start,,ion_ctrl)

test-ctrl-q:
	$(call SIM_RUN,dv/unit/ctrl/files_q.f,tb_ctrl,4,$(BUILD)/ctrl/test-ctrl-q,)
