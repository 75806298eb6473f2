// Memory port

module ion_memport
  import ion_pkg::*;
#(
    parameter ion_cfg_t Cfg       = IonCfgS,
    parameter type      axi_req_t = ion_axi_req_t,
    parameter type      axi_rsp_t = ion_axi_rsp_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    output axi_req_t                    mem_req_o,
    input  axi_rsp_t                    mem_rsp_i,
    input  logic                        desc_ar_valid_i,
    output logic                        desc_ar_ready_o,
    input  ion_rd_req_t                 desc_ar_i,
    output logic                        desc_r_valid_o,
    output ion_rd_rsp_t                 desc_r_o,
    input  logic                        meta_ar_valid_i,
    output logic                        meta_ar_ready_o,
    input  ion_rd_req_t                 meta_ar_i,
    output logic                        meta_r_valid_o,
    output ion_rd_rsp_t                 meta_r_o,
    input  logic                        row_ar_valid_i,
    output logic                        row_ar_ready_o,
    input  ion_rd_req_t                 row_ar_i,
    output logic                        row_r_valid_o,
    output ion_rd_rsp_t                 row_r_o,
    input  logic                        wr_aw_valid_i,
    output logic                        wr_aw_ready_o,
    input  ion_wr_req_t                 wr_aw_i,
    input  logic                        wr_w_valid_i,
    output logic                        wr_w_ready_o,
    input  ion_wr_beat_t                wr_w_i,
    output logic         [ NumJobs-1:0] wr_busy_o,
    output logic         [ NumJobs-1:0] wr_err_o,
    input  logic                        wr_err_clr_valid_i,
    input  logic         [JobWidth-1:0] wr_err_clr_job_i,
    output logic                        cpl_rsp_valid_o,
    output logic         [JobWidth-1:0] cpl_rsp_job_o,
    output logic                        cpl_rsp_err_o
);

  // Output and completion bursts between AW acceptance and B
  localparam int unsigned WriteDepth = 32;
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam int unsigned SpillDepth = 2;
  localparam int unsigned SpillCountWidth = $clog2(SpillDepth + 1);
  localparam int unsigned ReadIds = Cfg.num_row_ids + 2;
  localparam int unsigned ReadCountWidth = TagWidth + 2;
  localparam int unsigned MaxLen = 15;
  localparam int unsigned PageBeats = 128;
  localparam int unsigned PageBeatWidth = 8;
  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0010;

  typedef logic [WriteCountWidth-1:0] write_count_t;
  typedef logic [ReadCountWidth-1:0] read_count_t;

  typedef struct packed {
    logic [JobWidth-1:0] job;
    logic                cpl;
  } write_owner_t;

  logic                               live_q;

  // The fill levels of the register stages and of the owner FIFO are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [SpillCountWidth-1:0] ar_spill_count;
  logic         [SpillCountWidth-1:0] aw_spill_count;
  logic         [SpillCountWidth-1:0] w_spill_count;
  write_count_t                       owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                               ar_spill_in_valid;
  logic                               ar_spill_in_ready;
  ion_axi_ax_t                        ar_spill_in;
  logic                               ar_spill_out_valid;
  logic                               ar_spill_out_ready;
  ion_axi_ax_t                        ar_spill_out;
  logic                               grant_desc;
  logic                               grant_meta;
  logic                               grant_row;
  ion_rd_req_t                        granted;

  logic                               r_take;
  logic                               r_desc_q;
  logic                               r_meta_q;
  logic                               r_row_q;
  ion_rd_rsp_t                        r_beat;
  logic         [        IdWidth-1:0] r_id_q;
  logic         [                1:0] r_resp_q;
  logic                               r_last_q;
  logic         [      DataWidth-1:0] r_data_q;

  logic                               aw_take;
  logic                               aw_spill_in_ready;
  ion_axi_ax_t                        aw_spill_in;
  logic                               aw_spill_out_valid;
  logic                               aw_spill_out_ready;
  ion_axi_ax_t                        aw_spill_out;
  logic                               w_spill_in_valid;
  logic                               w_spill_in_ready;
  ion_axi_w_t                         w_spill_in;
  logic                               w_spill_out_valid;
  logic                               w_spill_out_ready;
  ion_axi_w_t                         w_spill_out;

  logic                               owner_in_ready;
  write_owner_t                       owner_in;
  logic                               owner_valid;
  write_owner_t                       owner_head;
  logic                               b_valid_q;
  logic                               b_err_q;
  logic                               b_done;
  write_count_t                       job_bursts         [NumJobs];
  logic         [        NumJobs-1:0] job_err_q;

  // Leave reset one cycle before taking requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Arbitrate AR by fixed priority
  // Every requester reserves its buffer space before it asks, so a grant
  // never waits on read data and the priority cannot deadlock.
  assign grant_desc = desc_ar_valid_i;
  assign grant_meta = meta_ar_valid_i && !desc_ar_valid_i;
  assign grant_row  = row_ar_valid_i && !desc_ar_valid_i && !meta_ar_valid_i;

  always_comb begin
    granted = row_ar_i;
    if (grant_desc) begin
      granted = desc_ar_i;
    end else if (grant_meta) begin
      granted = meta_ar_i;
    end
  end

  assign desc_ar_ready_o   = live_q && ar_spill_in_ready && grant_desc;
  assign meta_ar_ready_o   = live_q && ar_spill_in_ready && grant_meta;
  assign row_ar_ready_o    = live_q && ar_spill_in_ready && grant_row;
  assign ar_spill_in_valid = live_q && (desc_ar_valid_i || meta_ar_valid_i || row_ar_valid_i);

  // Form the AR beat
  always_comb begin
    ar_spill_in       = '0;
    ar_spill_in.id    = granted.id;
    ar_spill_in.addr  = granted.addr;
    ar_spill_in.len   = granted.len;
    ar_spill_in.size  = BeatSize;
    ar_spill_in.burst = BurstIncr;
    ar_spill_in.cache = CacheModifiable;
  end

  // Register AR
  ion_fifo #(
      .data_t(ion_axi_ax_t),
      .Depth (SpillDepth)
  ) u_ar_spill (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_spill_in_valid),
      .in_ready (ar_spill_in_ready),
      .in_data  (ar_spill_in),
      .out_valid(ar_spill_out_valid),
      .out_ready(ar_spill_out_ready),
      .out_data (ar_spill_out),
      .count    (ar_spill_count)
  );

  // Register AW
  assign aw_take       = wr_aw_valid_i && wr_aw_ready_o;
  assign wr_aw_ready_o = live_q && aw_spill_in_ready && owner_in_ready;

  always_comb begin
    aw_spill_in       = '0;
    aw_spill_in.id    = WriteId;
    aw_spill_in.addr  = wr_aw_i.addr;
    aw_spill_in.len   = wr_aw_i.len;
    aw_spill_in.size  = BeatSize;
    aw_spill_in.burst = BurstIncr;
    aw_spill_in.cache = CacheModifiable;
  end

  ion_fifo #(
      .data_t(ion_axi_ax_t),
      .Depth (SpillDepth)
  ) u_aw_spill (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (aw_spill_in_ready),
      .in_data  (aw_spill_in),
      .out_valid(aw_spill_out_valid),
      .out_ready(aw_spill_out_ready),
      .out_data (aw_spill_out),
      .count    (aw_spill_count)
  );

  // Register W
  assign w_spill_in_valid = live_q && wr_w_valid_i;
  assign wr_w_ready_o     = live_q && w_spill_in_ready;
  assign w_spill_in.data  = wr_w_i.data;
  assign w_spill_in.strb  = '1;
  assign w_spill_in.last  = wr_w_i.last;

  ion_fifo #(
      .data_t(ion_axi_w_t),
      .Depth (SpillDepth)
  ) u_w_spill (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_spill_in_valid),
      .in_ready (w_spill_in_ready),
      .in_data  (w_spill_in),
      .out_valid(w_spill_out_valid),
      .out_ready(w_spill_out_ready),
      .out_data (w_spill_out),
      .count    (w_spill_count)
  );

  // Drive the manager port
  always_comb begin
    mem_req_o          = '0;
    mem_req_o.ar_valid = ar_spill_out_valid;
    mem_req_o.ar.id    = ar_spill_out.id;
    mem_req_o.ar.addr  = ar_spill_out.addr;
    mem_req_o.ar.len   = ar_spill_out.len;
    mem_req_o.ar.size  = ar_spill_out.size;
    mem_req_o.ar.burst = ar_spill_out.burst;
    mem_req_o.ar.lock  = ar_spill_out.lock;
    mem_req_o.ar.cache = ar_spill_out.cache;
    mem_req_o.ar.prot  = ar_spill_out.prot;
    mem_req_o.ar.qos   = ar_spill_out.qos;
    mem_req_o.r_ready  = live_q;
    mem_req_o.aw_valid = aw_spill_out_valid;
    mem_req_o.aw.id    = aw_spill_out.id;
    mem_req_o.aw.addr  = aw_spill_out.addr;
    mem_req_o.aw.len   = aw_spill_out.len;
    mem_req_o.aw.size  = aw_spill_out.size;
    mem_req_o.aw.burst = aw_spill_out.burst;
    mem_req_o.aw.lock  = aw_spill_out.lock;
    mem_req_o.aw.cache = aw_spill_out.cache;
    mem_req_o.aw.prot  = aw_spill_out.prot;
    mem_req_o.aw.qos   = aw_spill_out.qos;
    mem_req_o.w_valid  = w_spill_out_valid;
    mem_req_o.w.data   = w_spill_out.data;
    mem_req_o.w.strb   = w_spill_out.strb;
    mem_req_o.w.last   = w_spill_out.last;
    mem_req_o.b_ready  = live_q;
  end

  assign ar_spill_out_ready = mem_rsp_i.ar_ready;
  assign aw_spill_out_ready = mem_rsp_i.aw_ready;
  assign w_spill_out_ready = mem_rsp_i.w_ready;

  // Register R and decode its requester
  assign r_take = live_q && mem_rsp_i.r_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_desc_q <= 1'b0;
      r_meta_q <= 1'b0;
      r_row_q  <= 1'b0;
      r_id_q   <= '0;
      r_resp_q <= RespOkay;
      r_last_q <= 1'b0;
    end else begin
      r_desc_q <= r_take && (mem_rsp_i.r.id == DescId);
      r_meta_q <= r_take && (mem_rsp_i.r.id == MetaId);
      r_row_q  <= r_take && (mem_rsp_i.r.id < IdWidth'(Cfg.num_row_ids));
      if (r_take) begin
        r_id_q   <= mem_rsp_i.r.id;
        r_resp_q <= mem_rsp_i.r.resp;
        r_last_q <= mem_rsp_i.r.last;
      end
    end
  end

  // Hold read data without reset
  always_ff @(posedge clk) begin
    if (r_take) begin
      r_data_q <= mem_rsp_i.r.data;
    end
  end

  // Route R
  assign r_beat.id      = r_id_q;
  assign r_beat.data    = r_data_q;
  assign r_beat.resp    = r_resp_q;
  assign r_beat.last    = r_last_q;
  assign desc_r_valid_o = r_desc_q;
  assign meta_r_valid_o = r_meta_q;
  assign row_r_valid_o  = r_row_q;
  assign desc_r_o       = r_beat;
  assign meta_r_o       = r_beat;
  assign row_r_o        = r_beat;

  // Record the owner of every write burst
  assign owner_in.job   = wr_aw_i.job;
  assign owner_in.cpl   = wr_aw_i.cpl;

  ion_fifo #(
      .data_t(write_owner_t),
      .Depth (WriteDepth)
  ) u_owner (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (owner_in_ready),
      .in_data  (owner_in),
      .out_valid(owner_valid),
      .out_ready(b_done),
      .out_data (owner_head),
      .count    (owner_count)
  );

  // Register B
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_err_q   <= 1'b0;
    end else begin
      b_valid_q <= live_q && mem_rsp_i.b_valid;
      b_err_q   <= (mem_rsp_i.b.resp == RespSlvErr) || (mem_rsp_i.b.resp == RespDecErr);
    end
  end

  assign b_done = b_valid_q;

  // Count output bursts per job
  // A burst counts from the cycle after its AW is taken, so wr_busy_o rises
  // one cycle after the handshake and falls one cycle after its B is taken
  // into the B register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned job = 0; job < NumJobs; job++) begin
        job_bursts[job] <= '0;
      end
      job_err_q <= '0;
    end else begin
      for (int unsigned job = 0; job < NumJobs; job++) begin
        logic issued;
        logic answered;
        issued   = aw_take && !wr_aw_i.cpl && (wr_aw_i.job == JobWidth'(job));
        answered = b_done && !owner_head.cpl && (owner_head.job == JobWidth'(job));
        if (issued && !answered) begin
          job_bursts[job] <= job_bursts[job] + write_count_t'(1);
        end else if (answered && !issued) begin
          job_bursts[job] <= job_bursts[job] - write_count_t'(1);
        end

        // An error and a clear of one job in one cycle keep the error
        if (answered && b_err_q) begin
          job_err_q[job] <= 1'b1;
        end else if (wr_err_clr_valid_i && (wr_err_clr_job_i == JobWidth'(job))) begin
          job_err_q[job] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned job = 0; job < NumJobs; job++) begin
      wr_busy_o[job] = (job_bursts[job] != '0);
    end
  end

  assign wr_err_o = job_err_q;

  // Report completion write responses
  assign cpl_rsp_valid_o = b_done && owner_head.cpl;
  assign cpl_rsp_job_o = owner_head.job;
  assign cpl_rsp_err_o = b_err_q;

  // Assertions

  // Configuration the structs were sized for
  if (Cfg.num_row_ids != NumRowIds || Cfg.num_jobs != NumJobs) begin : gen_cfg_check
    $error("ion_memport: configuration does not match the package widths");
  end

`ifndef SYNTHESIS
  // Outstanding bursts, for checks only
  read_count_t read_outstanding[ReadIds];
  write_count_t write_outstanding;
  logic ar_sent;
  logic r_last_seen;
  logic aw_sent;
  logic b_seen;

  assign ar_sent     = mem_req_o.ar_valid && mem_rsp_i.ar_ready;
  assign r_last_seen = mem_rsp_i.r_valid && mem_req_o.r_ready && mem_rsp_i.r.last;
  assign aw_sent     = mem_req_o.aw_valid && mem_rsp_i.aw_ready;
  assign b_seen      = mem_rsp_i.b_valid && mem_req_o.b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned id = 0; id < ReadIds; id++) begin
        read_outstanding[id] <= '0;
      end
      write_outstanding <= '0;
    end else begin
      for (int unsigned id = 0; id < ReadIds; id++) begin
        logic sent;
        logic returned;
        sent = ar_sent && (int'(mem_req_o.ar.id) == int'(id));
        returned = r_last_seen && (int'(mem_rsp_i.r.id) == int'(id));
        if (sent && !returned) begin
          read_outstanding[id] <= read_outstanding[id] + read_count_t'(1);
        end else if (returned && !sent) begin
          read_outstanding[id] <= read_outstanding[id] - read_count_t'(1);
        end
      end
      if (aw_sent && !b_seen) begin
        write_outstanding <= write_outstanding + write_count_t'(1);
      end else if (b_seen && !aw_sent) begin
        write_outstanding <= write_outstanding - write_count_t'(1);
      end
    end
  end

  // Manager channels hold until ready
  ion_memport_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_req_o.ar_valid && !mem_rsp_i.ar_ready |=> mem_req_o.ar_valid && $stable(
      mem_req_o.ar
  ))
  else $error("ion_memport: AR changed before it was taken");

  ion_memport_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_req_o.aw_valid && !mem_rsp_i.aw_ready |=> mem_req_o.aw_valid && $stable(
      mem_req_o.aw
  ))
  else $error("ion_memport: AW changed before it was taken");

  ion_memport_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_req_o.w_valid && !mem_rsp_i.w_ready |=> mem_req_o.w_valid && $stable(
      mem_req_o.w
  ))
  else $error("ion_memport: W changed before it was taken");

  // Requesters hold until ready
  ion_memport_desc_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_ar_valid_i && !desc_ar_ready_o |=> desc_ar_valid_i && $stable(
      desc_ar_i
  ))
  else $error("ion_memport: descriptor request changed before it was taken");

  ion_memport_meta_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_ar_valid_i && !meta_ar_ready_o |=> meta_ar_valid_i && $stable(
      meta_ar_i
  ))
  else $error("ion_memport: metadata request changed before it was taken");

  ion_memport_row_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_ar_valid_i && !row_ar_ready_o |=> row_ar_valid_i && $stable(
      row_ar_i
  ))
  else $error("ion_memport: row request changed before it was taken");

  ion_memport_wr_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_aw_valid_i && !wr_aw_ready_o |=> wr_aw_valid_i && $stable(
      wr_aw_i
  ))
  else $error("ion_memport: write request changed before it was taken");

  ion_memport_wr_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_w_valid_i && !wr_w_ready_o |=> wr_w_valid_i && $stable(
      wr_w_i
  ))
  else $error("ion_memport: write beat changed before it was taken");

  // Requesters use their own IDs
  ion_memport_desc_id :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ar_valid_i |-> desc_ar_i.id == DescId)
  else $error("ion_memport: descriptor read on ID %0d", desc_ar_i.id);

  ion_memport_meta_id :
  assert property (@(posedge clk) disable iff (!rst_n) meta_ar_valid_i |-> meta_ar_i.id == MetaId)
  else $error("ion_memport: metadata read on ID %0d", meta_ar_i.id);

  ion_memport_row_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_ar_valid_i |-> row_ar_i.id < IdWidth'(Cfg.num_row_ids))
  else $error("ion_memport: row read on ID %0d", row_ar_i.id);

  // Bursts are short, aligned and inside one page
  ion_memport_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_req_o.ar_valid |-> mem_req_o.ar.len <= 8'(MaxLen))
  else $error("ion_memport: AR length %0d", mem_req_o.ar.len);

  ion_memport_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_req_o.aw_valid |-> mem_req_o.aw.len <= 8'(MaxLen))
  else $error("ion_memport: AW length %0d", mem_req_o.aw.len);

  ion_memport_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_req_o.ar_valid |-> mem_req_o.ar.addr[4:0] == '0)
  else $error("ion_memport: AR address %h not beat aligned", mem_req_o.ar.addr);

  ion_memport_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_req_o.aw_valid |-> mem_req_o.aw.addr[4:0] == '0)
  else $error("ion_memport: AW address %h not beat aligned", mem_req_o.aw.addr);

  ion_memport_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_req_o.ar_valid |->
    PageBeatWidth'(mem_req_o.ar.addr[11:5]) + PageBeatWidth'(mem_req_o.ar.len[3:0])
      < PageBeatWidth'(PageBeats))
  else
    $error(
        "ion_memport: AR at %h, length %0d, crosses a page", mem_req_o.ar.addr, mem_req_o.ar.len
    );

  ion_memport_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_req_o.aw_valid |->
    PageBeatWidth'(mem_req_o.aw.addr[11:5]) + PageBeatWidth'(mem_req_o.aw.len[3:0])
      < PageBeatWidth'(PageBeats))
  else
    $error(
        "ion_memport: AW at %h, length %0d, crosses a page", mem_req_o.aw.addr, mem_req_o.aw.len
    );

  // Responses only for outstanding bursts
  ion_memport_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_seen |-> write_outstanding != '0 && mem_rsp_i.b.id == WriteId)
  else $error("ion_memport: B with no write outstanding");

  ion_memport_b_owner :
  assert property (@(posedge clk) disable iff (!rst_n) b_done |-> owner_valid)
  else $error("ion_memport: B with no recorded owner");

  ion_memport_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_rsp_i.r_valid && mem_req_o.r_ready |->
    int'(mem_rsp_i.r.id) < ReadIds && read_outstanding[mem_rsp_i.r.id] != '0)
  else $error("ion_memport: R on ID %0d with no read outstanding", mem_rsp_i.r.id);

  // Write bursts from acceptance to response, for checks only
  // A completion is checked only where its requester kept the rule that wr_busy_o sets, taking it
  // while the job's flag was low and not in the cycle after one of the job's output bursts.
  // The sent count takes blocking assignments, because it is read and updated in one cycle.
  /* verilator lint_off BLKSEQ */
  typedef struct packed {
    write_owner_t owner;
    logic         ruled;
  } taken_burst_t;

  taken_burst_t                taken_bursts   [$];
  int unsigned                 sent_bursts;
  logic                        output_taken_q;
  logic         [JobWidth-1:0] output_job_q;
  logic                        cpl_early_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_bursts.delete();
      sent_bursts = 0;
      output_taken_q <= 1'b0;
      output_job_q   <= '0;
      cpl_early_q    <= 1'b0;
    end else begin
      cpl_early_q    <= 1'b0;
      output_taken_q <= aw_take && !wr_aw_i.cpl;
      output_job_q   <= wr_aw_i.job;
      if (aw_sent && sent_bursts < taken_bursts.size()) begin
        if (taken_bursts[sent_bursts].owner.cpl && taken_bursts[sent_bursts].ruled) begin
          for (int unsigned index = 0; index < sent_bursts; index++) begin
            if (!taken_bursts[index].owner.cpl
                && taken_bursts[index].owner.job == taken_bursts[sent_bursts].owner.job) begin
              cpl_early_q <= 1'b1;
            end
          end
        end
        sent_bursts++;
      end
      if (b_seen && taken_bursts.size() != 0) begin
        void'(taken_bursts.pop_front());
        if (sent_bursts != 0) begin
          sent_bursts--;
        end
      end
      if (aw_take) begin
        taken_bursts.push_back(
            '{owner: owner_in,
            ruled: !wr_busy_o[wr_aw_i.job] && !(output_taken_q && output_job_q == wr_aw_i.job)});
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // A completion write leaves only after every response of its job's output writes
  ion_memport_cpl_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !cpl_early_q)
  else $error("ion_memport: completion write sent before its job's output responses");

  // Ready outputs stay low in reset
  ion_memport_ready_after_reset :
  assert property (@(posedge clk)
    !live_q |-> !desc_ar_ready_o && !meta_ar_ready_o && !row_ar_ready_o && !wr_aw_ready_o
                && !wr_w_ready_o && !mem_req_o.r_ready && !mem_req_o.b_ready)
  else $error("ion_memport: ready before the first cycle out of reset");

  // Burst counters never wrap
  ion_memport_burst_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_done && !owner_head.cpl |-> job_bursts[owner_head.job] != '0)
  else $error("ion_memport: write response for job %0d with no burst counted", owner_head.job);
`endif

endmodule
