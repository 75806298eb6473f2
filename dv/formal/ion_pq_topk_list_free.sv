// Top-k list with free outputs

// This module stands in for the sorted list where the top-k proof cuts the
// list out. Its outputs are free inputs of that proof's wrapper, reached by
// name because the list's ports are fixed, so they take any value in every
// cycle. The proof assumes only what the list's own proof shows about them.
module ion_pq_topk_list
  import ion_pq_pkg::*;
#(
    parameter int unsigned Cells      = ListCells,
    parameter int unsigned OrderWidth = ion_pq_pkg::OrderWidth,
    parameter type         payload_t  = logic
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      shift,
    input  logic                      in_valid,
    input  logic     [OrderWidth-1:0] in_order,
    input  payload_t                  in_payload,
    input  logic     [    KWidth-1:0] k,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      head_valid,
    output logic     [OrderWidth-1:0] head_order,
    output payload_t                  head_payload,
    output logic                      worst_valid,
    output logic     [OrderWidth-1:0] worst_order
);

  assign head_valid   = ion_pq_topk_fv.free_head_valid;
  assign head_order   = ion_pq_topk_fv.free_head_order;
  assign head_payload = ion_pq_topk_fv.free_head_payload;
  assign worst_valid  = ion_pq_topk_fv.free_worst_valid;
  assign worst_order  = ion_pq_topk_fv.free_worst_order;

endmodule
