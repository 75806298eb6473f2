// Control unit testbench signals

interface tb_ctrl_if (
    input logic clk
);
  import ion_pkg::*;

  logic                                     rst_n;
  ion_lite_req_t                            reg_req;
  ion_lite_rsp_t                            reg_rsp;
  logic                                     irq;
  logic                                     desc_ar_valid;
  logic                                     desc_ar_ready;
  ion_rd_req_t                              desc_ar;
  logic                                     desc_r_valid;
  ion_rd_rsp_t                              desc_r;
  logic                                     stage_valid;
  ion_stage_t                               stage;
  logic                                     stage_refused;
  logic                                     commit_valid;
  logic          [           NumTables-1:0] commit_mask;
  logic                                     commit_refused;
  logic                                     commit_pending;
  logic          [          TableWidth-1:0] tbl_sel;
  logic          [            GenWidth-1:0] tbl_gen;
  logic          [                     1:0] tbl_valid;
  logic                                     tbl_q8;
  logic                                     event_valid;
  ion_event_t                               event_head;
  logic          [$clog2(EventDepth+1)-1:0] event_count;
  logic                                     event_pop;
  logic                                     lookup_valid;
  logic                                     lookup_ready;
  logic          [          TableWidth-1:0] lookup_table;
  logic          [            JobWidth-1:0] lookup_slot;
  logic                                     lookup_hold;
  logic                                     lookup_rsp_valid;
  ion_tbl_desc_t                            lookup_desc;
  logic          [            GenWidth-1:0] lookup_gen;
  logic          [             NumJobs-1:0] slot_held;
  logic                                     admit_valid;
  logic                                     admit_ready;
  ion_admit_t                               admit;
  logic          [            NumRings-1:0] ring_abort;
  ion_job_t                                 job_table        [NumJobs];
  logic                                     cpl_valid;
  logic          [            JobWidth-1:0] cpl_job;
  logic                                     cpl_err;
endinterface
