// Ionia-EMB top level

module ion_top
  import ion_pkg::*;
#(
  parameter ion_cfg_t Cfg        = IonCfgS,
  parameter type      axi_req_t  = ion_axi_req_t,
  parameter type      axi_rsp_t  = ion_axi_rsp_t,
  parameter type      lite_req_t = ion_lite_req_t,
  parameter type      lite_rsp_t = ion_lite_rsp_t
) (
  input  logic      clk,
  input  logic      rst_n,
  input  lite_req_t reg_req_i,
  output lite_rsp_t reg_rsp_o,
  output axi_req_t  mem_req_o,
  input  axi_rsp_t  mem_rsp_i,
  output logic      irq_o
);

  // Descriptor reads
  logic        desc_ar_valid;
  logic        desc_ar_ready;
  ion_rd_req_t desc_ar;
  logic        desc_r_valid;
  ion_rd_rsp_t desc_r;

  // Metadata reads
  logic        meta_ar_valid;
  logic        meta_ar_ready;
  ion_rd_req_t meta_ar;
  logic        meta_r_valid;
  ion_rd_rsp_t meta_r;

  // Row reads
  logic        row_ar_valid;
  logic        row_ar_ready;
  ion_rd_req_t row_ar;
  logic        row_r_valid;
  ion_rd_rsp_t row_r;

  // Output and completion writes
  logic                     wr_aw_valid;
  logic                     wr_aw_ready;
  ion_wr_req_t              wr_aw;
  logic                     wr_w_valid;
  logic                     wr_w_ready;
  ion_wr_beat_t             wr_w;
  logic [NumJobs-1:0]       wr_busy;
  logic [NumJobs-1:0]       wr_err;
  logic                     wr_err_clr_valid;
  logic [JobWidth-1:0]      wr_err_clr_job;
  logic                     cpl_rsp_valid;
  logic [JobWidth-1:0]      cpl_rsp_job;
  logic                     cpl_rsp_err;

  // Staging, commit and events
  logic                        stage_valid;
  ion_stage_t                  stage;
  logic                        stage_refused;
  logic                        commit_valid;
  logic [NumTables-1:0]        commit_mask;
  logic                        commit_refused;
  logic                        commit_pending;
  logic [TableWidth-1:0]       tbl_sel;
  logic [GenWidth-1:0]         tbl_gen;
  logic [1:0]                  tbl_valid;
  logic                        tbl_q8;
  logic                        event_valid;
  ion_event_t                  event_head;
  logic [$clog2(EventDepth+1)-1:0] event_count;
  logic                        event_pop;

  // Admission lookup and version holds
  logic                  lookup_valid;
  logic                  lookup_ready;
  logic [TableWidth-1:0] lookup_table;
  logic [JobWidth-1:0]   lookup_slot;
  logic                  lookup_hold;
  logic                  lookup_rsp_valid;
  ion_tbl_desc_t         lookup_desc;
  logic [GenWidth-1:0]   lookup_gen;
  logic [NumJobs-1:0]    slot_held;
  logic                  drop_valid;
  logic [JobWidth-1:0]   drop_slot;

  // Job flow
  logic                  admit_valid;
  logic                  admit_ready;
  ion_admit_t            admit;
  logic [NumRings-1:0]   ring_abort;
  ion_job_t              job_table [NumJobs];
  logic                  req_valid;
  logic                  req_ready;
  ion_row_req_t          req;
  logic                  rel_valid;
  logic                  rel_ready;
  ion_rel_t              rel;
  logic                  grp_valid;
  logic                  grp_ready;
  ion_grp_t              grp;
  logic                  bag_valid;
  logic                  bag_ready;
  ion_bag_t              bag;
  logic                  bank_free;
  logic                  bank_free_id;
  logic                  mrg_rd_en;
  logic                  mrg_rd_bank;
  logic [BankAddrWidth-1:0] mrg_rd_addr;
  logic [BankWordWidth-1:0] mrg_rd_data;
  logic                  cpl_valid;
  logic [JobWidth-1:0]   cpl_job;
  logic                  cpl_err;

  // Control and rings
  ion_ctrl #(
    .Cfg       (Cfg),
    .lite_req_t(lite_req_t),
    .lite_rsp_t(lite_rsp_t)
  ) u_ctrl (
    .clk              (clk),
    .rst_n            (rst_n),
    .reg_req_i        (reg_req_i),
    .reg_rsp_o        (reg_rsp_o),
    .irq_o            (irq_o),
    .desc_ar_valid_o  (desc_ar_valid),
    .desc_ar_ready_i  (desc_ar_ready),
    .desc_ar_o        (desc_ar),
    .desc_r_valid_i   (desc_r_valid),
    .desc_r_i         (desc_r),
    .stage_valid_o    (stage_valid),
    .stage_o          (stage),
    .stage_refused_i  (stage_refused),
    .commit_valid_o   (commit_valid),
    .commit_mask_o    (commit_mask),
    .commit_refused_i (commit_refused),
    .commit_pending_i (commit_pending),
    .tbl_sel_o        (tbl_sel),
    .tbl_gen_i        (tbl_gen),
    .tbl_valid_i      (tbl_valid),
    .tbl_q8_i         (tbl_q8),
    .event_valid_i    (event_valid),
    .event_i          (event_head),
    .event_count_i    (event_count),
    .event_pop_o      (event_pop),
    .lookup_valid_o   (lookup_valid),
    .lookup_ready_i   (lookup_ready),
    .lookup_table_o   (lookup_table),
    .lookup_slot_o    (lookup_slot),
    .lookup_hold_o    (lookup_hold),
    .lookup_rsp_valid_i(lookup_rsp_valid),
    .lookup_desc_i    (lookup_desc),
    .lookup_gen_i     (lookup_gen),
    .slot_held_i      (slot_held),
    .admit_valid_o    (admit_valid),
    .admit_ready_i    (admit_ready),
    .admit_o          (admit),
    .ring_abort_o     (ring_abort),
    .job_table_o      (job_table),
    .cpl_valid_i      (cpl_valid),
    .cpl_job_i        (cpl_job),
    .cpl_err_i        (cpl_err)
  );

  // Table directory and version manager
  ion_vermgr #(
    .Cfg(Cfg)
  ) u_vermgr (
    .clk               (clk),
    .rst_n             (rst_n),
    .stage_valid_i     (stage_valid),
    .stage_i           (stage),
    .stage_refused_o   (stage_refused),
    .commit_valid_i    (commit_valid),
    .commit_mask_i     (commit_mask),
    .commit_refused_o  (commit_refused),
    .commit_pending_o  (commit_pending),
    .tbl_sel_i         (tbl_sel),
    .tbl_gen_o         (tbl_gen),
    .tbl_valid_o       (tbl_valid),
    .tbl_q8_o          (tbl_q8),
    .event_valid_o     (event_valid),
    .event_o           (event_head),
    .event_count_o     (event_count),
    .event_pop_i       (event_pop),
    .lookup_valid_i    (lookup_valid),
    .lookup_ready_o    (lookup_ready),
    .lookup_table_i    (lookup_table),
    .lookup_slot_i     (lookup_slot),
    .lookup_hold_i     (lookup_hold),
    .lookup_rsp_valid_o(lookup_rsp_valid),
    .lookup_desc_o     (lookup_desc),
    .lookup_gen_o      (lookup_gen),
    .drop_valid_i      (drop_valid),
    .drop_slot_i       (drop_slot),
    .slot_held_o       (slot_held)
  );

  // Index streamer
  ion_stream #(
    .Cfg(Cfg)
  ) u_stream (
    .clk            (clk),
    .rst_n          (rst_n),
    .admit_valid_i  (admit_valid),
    .admit_ready_o  (admit_ready),
    .admit_i        (admit),
    .ring_abort_i   (ring_abort),
    .meta_ar_valid_o(meta_ar_valid),
    .meta_ar_ready_i(meta_ar_ready),
    .meta_ar_o      (meta_ar),
    .meta_r_valid_i (meta_r_valid),
    .meta_r_i       (meta_r),
    .req_valid_o    (req_valid),
    .req_ready_i    (req_ready),
    .req_o          (req)
  );

  // Read tracker and reorder buffer
  ion_rob #(
    .Cfg(Cfg)
  ) u_rob (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid_i   (req_valid),
    .req_ready_o   (req_ready),
    .req_i         (req),
    .row_ar_valid_o(row_ar_valid),
    .row_ar_ready_i(row_ar_ready),
    .row_ar_o      (row_ar),
    .row_r_valid_i (row_r_valid),
    .row_r_i       (row_r),
    .rel_valid_o   (rel_valid),
    .rel_ready_i   (rel_ready),
    .rel_o         (rel),
    .drop_valid_o  (drop_valid),
    .drop_slot_o   (drop_slot)
  );

  // Memory port
  ion_memport #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_memport (
    .clk                (clk),
    .rst_n              (rst_n),
    .mem_req_o          (mem_req_o),
    .mem_rsp_i          (mem_rsp_i),
    .desc_ar_valid_i    (desc_ar_valid),
    .desc_ar_ready_o    (desc_ar_ready),
    .desc_ar_i          (desc_ar),
    .desc_r_valid_o     (desc_r_valid),
    .desc_r_o           (desc_r),
    .meta_ar_valid_i    (meta_ar_valid),
    .meta_ar_ready_o    (meta_ar_ready),
    .meta_ar_i          (meta_ar),
    .meta_r_valid_o     (meta_r_valid),
    .meta_r_o           (meta_r),
    .row_ar_valid_i     (row_ar_valid),
    .row_ar_ready_o     (row_ar_ready),
    .row_ar_i           (row_ar),
    .row_r_valid_o      (row_r_valid),
    .row_r_o            (row_r),
    .wr_aw_valid_i      (wr_aw_valid),
    .wr_aw_ready_o      (wr_aw_ready),
    .wr_aw_i            (wr_aw),
    .wr_w_valid_i       (wr_w_valid),
    .wr_w_ready_o       (wr_w_ready),
    .wr_w_i             (wr_w),
    .wr_busy_o          (wr_busy),
    .wr_err_o           (wr_err),
    .wr_err_clr_valid_i (wr_err_clr_valid),
    .wr_err_clr_job_i   (wr_err_clr_job),
    .cpl_rsp_valid_o    (cpl_rsp_valid),
    .cpl_rsp_job_o      (cpl_rsp_job),
    .cpl_rsp_err_o      (cpl_rsp_err)
  );

  // Dequantizer, or the widening of bf16 beats where the build has no Q8 tables
  if (Cfg.quant) begin : gen_dequant
    ion_dequant #(
      .Cfg(Cfg)
    ) u_dequant (
      .clk        (clk),
      .rst_n      (rst_n),
      .rel_valid_i(rel_valid),
      .rel_ready_o(rel_ready),
      .rel_i      (rel),
      .grp_valid_o(grp_valid),
      .grp_ready_i(grp_ready),
      .grp_o      (grp)
    );
  end else begin : gen_widen
    for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
      assign grp.data[lane*32+:32] = {rel.data[lane*16+:16], 16'h0000};
    end
    assign grp.group = rel.beat;
    assign grp.err   = rel.err;
    assign grp.tok   = rel.tok;
    assign grp_valid = rel_valid;
    assign rel_ready = grp_ready;
  end

  // Accumulator array
  ion_accum #(
    .Cfg(Cfg)
  ) u_accum (
    .clk           (clk),
    .rst_n         (rst_n),
    .grp_valid_i   (grp_valid),
    .grp_ready_o   (grp_ready),
    .grp_i         (grp),
    .bag_valid_o   (bag_valid),
    .bag_ready_i   (bag_ready),
    .bag_o         (bag),
    .bank_free_i   (bank_free),
    .bank_free_id_i(bank_free_id),
    .mrg_rd_en_i   (mrg_rd_en),
    .mrg_rd_bank_i (mrg_rd_bank),
    .mrg_rd_addr_i (mrg_rd_addr),
    .mrg_rd_data_o (mrg_rd_data)
  );

  // Merge and output
  ion_merge #(
    .Cfg(Cfg)
  ) u_merge (
    .clk               (clk),
    .rst_n             (rst_n),
    .bag_valid_i       (bag_valid),
    .bag_ready_o       (bag_ready),
    .bag_i             (bag),
    .bank_free_o       (bank_free),
    .bank_free_id_o    (bank_free_id),
    .mrg_rd_en_o       (mrg_rd_en),
    .mrg_rd_bank_o     (mrg_rd_bank),
    .mrg_rd_addr_o     (mrg_rd_addr),
    .mrg_rd_data_i     (mrg_rd_data),
    .job_table_i       (job_table),
    .wr_aw_valid_o     (wr_aw_valid),
    .wr_aw_ready_i     (wr_aw_ready),
    .wr_aw_o           (wr_aw),
    .wr_w_valid_o      (wr_w_valid),
    .wr_w_ready_i      (wr_w_ready),
    .wr_w_o            (wr_w),
    .wr_busy_i         (wr_busy),
    .wr_err_i          (wr_err),
    .wr_err_clr_valid_o(wr_err_clr_valid),
    .wr_err_clr_job_o  (wr_err_clr_job),
    .cpl_rsp_valid_i   (cpl_rsp_valid),
    .cpl_rsp_job_i     (cpl_rsp_job),
    .cpl_rsp_err_i     (cpl_rsp_err),
    .cpl_valid_o       (cpl_valid),
    .cpl_job_o         (cpl_job),
    .cpl_err_o         (cpl_err)
  );

endmodule
