// Memory port proof

module ion_memport_fv
  import ion_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input ion_axi_rsp_t                mem_rsp_i,
    input logic                        desc_ar_valid_i,
    input ion_rd_req_t                 desc_ar_i,
    input logic                        meta_ar_valid_i,
    input ion_rd_req_t                 meta_ar_i,
    input logic                        row_ar_valid_i,
    input ion_rd_req_t                 row_ar_i,
    input logic                        wr_aw_valid_i,
    input ion_wr_req_t                 wr_aw_i,
    input logic                        wr_w_valid_i,
    input ion_wr_beat_t                wr_w_i,
    input logic                        wr_err_clr_valid_i,
    input logic         [JobWidth-1:0] wr_err_clr_job_i
);

  localparam int unsigned Outstanding = 4;
  localparam int unsigned PageBeats = 128;

  typedef logic [2:0] count_t;

  typedef struct packed {
    logic [JobWidth-1:0] job;
    logic                cpl;
  } burst_t;

  ion_axi_req_t                mem_req_o;
  logic                        desc_ar_ready_o;
  logic                        desc_r_valid_o;
  ion_rd_rsp_t                 desc_r_o;
  logic                        meta_ar_ready_o;
  logic                        meta_r_valid_o;
  ion_rd_rsp_t                 meta_r_o;
  logic                        row_ar_ready_o;
  logic                        row_r_valid_o;
  ion_rd_rsp_t                 row_r_o;
  logic                        wr_aw_ready_o;
  logic                        wr_w_ready_o;
  logic         [ NumJobs-1:0] wr_busy_o;
  logic         [ NumJobs-1:0] wr_err_o;
  logic                        cpl_rsp_valid_o;
  logic         [JobWidth-1:0] cpl_rsp_job_o;
  logic                        cpl_rsp_err_o;

  ion_memport #(
      .Cfg(IonCfgS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .mem_req_o         (mem_req_o),
      .mem_rsp_i         (mem_rsp_i),
      .desc_ar_valid_i   (desc_ar_valid_i),
      .desc_ar_ready_o   (desc_ar_ready_o),
      .desc_ar_i         (desc_ar_i),
      .desc_r_valid_o    (desc_r_valid_o),
      .desc_r_o          (desc_r_o),
      .meta_ar_valid_i   (meta_ar_valid_i),
      .meta_ar_ready_o   (meta_ar_ready_o),
      .meta_ar_i         (meta_ar_i),
      .meta_r_valid_o    (meta_r_valid_o),
      .meta_r_o          (meta_r_o),
      .row_ar_valid_i    (row_ar_valid_i),
      .row_ar_ready_o    (row_ar_ready_o),
      .row_ar_i          (row_ar_i),
      .row_r_valid_o     (row_r_valid_o),
      .row_r_o           (row_r_o),
      .wr_aw_valid_i     (wr_aw_valid_i),
      .wr_aw_ready_o     (wr_aw_ready_o),
      .wr_aw_i           (wr_aw_i),
      .wr_w_valid_i      (wr_w_valid_i),
      .wr_w_ready_o      (wr_w_ready_o),
      .wr_w_i            (wr_w_i),
      .wr_busy_o         (wr_busy_o),
      .wr_err_o          (wr_err_o),
      .wr_err_clr_valid_i(wr_err_clr_valid_i),
      .wr_err_clr_job_i  (wr_err_clr_job_i),
      .cpl_rsp_valid_o   (cpl_rsp_valid_o),
      .cpl_rsp_job_o     (cpl_rsp_job_o),
      .cpl_rsp_err_o     (cpl_rsp_err_o)
  );

  // Start from reset
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
    assume (rst_n != first_q);
  end

  // Bursts that fit one page
  function automatic logic in_page(input logic [AddrWidth-1:0] addr, input logic [7:0] len);
    return (addr[4:0] == '0) && (len <= 8'd15) && (8'(addr[11:5]) + len < 8'(PageBeats));
  endfunction

  // Handshakes
  logic aw_take;
  logic port_aw;
  logic port_b;

  assign aw_take = wr_aw_valid_i && wr_aw_ready_o;
  assign port_aw = mem_req_o.aw_valid && mem_rsp_i.aw_ready;
  assign port_b  = mem_rsp_i.b_valid && mem_req_o.b_ready;

  // Write bursts from acceptance to their response, in order
  burst_t bursts_q[Outstanding];
  count_t taken_q;
  count_t sent_q;
  burst_t sent_burst;
  burst_t answered_q;
  logic output_ahead;

  assign sent_burst = bursts_q[sent_q[1:0]];

  always_comb begin
    output_ahead = 1'b0;
    for (int index = 0; index < Outstanding; index++) begin
      if (count_t'(index) < sent_q && !bursts_q[index].cpl
          && bursts_q[index].job == sent_burst.job) begin
        output_ahead = 1'b1;
      end
    end
  end

  // Output bursts of each job, counted as the port counts them
  logic [2:0] output_count[NumJobs];

  always_comb begin
    for (int job = 0; job < NumJobs; job++) begin
      output_count[job] = '0;
      for (int index = 0; index < Outstanding; index++) begin
        if (count_t'(index) < taken_q && !bursts_q[index].cpl
            && bursts_q[index].job == JobWidth'(job)) begin
          output_count[job] = output_count[job] + 3'd1;
        end
      end
      if (u_dut.b_valid_q && !answered_q.cpl && answered_q.job == JobWidth'(job)) begin
        output_count[job] = output_count[job] + 3'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q    <= '0;
      sent_q     <= '0;
      answered_q <= '0;
      for (int index = 0; index < Outstanding; index++) begin
        bursts_q[index] <= '0;
      end
    end else begin
      if (port_b) begin
        answered_q <= bursts_q[0];
        for (int index = 0; index < Outstanding - 1; index++) begin
          bursts_q[index] <= bursts_q[index+1];
        end
      end
      if (aw_take) begin
        bursts_q[2'(taken_q-count_t'(port_b))].job <= wr_aw_i.job;
        bursts_q[2'(taken_q-count_t'(port_b))].cpl <= wr_aw_i.cpl;
      end
      taken_q <= taken_q + count_t'(aw_take) - count_t'(port_b);
      sent_q  <= sent_q + count_t'(port_aw) - count_t'(port_b);
    end
  end

  // Requesters and memory keep their rules
  logic                       desc_wait_q;
  logic                       meta_wait_q;
  logic                       row_wait_q;
  logic                       aw_wait_q;
  ion_rd_req_t                desc_q;
  ion_rd_req_t                meta_q;
  ion_rd_req_t                row_q;
  ion_wr_req_t                aw_q;
  logic                       aw_taken_q;
  logic        [JobWidth-1:0] aw_taken_job_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wait_q    <= 1'b0;
      meta_wait_q    <= 1'b0;
      row_wait_q     <= 1'b0;
      aw_wait_q      <= 1'b0;
      desc_q         <= '0;
      meta_q         <= '0;
      row_q          <= '0;
      aw_q           <= '0;
      aw_taken_q     <= 1'b0;
      aw_taken_job_q <= '0;
    end else begin
      desc_wait_q    <= desc_ar_valid_i && !desc_ar_ready_o;
      meta_wait_q    <= meta_ar_valid_i && !meta_ar_ready_o;
      row_wait_q     <= row_ar_valid_i && !row_ar_ready_o;
      aw_wait_q      <= wr_aw_valid_i && !wr_aw_ready_o;
      desc_q         <= desc_ar_i;
      meta_q         <= meta_ar_i;
      row_q          <= row_ar_i;
      aw_q           <= wr_aw_i;
      aw_taken_q     <= aw_take && !wr_aw_i.cpl;
      aw_taken_job_q <= wr_aw_i.job;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_wait_q) assume (desc_ar_valid_i && desc_ar_i == desc_q);
      if (meta_wait_q) assume (meta_ar_valid_i && meta_ar_i == meta_q);
      if (row_wait_q) assume (row_ar_valid_i && row_ar_i == row_q);
      if (aw_wait_q) assume (wr_aw_valid_i && wr_aw_i == aw_q);
      if (desc_ar_valid_i)
        assume (in_page(desc_ar_i.addr, desc_ar_i.len) && desc_ar_i.id == DescId);
      if (meta_ar_valid_i)
        assume (in_page(meta_ar_i.addr, meta_ar_i.len) && meta_ar_i.id == MetaId);
      if (row_ar_valid_i) begin
        assume (in_page(row_ar_i.addr, row_ar_i.len) && row_ar_i.id < IdWidth'(NumRowIds));
      end
      if (wr_aw_valid_i) begin
        assume (in_page(wr_aw_i.addr, wr_aw_i.len));
        assume (taken_q < count_t'(Outstanding));
        if (wr_aw_i.cpl) begin
          assume (!wr_busy_o[wr_aw_i.job]);
          assume (!(aw_taken_q && aw_taken_job_q == wr_aw_i.job));
        end
      end
      if (mem_rsp_i.b_valid) begin
        assume (sent_q != '0 && mem_rsp_i.b.id == WriteId);
      end
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef ION_FV_PAGE
      // Bursts stay inside one page
      if (mem_req_o.ar_valid) begin
        assert (in_page(mem_req_o.ar.addr, mem_req_o.ar.len));
      end
      if (mem_req_o.aw_valid) begin
        assert (in_page(mem_req_o.aw.addr, mem_req_o.aw.len));
      end
`endif

`ifdef ION_FV_COMPLETION
      // A completion write leaves only after every response of its job's output writes
      if (port_aw) begin
        assert (sent_q < taken_q);
        if (sent_burst.cpl) begin
          assert (!output_ahead);
        end
      end

      // Write bookkeeping agrees with the bursts in flight
      assert (sent_q <= taken_q && taken_q <= count_t'(Outstanding));
      assert (32'(u_dut.u_owner.fill) == 32'(taken_q) + 32'(u_dut.b_valid_q));
      assert (32'(u_dut.u_aw_spill.fill) == 32'(taken_q) - 32'(sent_q));
      assert (u_dut.u_aw_spill.fill <= 2'd2);
      assert (u_dut.u_owner.write_pointer == u_dut.u_owner.read_pointer + 5'(u_dut.u_owner.fill));
      if (u_dut.b_valid_q) begin
        assert (u_dut.owner_head == answered_q);
      end
      for (int index = 0; index < Outstanding; index++) begin
        if (count_t'(index) < taken_q) begin
          assert (u_dut.u_owner.storage[5'(u_dut.u_owner.read_pointer) + 5'(u_dut.b_valid_q)
                                        + 5'(index)] == bursts_q[index]);
        end
      end
      for (int job = 0; job < NumJobs; job++) begin
        assert (u_dut.job_bursts[job] == 6'(output_count[job]));
      end
      for (int later = 0; later < Outstanding; later++) begin
        if (count_t'(later) < taken_q && bursts_q[later].cpl) begin
          assert (!(u_dut.b_valid_q && !answered_q.cpl && answered_q.job == bursts_q[later].job));
          for (int index = 0; index < later; index++) begin
            assert (!(!bursts_q[index].cpl && bursts_q[index].job == bursts_q[later].job));
          end
        end
      end

      // Completion responses name their job
      if (cpl_rsp_valid_o) begin
        assert (answered_q.cpl && answered_q.job == cpl_rsp_job_o);
      end
`endif
    end
  end

endmodule
