# Dequantizer unit tests

TESTS += test-dequant test-dequant-random-start

test-dequant:
	$(call SIM_RUN,dv/unit/dequant/files.f,tb_dequant,1,$(BUILD)/test-dequant,)

test-dequant-random-start:
	$(call SIM_RUN_RAND,dv/unit/dequant/files.f,tb_dequant,5,$(BUILD)/test-dequant-random-start,,ion_dequant)
