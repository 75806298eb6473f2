// Ionia-EMB port coverage

module ion_cov
  import ion_pkg::*;
(
  input logic          clk,
  input logic          rst_n,
  input ion_axi_req_t  mem_req,
  input ion_axi_rsp_t  mem_rsp,
  input ion_lite_req_t reg_req,
  input ion_lite_rsp_t reg_rsp,
  input logic          irq
);

  localparam int unsigned Rings = 8;

  // Ring operations seen at the register port
  typedef enum int {
    OpPause,
    OpDrain,
    OpAbort,
    OpResume,
    OpReweight,
    OpRebaseEnabled,
    OpRebaseDisabled,
    OpResizeEnabled,
    OpResizeDisabled,
    OpDoorbellHeld
  } ion_ring_op_e;

  // Register outcomes
  typedef enum int {
    RegStageRefusedPending,
    RegStageRefusedMalformed,
    RegCommitRefused,
    RegRingWriteRefused,
    RegCommitWaitsRoom,
    RegEventPopEmpty,
    RegUnmappedRead,
    RegUnmappedWrite
  } ion_reg_event_e;

  // Row reads in flight
  int unsigned row_out;
  logic ar_row;
  logic r_row_last;

  assign ar_row = mem_req.ar_valid && mem_rsp.ar_ready && mem_req.ar.id < IdWidth'(NumRowIds);
  assign r_row_last = mem_rsp.r_valid && mem_req.r_ready && mem_rsp.r.last &&
                      mem_rsp.r.id < IdWidth'(NumRowIds);

  // Count synchronously, so that the first edge in reset still sees the count
  always_ff @(posedge clk) begin
    if (!rst_n) row_out <= 0;
    else row_out <= row_out + (ar_row ? 1 : 0) - (r_row_last ? 1 : 0);
  end

  // Register writes, paired in order
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic [15:0] read_addr;
  logic [3:0] ring_ctrl[Rings];
  logic [6:0] event_count;
  logic head_empty;
  logic commit_requested;

  int unsigned ring_op;
  int unsigned reg_event;
  bit traffic;

  covergroup ion_cg_ring_op;
    cp_op: coverpoint ring_op {
      bins pause = {OpPause};
      bins drain = {OpDrain};
      bins abort = {OpAbort};
      bins resume = {OpResume};
      bins reweight = {OpReweight};
      bins rebase_enabled = {OpRebaseEnabled};
      bins rebase_disabled = {OpRebaseDisabled};
      bins resize_enabled = {OpResizeEnabled};
      bins resize_disabled = {OpResizeDisabled};
      bins doorbell_held = {OpDoorbellHeld};
    }
    cp_traffic: coverpoint traffic {bins under_traffic = {1};}
    x_op_traffic: cross cp_op, cp_traffic;
  endgroup

  covergroup ion_cg_reg;
    cp_event: coverpoint reg_event {
      bins stage_refused_pending = {RegStageRefusedPending};
      bins stage_refused_malformed = {RegStageRefusedMalformed};
      bins commit_refused = {RegCommitRefused};
      bins ring_write_refused = {RegRingWriteRefused};
      bins commit_waits_room = {RegCommitWaitsRoom};
      bins event_pop_empty = {RegEventPopEmpty};
      bins unmapped_read = {RegUnmappedRead};
      bins unmapped_write = {RegUnmappedWrite};
    }
  endgroup

  ion_cg_ring_op cg_ring_op = new();
  ion_cg_reg cg_reg = new();

  function automatic void sample_ring_op(int unsigned op);
    ring_op = op;
    traffic = row_out != 0;
    cg_ring_op.sample();
  endfunction

  function automatic void sample_reg(int unsigned ev);
    reg_event = ev;
    cg_reg.sample();
  endfunction

  // Decode one completed register write
  function automatic void note_write(logic [15:0] addr, logic [31:0] data, logic [1:0] resp);
    int unsigned ring;
    logic [5:0] offset;
    if (resp != RespOkay) sample_reg(RegUnmappedWrite);
    if (addr == RegCommit) commit_requested = 1;
    if (addr == RegEventPop && head_empty) sample_reg(RegEventPopEmpty);
    if (addr < RegRingBase || addr >= RegRingBase + Rings * RegRingStride) return;
    ring = (addr - RegRingBase) / RegRingStride;
    offset = 6'((addr - RegRingBase) % RegRingStride);
    case (offset)
      RingCtrl: begin
        if (data[3] && !ring_ctrl[ring][3]) sample_ring_op(OpAbort);
        else if (data[2] && !ring_ctrl[ring][2]) sample_ring_op(OpDrain);
        else if (data[1] && !ring_ctrl[ring][1]) sample_ring_op(OpPause);
        else if (data[0] && ring_ctrl[ring][3:1] != 0 && data[3:1] == 0) sample_ring_op(OpResume);
        ring_ctrl[ring] = data[3:0];
      end
      RingWeight: sample_ring_op(OpReweight);
      RingDescLo, RingDescHi, RingCplLo, RingCplHi: begin
        sample_ring_op(ring_ctrl[ring][0] ? OpRebaseEnabled : OpRebaseDisabled);
      end
      RingSize: sample_ring_op(ring_ctrl[ring][0] ? OpResizeEnabled : OpResizeDisabled);
      RingProd: if (ring_ctrl[ring][3:1] != 0) sample_ring_op(OpDoorbellHeld);
      default: ;
    endcase
  endfunction

  // Decode one completed register read
  function automatic void note_read(logic [15:0] addr, logic [31:0] data, logic [1:0] resp);
    if (resp != RespOkay) sample_reg(RegUnmappedRead);
    case (addr)
      RegError: begin
        if (data[0]) sample_reg(RegStageRefusedPending);
        if (data[1]) sample_reg(RegStageRefusedMalformed);
        if (data[2]) sample_reg(RegCommitRefused);
        if (data[3]) sample_reg(RegRingWriteRefused);
      end
      RegEventCount: event_count = data[6:0];
      RegEventHead: head_empty = !data[31];
      RegCommitStatus: begin
        if (data[0] && commit_requested && event_count == 7'd64) sample_reg(RegCommitWaitsRoom);
        if (!data[0]) commit_requested = 0;
      end
      default: ;
    endcase
  endfunction

  // Monitor state changes in the decode functions too, so every update is blocking
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (ring_ctrl[r]) ring_ctrl[r] = '0;
      event_count = '0;
      head_empty = 0;
      commit_requested = 0;
    end else begin
      if (reg_rsp.b_valid && reg_req.b_ready) note_write(write_addr, write_data, reg_rsp.b_resp);
      if (reg_rsp.r_valid && reg_req.r_ready) note_read(read_addr, reg_rsp.r.data, reg_rsp.r.resp);
      if (reg_req.aw_valid && reg_rsp.aw_ready) write_addr = reg_req.aw.addr;
      if (reg_req.w_valid && reg_rsp.w_ready) write_data = reg_req.w.data;
      if (reg_req.ar_valid && reg_rsp.ar_ready) read_addr = reg_req.ar.addr;
    end
  end

  // Port cover properties
  logic reset_seen;

  always_ff @(posedge clk) reset_seen <= !rst_n;

  ion_reset_all_reads_out :
  cover property (@(posedge clk) !rst_n && row_out == NumTags);

  ion_all_reads_out :
  cover property (@(posedge clk) disable iff (!rst_n) row_out == NumTags);

  ion_first_cycle_read :
  cover property (@(posedge clk) rst_n && reset_seen && reg_req.ar_valid);

  ion_row_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
    mem_req.ar_valid && !mem_rsp.ar_ready && mem_req.ar.id < IdWidth'(NumRowIds));

  ion_row_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    mem_rsp.r_valid && mem_rsp.r.resp != RespOkay && mem_rsp.r.id < IdWidth'(NumRowIds));

  ion_desc_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    mem_rsp.r_valid && mem_rsp.r.resp != RespOkay && mem_rsp.r.id == DescId);

  ion_meta_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    mem_rsp.r_valid && mem_rsp.r.resp != RespOkay && mem_rsp.r.id == MetaId);

  ion_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    mem_rsp.b_valid && mem_rsp.b.resp != RespOkay);

  ion_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) mem_req.w_valid && !mem_rsp.w_ready);

  ion_burst_16_beats :
  cover property (@(posedge clk) disable iff (!rst_n) mem_req.ar_valid && mem_req.ar.len == 8'd15);

  ion_irq_rise :
  cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);

endmodule
