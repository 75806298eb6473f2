// Control and rings

module ion_ctrl
  import ion_pkg::*;
#(
    parameter ion_cfg_t Cfg        = IonCfgS,
    parameter type      lite_req_t = ion_lite_req_t,
    parameter type      lite_rsp_t = ion_lite_rsp_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  lite_req_t                                reg_req_i,
    output lite_rsp_t                                reg_rsp_o,
    output logic                                     irq_o,
    output logic                                     desc_ar_valid_o,
    input  logic                                     desc_ar_ready_i,
    output ion_rd_req_t                              desc_ar_o,
    input  logic                                     desc_r_valid_i,
    input  ion_rd_rsp_t                              desc_r_i,
    output logic                                     stage_valid_o,
    output ion_stage_t                               stage_o,
    input  logic                                     stage_refused_i,
    output logic                                     commit_valid_o,
    output logic          [      Cfg.num_tables-1:0] commit_mask_o,
    input  logic                                     commit_refused_i,
    input  logic                                     commit_pending_i,
    output logic          [          TableWidth-1:0] tbl_sel_o,
    input  logic          [            GenWidth-1:0] tbl_gen_i,
    input  logic          [                     1:0] tbl_valid_i,
    input  logic                                     tbl_q8_i,
    input  logic                                     event_valid_i,
    input  ion_event_t                               event_i,
    input  logic          [$clog2(EventDepth+1)-1:0] event_count_i,
    output logic                                     event_pop_o,
    output logic                                     lookup_valid_o,
    input  logic                                     lookup_ready_i,
    output logic          [          TableWidth-1:0] lookup_table_o,
    output logic          [            JobWidth-1:0] lookup_slot_o,
    output logic                                     lookup_hold_o,
    input  logic                                     lookup_rsp_valid_i,
    input  ion_tbl_desc_t                            lookup_desc_i,
    input  logic          [            GenWidth-1:0] lookup_gen_i,
    input  logic          [        Cfg.num_jobs-1:0] slot_held_i,
    output logic                                     admit_valid_o,
    input  logic                                     admit_ready_i,
    output ion_admit_t                               admit_o,
    output logic          [       Cfg.num_rings-1:0] ring_abort_o,
    output ion_job_t                                 job_table_o       [Cfg.num_jobs],
    input  logic                                     cpl_valid_i,
    input  logic          [            JobWidth-1:0] cpl_job_i,
    input  logic                                     cpl_err_i
);

  localparam int unsigned Rings = Cfg.num_rings;
  localparam int unsigned JobCountWidth = $clog2(Cfg.num_jobs + 1);

  // Ring configuration
  logic     [    AddrWidth-1:0] ring_desc_base [Rings];
  logic     [              3:0] ring_size      [Rings];
  logic     [    AddrWidth-1:0] ring_cpl_base  [Rings];
  logic     [     SeqWidth-1:0] ring_prod      [Rings];
  logic     [              3:0] ring_weight    [Rings];
  logic     [        Rings-1:0] ring_fetch_en;
  logic     [        Rings-1:0] ring_reset;

  // Ring state
  logic     [     SeqWidth-1:0] ring_cons      [Rings];
  logic     [     SeqWidth-1:0] ring_cpl_idx   [Rings];
  logic     [        Rings-1:0] ring_fetching;
  logic     [        Rings-1:0] ring_running;
  logic     [        Rings-1:0] ring_idle;
  logic     [        Rings-1:0] desc_err;
  logic     [        Rings-1:0] cpl_done;
  logic     [        Rings-1:0] cpl_err;
  logic     [JobCountWidth-1:0] jobs_in_flight;

  // Descriptor queue head
  logic                         head_valid;
  logic                         head_ready;
  ion_job_t                     head;

  // A ring is idle with no fetch outstanding, nothing queued and no job uncompleted
  assign ring_idle = ~ring_fetching & ~ring_running;

  // Register file
  ion_ctrl_regs #(
      .Cfg       (Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .irq_o           (irq_o),
      .stage_valid_o   (stage_valid_o),
      .stage_o         (stage_o),
      .stage_refused_i (stage_refused_i),
      .commit_valid_o  (commit_valid_o),
      .commit_mask_o   (commit_mask_o),
      .commit_refused_i(commit_refused_i),
      .commit_pending_i(commit_pending_i),
      .tbl_sel_o       (tbl_sel_o),
      .tbl_gen_i       (tbl_gen_i),
      .tbl_valid_i     (tbl_valid_i),
      .tbl_q8_i        (tbl_q8_i),
      .event_valid_i   (event_valid_i),
      .event_i         (event_i),
      .event_count_i   (event_count_i),
      .event_pop_o     (event_pop_o),
      .ring_desc_base_o(ring_desc_base),
      .ring_size_o     (ring_size),
      .ring_cpl_base_o (ring_cpl_base),
      .ring_prod_o     (ring_prod),
      .ring_weight_o   (ring_weight),
      .ring_fetch_en_o (ring_fetch_en),
      .ring_abort_o    (ring_abort_o),
      .ring_reset_o    (ring_reset),
      .ring_cons_i     (ring_cons),
      .ring_cpl_idx_i  (ring_cpl_idx),
      .ring_idle_i     (ring_idle),
      .desc_err_i      (desc_err),
      .cpl_done_i      (cpl_done),
      .cpl_err_i       (cpl_err),
      .jobs_in_flight_i(jobs_in_flight)
  );

  // Weighted round robin and descriptor fetch
  ion_ctrl_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_desc_base_i(ring_desc_base),
      .ring_size_i     (ring_size),
      .ring_cpl_base_i (ring_cpl_base),
      .ring_prod_i     (ring_prod),
      .ring_weight_i   (ring_weight),
      .ring_fetch_en_i (ring_fetch_en),
      .ring_reset_i    (ring_reset),
      .ring_cons_o     (ring_cons),
      .ring_busy_o     (ring_fetching),
      .desc_err_o      (desc_err),
      .desc_ar_valid_o (desc_ar_valid_o),
      .desc_ar_ready_i (desc_ar_ready_i),
      .desc_ar_o       (desc_ar_o),
      .desc_r_valid_i  (desc_r_valid_i),
      .desc_r_i        (desc_r_i),
      .head_valid_o    (head_valid),
      .head_ready_i    (head_ready),
      .head_o          (head)
  );

  // Admission, job table and completion
  ion_ctrl_admit #(
      .Cfg(Cfg)
  ) u_admit (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_valid_i      (head_valid),
      .head_ready_o      (head_ready),
      .head_i            (head),
      .ring_abort_i      (ring_abort_o),
      .ring_reset_i      (ring_reset),
      .lookup_valid_o    (lookup_valid_o),
      .lookup_ready_i    (lookup_ready_i),
      .lookup_table_o    (lookup_table_o),
      .lookup_slot_o     (lookup_slot_o),
      .lookup_hold_o     (lookup_hold_o),
      .lookup_rsp_valid_i(lookup_rsp_valid_i),
      .lookup_desc_i     (lookup_desc_i),
      .lookup_gen_i      (lookup_gen_i),
      .slot_held_i       (slot_held_i),
      .admit_valid_o     (admit_valid_o),
      .admit_ready_i     (admit_ready_i),
      .admit_o           (admit_o),
      .job_table_o       (job_table_o),
      .cpl_valid_i       (cpl_valid_i),
      .cpl_job_i         (cpl_job_i),
      .cpl_err_i         (cpl_err_i),
      .ring_cpl_idx_o    (ring_cpl_idx),
      .ring_busy_o       (ring_running),
      .cpl_done_o        (cpl_done),
      .cpl_err_o         (cpl_err),
      .jobs_in_flight_o  (jobs_in_flight)
  );

  // Assertions
  ion_ctrl_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !desc_ar_valid_o && !stage_valid_o && !commit_valid_o && !event_pop_o &&
               !lookup_valid_o && !admit_valid_o)
  else $error("ion_ctrl: valid output high in reset");

  ion_ctrl_idle_rebase :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_reset & ~ring_idle) == '0)
  else $error("ion_ctrl: rebase accepted on a ring that is not idle");

endmodule
