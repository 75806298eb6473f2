dv/pq/model/ion_pq_fp_dpi_pkg.sv
dv/pq/model/ion_pq_ref_pkg.sv
dv/pq/model/tb_ion_pq_ref.sv
dv/pq/model/ion_pq_fp.c
