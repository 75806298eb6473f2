dv/model/ion_fp_dpi_pkg.sv
dv/model/ion_ref_pkg.sv
dv/model/tb_ion_ref.sv
dv/model/ion_fp.c
