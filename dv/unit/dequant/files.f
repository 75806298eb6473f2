rtl/ion_pkg.sv
rtl/lib/ion_fp_pkg.sv
rtl/lib/ion_fifo.sv
rtl/lib/ion_fp32_add.sv
rtl/lib/ion_fp32_bf16_mul.sv
rtl/ion_dequant.sv
dv/unit/dequant/tb_dequant.sv
dv/unit/dequant/tb_dequant_model.c
