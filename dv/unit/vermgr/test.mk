# Version manager unit tests

TESTS += test-vermgr test-vermgr-random-start test-vermgr-q

test-vermgr:
	$(call SIM_RUN,dv/unit/vermgr/files.f,tb_vermgr,1,$(BUILD)/vermgr/test-vermgr,)

test-vermgr-random-start:
	$(call SIM_RUN_RAND,dv/unit/vermgr/files.f,tb_vermgr,5,$(BUILD)/vermgr/test-vermgr-random-start,,ion_vermgr)

test-vermgr-q:
	$(call SIM_RUN,dv/unit/vermgr/files_q.f,tb_vermgr,3,$(BUILD)/vermgr/test-vermgr-q,)
