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
`endif

endmodule
