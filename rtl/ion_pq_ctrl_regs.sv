// PQ control register file

module ion_pq_ctrl_regs
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg        = IonPqCfg,
    parameter type         lite_req_t = pq_lite_req_t,
    parameter type         lite_rsp_t = pq_lite_rsp_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  lite_req_t                      reg_req_i,
    output lite_rsp_t                      reg_rsp_o,
    output logic                           irq_o,
    output logic      [AddrWidth-1:0]      ring_base_o,
    output logic      [SizeLogWidth-1:0]   ring_size_log_o,
    output logic      [AddrWidth-1:0]      cpl_base_o,
    output logic      [31:0]               prod_o,
    output logic                           fetch_en_o,
    output logic                           abort_o,
    output logic                           rebase_o,
    input  logic      [31:0]               cons_i,
    input  logic                           desc_err_i,
    input  logic                           cpl_valid_i,
    input  pq_cpl_t                        cpl_i,
    input  logic      [2:0]                items_scanned_i,
    input  logic                           inserted_i
);

  localparam int unsigned RingBaseLow = 6;
  localparam int unsigned CplBaseLow = 5;
  localparam int unsigned MaxSizeLog = 16;
  localparam int unsigned CauseWidth = 3;

  // Control, status and cause bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlPause = 1;
  localparam int unsigned CtrlAbort = 2;
  localparam int unsigned CauseCpl = 0;
  localparam int unsigned CauseHalt = 1;
  localparam int unsigned CauseAbortDone = 2;

  localparam logic [31:0] CapsValue = {
    10'b0, 3'b111, 3'b111, 7'(Cfg.max_segments), 9'(Cfg.list_cells)
  };

  typedef logic [11:0] reg_addr_t;
  typedef logic [31:0] word_t;

  // Register port state
  logic                                 active_q;
  logic                                 aw_held_q;
  logic      [                    11:2] aw_addr_q;
  logic                                 w_held_q;
  word_t                                w_data_q;
  logic      [                     3:0] w_strb_q;
  logic                                 b_valid_q;
  logic      [                     1:0] b_resp_q;
  logic                                 ar_pending_q;
  logic      [                    11:2] ar_addr_q;
  logic                                 r_valid_q;
  word_t                                r_data_q;
  logic      [                     1:0] r_resp_q;

  // Ring and global registers
  logic      [AddrWidth-1:RingBaseLow]  ring_base_q;
  logic      [      SizeLogWidth-1:0]   size_log_q;
  logic                                 size_set_q;
  word_t                                size_read;
  logic      [ AddrWidth-1:CplBaseLow]  cpl_base_q;
  logic      [                    31:0] prod_q;
  logic                                 enable_q;
  logic                                 pause_q;
  logic                                 halted_q;
  logic                                 halt_desc_q;
  logic                                 halt_cpl_q;
  logic                                 refused_q;
  logic                                 abort_q;
  logic                                 abort_wait_q;
  logic      [        CauseWidth-1:0]   irq_cause_q;
  logic      [        CauseWidth-1:0]   irq_enable_q;
  pq_status_t                           error_q;
  logic      [                    31:0] cpl_idx_q;

  // Counters
  logic      [                    31:0] jobs_q;
  logic      [                    63:0] items_q;
  logic      [                    63:0] inserted_q;
  logic      [                    63:0] busy_cycles_q;

  // Write decode
  logic                                 wr_fire;
  reg_addr_t                            wr_addr;
  logic                                 wr_mapped;
  logic      [                    31:0] wr_bit_mask;
  logic                                 wr_ring;
  logic                                 ring_ok;
  logic                                 size_ok;
  word_t                                size_value;
  logic                                 busy;
  logic      [        CauseWidth-1:0]   cause_set;

  // Read decode
  reg_addr_t                            rd_addr;
  logic                                 rd_mapped;
  word_t                                rd_data;

  // Tell whether an address holds a register
  function automatic logic reg_hit(input reg_addr_t addr);
    unique case (addr)
      RegId, RegCaps, RegStatus, RegCtrl, RegIrqCause, RegIrqEnable, RegError, RegRingBaseLo,
          RegRingBaseHi, RegRingSize, RegCplBaseLo, RegCplBaseHi, RegProd, RegCons, RegCplIdx,
          RegJobs, RegItemsLo, RegItemsHi, RegInsertedLo, RegInsertedHi, RegBusyLo, RegBusyHi:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Merge written bytes into a field
  function automatic word_t merge_bytes(input word_t old, input word_t data, input word_t mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Handshakes
  // Readies are products of flops, and active_q holds them low until the first cycle after
  // reset, so no ready depends on the reset pin.
  assign reg_rsp_o.aw_ready = active_q && !aw_held_q && !b_valid_q;
  assign reg_rsp_o.w_ready = active_q && !w_held_q && !b_valid_q;
  assign reg_rsp_o.b_valid = b_valid_q;
  assign reg_rsp_o.b_resp = b_resp_q;
  assign reg_rsp_o.ar_ready = active_q && !ar_pending_q && !r_valid_q;
  assign reg_rsp_o.r_valid = r_valid_q;
  assign reg_rsp_o.r.data = r_data_q;
  assign reg_rsp_o.r.resp = r_resp_q;

  // Decode the held write
  assign wr_fire = aw_held_q && w_held_q;
  assign wr_addr = {aw_addr_q, 2'b00};
  assign wr_mapped = reg_hit(wr_addr);
  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : gen_bit_mask
    assign wr_bit_mask[8*byte_index+:8] = {8{w_strb_q[byte_index]}};
  end

  // Check a ring write
  assign busy = (cons_i != cpl_idx_q);
  assign wr_ring = wr_fire && (wr_addr == RegRingBaseLo || wr_addr == RegRingBaseHi ||
      wr_addr == RegRingSize || wr_addr == RegCplBaseLo || wr_addr == RegCplBaseHi);
  // The ring has no size until one is written, so RING_SIZE reads zero until then, while fetch
  // takes it as a ring of one descriptor
  assign size_read = size_set_q ? 32'(1) << size_log_q : '0;
  assign size_value = merge_bytes(size_read, w_data_q, wr_bit_mask);
  assign size_ok = (size_value != '0) && ((size_value & (size_value - 32'd1)) == '0) &&
      (size_value <= (32'd1 << MaxSizeLog));
  assign ring_ok = !enable_q && !busy && ((wr_addr != RegRingSize) || size_ok);

  // Port state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      aw_held_q    <= 1'b0;
      aw_addr_q    <= '0;
      w_held_q     <= 1'b0;
      w_data_q     <= '0;
      w_strb_q     <= '0;
      b_valid_q    <= 1'b0;
      b_resp_q     <= RespOkay;
      ar_pending_q <= 1'b0;
      ar_addr_q    <= '0;
      r_valid_q    <= 1'b0;
      r_data_q     <= '0;
      r_resp_q     <= RespOkay;
    end else begin
      active_q <= 1'b1;

      // Capture address and data
      if (reg_req_i.aw_valid && reg_rsp_o.aw_ready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= reg_req_i.aw.addr[11:2];
      end
      if (reg_req_i.w_valid && reg_rsp_o.w_ready) begin
        w_held_q <= 1'b1;
        w_data_q <= reg_req_i.w.data;
        w_strb_q <= reg_req_i.w.strb;
      end

      // Answer the write
      if (wr_fire) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_mapped ? RespOkay : RespSlvErr;
      end else if (reg_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end

      // Read in two steps
      if (reg_req_i.ar_valid && reg_rsp_o.ar_ready) begin
        ar_pending_q <= 1'b1;
        ar_addr_q    <= reg_req_i.ar.addr[11:2];
      end
      if (ar_pending_q) begin
        ar_pending_q <= 1'b0;
        r_valid_q    <= 1'b1;
        r_data_q     <= rd_mapped ? rd_data : '0;
        r_resp_q     <= rd_mapped ? RespOkay : RespSlvErr;
      end else if (reg_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Collect interrupt causes
  always_comb begin
    cause_set                 = '0;
    cause_set[CauseCpl]       = cpl_valid_i;
    cause_set[CauseHalt]      = desc_err_i || (cpl_valid_i && cpl_i.status.cpl_write_err);
    cause_set[CauseAbortDone] = abort_wait_q && !busy;
  end

  // Ring registers, control and status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_q  <= '0;
      size_log_q   <= '0;
      size_set_q   <= 1'b0;
      cpl_base_q   <= '0;
      prod_q       <= '0;
      enable_q     <= 1'b0;
      pause_q      <= 1'b0;
      halted_q     <= 1'b0;
      halt_desc_q  <= 1'b0;
      halt_cpl_q   <= 1'b0;
      refused_q    <= 1'b0;
      abort_q      <= 1'b0;
      abort_wait_q <= 1'b0;
      irq_cause_q  <= '0;
      irq_enable_q <= '0;
      error_q      <= '0;
      cpl_idx_q    <= '0;
    end else begin
      abort_q <= 1'b0;

      // Halt on a failed descriptor read or completion write
      if (desc_err_i) begin
        halted_q    <= 1'b1;
        halt_desc_q <= 1'b1;
      end
      if (cpl_valid_i && cpl_i.status.cpl_write_err) begin
        halted_q   <= 1'b1;
        halt_cpl_q <= 1'b1;
      end

      // Count completions
      if (cpl_valid_i) begin
        cpl_idx_q <= cpl_idx_q + 32'd1;
        if (cpl_i.status != '0) error_q <= cpl_i.status;
      end

      // Report the end of an abort
      if (abort_wait_q && !busy) abort_wait_q <= 1'b0;
      irq_cause_q <= irq_cause_q | cause_set;

      // Apply a register write
      if (wr_fire) begin
        unique case (wr_addr)
          RegCtrl: begin
            if (w_strb_q[0]) begin
              enable_q <= w_data_q[CtrlEnable] && !w_data_q[CtrlAbort];
              pause_q  <= w_data_q[CtrlPause];
              if (!w_data_q[CtrlEnable]) begin
                halted_q    <= 1'b0;
                halt_desc_q <= 1'b0;
                halt_cpl_q  <= 1'b0;
              end
              if (w_data_q[CtrlAbort]) begin
                abort_q      <= 1'b1;
                abort_wait_q <= 1'b1;
              end
            end
          end
          RegIrqCause: begin
            irq_cause_q <= (irq_cause_q & ~CauseWidth'(w_data_q & wr_bit_mask)) | cause_set;
          end
          RegIrqEnable: begin
            irq_enable_q <= CauseWidth'(merge_bytes(32'(irq_enable_q), w_data_q, wr_bit_mask));
          end
          RegProd: prod_q <= merge_bytes(prod_q, w_data_q, wr_bit_mask);
          default: ;
        endcase

        // Rebase, resize and completion base, only while disabled and idle
        if (wr_ring) begin
          refused_q <= !ring_ok;
          if (ring_ok) begin
            prod_q    <= '0;
            cpl_idx_q <= '0;
            unique case (wr_addr)
              RegRingBaseLo: begin
                ring_base_q[31:RingBaseLow] <= 26'(merge_bytes(
                    {ring_base_q[31:RingBaseLow], 6'b0}, w_data_q, wr_bit_mask) >> RingBaseLow);
              end
              RegRingBaseHi: begin
                ring_base_q[AddrWidth-1:32] <=
                    16'(merge_bytes(32'(ring_base_q[AddrWidth-1:32]), w_data_q, wr_bit_mask));
              end
              RegRingSize: begin
                size_log_q <= SizeLogWidth'($clog2(size_value));
                size_set_q <= 1'b1;
              end
              RegCplBaseLo: begin
                cpl_base_q[31:CplBaseLow] <= 27'(merge_bytes(
                    {cpl_base_q[31:CplBaseLow], 5'b0}, w_data_q, wr_bit_mask) >> CplBaseLow);
              end
              RegCplBaseHi: begin
                cpl_base_q[AddrWidth-1:32] <=
                    16'(merge_bytes(32'(cpl_base_q[AddrWidth-1:32]), w_data_q, wr_bit_mask));
              end
              default: ;
            endcase
          end
        end
      end
    end
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q        <= '0;
      items_q       <= '0;
      inserted_q    <= '0;
      busy_cycles_q <= '0;
    end else begin
      if (cpl_valid_i) jobs_q <= jobs_q + 32'd1;
      items_q    <= items_q + 64'(items_scanned_i);
      inserted_q <= inserted_q + 64'(inserted_i);
      if (busy) busy_cycles_q <= busy_cycles_q + 64'd1;
    end
  end

  // Only the completion's status is read here
  logic unused_cpl_bits;
  assign unused_cpl_bits = ^cpl_i.seq;

  // Read data
  assign rd_addr   = {ar_addr_q, 2'b00};
  assign rd_mapped = reg_hit(rd_addr);
  always_comb begin
    rd_data = '0;
    unique case (rd_addr)
      RegId:         rd_data = IdValue;
      RegCaps:       rd_data = CapsValue;
      RegStatus: begin
        rd_data = {
          25'b0, refused_q, halt_cpl_q, halt_desc_q, halted_q, busy, pause_q, enable_q
        };
      end
      RegCtrl:       rd_data = {30'b0, pause_q, enable_q};
      RegIrqCause:   rd_data = 32'(irq_cause_q);
      RegIrqEnable:  rd_data = 32'(irq_enable_q);
      RegError:      rd_data = 32'(error_q);
      RegRingBaseLo: rd_data = {ring_base_q[31:RingBaseLow], 6'b0};
      RegRingBaseHi: rd_data = 32'(ring_base_q[AddrWidth-1:32]);
      RegRingSize:   rd_data = size_read;
      RegCplBaseLo:  rd_data = {cpl_base_q[31:CplBaseLow], 5'b0};
      RegCplBaseHi:  rd_data = 32'(cpl_base_q[AddrWidth-1:32]);
      RegProd:       rd_data = prod_q;
      RegCons:       rd_data = cons_i;
      RegCplIdx:     rd_data = cpl_idx_q;
      RegJobs:       rd_data = jobs_q;
      RegItemsLo:    rd_data = items_q[31:0];
      RegItemsHi:    rd_data = items_q[63:32];
      RegInsertedLo: rd_data = inserted_q[31:0];
      RegInsertedHi: rd_data = inserted_q[63:32];
      RegBusyLo:     rd_data = busy_cycles_q[31:0];
      RegBusyHi:     rd_data = busy_cycles_q[63:32];
      default:       rd_data = '0;
    endcase
  end

  // Outputs
  assign irq_o           = |(irq_cause_q & irq_enable_q);
  assign ring_base_o     = {ring_base_q, 6'b0};
  assign ring_size_log_o = size_log_q;
  assign cpl_base_o      = {cpl_base_q, 5'b0};
  assign prod_o          = prod_q;
  assign fetch_en_o      = enable_q && !pause_q && !halted_q;
  assign abort_o         = abort_q;
  assign rebase_o        = wr_ring && ring_ok;

  // Assertions
`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_pq_regs_b_stable :
  assert property (reg_rsp_o.b_valid && !reg_req_i.b_ready |=> reg_rsp_o.b_valid &&
      $stable(reg_rsp_o.b_resp))
  else $error("ion_pq_ctrl_regs: write response changed while stalled");

  ion_pq_regs_r_stable :
  assert property (reg_rsp_o.r_valid && !reg_req_i.r_ready |=> reg_rsp_o.r_valid &&
      $stable(reg_rsp_o.r))
  else $error("ion_pq_ctrl_regs: read response changed while stalled");

  ion_pq_regs_size_range :
  assert property (size_log_q <= SizeLogWidth'(MaxSizeLog))
  else $error("ion_pq_ctrl_regs: ring size past its range");

  ion_pq_regs_rebase_idle :
  assert property (rebase_o |-> !enable_q)
  else $error("ion_pq_ctrl_regs: ring rebased while enabled");

  ion_pq_regs_abort_disables :
  assert property (abort_o |-> !enable_q)
  else $error("ion_pq_ctrl_regs: ring still enabled after an abort");

  ion_pq_regs_no_completion_when_idle :
  assert property (cpl_valid_i |-> busy)
  else $error("ion_pq_ctrl_regs: completion with no job in flight");
`endif

endmodule
