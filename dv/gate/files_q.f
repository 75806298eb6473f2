+define+ION_BUILD_Q
+define+ION_NETLIST
rtl/ion_pkg.sv
dv/model/fakeregfile_128x64.sv
dv/model/fakeregfile_32x46.sv
dv/model/ion_fp_dpi_pkg.sv
dv/model/ion_ref_pkg.sv
+incdir+dv/top
dv/top/ion_cov_pkg.sv
dv/top/ion_tb_if.sv
dv/top/ion_tb_pkg.sv
dv/top/ion_env_pkg.sv
dv/top/ion_cov.sv
dv/top/tb_ion_top.sv
dv/model/ion_fp.c
