+define+ION_BUILD_Q
rtl/ion_pkg.sv
rtl/ion_merge_pkg.sv
rtl/lib/ion_fp_pkg.sv
rtl/lib/ion_fifo.sv
rtl/lib/ion_ram_1r1w.sv
rtl/lib/ion_fp32_add.sv
rtl/lib/ion_bf16_mul.sv
rtl/lib/ion_fp32_bf16_mul.sv
rtl/ion_accum_lane.sv
rtl/ion_accum.sv
rtl/ion_merge_node.sv
rtl/ion_merge_tree.sv
rtl/ion_merge_wdata.sv
rtl/ion_merge_out.sv
rtl/ion_merge.sv
dv/model/ion_fp_dpi_pkg.sv
dv/model/ion_ref_pkg.sv
dv/unit/accum/ion_q8_dpi_pkg.sv
dv/unit/accmerge/tb_accmerge.sv
dv/model/ion_fp.c
dv/unit/accum/ion_q8_fp.c
