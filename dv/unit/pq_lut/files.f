rtl/ion_pq_pkg.sv
rtl/lib/ion_fp_pkg.sv
rtl/lib/ion_ram_1p.sv
rtl/lib/ion_fp32_add.sv
rtl/lib/ion_bf16_mul.sv
rtl/ion_pq_lut_lane.sv
rtl/ion_pq_lut_tree.sv
rtl/ion_pq_lut_build.sv
rtl/ion_pq_scan_tree.sv
rtl/ion_pq_scan.sv
dv/unit/pq_lut/tb_pq_lut_dut.sv
dv/unit/pq_lut/tb_pq_lut.sv
dv/model/ion_fp.c
dv/unit/pq_lut/tb_pq_lut_model.c
