rtl/lib/ion_fp_pkg.sv
rtl/lib/ion_fp32_add.sv
rtl/lib/ion_bf16_mul.sv
dv/unit/fp32_add/tb_fp32_add.sv
