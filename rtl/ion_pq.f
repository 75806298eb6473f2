rtl/ion_pq_pkg.sv
rtl/lib/ion_fp_pkg.sv
rtl/ion_pq_reader_pkg.sv
rtl/lib/ion_fifo.sv
rtl/lib/ion_ram_1r1w.sv
rtl/lib/ion_ram_1p.sv
rtl/lib/ion_fp32_add.sv
rtl/lib/ion_bf16_mul.sv
rtl/ion_pq_ctrl_regs.sv
rtl/ion_pq_ctrl.sv
rtl/ion_pq_reader_seg.sv
rtl/ion_pq_reader_issue.sv
rtl/ion_pq_reader_release.sv
rtl/ion_pq_reader.sv
rtl/ion_pq_lut_lane.sv
rtl/ion_pq_lut_tree.sv
rtl/ion_pq_lut_build.sv
rtl/ion_pq_scan_tree.sv
rtl/ion_pq_scan.sv
rtl/ion_pq_topk_cell.sv
rtl/ion_pq_topk_list.sv
rtl/ion_pq_topk_filter.sv
rtl/ion_pq_topk.sv
rtl/ion_pq_out_write.sv
rtl/ion_pq_out.sv
rtl/ion_pq_memport.sv
rtl/ion_pq_top.sv
