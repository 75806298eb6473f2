// Testbench interfaces

interface ion_sys_if (
  input logic clk
);
  logic rst_n;
  longint unsigned cycle;

  // Accumulator probes: a group of row values taken, and the hazard wait
  logic accum_take;
  logic accum_hazard;
endinterface

interface ion_mem_if
  import ion_pkg::*;
(
  input logic clk,
  input logic rst_n
);
  ion_axi_req_t req;
  ion_axi_rsp_t rsp;
endinterface

interface ion_reg_if
  import ion_pkg::*;
(
  input logic clk,
  input logic rst_n
);
  ion_lite_req_t req;
  ion_lite_rsp_t rsp;
  logic irq;
endinterface
