// PQ top-k list

module ion_pq_topk
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          scored_valid,
    input  pq_scored_t                    scored,
    input  logic                          end_valid,
    input  pq_end_t                       end_tok,
    output logic       [ItemSlots-1:0][1:0] credit_return,
    output logic                          result_valid,
    input  logic                          result_ready,
    output pq_result_t                    result,
    output logic                          done_valid,
    input  logic                          done_ready,
    output pq_done_t                      done,
    output logic                          inserted
);

endmodule
