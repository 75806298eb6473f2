# RAM wrapper tests

TESTS += test-ram test-ram-macros

test-ram:
	$(call SIM_RUN,dv/unit/ram/tb_ram.f,tb_ram,1,$(BUILD)/test-ram,)

test-ram-macros:
	$(call SIM_RUN,dv/unit/ram/tb_ram_macros.f,tb_ram,2,$(BUILD)/test-ram-macros,)
