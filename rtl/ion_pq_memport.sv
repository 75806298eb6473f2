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

  localparam int unsigned SpillDepth = 2;
  localparam int unsigned SpillCountWidth = idx_width(SpillDepth + 1);
  localparam int unsigned OwnerDepth = 16;
  localparam int unsigned OwnerCountWidth = idx_width(OwnerDepth + 1);
  localparam int unsigned MaxLen = MaxBurstBeats - 1;
  localparam int unsigned PageBeats = PageBytes / BeatBytes;
  localparam int unsigned PageBeatWidth = idx_width(PageBeats) + 1;
  localparam int unsigned BeatShift = idx_width(BeatBytes);
  localparam logic [2:0] BeatSize = 3'(BeatShift);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0010;

  // Owner of a write burst, answered in AW order
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic                 cpl;
  } write_owner_t;

  logic                               live_q;

  // The fill levels of the register stages and the owner FIFO are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [SpillCountWidth-1:0] ar_spill_count;
  logic         [SpillCountWidth-1:0] aw_spill_count;
  logic         [SpillCountWidth-1:0] w_spill_count;
  logic         [OwnerCountWidth-1:0] owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                               grant_desc;
  logic                               grant_seg;
  logic                               grant_id;
  logic                               grant_data;
  pq_rd_req_t                         granted;
  logic                               ar_spill_in_valid;
  logic                               ar_spill_in_ready;
  pq_axi_ax_t                         ar_spill_in;
  logic                               ar_spill_out_valid;
  pq_axi_ax_t                         ar_spill_out;

  logic                               r_take;
  logic                               r_to_desc_q;
  logic                               r_to_seg_q;
  logic                               r_to_data_q;
  logic                               r_to_id_q;
  pq_rd_rsp_t                         r_beat;
  logic         [        IdWidth-1:0] r_id_q;
  logic         [                1:0] r_resp_q;
  logic                               r_last_q;
  logic         [      DataWidth-1:0] r_data_q;

  logic                               aw_take;
  logic                               aw_spill_in_ready;
  pq_axi_ax_t                         aw_spill_in;
  logic                               aw_spill_out_valid;
  pq_axi_ax_t                         aw_spill_out;
  logic                               w_spill_in_ready;
  pq_axi_w_t                          w_spill_in;
  logic                               w_spill_out_valid;
  pq_axi_w_t                          w_spill_out;

  logic                               owner_in_ready;
  write_owner_t                       owner_in;
  logic                               owner_valid;
  write_owner_t                       owner_head;
  logic                               b_valid_q;
  logic                               b_err_q;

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
  // never waits on read data. Descriptor, segment-table and identifier
  // reads are few and short, and go ahead of data reads.
  assign grant_desc = desc_ar_valid;
  assign grant_seg  = seg_ar_valid && !desc_ar_valid;
  assign grant_id   = id_ar_valid && !desc_ar_valid && !seg_ar_valid;
  assign grant_data = data_ar_valid && !desc_ar_valid && !seg_ar_valid && !id_ar_valid;

  always_comb begin
    granted = data_ar;
    if (grant_desc) begin
      granted = desc_ar;
    end else if (grant_seg) begin
      granted = seg_ar;
    end else if (grant_id) begin
      granted = id_ar;
    end
  end

  assign desc_ar_ready = live_q && ar_spill_in_ready && grant_desc;
  assign seg_ar_ready = live_q && ar_spill_in_ready && grant_seg;
  assign id_ar_ready = live_q && ar_spill_in_ready && grant_id;
  assign data_ar_ready = live_q && ar_spill_in_ready && grant_data;
  assign ar_spill_in_valid = live_q && (desc_ar_valid || seg_ar_valid || id_ar_valid
                                        || data_ar_valid);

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
      .data_t(pq_axi_ax_t),
      .Depth (SpillDepth)
  ) u_ar_spill (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_spill_in_valid),
      .in_ready (ar_spill_in_ready),
      .in_data  (ar_spill_in),
      .out_valid(ar_spill_out_valid),
      .out_ready(mem_rsp_i.ar_ready),
      .out_data (ar_spill_out),
      .count    (ar_spill_count)
  );

  // Register AW, and record the owner of the burst
  assign wr_aw_ready = live_q && aw_spill_in_ready && owner_in_ready;
  assign aw_take     = wr_aw_valid && wr_aw_ready;

  always_comb begin
    aw_spill_in       = '0;
    aw_spill_in.id    = WriteId;
    aw_spill_in.addr  = wr_aw.addr;
    aw_spill_in.len   = wr_aw.len;
    aw_spill_in.size  = BeatSize;
    aw_spill_in.burst = BurstIncr;
    aw_spill_in.cache = CacheModifiable;
  end

  ion_fifo #(
      .data_t(pq_axi_ax_t),
      .Depth (SpillDepth)
  ) u_aw_spill (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (aw_spill_in_ready),
      .in_data  (aw_spill_in),
      .out_valid(aw_spill_out_valid),
      .out_ready(mem_rsp_i.aw_ready),
      .out_data (aw_spill_out),
      .count    (aw_spill_count)
  );

  assign owner_in.slot = wr_aw.slot;
  assign owner_in.cpl  = wr_aw.cpl;

  ion_fifo #(
      .data_t(write_owner_t),
      .Depth (OwnerDepth)
  ) u_owner (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (owner_in_ready),
      .in_data  (owner_in),
      .out_valid(owner_valid),
      .out_ready(b_valid_q),
      .out_data (owner_head),
      .count    (owner_count)
  );

  // Register W
  assign wr_w_ready      = live_q && w_spill_in_ready;
  assign w_spill_in.data = wr_w.data;
  assign w_spill_in.strb = wr_w.strb;
  assign w_spill_in.last = wr_w.last;

  ion_fifo #(
      .data_t(pq_axi_w_t),
      .Depth (SpillDepth)
  ) u_w_spill (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (live_q && wr_w_valid),
      .in_ready (w_spill_in_ready),
      .in_data  (w_spill_in),
      .out_valid(w_spill_out_valid),
      .out_ready(mem_rsp_i.w_ready),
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

  // Register R and decode its requester
  assign r_take = live_q && mem_rsp_i.r_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_to_desc_q <= 1'b0;
      r_to_seg_q  <= 1'b0;
      r_to_data_q <= 1'b0;
      r_to_id_q   <= 1'b0;
      r_id_q      <= '0;
      r_resp_q    <= RespOkay;
      r_last_q    <= 1'b0;
    end else begin
      r_to_desc_q <= r_take && (mem_rsp_i.r.id == DescId);
      r_to_seg_q  <= r_take && (mem_rsp_i.r.id == SegId);
      r_to_data_q <= r_take && (mem_rsp_i.r.id < IdWidth'(DataIds));
      r_to_id_q   <= r_take && (mem_rsp_i.r.id >= IdReadFirst);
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
  assign r_beat.id    = r_id_q;
  assign r_beat.data  = r_data_q;
  assign r_beat.resp  = r_resp_q;
  assign r_beat.last  = r_last_q;
  assign desc_r_valid = r_to_desc_q;
  assign seg_r_valid  = r_to_seg_q;
  assign data_r_valid = r_to_data_q;
  assign id_r_valid   = r_to_id_q;
  assign desc_r       = r_beat;
  assign seg_r        = r_beat;
  assign data_r       = r_beat;
  assign id_r         = r_beat;

  // Register B and tag it with its owner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_err_q   <= 1'b0;
    end else begin
      b_valid_q <= live_q && mem_rsp_i.b_valid;
      b_err_q   <= mem_rsp_i.b.resp[1];
    end
  end

  assign wr_b_valid = b_valid_q;
  assign wr_b.slot  = owner_head.slot;
  assign wr_b.cpl   = owner_head.cpl;
  assign wr_b.err   = b_err_q;

  // Assertions

  // Configuration the structs were sized for
  if (Cfg.addr_width != AddrWidth || Cfg.data_width != DataWidth || Cfg.id_width != IdWidth
      || Cfg.max_burst_beats != MaxBurstBeats || Cfg.slots != Slots) begin : gen_cfg_check
    $error("ion_pq_memport: configuration does not match the package widths");
  end

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Outstanding bursts, for checks only
  localparam int unsigned ReadIds = 2 ** IdWidth;
  localparam int unsigned CountWidth = 12;

  typedef logic [CountWidth-1:0] count_t;

  count_t       read_outstanding  [ReadIds];
  count_t       write_outstanding;
  count_t       result_outstanding[  Slots];
  logic   [7:0] w_lens            [      $];
  logic   [7:0] w_beat;
  logic         ar_sent;
  logic         r_seen;
  logic         aw_sent;
  logic         w_sent;
  logic         b_seen;

  assign ar_sent = mem_req_o.ar_valid && mem_rsp_i.ar_ready;
  assign r_seen  = mem_rsp_i.r_valid && mem_req_o.r_ready;
  assign aw_sent = mem_req_o.aw_valid && mem_rsp_i.aw_ready;
  assign w_sent  = mem_req_o.w_valid && mem_rsp_i.w_ready;
  assign b_seen  = mem_rsp_i.b_valid && mem_req_o.b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned id = 0; id < ReadIds; id++) begin
        read_outstanding[id] <= '0;
      end
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        result_outstanding[slot] <= '0;
      end
      write_outstanding <= '0;
    end else begin
      for (int unsigned id = 0; id < ReadIds; id++) begin
        logic sent;
        logic returned;
        sent = ar_sent && (int'(mem_req_o.ar.id) == int'(id));
        returned = r_seen && mem_rsp_i.r.last && (int'(mem_rsp_i.r.id) == int'(id));
        read_outstanding[id] <= read_outstanding[id] + count_t'(sent) - count_t'(returned);
      end
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        logic issued;
        logic answered;
        issued   = aw_take && !wr_aw.cpl && (int'(wr_aw.slot) == int'(slot));
        answered = b_valid_q && !owner_head.cpl && (int'(owner_head.slot) == int'(slot));
        result_outstanding[slot] <= result_outstanding[slot] + count_t'(issued)
                                    - count_t'(answered);
      end
      write_outstanding <= write_outstanding + count_t'(aw_sent) - count_t'(b_seen);
    end
  end

  // Follow W against the AW lengths, for checks only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_lens.delete();
      w_beat <= '0;
    end else begin
      if (w_sent && w_lens.size() != 0) begin
        if (w_beat == w_lens[0]) begin
          void'(w_lens.pop_front());
          w_beat <= '0;
        end else begin
          w_beat <= w_beat + 8'd1;
        end
      end
      if (aw_take) begin
        w_lens.push_back(wr_aw.len);
      end
    end
  end

  // Manager channels hold until ready
  ion_pq_memport_ar_stable :
  assert property (mem_req_o.ar_valid && !mem_rsp_i.ar_ready |=> mem_req_o.ar_valid && $stable(
      mem_req_o.ar
  ))
  else $error("ion_pq_memport: AR changed before it was taken");

  ion_pq_memport_aw_stable :
  assert property (mem_req_o.aw_valid && !mem_rsp_i.aw_ready |=> mem_req_o.aw_valid && $stable(
      mem_req_o.aw
  ))
  else $error("ion_pq_memport: AW changed before it was taken");

  ion_pq_memport_w_stable :
  assert property (mem_req_o.w_valid && !mem_rsp_i.w_ready |=> mem_req_o.w_valid && $stable(
      mem_req_o.w
  ))
  else $error("ion_pq_memport: W changed before it was taken");

  // Requesters hold until ready
  ion_pq_memport_desc_ar_stable :
  assert property (desc_ar_valid && !desc_ar_ready |=> desc_ar_valid && $stable(desc_ar))
  else $error("ion_pq_memport: descriptor request changed before it was taken");

  ion_pq_memport_seg_ar_stable :
  assert property (seg_ar_valid && !seg_ar_ready |=> seg_ar_valid && $stable(seg_ar))
  else $error("ion_pq_memport: segment-table request changed before it was taken");

  ion_pq_memport_id_ar_stable :
  assert property (id_ar_valid && !id_ar_ready |=> id_ar_valid && $stable(id_ar))
  else $error("ion_pq_memport: identifier request changed before it was taken");

  ion_pq_memport_data_ar_stable :
  assert property (data_ar_valid && !data_ar_ready |=> data_ar_valid && $stable(data_ar))
  else $error("ion_pq_memport: data request changed before it was taken");

  ion_pq_memport_wr_aw_stable :
  assert property (wr_aw_valid && !wr_aw_ready |=> wr_aw_valid && $stable(wr_aw))
  else $error("ion_pq_memport: write request changed before it was taken");

  ion_pq_memport_wr_w_stable :
  assert property (wr_w_valid && !wr_w_ready |=> wr_w_valid && $stable(wr_w))
  else $error("ion_pq_memport: write beat changed before it was taken");

  // Requesters use their own IDs
  ion_pq_memport_desc_id :
  assert property (desc_ar_valid |-> desc_ar.id == DescId)
  else $error("ion_pq_memport: descriptor read on ID %0d", desc_ar.id);

  ion_pq_memport_seg_id :
  assert property (seg_ar_valid |-> seg_ar.id == SegId)
  else $error("ion_pq_memport: segment-table read on ID %0d", seg_ar.id);

  ion_pq_memport_id_id :
  assert property (id_ar_valid |-> 32'(id_ar.id) >= 32'(IdReadFirst)
                   && 32'(id_ar.id) < 32'(IdReadFirst) + IdReadIds)
  else $error("ion_pq_memport: identifier read on ID %0d", id_ar.id);

  ion_pq_memport_data_id :
  assert property (data_ar_valid |-> data_ar.id < IdWidth'(DataIds))
  else $error("ion_pq_memport: data read on ID %0d", data_ar.id);

  // Bursts are short, aligned and inside one page
  ion_pq_memport_ar_len :
  assert property (mem_req_o.ar_valid |-> mem_req_o.ar.len <= 8'(MaxLen))
  else $error("ion_pq_memport: AR length %0d", mem_req_o.ar.len);

  ion_pq_memport_aw_len :
  assert property (mem_req_o.aw_valid |-> mem_req_o.aw.len <= 8'(MaxLen))
  else $error("ion_pq_memport: AW length %0d", mem_req_o.aw.len);

  ion_pq_memport_ar_aligned :
  assert property (mem_req_o.ar_valid |-> mem_req_o.ar.addr[BeatShift-1:0] == '0)
  else $error("ion_pq_memport: AR address %h not beat aligned", mem_req_o.ar.addr);

  ion_pq_memport_aw_aligned :
  assert property (mem_req_o.aw_valid |-> mem_req_o.aw.addr[BeatShift-1:0] == '0)
  else $error("ion_pq_memport: AW address %h not beat aligned", mem_req_o.aw.addr);

  ion_pq_memport_ar_page :
  assert property (mem_req_o.ar_valid |->
    PageBeatWidth'(mem_req_o.ar.addr[11:BeatShift]) + PageBeatWidth'(mem_req_o.ar.len[3:0])
      < PageBeatWidth'(PageBeats))
  else
    $error(
        "ion_pq_memport: AR at %h, length %0d, crosses a page", mem_req_o.ar.addr, mem_req_o.ar.len
    );

  ion_pq_memport_aw_page :
  assert property (mem_req_o.aw_valid |->
    PageBeatWidth'(mem_req_o.aw.addr[11:BeatShift]) + PageBeatWidth'(mem_req_o.aw.len[3:0])
      < PageBeatWidth'(PageBeats))
  else
    $error(
        "ion_pq_memport: AW at %h, length %0d, crosses a page", mem_req_o.aw.addr, mem_req_o.aw.len
    );

  // Responses only for outstanding bursts
  ion_pq_memport_r_outstanding :
  assert property (r_seen |-> read_outstanding[mem_rsp_i.r.id] != '0)
  else $error("ion_pq_memport: R on ID %0d with no read outstanding", mem_rsp_i.r.id);

  ion_pq_memport_b_outstanding :
  assert property (b_seen |-> write_outstanding != '0 && mem_rsp_i.b.id == WriteId)
  else $error("ion_pq_memport: B with no write outstanding");

  ion_pq_memport_b_owner :
  assert property (b_valid_q |-> owner_valid)
  else $error("ion_pq_memport: B with no recorded owner");

  // Write data follows its address
  ion_pq_memport_w_last :
  assert property (w_sent |-> w_lens.size() != 0 && mem_req_o.w.last == (w_beat == w_lens[0]))
  else
    $error("ion_pq_memport: W beat %0d with WLAST %0d against its burst", w_beat, mem_req_o.w.last);

  // A completion write follows the responses of its job's result writes
  ion_pq_memport_cpl_after_results :
  assert property (aw_take && wr_aw.cpl |-> result_outstanding[wr_aw.slot] == '0)
  else $error("ion_pq_memport: completion of slot %0d before its result responses", wr_aw.slot);

  // Ready outputs stay low until the first cycle out of reset
  ion_pq_memport_quiet_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !live_q |->
    !desc_ar_ready && !seg_ar_ready && !id_ar_ready && !data_ar_ready && !wr_aw_ready
    && !wr_w_ready && !mem_req_o.r_ready && !mem_req_o.b_ready && !desc_r_valid && !seg_r_valid
    && !data_r_valid && !id_r_valid && !wr_b_valid)
  else $error("ion_pq_memport: handshake active before the first cycle out of reset");
`endif

endmodule
