[tasks]
cells4
cells8
reach

[options]
cells4: mode prove
cells8: mode prove
cells4: depth 3
cells8: depth 3
reach: mode cover
reach: depth 24

[engines]
smtbmc bitwuzla

[script]
cells4: read_slang -D SYNTHESIS -D ION_FV_INVARIANTS ion_pq_pkg.sv ion_pq_topk_cell.sv ion_pq_topk_list.sv ion_pq_topk_list_fv.sv --top ion_pq_topk_list_fv -G Cells=4 -G OrderWidth=4
cells8: read_slang -D SYNTHESIS -D ION_FV_INVARIANTS ion_pq_pkg.sv ion_pq_topk_cell.sv ion_pq_topk_list.sv ion_pq_topk_list_fv.sv --top ion_pq_topk_list_fv -G Cells=8 -G OrderWidth=5
reach: read_slang -D SYNTHESIS -D ION_FV_REACH ion_pq_pkg.sv ion_pq_topk_cell.sv ion_pq_topk_list.sv ion_pq_topk_list_fv.sv --top ion_pq_topk_list_fv -G Cells=4 -G OrderWidth=4
prep -top ion_pq_topk_list_fv

[files]
../../rtl/ion_pq_pkg.sv
../../rtl/ion_pq_topk_cell.sv
../../rtl/ion_pq_topk_list.sv
ion_pq_topk_list_fv.sv
