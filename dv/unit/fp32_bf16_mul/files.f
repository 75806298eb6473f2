rtl/ion_pkg.sv
rtl/lib/ion_fp_pkg.sv
rtl/lib/ion_fp32_bf16_mul.sv
dv/unit/fp32_bf16_mul/tb_fp32_bf16_mul.sv
