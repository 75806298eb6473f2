// PQ retrieval engine top level

module ion_pq_top
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg        = IonPqCfg,
    parameter type         axi_req_t  = pq_axi_req_t,
    parameter type         axi_rsp_t  = pq_axi_rsp_t,
    parameter type         lite_req_t = pq_lite_req_t,
    parameter type         lite_rsp_t = pq_lite_rsp_t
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
  logic       desc_ar_valid;
  logic       desc_ar_ready;
  pq_rd_req_t desc_ar;
  logic       desc_r_valid;
  pq_rd_rsp_t desc_r;

  // Segment-table reads
  logic       seg_ar_valid;
  logic       seg_ar_ready;
  pq_rd_req_t seg_ar;
  logic       seg_r_valid;
  pq_rd_rsp_t seg_r;

  // Data reads
  logic       data_ar_valid;
  logic       data_ar_ready;
  pq_rd_req_t data_ar;
  logic       data_r_valid;
  pq_rd_rsp_t data_r;

  // Identifier reads
  logic       id_ar_valid;
  logic       id_ar_ready;
  pq_rd_req_t id_ar;
  logic       id_r_valid;
  pq_rd_rsp_t id_r;

  // Result and completion writes
  logic        wr_aw_valid;
  logic        wr_aw_ready;
  pq_wr_req_t  wr_aw;
  logic        wr_w_valid;
  logic        wr_w_ready;
  pq_wr_beat_t wr_w;
  logic        wr_b_valid;
  pq_wr_rsp_t  wr_b;

  // Jobs and slots
  logic                 job_valid;
  logic                 job_ready;
  pq_job_t              job;
  logic                 abort;
  logic                 slot_open_valid;
  pq_slot_open_t        slot_open;
  logic                 seg_rule_valid;
  pq_seg_rule_t         seg_rule;
  logic                 slot_free_valid;
  logic [SlotWidth-1:0] slot_free;
  logic                 cpl_valid;
  pq_cpl_t              cpl;

  // Release stream and interlocks
  pq_beat_t                   rel;
  logic                       lut_in_valid;
  logic                       lut_in_ready;
  logic                       scan_in_valid;
  logic                       rel_end;
  logic                       lut_done;
  logic                       end_lookup;
  logic [ItemSlots-1:0][1:0]  credit_return;

  // LUT writes
  logic       [LutBanks-1:0] lut_wr_en;
  pq_lut_wr_t [LutBanks-1:0] lut_wr;

  // Scores and results
  logic       scored_valid;
  pq_scored_t scored;
  logic       end_valid;
  pq_end_t    end_tok;
  logic       result_valid;
  logic       result_ready;
  pq_result_t result;
  logic       done_valid;
  logic       done_ready;
  pq_done_t   done;

  // Counter events
  logic [2:0] items_scanned;
  logic       inserted;

  // Control and ring
  ion_pq_ctrl #(
      .Cfg       (Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .desc_ar_valid(desc_ar_valid),
      .desc_ar_ready(desc_ar_ready),
      .desc_ar      (desc_ar),
      .desc_r_valid (desc_r_valid),
      .desc_r       (desc_r),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .abort        (abort),
      .cpl_valid    (cpl_valid),
      .cpl          (cpl),
      .items_scanned(items_scanned),
      .inserted     (inserted),
      .irq_o        (irq_o)
  );

  // Reader
  ion_pq_reader #(
      .Cfg(Cfg)
  ) u_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .abort          (abort),
      .slot_open_valid(slot_open_valid),
      .slot_open      (slot_open),
      .seg_rule_valid (seg_rule_valid),
      .seg_rule       (seg_rule),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free),
      .seg_ar_valid   (seg_ar_valid),
      .seg_ar_ready   (seg_ar_ready),
      .seg_ar         (seg_ar),
      .seg_r_valid    (seg_r_valid),
      .seg_r          (seg_r),
      .data_ar_valid  (data_ar_valid),
      .data_ar_ready  (data_ar_ready),
      .data_ar        (data_ar),
      .data_r_valid   (data_r_valid),
      .data_r         (data_r),
      .rel            (rel),
      .lut_in_valid   (lut_in_valid),
      .lut_in_ready   (lut_in_ready),
      .scan_in_valid  (scan_in_valid),
      .lut_done       (lut_done),
      .credit_return  (credit_return)
  );

  // End tokens leaving the reader
  assign rel_end = scan_in_valid && (rel.tag.kind == KindEnd);

  // LUT builder
  ion_pq_lut_build #(
      .Cfg(Cfg)
  ) u_lut_build (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lut_in_valid),
      .in_ready  (lut_in_ready),
      .in_beat   (rel),
      .rel_end   (rel_end),
      .end_lookup(end_lookup),
      .lut_wr_en (lut_wr_en),
      .lut_wr    (lut_wr),
      .lut_done  (lut_done)
  );

  // Scanner
  ion_pq_scan #(
      .Cfg(Cfg)
  ) u_scan (
      .clk          (clk),
      .rst_n        (rst_n),
      .lut_wr_en    (lut_wr_en),
      .lut_wr       (lut_wr),
      .in_valid     (scan_in_valid),
      .in_beat      (rel),
      .end_lookup   (end_lookup),
      .scored_valid (scored_valid),
      .scored       (scored),
      .end_valid    (end_valid),
      .end_tok      (end_tok),
      .items_scanned(items_scanned)
  );

  // Top-k list
  ion_pq_topk #(
      .Cfg(Cfg)
  ) u_topk (
      .clk          (clk),
      .rst_n        (rst_n),
      .scored_valid (scored_valid),
      .scored       (scored),
      .end_valid    (end_valid),
      .end_tok      (end_tok),
      .credit_return(credit_return),
      .result_valid (result_valid),
      .result_ready (result_ready),
      .result       (result),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done         (done),
      .inserted     (inserted)
  );

  // Output
  ion_pq_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_open_valid(slot_open_valid),
      .slot_open      (slot_open),
      .seg_rule_valid (seg_rule_valid),
      .seg_rule       (seg_rule),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free),
      .result_valid   (result_valid),
      .result_ready   (result_ready),
      .result         (result),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done           (done),
      .id_ar_valid    (id_ar_valid),
      .id_ar_ready    (id_ar_ready),
      .id_ar          (id_ar),
      .id_r_valid     (id_r_valid),
      .id_r           (id_r),
      .wr_aw_valid    (wr_aw_valid),
      .wr_aw_ready    (wr_aw_ready),
      .wr_aw          (wr_aw),
      .wr_w_valid     (wr_w_valid),
      .wr_w_ready     (wr_w_ready),
      .wr_w           (wr_w),
      .wr_b_valid     (wr_b_valid),
      .wr_b           (wr_b),
      .cpl_valid      (cpl_valid),
      .cpl            (cpl)
  );

  // Memory port
  ion_pq_memport #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_memport (
      .clk          (clk),
      .rst_n        (rst_n),
      .mem_req_o    (mem_req_o),
      .mem_rsp_i    (mem_rsp_i),
      .desc_ar_valid(desc_ar_valid),
      .desc_ar_ready(desc_ar_ready),
      .desc_ar      (desc_ar),
      .desc_r_valid (desc_r_valid),
      .desc_r       (desc_r),
      .seg_ar_valid (seg_ar_valid),
      .seg_ar_ready (seg_ar_ready),
      .seg_ar       (seg_ar),
      .seg_r_valid  (seg_r_valid),
      .seg_r        (seg_r),
      .data_ar_valid(data_ar_valid),
      .data_ar_ready(data_ar_ready),
      .data_ar      (data_ar),
      .data_r_valid (data_r_valid),
      .data_r       (data_r),
      .id_ar_valid  (id_ar_valid),
      .id_ar_ready  (id_ar_ready),
      .id_ar        (id_ar),
      .id_r_valid   (id_r_valid),
      .id_r         (id_r),
      .wr_aw_valid  (wr_aw_valid),
      .wr_aw_ready  (wr_aw_ready),
      .wr_aw        (wr_aw),
      .wr_w_valid   (wr_w_valid),
      .wr_w_ready   (wr_w_ready),
      .wr_w         (wr_w),
      .wr_b_valid   (wr_b_valid),
      .wr_b         (wr_b)
  );

endmodule
