[tasks]
order
filter
reach

[options]
order: mode prove
order: depth 4
filter: mode prove
filter: depth 6
reach: mode cover
reach: depth 20

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -D ION_FV_ORDER -D ION_FV_INVARIANTS ion_pq_pkg.sv ion_fifo.sv ion_pq_topk_list_free.sv ion_pq_topk_filter.sv ion_pq_topk.sv ion_pq_topk_fv.sv --top ion_pq_topk_fv
filter: read_slang -D SYNTHESIS -D ION_FV_FILTER -D ION_FV_INVARIANTS ion_pq_pkg.sv ion_fifo.sv ion_pq_topk_list_free.sv ion_pq_topk_filter.sv ion_pq_topk.sv ion_pq_topk_fv.sv --top ion_pq_topk_fv
reach: read_slang -D SYNTHESIS -D ION_FV_FILTER -D ION_FV_REACH ion_pq_pkg.sv ion_fifo.sv ion_pq_topk_list_free.sv ion_pq_topk_filter.sv ion_pq_topk.sv ion_pq_topk_fv.sv --top ion_pq_topk_fv
prep -top ion_pq_topk_fv

[files]
../../rtl/ion_pq_pkg.sv
../../rtl/lib/ion_fifo.sv
../../rtl/ion_pq_topk_filter.sv
../../rtl/ion_pq_topk.sv
ion_pq_topk_list_free.sv
ion_pq_topk_fv.sv
