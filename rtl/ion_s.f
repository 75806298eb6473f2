rtl/ion_pkg.sv
rtl/ion_stream_pkg.sv
rtl/ion_merge_pkg.sv
rtl/lib/ion_fp_pkg.sv
rtl/lib/ion_fifo.sv
rtl/lib/ion_ram_1r1w.sv
rtl/lib/ion_fp32_add.sv
rtl/lib/ion_bf16_mul.sv
rtl/ion_ctrl_regs.sv
rtl/ion_ctrl_fetch.sv
rtl/ion_ctrl_admit.sv
rtl/ion_ctrl.sv
rtl/ion_vermgr.sv
rtl/ion_stream_fetch.sv
rtl/ion_stream_addr.sv
rtl/ion_stream_walk.sv
rtl/ion_stream.sv
rtl/ion_rob.sv
rtl/ion_memport.sv
rtl/ion_accum_lane.sv
rtl/ion_accum.sv
rtl/ion_merge_node.sv
rtl/ion_merge_tree.sv
rtl/ion_merge_wdata.sv
rtl/ion_merge_out.sv
rtl/ion_merge.sv
rtl/ion_top.sv
