# Arithmetic leaf unit test

FP32_ADD_OUT := $(abspath $(BUILD))/arith
TESTS += fp32_add

fp32_add: $(VENV)/.installed
	$(PYTHON) dv/unit/fp32_add/gen_vectors.py --out $(FP32_ADD_OUT)/vectors
	$(call SIM_RUN,dv/unit/fp32_add/files.f,tb_fp32_add,1,$(FP32_ADD_OUT)/sim,+add_vectors=$(FP32_ADD_OUT)/vectors/fp32_add.hex +mul_vectors=$(FP32_ADD_OUT)/vectors/bf16_mul.hex)
