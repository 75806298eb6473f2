// Reorder buffer test signals

interface tb_rob_if
  import ion_pkg::*;
(
    input logic clk
);
  logic                        rst_n;
  logic                        req_valid;
  logic                        req_ready;
  ion_row_req_t                req;
  logic                        ar_valid;
  logic                        ar_ready;
  ion_rd_req_t                 ar;
  logic                        r_valid;
  ion_rd_rsp_t                 r;
  logic                        rel_valid;
  logic                        rel_ready;
  ion_rel_t                    rel;
  logic                        drop_valid;
  logic         [JobWidth-1:0] drop_slot;
  logic                        release_wrong = 1'b0;

  // Released units match the scoreboard in order, data, beat and error
  ion_rob_release_data :
  assert property (@(posedge clk) disable iff (!rst_n) !release_wrong)
  else $error("tb_rob: released unit differs from the scoreboard");
endinterface
