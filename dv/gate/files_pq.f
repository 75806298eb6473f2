rtl/ion_pq_pkg.sv
rtl/ion_pkg.sv
dv/model/fakeram7_256x32.sv
dv/model/fakeregfile_128x64.sv
dv/model/ion_fp_dpi_pkg.sv
dv/model/ion_ref_pkg.sv
dv/pq/model/ion_pq_fp_dpi_pkg.sv
dv/pq/model/ion_pq_ref_pkg.sv
+incdir+dv/top
+incdir+dv/pq
dv/top/ion_cov_pkg.sv
dv/top/ion_tb_if.sv
dv/top/ion_tb_pkg.sv
dv/pq/ion_pq_tb_pkg.sv
dv/pq/ion_pq_env_pkg.sv
dv/pq/tb_ion_pq_top.sv
dv/model/ion_fp.c
dv/pq/model/ion_pq_fp.c
+define+ION_NETLIST
