// PQ top-k list cell

module ion_pq_topk_cell #(
    parameter int unsigned OrderWidth = 62,
    parameter type         payload_t  = logic
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      shift,
    input  logic                      in_valid,
    input  logic     [OrderWidth-1:0] in_order,
    input  payload_t                  in_payload,
    input  logic                      next_valid,
    input  logic     [OrderWidth-1:0] next_order,
    input  payload_t                  next_payload,
    output logic                      entry_valid,
    output logic     [OrderWidth-1:0] entry_order,
    output payload_t                  entry_payload,
    output logic                      pass_valid,
    output logic     [OrderWidth-1:0] pass_order,
    output payload_t                  pass_payload
);

  // Register bits per copy of the select
  localparam int unsigned GroupBits = 16;
  localparam int unsigned Groups = (OrderWidth + GroupBits - 1) / GroupBits;

  logic                      entry_valid_q;
  logic     [OrderWidth-1:0] entry_order_q;
  payload_t                  entry_payload_q;
  logic                      pass_valid_q;
  logic     [OrderWidth-1:0] pass_order_q;
  payload_t                  pass_payload_q;
  logic     [OrderWidth-1:0] entry_order_next;
  logic     [OrderWidth-1:0] pass_order_next;

  // Compare the arriving candidate with the held entry
  (* keep *) logic ahead;

  assign ahead = in_order < entry_order_q;

  // Copy the select for each group of register bits
  // One select net would drive some 130 multiplexers and miss the clock until
  // layout buffers it, so each group of 16 entry bits and each group of 16
  // passed bits takes its own copy, which synthesis keeps apart. The copies
  // start behind the one compare. An empty cell holds no meaningful order,
  // so every candidate is better.
  (* dont_touch *) logic [Groups:0] take_copy;
  (* dont_touch *) logic [Groups:0] better_copy;

  assign take_copy   = {(Groups + 1) {in_valid && (!entry_valid_q || ahead)}};
  assign better_copy = {(Groups + 1) {!entry_valid_q || ahead}};

  // Valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
      pass_valid_q  <= 1'b0;
    end else if (clear) begin
      entry_valid_q <= 1'b0;
      pass_valid_q  <= 1'b0;
    end else if (shift) begin
      entry_valid_q <= next_valid;
      pass_valid_q  <= 1'b0;
    end else begin
      if (take_copy[Groups]) begin
        entry_valid_q <= 1'b1;
      end
      pass_valid_q <= in_valid && (!better_copy[Groups] || entry_valid_q);
    end
  end

  // Keep the better of the two, pass the other on
  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned offset = 0; offset < GroupBits; offset++) begin
        if (group * GroupBits + offset < OrderWidth) begin
          entry_order_next[group*GroupBits+offset] =
              shift ? next_order[group*GroupBits+offset] :
              take_copy[group] ? in_order[group*GroupBits+offset] :
              entry_order_q[group*GroupBits+offset];
          pass_order_next[group*GroupBits+offset] = better_copy[group] ?
              entry_order_q[group*GroupBits+offset] : in_order[group*GroupBits+offset];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    entry_order_q <= entry_order_next;
    if (shift) begin
      entry_payload_q <= next_payload;
    end else if (take_copy[Groups]) begin
      entry_payload_q <= in_payload;
    end
    if (in_valid) begin
      pass_order_q   <= pass_order_next;
      pass_payload_q <= better_copy[Groups] ? entry_payload_q : in_payload;
    end
  end

  assign entry_valid   = entry_valid_q;
  assign entry_order   = entry_order_q;
  assign entry_payload = entry_payload_q;
  assign pass_valid    = pass_valid_q;
  assign pass_order    = pass_order_q;
  assign pass_payload  = pass_payload_q;

  // Assertions
`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_pq_topk_cell_one_control :
  assert property (!(clear && shift))
  else $error("ion_pq_topk_cell: clear and shift in one cycle");

  // What a cell passes on never ranks ahead of what it keeps
  ion_pq_topk_cell_pass_worse :
  assert property (pass_valid_q |-> entry_valid_q && entry_order_q <= pass_order_q)
  else $error("ion_pq_topk_cell: passed candidate ranks ahead of the held entry");

  ion_pq_topk_cell_clear :
  assert property (clear |=> !entry_valid_q && !pass_valid_q)
  else $error("ion_pq_topk_cell: entry left after a clear");
`endif

endmodule
