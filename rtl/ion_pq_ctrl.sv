// PQ control and ring

module ion_pq_ctrl
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg        = IonPqCfg,
    parameter type         lite_req_t = pq_lite_req_t,
    parameter type         lite_rsp_t = pq_lite_rsp_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  lite_req_t  reg_req_i,
    output lite_rsp_t  reg_rsp_o,
    output logic       desc_ar_valid,
    input  logic       desc_ar_ready,
    output pq_rd_req_t desc_ar,
    input  logic       desc_r_valid,
    input  pq_rd_rsp_t desc_r,
    output logic       job_valid,
    input  logic       job_ready,
    output pq_job_t    job,
    output logic       abort,
    input  logic       cpl_valid,
    input  pq_cpl_t    cpl,
    input  logic [2:0] items_scanned,
    input  logic       inserted,
    output logic       irq_o
);

endmodule
