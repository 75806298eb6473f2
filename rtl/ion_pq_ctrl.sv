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

  localparam int unsigned BurstDescs = 4;
  localparam int unsigned BeatsPerDesc = DescBytes / BeatBytes;
  localparam int unsigned JobDepth = Cfg.desc_buf_descs;
  localparam int unsigned JobCountWidth = $clog2(JobDepth + 1);
  localparam int unsigned BurstWidth = $clog2(BurstDescs + 1);
  localparam int unsigned RingPosWidth = 17;
  localparam int unsigned PageDescWidth = 7;

  typedef logic [BurstWidth-1:0] burst_t;

  // Register file outputs
  logic [   AddrWidth-1:0] ring_base;
  logic [SizeLogWidth-1:0] size_log;
  logic [   AddrWidth-1:0] cpl_base;
  logic [            31:0] prod;
  logic                    fetch_en;
  logic                    rebase;
  logic                    desc_err;

  // Fetch state
  logic [            31:0] cons_q;
  logic [JobCountWidth-1:0] in_flight_q;
  logic                    ar_valid_q;
  pq_rd_req_t              ar_q;

  // Fetch decisions
  logic [     RingPosWidth-1:0] size_mask;
  logic [     RingPosWidth-1:0] pos;
  logic [     RingPosWidth:0]   to_ring_end;
  logic [   AddrWidth-1:0] fetch_addr;
  logic [PageDescWidth-1:0] to_page_end;
  logic [            31:0] posted;
  burst_t                  burst;
  logic                    room;
  logic                    fetch_go;
  logic [JobCountWidth-1:0] queue_count;

  // Descriptor assembly
  logic                    second_beat_q;
  logic [   DataWidth-1:0] first_data_q;
  logic                    first_err_q;
  logic [            31:0] seq_q;
  logic                    push;
  logic                    beat_err;
  pq_job_t                 parsed;
  logic                    parsed_bad;

  // Abort bookkeeping
  logic                    abort_armed_q;
  logic [            31:0] abort_limit_q;
  pq_job_t                 queue_out;
  logic                    queue_valid;
  logic                    queue_ready;

  // Clamp a count to a burst
  function automatic burst_t clamp_burst(input logic [31:0] count);
    return (count >= 32'(BurstDescs)) ? burst_t'(BurstDescs) : burst_t'(count);
  endfunction

  // Register file
  ion_pq_ctrl_regs #(
      .Cfg       (Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .irq_o          (irq_o),
      .ring_base_o    (ring_base),
      .ring_size_log_o(size_log),
      .cpl_base_o     (cpl_base),
      .prod_o         (prod),
      .fetch_en_o     (fetch_en),
      .abort_o        (abort),
      .rebase_o       (rebase),
      .cons_i         (cons_q),
      .desc_err_i     (desc_err),
      .cpl_valid_i    (cpl_valid),
      .cpl_i          (cpl),
      .items_scanned_i(items_scanned),
      .inserted_i     (inserted)
  );

  // Size the next burst
  // A burst ends at the ring's end and at a 4 KB page, and takes at most four descriptors.
  assign size_mask   = RingPosWidth'((32'd1 << size_log) - 32'd1);
  assign pos         = RingPosWidth'(cons_q) & size_mask;
  assign to_ring_end = (RingPosWidth + 1)'(32'd1 << size_log) - {1'b0, pos};
  assign fetch_addr  = ring_base + AddrWidth'({pos, 6'b0});
  assign to_page_end = PageDescWidth'(PageBytes / DescBytes) - PageDescWidth'(fetch_addr[11:6]);
  assign posted      = prod - cons_q;
  always_comb begin
    burst = clamp_burst(posted);
    if (clamp_burst(32'(to_ring_end)) < burst) burst = clamp_burst(32'(to_ring_end));
    if (clamp_burst(32'(to_page_end)) < burst) burst = clamp_burst(32'(to_page_end));
  end

  // Issue a burst only where the queue has room for every descriptor of it
  assign room = (JobCountWidth + 1)'(queue_count) + (JobCountWidth + 1)'(in_flight_q) +
      (JobCountWidth + 1)'(BurstDescs) <= (JobCountWidth + 1)'(JobDepth);
  assign fetch_go = fetch_en && (posted != '0) && room && !ar_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_q      <= '0;
      in_flight_q <= '0;
      ar_valid_q  <= 1'b0;
      ar_q        <= '0;
    end else begin
      if (desc_ar_valid && desc_ar_ready) ar_valid_q <= 1'b0;
      if (fetch_go) begin
        ar_valid_q <= 1'b1;
        ar_q.id    <= DescId;
        ar_q.addr  <= fetch_addr;
        ar_q.len   <= 8'(BeatsPerDesc * burst - 1);
      end

      // Count descriptors issued and not yet queued
      in_flight_q <= in_flight_q + (fetch_go ? JobCountWidth'(burst) : '0) -
          JobCountWidth'(push);
      if (rebase) cons_q <= '0;
      else if (fetch_go) cons_q <= cons_q + 32'(burst);
    end
  end

  assign desc_ar_valid = ar_valid_q;
  assign desc_ar       = ar_q;

  // Assemble each descriptor from its two beats
  assign beat_err = desc_r.resp != RespOkay;
  assign push     = desc_r_valid && second_beat_q;
  assign desc_err = push && (first_err_q || beat_err);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_beat_q <= 1'b0;
      first_err_q   <= 1'b0;
      seq_q         <= '0;
    end else begin
      if (desc_r_valid) begin
        second_beat_q <= !second_beat_q;
        if (!second_beat_q) first_err_q <= beat_err;
      end
      if (rebase) seq_q <= '0;
      else if (push) seq_q <= seq_q + 32'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_r_valid && !second_beat_q) first_data_q <= desc_r.data;
  end

  // Check the descriptor's fields
  always_comb begin
    parsed               = '0;
    parsed_bad           = 1'b0;
    parsed.seq           = seq_q;
    parsed.cookie        = desc_r.data[64+:32];
    parsed.shape.metric  = pq_metric_e'(first_data_q[24]);
    parsed.shape.k       = KWidth'(first_data_q[32+:16]);
    parsed.num_segs      = SegCountWidth'(first_data_q[48+:16]);
    parsed.query_addr    = first_data_q[64+:AddrWidth];
    parsed.codebook_addr = first_data_q[128+:AddrWidth];
    parsed.seg_addr      = first_data_q[192+:AddrWidth];
    parsed.result_addr   = desc_r.data[0+:AddrWidth];
    parsed.cpl_addr      = cpl_base + AddrWidth'({RingPosWidth'(seq_q) & size_mask, 5'b0});

    unique case (first_data_q[0+:16])
      16'd64:  parsed.shape.dim = Dim64;
      16'd128: parsed.shape.dim = Dim128;
      16'd256: parsed.shape.dim = Dim256;
      default: parsed_bad = 1'b1;
    endcase
    unique case (first_data_q[16+:8])
      8'd8:    parsed.shape.sub = Sub8;
      8'd16:   parsed.shape.sub = Sub16;
      8'd32:   parsed.shape.sub = Sub32;
      default: parsed_bad = 1'b1;
    endcase
    if (first_data_q[32+:16] == '0 || first_data_q[32+:16] > 16'(Cfg.list_cells)) begin
      parsed_bad = 1'b1;
    end
    if (first_data_q[48+:16] == '0 || first_data_q[48+:16] > 16'(Cfg.max_segments)) begin
      parsed_bad = 1'b1;
    end
    if (parsed.query_addr[4:0] != '0 || parsed.codebook_addr[4:0] != '0 ||
        parsed.seg_addr[4:0] != '0 || parsed.result_addr[4:0] != '0) begin
      parsed_bad = 1'b1;
    end

    parsed.status.desc_read_err = first_err_q || beat_err;
    parsed.status.invalid_desc  = parsed_bad && !parsed.status.desc_read_err;
    if (parsed.status != '0) parsed.shape = '0;
  end

  // Job queue in ring order
  // Its room is reserved before each fetch, so its ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  ion_fifo #(
      .data_t(pq_job_t),
      .Depth (JobDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (),
      .in_data  (parsed),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_out),
      .count    (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Read IDs, last flags and the reserved descriptor bytes carry nothing here
  logic unused_desc_bits;
  assign unused_desc_bits = ^{desc_r.id, desc_r.last, first_data_q[255:240],
      first_data_q[191:176], first_data_q[127:112], first_data_q[31:25]};

  // Mark every job fetched before an abort
  // A job leaving in the abort cycle itself was fetched before it, so it is marked too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_armed_q <= 1'b0;
      abort_limit_q <= '0;
    end else if (rebase) begin
      abort_armed_q <= 1'b0;
      abort_limit_q <= '0;
    end else if (abort) begin
      abort_armed_q <= 1'b1;
      abort_limit_q <= cons_q;
    end
  end

  always_comb begin
    job = queue_out;
    if (abort || (abort_armed_q && (queue_out.seq - abort_limit_q) >= 32'h8000_0000)) begin
      job.status.aborted = 1'b1;
    end
  end

  assign job_valid   = queue_valid;
  assign queue_ready = job_ready;

  // Assertions
`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_pq_ctrl_queue_room :
  assert property (push |-> queue_count < JobCountWidth'(JobDepth))
  else $error("ion_pq_ctrl: descriptor arrived with no room reserved");

  ion_pq_ctrl_no_unexpected_beat :
  assert property (desc_r_valid |-> in_flight_q != '0)
  else $error("ion_pq_ctrl: descriptor beat with no fetch in flight");

  ion_pq_ctrl_ar_stable :
  assert property (desc_ar_valid && !desc_ar_ready |=> desc_ar_valid && $stable(desc_ar))
  else $error("ion_pq_ctrl: descriptor read changed while stalled");

  ion_pq_ctrl_burst_in_page :
  assert property (desc_ar_valid |->
      13'(desc_ar.addr[11:0]) + 13'(BeatBytes) * 13'(desc_ar.len + 1) <= 13'(PageBytes))
  else $error("ion_pq_ctrl: descriptor burst crosses a 4 KB page");

  ion_pq_ctrl_burst_size :
  assert property (fetch_go |-> burst != '0)
  else $error("ion_pq_ctrl: empty descriptor burst");

  ion_pq_ctrl_job_stable :
  assert property (job_valid && !job_ready && !abort |=> job_valid && $stable(job.seq))
  else $error("ion_pq_ctrl: job changed while stalled");

  logic [31:0] next_seq_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_seq_q <= '0;
    else if (rebase) next_seq_q <= '0;
    else if (job_valid && job_ready) next_seq_q <= job.seq + 32'd1;
  end

  ion_pq_ctrl_jobs_in_order :
  assert property (job_valid |-> job.seq == next_seq_q)
  else $error("ion_pq_ctrl: job %0d left out of ring order", job.seq);
`endif

endmodule
