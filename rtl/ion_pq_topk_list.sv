// PQ top-k sorted list

module ion_pq_topk_list
  import ion_pq_pkg::*;
#(
    parameter int unsigned Cells     = ListCells,
    parameter int unsigned OrderWidth = ion_pq_pkg::OrderWidth,
    parameter type         payload_t = logic
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      shift,
    input  logic                      in_valid,
    input  logic     [OrderWidth-1:0] in_order,
    input  payload_t                  in_payload,
    input  logic     [    KWidth-1:0] k,
    output logic                      head_valid,
    output logic     [OrderWidth-1:0] head_order,
    output payload_t                  head_payload,
    output logic                      worst_valid,
    output logic     [OrderWidth-1:0] worst_order
);

  logic     [     Cells-1:0]                 entry_valid;
  logic     [     Cells-1:0][OrderWidth-1:0] entry_order;
  payload_t [     Cells-1:0]                 entry_payload;

  // What the last cell passes on leaves the list
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [     Cells-1:0]                 pass_valid;
  logic     [     Cells-1:0][OrderWidth-1:0] pass_order;
  payload_t [     Cells-1:0]                 pass_payload;
  /* verilator lint_on UNUSEDSIGNAL */

  logic     [     Cells-1:0]                 worst_select_q;
  logic                                      worst_valid_q;
  logic     [OrderWidth-1:0]                 worst_order_q;
  logic     [OrderWidth-1:0]                 worst_selected;

  // Chain of cells
  // Cell 0 takes the new candidate, every other cell what its neighbour
  // passes on, and a shift moves every entry one cell toward cell 0.
  for (genvar index = 0; index < Cells; index++) begin : gen_cell
    logic                      cell_in_valid;
    logic     [OrderWidth-1:0] cell_in_order;
    payload_t                  cell_in_payload;
    logic                      cell_next_valid;
    logic     [OrderWidth-1:0] cell_next_order;
    payload_t                  cell_next_payload;

    if (index == 0) begin : gen_first
      assign cell_in_valid   = in_valid;
      assign cell_in_order   = in_order;
      assign cell_in_payload = in_payload;
    end else begin : gen_inner
      assign cell_in_valid   = pass_valid[index-1];
      assign cell_in_order   = pass_order[index-1];
      assign cell_in_payload = pass_payload[index-1];
    end

    if (index == Cells - 1) begin : gen_last
      assign cell_next_valid   = 1'b0;
      assign cell_next_order   = entry_order[index];
      assign cell_next_payload = entry_payload[index];
    end else begin : gen_next
      assign cell_next_valid   = entry_valid[index+1];
      assign cell_next_order   = entry_order[index+1];
      assign cell_next_payload = entry_payload[index+1];
    end

    ion_pq_topk_cell #(
        .OrderWidth(OrderWidth),
        .payload_t (payload_t)
    ) u_cell (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (clear),
        .shift        (shift),
        .in_valid     (cell_in_valid),
        .in_order     (cell_in_order),
        .in_payload   (cell_in_payload),
        .next_valid   (cell_next_valid),
        .next_order   (cell_next_order),
        .next_payload (cell_next_payload),
        .entry_valid  (entry_valid[index]),
        .entry_order  (entry_order[index]),
        .entry_payload(entry_payload[index]),
        .pass_valid   (pass_valid[index]),
        .pass_order   (pass_order[index]),
        .pass_payload (pass_payload[index])
    );
  end

  // Entry of index 0, the best
  assign head_valid   = entry_valid[0];
  assign head_order   = entry_order[0];
  assign head_payload = entry_payload[0];

  // Decode the k-th index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_select_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Cells; index++) begin
        worst_select_q[index] <= (32'(k) == index + 1);
      end
    end
  end

  // Register the k-th entry
  // The select is one-hot, so an AND-OR tree stands in for a wide multiplexer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_valid_q <= 1'b0;
    end else begin
      worst_valid_q <= |(worst_select_q & entry_valid);
    end
  end

  always_comb begin
    worst_selected = '0;
    for (int unsigned index = 0; index < Cells; index++) begin
      worst_selected |= entry_order[index] & {OrderWidth{worst_select_q[index]}};
    end
  end

  always_ff @(posedge clk) begin
    worst_order_q <= worst_selected;
  end

  assign worst_valid = worst_valid_q;
  assign worst_order = worst_order_q;

  // Assertions
`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  logic [KWidth-1:0] settled_cells;

  // Count the cells that hold no wave in flight, from index 0
  always_comb begin
    settled_cells = KWidth'(Cells);
    for (int index = Cells - 1; index >= 0; index--) begin
      if (pass_valid[index]) begin
        settled_cells = KWidth'(index + 1);
      end
    end
  end

  // The entries stay a sorted prefix of the chain
  for (genvar index = 0; index + 1 < Cells; index++) begin : gen_sorted
    ion_pq_topk_list_sorted :
    assert property (entry_valid[index+1] |->
      entry_valid[index] && entry_order[index] <= entry_order[index+1])
    else $error("ion_pq_topk_list: cells %0d and %0d out of order", index, index + 1);
  end

  ion_pq_topk_list_one_control :
  assert property (!(clear && shift))
  else $error("ion_pq_topk_list: clear and shift in one cycle");

  // A drain reads only cells that no insertion will still change
  ion_pq_topk_list_drain_settled :
  assert property (shift |-> !in_valid && settled_cells >= k && head_valid)
  else $error("ion_pq_topk_list: shift with a wave inside the first %0d cells", k);

  ion_pq_topk_list_k_range :
  assert property (k != '0 && 32'(k) <= Cells)
  else $error("ion_pq_topk_list: k of %0d", k);

  // Reference of the job's best entries since the last clear, for checks only
  localparam int unsigned RefCountWidth = $clog2(Cells + 1);

  typedef logic [RefCountWidth-1:0] ref_count_t;

  logic     [OrderWidth-1:0] ref_order_q       [Cells];
  payload_t                  ref_payload_q     [Cells];
  ref_count_t                ref_count_q;
  logic     [OrderWidth-1:0] ref_order_next    [Cells];
  payload_t                  ref_payload_next  [Cells];
  ref_count_t                ref_count_next;
  int unsigned               ref_place;
  logic                      drained_q;
  logic     [    KWidth-1:0] quiet_q;
  logic     [    KWidth-1:0] k_q;
  logic     [           1:0] steady_q;
  logic                      worst_ref_valid_q;
  logic     [OrderWidth-1:0] worst_ref_order_q;

  // Insert in rank order, an equal key after the ones already held
  always_comb begin
    ref_order_next   = ref_order_q;
    ref_payload_next = ref_payload_q;
    ref_count_next   = ref_count_q;
    ref_place        = Cells;
    if (clear) begin
      ref_count_next = '0;
    end else if (shift) begin
      for (int unsigned index = 0; index + 1 < Cells; index++) begin
        ref_order_next[index]   = ref_order_q[index+1];
        ref_payload_next[index] = ref_payload_q[index+1];
      end
      if (ref_count_q != '0) begin
        ref_count_next = ref_count_q - ref_count_t'(1);
      end
    end else if (in_valid) begin
      ref_place = 32'(ref_count_q);
      for (int index = Cells - 1; index >= 0; index--) begin
        if (index < 32'(ref_count_q) && in_order < ref_order_q[index]) begin
          ref_place = index;
        end
      end
      for (int unsigned index = Cells - 1; index > 0; index--) begin
        if (index > ref_place) begin
          ref_order_next[index]   = ref_order_q[index-1];
          ref_payload_next[index] = ref_payload_q[index-1];
        end
      end
      if (ref_place < Cells) begin
        ref_order_next[ref_place]   = in_order;
        ref_payload_next[ref_place] = in_payload;
      end
      if (32'(ref_count_q) != Cells) begin
        ref_count_next = ref_count_q + ref_count_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    ref_order_q   <= ref_order_next;
    ref_payload_q <= ref_payload_next;
  end

  // Count quiet cycles, drains and cycles since the clear, and follow the
  // k-th entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q       <= '0;
      drained_q         <= 1'b0;
      quiet_q           <= KWidth'(Cells);
      k_q               <= '0;
      steady_q          <= '0;
      worst_ref_valid_q <= 1'b0;
      worst_ref_order_q <= '0;
    end else begin
      ref_count_q <= ref_count_next;
      if (clear) begin
        drained_q <= 1'b0;
      end else if (shift) begin
        drained_q <= 1'b1;
      end
      if (in_valid) begin
        quiet_q <= KWidth'(1);
      end else if (32'(quiet_q) < Cells) begin
        quiet_q <= quiet_q + KWidth'(1);
      end
      k_q <= k;
      if (clear) begin
        steady_q <= '0;
      end else if (steady_q != 2'd2) begin
        steady_q <= steady_q + 2'd1;
      end
      worst_ref_valid_q <= 1'b0;
      worst_ref_order_q <= '0;
      for (int unsigned index = 0; index < Cells; index++) begin
        if (32'(k_q) == index + 1) begin
          worst_ref_valid_q <= entry_valid[index];
          worst_ref_order_q <= entry_order[index];
        end
      end
    end
  end

  // Once no insertion came for k cycles, the first k cells hold the job's
  // best min(k, inserted) entries in rank order
  for (genvar index = 0; index < Cells; index++) begin : gen_best
    ion_pq_topk_list_best :
    assert property (32'(quiet_q) >= 32'(k) && !drained_q && index < 32'(k) |->
      entry_valid[index] == (index < 32'(ref_count_q))
      && (!entry_valid[index] || (entry_order[index] == ref_order_q[index]
                                  && entry_payload[index] == ref_payload_q[index])))
    else $error("ion_pq_topk_list: cell %0d does not hold the entry of rank %0d", index, index);
  end

  // Every drain step takes the best entry left
  ion_pq_topk_list_drain_best :
  assert property (shift |-> ref_count_q != '0 && head_order == ref_order_q[0]
                   && head_payload == ref_payload_q[0])
  else $error("ion_pq_topk_list: drained an entry that is not the best left");

  // The threshold is the k-th entry of a cycle before, selected by the k of
  // two cycles before, so from two cycles after a clear until the drain, k
  // entries of the job rank at or ahead of it
  ion_pq_topk_list_worst :
  assert property (worst_valid == worst_ref_valid_q
                   && (!worst_valid || worst_order == worst_ref_order_q))
  else $error("ion_pq_topk_list: threshold is not the k-th entry");

  ion_pq_topk_list_threshold :
  assert property (worst_valid && steady_q == 2'd2 && !drained_q |->
    32'(ref_count_q) >= 32'(k) && ref_order_q[k-1] <= worst_order)
  else $error("ion_pq_topk_list: threshold ranks ahead of the job's k-th entry");
`endif

endmodule
