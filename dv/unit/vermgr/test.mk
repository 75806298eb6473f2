# Version manager unit tests

TESTS += test-vermgr test-vermgr-random-start

test-vermgr:
	$(call SIM_RUN,dv/unit/vermgr/files.f,tb_vermgr,1,$(BUILD)/vermgr/test-vermgr,)

test-vermgr-random-start:
	$(call SIM_RUN_RAND,dv/unit/vermgr/files.f,tb_vermgr,5,$(BUILD)/vermgr/test-vermgr-random-start,,ion_vermgr)
