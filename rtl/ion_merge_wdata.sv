// Merge write data

module ion_merge_wdata
  import ion_pkg::*;
  import ion_merge_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           burst_valid_i,
    output logic                           burst_ready_o,
    input  ion_burst_t                     burst_i,
    input  logic                           res_valid_i,
    input  logic         [ResultWidth-1:0] res_i,
    output logic                           res_pop_o,
    output logic                           wr_w_valid_o,
    input  logic                           wr_w_ready_i,
    output ion_wr_beat_t                   wr_w_o
);

  // Fill levels and side outputs that nothing uses stay unconnected
  /* verilator lint_off PINCONNECTEMPTY */

  typedef logic [BurstLenWidth-1:0] len_t;
  typedef logic [DataWidth-1:0] beat_t;

  localparam int unsigned Fp32PerBeat = DataWidth / 32;
  localparam int unsigned Bf16PerBeat = DataWidth / 16;

  if (Cfg.data_width != DataWidth || ResultWidth != 2 * DataWidth ||
      Bf16PerBeat != Lanes) begin : gen_cfg_check
    $error("ion_merge_wdata: a result must fill two binary32 beats or one bfloat16 beat");
  end

  // Round to bfloat16, nearest even, with the canonical NaN
  function automatic logic [15:0] to_bf16(logic [31:0] value);
    if ((value[30:23] == 8'hFF) && (value[22:0] != '0)) begin
      return Bf16CanonNan;
    end
    // Only a NaN could carry out of bit 31
    return 16'((value + 32'h7FFF + 32'(value[16])) >> 16);
  endfunction

  // Bursts in AW order
  logic       burst_valid;
  logic       burst_pop;
  ion_burst_t burst;

  ion_fifo #(
      .data_t(ion_burst_t),
      .Depth (BurstDepth)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_valid_i),
      .in_ready (burst_ready_o),
      .in_data  (burst_i),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst),
      .count    ()
  );

  // Form the next beat
  len_t  beat_count;
  logic  upper_half;
  logic  merged;
  logic  beat_ready;
  logic  beat_last;
  logic  load;
  beat_t beat_data;

  assign merged = (burst.src == SrcMerged);
  assign beat_ready = burst_valid && (!merged || res_valid_i);
  assign beat_last = (beat_count == burst.len - len_t'(1));
  assign load = beat_ready && (!wr_w_valid_o || wr_w_ready_i);
  assign burst_pop = load && beat_last;
  assign res_pop_o = load && merged && ((burst.fmt == FmtBf16) || upper_half);

  always_comb begin
    beat_data = '0;
    case (burst.src)
      SrcMerged: begin
        if (burst.fmt == FmtBf16) begin
          for (int unsigned element = 0; element < Bf16PerBeat; element++) begin
            beat_data[element*16+:16] = to_bf16(res_i[element*32+:32]);
          end
        end else begin
          beat_data = upper_half ? res_i[DataWidth+:DataWidth] : res_i[0+:DataWidth];
        end
      end
      SrcNan: begin
        if (burst.fmt == FmtBf16) begin
          beat_data = {Bf16PerBeat{Bf16CanonNan}};
        end else begin
          beat_data = {Fp32PerBeat{Fp32CanonNan}};
        end
      end
      SrcCpl:  beat_data = DataWidth'(burst.record);
      default: beat_data = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count   <= '0;
      upper_half   <= 1'b0;
      wr_w_valid_o <= 1'b0;
      wr_w_o       <= '0;
    end else begin
      if (!wr_w_valid_o || wr_w_ready_i) begin
        wr_w_valid_o <= beat_ready;
      end
      if (load) begin
        wr_w_o.data <= beat_data;
        wr_w_o.last <= beat_last;
        beat_count  <= beat_last ? '0 : beat_count + len_t'(1);
        if (merged && (burst.fmt == FmtFp32)) begin
          upper_half <= !upper_half;
        end
      end
    end
  end

  // Assertions
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_merge_wdata_w_stable :
  assert property (wr_w_valid_o && !wr_w_ready_i |=> wr_w_valid_o && $stable(wr_w_o))
  else $error("ion_merge_wdata: W beat changed while stalled");

  ion_merge_wdata_burst_len :
  assert property (burst_valid |-> (burst.len != '0) && (burst.len <= len_t'(MaxBurstBeats)))
  else $error("ion_merge_wdata: burst of %0d beats", burst.len);

  // A completion may sit between two bursts of one row, but a row starts on a whole result
  ion_merge_wdata_half_at_row :
  assert property (burst_valid && burst.row_first && (beat_count == '0) |-> !upper_half)
  else $error("ion_merge_wdata: binary32 row started on half a result");

endmodule
