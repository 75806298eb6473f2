// LUT builder and scanner under test

module tb_pq_lut_dut
  import ion_pq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  pq_beat_t                  rel,
    input  logic                      lut_in_valid,
    output logic                      lut_in_ready,
    input  logic                      scan_in_valid,
    output logic                      lut_done,
    output logic       [LutBanks-1:0] lut_wr_en,
    output pq_lut_wr_t [LutBanks-1:0] lut_wr,
    output logic                      end_lookup,
    output logic                      scored_valid,
    output pq_scored_t                scored,
    output logic                      end_valid,
    output pq_end_t                   end_tok,
    output logic       [         2:0] items_scanned
);

  // Count end tokens as the top level does
  logic rel_end;

  assign rel_end = scan_in_valid && (rel.tag.kind == KindEnd);

  ion_pq_lut_build #(
      .Cfg(IonPqCfg)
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

  ion_pq_scan #(
      .Cfg(IonPqCfg)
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

endmodule
