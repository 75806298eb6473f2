// PQ scanner

module ion_pq_scan
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic       [LutBanks-1:0] lut_wr_en,
    input  pq_lut_wr_t [LutBanks-1:0] lut_wr,
    input  logic                      in_valid,
    input  pq_beat_t                  in_beat,
    output logic                      end_lookup,
    output logic                      scored_valid,
    output pq_scored_t                scored,
    output logic                      end_valid,
    output pq_end_t                   end_tok,
    output logic       [2:0]          items_scanned
);

endmodule
