// PQ lookup table builder

module ion_pq_lut_build
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    output logic                         in_ready,
    input  pq_beat_t                     in_beat,
    input  logic                         rel_end,
    input  logic                         end_lookup,
    output logic       [LutBanks-1:0]    lut_wr_en,
    output pq_lut_wr_t [LutBanks-1:0]    lut_wr,
    output logic                         lut_done
);

endmodule
