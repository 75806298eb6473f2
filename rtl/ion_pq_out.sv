// PQ output

module ion_pq_out
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          slot_open_valid,
    input  pq_slot_open_t                 slot_open,
    input  logic                          seg_rule_valid,
    input  pq_seg_rule_t                  seg_rule,
    output logic                          slot_free_valid,
    output logic          [SlotWidth-1:0] slot_free,
    input  logic                          result_valid,
    output logic                          result_ready,
    input  pq_result_t                    result,
    input  logic                          done_valid,
    output logic                          done_ready,
    input  pq_done_t                      done,
    output logic                          id_ar_valid,
    input  logic                          id_ar_ready,
    output pq_rd_req_t                    id_ar,
    input  logic                          id_r_valid,
    input  pq_rd_rsp_t                    id_r,
    output logic                          wr_aw_valid,
    input  logic                          wr_aw_ready,
    output pq_wr_req_t                    wr_aw,
    output logic                          wr_w_valid,
    input  logic                          wr_w_ready,
    output pq_wr_beat_t                   wr_w,
    input  logic                          wr_b_valid,
    input  pq_wr_rsp_t                    wr_b,
    output logic                          cpl_valid,
    output pq_cpl_t                       cpl
);

endmodule
