# Memory port tests

TESTS += test-memport

test-memport:
	$(call SIM_RUN,dv/unit/memport/files.f,tb_memport,1,$(BUILD)/test-memport,)
