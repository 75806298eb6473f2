// PQ memory port

module ion_pq_memport
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg       = IonPqCfg,
    parameter type         axi_req_t = pq_axi_req_t,
    parameter type         axi_rsp_t = pq_axi_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    output axi_req_t    mem_req_o,
    input  axi_rsp_t    mem_rsp_i,
    input  logic        desc_ar_valid,
    output logic        desc_ar_ready,
    input  pq_rd_req_t  desc_ar,
    output logic        desc_r_valid,
    output pq_rd_rsp_t  desc_r,
    input  logic        seg_ar_valid,
    output logic        seg_ar_ready,
    input  pq_rd_req_t  seg_ar,
    output logic        seg_r_valid,
    output pq_rd_rsp_t  seg_r,
    input  logic        data_ar_valid,
    output logic        data_ar_ready,
    input  pq_rd_req_t  data_ar,
    output logic        data_r_valid,
    output pq_rd_rsp_t  data_r,
    input  logic        id_ar_valid,
    output logic        id_ar_ready,
    input  pq_rd_req_t  id_ar,
    output logic        id_r_valid,
    output pq_rd_rsp_t  id_r,
    input  logic        wr_aw_valid,
    output logic        wr_aw_ready,
    input  pq_wr_req_t  wr_aw,
    input  logic        wr_w_valid,
    output logic        wr_w_ready,
    input  pq_wr_beat_t wr_w,
    output logic        wr_b_valid,
    output pq_wr_rsp_t  wr_b
);

endmodule
