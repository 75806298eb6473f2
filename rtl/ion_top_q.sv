// Ionia-EMB build Q top level

module ion_top_q
  import ion_pkg::*;
#(
    parameter type axi_req_t  = ion_axi_req_t,
    parameter type axi_rsp_t  = ion_axi_rsp_t,
    parameter type lite_req_t = ion_lite_req_t,
    parameter type lite_rsp_t = ion_lite_rsp_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  lite_req_t reg_req_i,
    output lite_rsp_t reg_rsp_o,
    output axi_req_t  mem_req_o,
    input  axi_rsp_t  mem_rsp_i,
    output logic      irq_o
);

  // Engine with Q8 tables
  ion_top #(
      .Cfg       (IonCfgQ),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_top (
      .clk      (clk),
      .rst_n    (rst_n),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp_o),
      .mem_req_o(mem_req_o),
      .mem_rsp_i(mem_rsp_i),
      .irq_o    (irq_o)
  );

endmodule
