+define+ION_BUILD_Q
+define+ION_ACCUM_PROBE
-f rtl/ion_q.f
dv/model/ion_fp_dpi_pkg.sv
dv/model/ion_ref_pkg.sv
+incdir+dv/top
dv/top/ion_cov_pkg.sv
dv/top/ion_tb_if.sv
dv/top/ion_tb_pkg.sv
dv/top/ion_env_pkg.sv
dv/top/ion_cov.sv
dv/top/ion_cov_q.sv
dv/top/tb_ion_top.sv
dv/model/ion_fp.c
