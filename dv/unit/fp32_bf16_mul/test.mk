# Binary32 by bf16 multiplier test

FP32_BF16_MUL_OUT := $(abspath $(BUILD))/test-fp32-bf16-mul
TESTS += test-fp32-bf16-mul

test-fp32-bf16-mul: $(VENV)/.installed
	$(PYTHON) dv/unit/fp32_bf16_mul/gen_vectors.py --out $(FP32_BF16_MUL_OUT)/vectors
	$(call SIM_RUN,dv/unit/fp32_bf16_mul/files.f,tb_fp32_bf16_mul,1,$(FP32_BF16_MUL_OUT)/sim,+vectors=$(FP32_BF16_MUL_OUT)/vectors/fp32_bf16_mul.hex)
