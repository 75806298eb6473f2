# PQ lookup table builder and scanner unit tests

TESTS += test-pq-lut test-pq-lut-random-start test-pq-lut-macros

test-pq-lut:
	$(call SIM_RUN,dv/unit/pq_lut/files.f,tb_pq_lut,1,$(BUILD)/test-pq-lut,)

test-pq-lut-random-start:
	$(call SIM_RUN_RAND,dv/unit/pq_lut/files.f,tb_pq_lut,7,$(BUILD)/test-pq-lut-random-start,+quick,tb_pq_lut_dut)

# The LUT banks as RAM macros, through the macro model
test-pq-lut-macros:
	$(call SIM_RUN,dv/unit/pq_lut/files_macros.f,tb_pq_lut,3,$(BUILD)/test-pq-lut-macros,+quick)
