# FIFO tests

TESTS += test-fifo test-fifo-random-start

test-fifo:
	$(call SIM_RUN,dv/unit/fifo/tb_fifo.f,tb_fifo,1,$(BUILD)/test-fifo,)

test-fifo-random-start:
	$(call SIM_RUN_RAND,dv/unit/fifo/tb_fifo.f,tb_fifo,7,$(BUILD)/test-fifo-random-start,,ion_fifo)
