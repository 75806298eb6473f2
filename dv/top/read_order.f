rtl/ion_pkg.sv
dv/model/ion_fp_dpi_pkg.sv
dv/model/ion_ref_pkg.sv
dv/top/ion_cov_pkg.sv
dv/top/ion_tb_if.sv
+incdir+dv/top
dv/top/ion_tb_pkg.sv
dv/top/tb_ion_read_order.sv
dv/model/ion_fp.c
