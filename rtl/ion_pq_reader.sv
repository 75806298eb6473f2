// PQ reader

module ion_pq_reader
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           job_valid,
    output logic                           job_ready,
    input  pq_job_t                        job,
    input  logic                           abort,
    output logic                           slot_open_valid,
    output pq_slot_open_t                  slot_open,
    output logic                           seg_rule_valid,
    output pq_seg_rule_t                   seg_rule,
    input  logic                           slot_free_valid,
    input  logic          [SlotWidth-1:0]  slot_free,
    output logic                           seg_ar_valid,
    input  logic                           seg_ar_ready,
    output pq_rd_req_t                     seg_ar,
    input  logic                           seg_r_valid,
    input  pq_rd_rsp_t                     seg_r,
    output logic                           data_ar_valid,
    input  logic                           data_ar_ready,
    output pq_rd_req_t                     data_ar,
    input  logic                           data_r_valid,
    input  pq_rd_rsp_t                     data_r,
    output pq_beat_t                       rel,
    output logic                           lut_in_valid,
    input  logic                           lut_in_ready,
    output logic                           scan_in_valid,
    input  logic                           lut_done,
    input  logic [ItemSlots-1:0][1:0]      credit_return
);

endmodule
