rtl/ion_pkg.sv
dv/model/ion_fp_dpi_pkg.sv
dv/model/ion_ref_pkg.sv
dv/py/tb_model_pool.sv
dv/model/ion_fp.c
