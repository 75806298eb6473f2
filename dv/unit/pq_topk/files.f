rtl/ion_pq_pkg.sv
rtl/lib/ion_fifo.sv
rtl/ion_pq_topk_cell.sv
rtl/ion_pq_topk_list.sv
rtl/ion_pq_topk_filter.sv
rtl/ion_pq_topk.sv
dv/unit/pq_topk/tb_pq_topk.sv
dv/unit/pq_topk/tb_pq_topk_model.c
