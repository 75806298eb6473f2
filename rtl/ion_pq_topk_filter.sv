// PQ top-k threshold filter

module ion_pq_topk_filter
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        scored_valid,
    input  pq_scored_t                                  scored,
    input  logic                                        end_valid,
    input  pq_end_t                                     end_tok,
    input  logic                                        threshold_valid,
    input  logic       [ SlotWidth-1:0]                 threshold_slot,
    input  logic       [OrderWidth-1:0]                 threshold_order,
    output logic       [ ItemSlots-1:0]                 push,
    output logic       [ ItemSlots-1:0][OrderWidth-1:0] push_order,
    output logic       [ ItemSlots-1:0]                 push_sign,
    output logic       [ SlotWidth-1:0]                 push_slot,
    output logic       [ ItemSlots-1:0]                 drop,
    output logic                                        beat_valid,
    output logic       [    KWidth-1:0]                 beat_k,
    output logic                                        token_valid,
    output pq_end_t                                     token
);

  localparam int unsigned ScoreWidth = 32;
  localparam logic [ScoreWidth-1:0] NanOrder = '1;
  localparam logic [ScoreWidth-1:0] SignBit = 32'h8000_0000;

  logic                                    beat_valid_q;
  logic    [ItemSlots-1:0]                 live_q;
  logic    [ItemSlots-1:0]                 valid_q;
  logic    [ItemSlots-1:0][OrderWidth-1:0] order_q;
  logic    [ItemSlots-1:0]                 sign_q;
  logic    [SlotWidth-1:0]                 slot_q;
  logic    [   KWidth-1:0]                 k_q;
  logic                                    token_valid_q;
  pq_end_t                                 token_q;
  logic    [ItemSlots-1:0][OrderWidth-1:0] order_next;
  logic    [ItemSlots-1:0]                 better_q;
  logic                                    threshold_applies_q;

  // Map a score to an unsigned integer that ranks as the metric does
  // Zero of either sign maps to one value and every NaN to the largest, so
  // the integer order is the ranking with smaller first.
  function automatic logic [ScoreWidth-1:0] score_order(input logic [ScoreWidth-1:0] score,
                                                        input pq_metric_e metric);
    logic [ScoreWidth-1:0] ranked;
    if (score[30:23] == '1 && score[22:0] != '0) begin
      return NanOrder;
    end
    if (score[30:0] == '0) begin
      ranked = '0;
    end else begin
      ranked = {score[31] ^ (metric == MetricIp), score[30:0]};
    end
    return ranked[31] ? ~ranked : (ranked | SignBit);
  endfunction

  // Form the order keys
  always_comb begin
    for (int unsigned item = 0; item < ItemSlots; item++) begin
      order_next[item] = {
        score_order(scored.cand[item].score, scored.shape.metric),
        scored.cand[item].seg,
        scored.cand[item].pos
      };
    end
  end

  // Register the beat with its order keys
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q  <= 1'b0;
      live_q        <= '0;
      valid_q       <= '0;
      token_valid_q <= 1'b0;
    end else begin
      beat_valid_q  <= scored_valid;
      live_q        <= scored_valid ? scored.live : '0;
      valid_q       <= scored_valid ? (scored.valid & scored.live) : '0;
      token_valid_q <= end_valid;
    end
  end

  // Compare with the worst entry of this job's full list
  // The keys are compared as they are registered, so that the queues' wide
  // write enables start from registers. The threshold already lags the list
  // by two cycles, so the decision lags it by three. The worst entry only
  // improves within a job, so a stale value lets more through, never fewer.
  always_ff @(posedge clk) begin
    if (scored_valid) begin
      for (int unsigned item = 0; item < ItemSlots; item++) begin
        order_q[item]  <= order_next[item];
        better_q[item] <= order_next[item] < threshold_order;
        sign_q[item]   <= scored.cand[item].score[31];
      end
      threshold_applies_q <= threshold_valid && (threshold_slot == scored.slot);
      slot_q              <= scored.slot;
      k_q                 <= scored.shape.k;
    end
    if (end_valid) begin
      token_q <= end_tok;
    end
  end

  // Push what passes, drop the rest
  for (genvar item = 0; item < ItemSlots; item++) begin : gen_item
    assign push[item] = valid_q[item] && (!threshold_applies_q || better_q[item]);
    assign drop[item] = live_q[item] && !push[item];
  end

  assign push_order  = order_q;
  assign push_sign   = sign_q;
  assign push_slot   = slot_q;
  assign beat_valid  = beat_valid_q;
  assign beat_k      = k_q;
  assign token_valid = token_valid_q;
  assign token       = token_q;

  // Assertions
  if (Cfg.item_slots != ItemSlots) begin : gen_item_slots_check
    $error("ion_pq_topk_filter: the configuration's item slots differ from the package's");
  end

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // The scanner sends one beat or one end token a cycle
  ion_pq_topk_filter_one_input :
  assert property (!(scored_valid && end_valid))
  else $error("ion_pq_topk_filter: beat and end token in one cycle");

  ion_pq_topk_filter_valid_live :
  assert property (scored_valid |-> (scored.valid & ~scored.live) == '0)
  else $error("ion_pq_topk_filter: valid item in a slot that is not live");

  // A result keeps only the sign of a NaN, so every NaN must be the adder's canonical one
  for (genvar item = 0; item < ItemSlots; item++) begin : gen_input_checks
    ion_pq_topk_filter_canonical_nan :
    assert property (scored_valid && scored.valid[item]
      && scored.cand[item].score[30:23] == '1 && scored.cand[item].score[22:0] != '0
      |-> scored.cand[item].score[30:0] == Fp32CanonNan[30:0])
    else
      $error("ion_pq_topk_filter: score 0x%08h is not the canonical NaN", scored.cand[item].score);
  end

  ion_pq_topk_filter_k_range :
  assert property (scored_valid |-> scored.shape.k != '0 && 32'(scored.shape.k) <= Cfg.list_cells)
  else $error("ion_pq_topk_filter: k of %0d", scored.shape.k);
`endif

endmodule
