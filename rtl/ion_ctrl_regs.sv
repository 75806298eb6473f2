// Control register file

module ion_ctrl_regs
  import ion_pkg::*;
#(
    parameter ion_cfg_t Cfg        = IonCfgS,
    parameter type      lite_req_t = ion_lite_req_t,
    parameter type      lite_rsp_t = ion_lite_rsp_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  lite_req_t                               reg_req_i,
    output lite_rsp_t                               reg_rsp_o,
    output logic                                    irq_o,
    output logic                                    stage_valid_o,
    output ion_stage_t                              stage_o,
    input  logic                                    stage_refused_i,
    output logic                                    commit_valid_o,
    output logic       [        Cfg.num_tables-1:0] commit_mask_o,
    input  logic                                    commit_refused_i,
    input  logic                                    commit_pending_i,
    output logic       [            TableWidth-1:0] tbl_sel_o,
    input  logic       [              GenWidth-1:0] tbl_gen_i,
    input  logic       [                       1:0] tbl_valid_i,
    input  logic                                    tbl_q8_i,
    input  logic                                    event_valid_i,
    input  ion_event_t                              event_i,
    input  logic       [  $clog2(EventDepth+1)-1:0] event_count_i,
    output logic                                    event_pop_o,
    output logic       [             AddrWidth-1:0] ring_desc_base_o[Cfg.num_rings],
    output logic       [                       3:0] ring_size_o     [Cfg.num_rings],
    output logic       [             AddrWidth-1:0] ring_cpl_base_o [Cfg.num_rings],
    output logic       [              SeqWidth-1:0] ring_prod_o     [Cfg.num_rings],
    output logic       [                       3:0] ring_weight_o   [Cfg.num_rings],
    output logic       [         Cfg.num_rings-1:0] ring_fetch_en_o,
    output logic       [         Cfg.num_rings-1:0] ring_abort_o,
    output logic       [         Cfg.num_rings-1:0] ring_reset_o,
    input  logic       [              SeqWidth-1:0] ring_cons_i     [Cfg.num_rings],
    input  logic       [              SeqWidth-1:0] ring_cpl_idx_i  [Cfg.num_rings],
    input  logic       [         Cfg.num_rings-1:0] ring_idle_i,
    input  logic       [         Cfg.num_rings-1:0] desc_err_i,
    input  logic       [         Cfg.num_rings-1:0] cpl_done_i,
    input  logic       [         Cfg.num_rings-1:0] cpl_err_i,
    input  logic       [$clog2(Cfg.num_jobs+1)-1:0] jobs_in_flight_i
);

  localparam int unsigned Rings = Cfg.num_rings;
  localparam int unsigned EventCountWidth = $clog2(EventDepth + 1);
  localparam int unsigned CauseWidth = 26;
  localparam int unsigned ErrorWidth = 4;
  localparam int unsigned DescBaseLow = 6;
  localparam int unsigned CplBaseLow = 5;
  localparam int unsigned RingWordWidth = 10;

  // Interrupt cause bit groups
  localparam int unsigned CauseCplLow = 0;
  localparam int unsigned CauseDoneLow = 8;
  localparam int unsigned CauseHaltLow = 16;
  localparam int unsigned CauseEvent = 24;
  localparam int unsigned CauseError = 25;

  // Error bits
  localparam int unsigned ErrStageBusy = 0;
  localparam int unsigned ErrStageBad = 1;
  localparam int unsigned ErrCommitBusy = 2;
  localparam int unsigned ErrRebase = 3;

  // Ring control and status bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlPause = 1;
  localparam int unsigned CtrlDrain = 2;
  localparam int unsigned CtrlAbort = 3;
  localparam int unsigned StatIdle = 0;
  localparam int unsigned StatDrained = 1;
  localparam int unsigned StatHalted = 2;
  localparam int unsigned StatDescErr = 3;
  localparam int unsigned StatCplErr = 4;
  localparam int unsigned StatRefused = 5;

  // Staging checks
  localparam logic [8:0] DimMin = 9'd64;
  localparam logic [8:0] DimMax = 9'd256;
  localparam logic [19:0] Q8MetaStride = 20'(Q8MetaBytes);

  typedef logic [15:0] reg_addr_t;
  typedef logic [31:0] word_t;
  typedef logic [RingWordWidth-1:0] ring_word_t;

  // Register port state
  logic                                active_q;
  logic                                aw_held_q;
  logic      [                   15:2] aw_addr_q;
  logic                                w_held_q;
  word_t                               w_data_q;
  logic      [                    3:0] w_strb_q;
  logic                                b_valid_q;
  logic      [                    1:0] b_resp_q;
  logic                                ar_pending_q;
  logic      [                   15:2] ar_addr_q;
  logic                                r_valid_q;
  word_t                               r_data_q;
  logic      [                    1:0] r_resp_q;

  // Global registers
  logic      [         CauseWidth-1:0] irq_enable_q;
  logic      [         CauseWidth-1:0] irq_cause_q;
  logic      [         ErrorWidth-1:0] error_q;
  logic      [                   63:0] commit_mask_q;
  logic      [         TableWidth-1:0] stage_table_q;
  logic      [          AddrWidth-1:0] stage_base_q;
  logic      [                   31:0] stage_rows_q;
  logic      [                   19:0] stage_stride_q;
  logic      [                    8:0] stage_dim_q;
  logic                                stage_desc_valid_q;
  logic                                stage_q8_q;
  logic      [         TableWidth-1:0] table_select_q;
  logic                                stage_valid_q;
  logic                                commit_valid_q;
  logic                                event_pop_q;
  logic      [    EventCountWidth-1:0] event_count_q;
  logic                                event_popped_q;

  // Ring registers
  logic      [AddrWidth-1:DescBaseLow] desc_base_q        [Rings];
  logic      [                    3:0] size_q             [Rings];
  logic      [ AddrWidth-1:CplBaseLow] cpl_base_q         [Rings];
  logic      [           SeqWidth-1:0] prod_q             [Rings];
  logic      [                    3:0] weight_q           [Rings];
  logic      [                    3:0] ctrl_q             [Rings];
  logic      [              Rings-1:0] halted_q;
  logic      [              Rings-1:0] desc_err_q;
  logic      [              Rings-1:0] cpl_err_q;
  logic      [              Rings-1:0] refused_q;
  logic      [              Rings-1:0] done_level_q;

  // Write decode
  logic                                wr_fire;
  reg_addr_t                           wr_word;
  logic                                wr_ring_hit;
  logic      [          RingWidth-1:0] wr_ring;
  logic      [                    5:0] wr_offset;
  logic                                wr_mapped;
  logic      [                   31:0] wr_bit_mask;
  logic                                wr_rebase;
  logic                                rebase_ok;
  logic                                stage_bad;
  logic                                stage_fields_bad;
  logic                                stage_format_bad;
  logic      [                   19:0] stage_row_bytes;

  // Event and cause updates
  logic      [              Rings-1:0] done_level;
  logic      [         ErrorWidth-1:0] error_set;
  logic      [         CauseWidth-1:0] cause_set;
  logic                                event_pushed;

  // Read decode
  reg_addr_t                           rd_word;
  logic                                rd_ring_hit;
  logic      [          RingWidth-1:0] rd_ring;
  word_t                               rd_global_data;
  logic                                rd_global_hit;
  word_t                               rd_ring_data;
  logic                                rd_ring_offset_hit;
  logic                                rd_hit;
  logic      [              Rings-1:0] ring_drained;

  // Find the ring of an address
  function automatic ring_word_t ring_word(input logic [15:6] addr_high);
    return ring_word_t'(addr_high) - ring_word_t'(RegRingBase[15:6]);
  endfunction

  // Tell whether an offset holds a ring register
  function automatic logic ring_offset_hit(input logic [5:2] offset_word);
    unique case ({
      offset_word, 2'b00
    })
      RingDescLo, RingDescHi, RingSize, RingCplLo, RingCplHi, RingProd, RingCons, RingCplIdx,
          RingWeight, RingCtrl, RingStatus:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Tell whether an address holds a global register
  function automatic logic global_hit(input reg_addr_t word);
    unique case (word)
      RegId, RegCaps, RegStatus, RegError, RegIrqCause, RegIrqEnable, RegCommitMaskLo,
          RegCommitMaskHi, RegCommit, RegCommitStatus, RegStageTable, RegStageBaseLo,
          RegStageBaseHi, RegStageRows, RegStageStride, RegStageDim, RegStageWrite,
          RegTableSelect, RegTableState, RegEventCount, RegEventHead, RegEventPop:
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
  assign wr_word = {aw_addr_q, 2'b00};
  assign wr_ring_hit = ring_word(aw_addr_q[15:6]) < ring_word_t'(Rings);
  assign wr_ring = wr_ring_hit ? RingWidth'(ring_word(aw_addr_q[15:6])) : '0;
  assign wr_offset = {aw_addr_q[5:2], 2'b00};
  assign wr_mapped = global_hit(wr_word) || (wr_ring_hit && ring_offset_hit(wr_offset[5:2]));
  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : gen_bit_mask
    assign wr_bit_mask[8*byte_index+:8] = {8{w_strb_q[byte_index]}};
  end

  // Check a rebase or resize
  assign wr_rebase = wr_fire && wr_ring_hit && (wr_offset == RingDescLo || wr_offset == RingDescHi ||
      wr_offset == RingSize || wr_offset == RingCplLo || wr_offset == RingCplHi);
  assign rebase_ok = !ctrl_q[wr_ring][CtrlEnable] && ring_idle_i[wr_ring];

  // Check the staging registers
  // Build S has no Q8 tables, so it refuses the format bit whether or not the valid bit is set.
  if (Cfg.quant) begin : gen_q8_stage
    assign stage_row_bytes  = stage_q8_q ? ({11'b0, stage_dim_q} + Q8MetaStride) :
        {10'b0, stage_dim_q, 1'b0};
    assign stage_format_bad = 1'b0;
  end else begin : gen_bf16_stage
    assign stage_row_bytes  = {10'b0, stage_dim_q, 1'b0};
    assign stage_format_bad = stage_q8_q;
  end

  assign stage_fields_bad = (stage_dim_q[3:0] != '0) || (stage_dim_q < DimMin) ||
      (stage_dim_q > DimMax) || (stage_base_q[4:0] != '0) || (stage_stride_q[4:0] != '0) ||
      (stage_stride_q < stage_row_bytes);
  assign stage_bad = (stage_desc_valid_q && stage_fields_bad) || stage_format_bad;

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
      // A free slot's fields follow the port, so that a valid input loads only its held flag and
      // never fans out to the enables of the whole field.
      if (reg_rsp_o.aw_ready) begin
        aw_held_q <= reg_req_i.aw_valid;
        aw_addr_q <= reg_req_i.aw.addr[15:2];
      end
      if (reg_rsp_o.w_ready) begin
        w_held_q <= reg_req_i.w_valid;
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
      if (reg_rsp_o.ar_ready) begin
        ar_pending_q <= reg_req_i.ar_valid;
        ar_addr_q    <= reg_req_i.ar.addr[15:2];
      end
      if (ar_pending_q) begin
        ar_pending_q <= 1'b0;
        r_valid_q    <= 1'b1;
        r_data_q     <= rd_hit ? (rd_ring_hit ? rd_ring_data : rd_global_data) : '0;
        r_resp_q     <= rd_hit ? RespOkay : RespSlvErr;
      end else if (reg_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Global registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q       <= '0;
      commit_mask_q      <= '0;
      stage_table_q      <= '0;
      stage_base_q       <= '0;
      stage_rows_q       <= '0;
      stage_stride_q     <= '0;
      stage_dim_q        <= '0;
      stage_desc_valid_q <= 1'b0;
      stage_q8_q         <= 1'b0;
      table_select_q     <= '0;
      stage_valid_q      <= 1'b0;
      commit_valid_q     <= 1'b0;
      event_pop_q        <= 1'b0;
    end else begin
      stage_valid_q  <= 1'b0;
      commit_valid_q <= 1'b0;
      event_pop_q    <= 1'b0;
      if (wr_fire) begin
        unique case (wr_word)
          RegIrqEnable: begin
            irq_enable_q <= CauseWidth'(merge_bytes(32'(irq_enable_q), w_data_q, wr_bit_mask));
          end
          RegCommitMaskLo: begin
            commit_mask_q[31:0] <= merge_bytes(commit_mask_q[31:0], w_data_q, wr_bit_mask);
          end
          RegCommitMaskHi: begin
            commit_mask_q[63:32] <= merge_bytes(commit_mask_q[63:32], w_data_q, wr_bit_mask);
          end
          RegCommit:     commit_valid_q <= 1'b1;
          RegStageTable: begin
            stage_table_q <= TableWidth'(merge_bytes(32'(stage_table_q), w_data_q, wr_bit_mask));
          end
          RegStageBaseLo: begin
            stage_base_q[31:0] <= merge_bytes(stage_base_q[31:0], w_data_q, wr_bit_mask);
          end
          RegStageBaseHi: begin
            stage_base_q[AddrWidth-1:32] <=
                16'(merge_bytes(32'(stage_base_q[AddrWidth-1:32]), w_data_q, wr_bit_mask));
          end
          RegStageRows:  stage_rows_q <= merge_bytes(stage_rows_q, w_data_q, wr_bit_mask);
          RegStageStride: begin
            stage_stride_q <= 20'(merge_bytes(32'(stage_stride_q), w_data_q, wr_bit_mask));
          end
          RegStageDim: begin
            if (w_strb_q[0]) stage_dim_q[7:0] <= w_data_q[7:0];
            if (w_strb_q[1]) stage_dim_q[8] <= w_data_q[8];
            if (w_strb_q[2]) begin
              stage_desc_valid_q <= w_data_q[16];
              stage_q8_q         <= w_data_q[20];
            end
          end
          RegStageWrite: stage_valid_q <= !stage_bad;
          RegTableSelect: begin
            table_select_q <= TableWidth'(merge_bytes(32'(table_select_q), w_data_q, wr_bit_mask));
          end
          RegEventPop:   event_pop_q <= 1'b1;
          default:       ;
        endcase
      end
    end
  end

  // Version manager commands
  assign stage_valid_o         = stage_valid_q;
  assign stage_o.table_id      = stage_table_q;
  assign stage_o.desc.reserved = '0;
  assign stage_o.desc.valid    = stage_desc_valid_q;
  assign stage_o.desc.q8       = Cfg.quant && stage_q8_q;
  assign stage_o.desc.dim      = stage_dim_q;
  assign stage_o.desc.stride   = stage_stride_q;
  assign stage_o.desc.rows     = stage_rows_q;
  assign stage_o.desc.base     = stage_base_q;
  assign commit_valid_o        = commit_valid_q;
  assign commit_mask_o         = Cfg.num_tables'(commit_mask_q);
  assign tbl_sel_o             = table_select_q;
  assign event_pop_o           = event_pop_q;

  // Detect events entering the queue
  // The queue count moves by pushes minus the pop of the cycle before, and a pop of an empty queue
  // has no effect, so any other change of the count is one or more pushes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_count_q  <= '0;
      event_popped_q <= 1'b0;
    end else begin
      event_count_q  <= event_count_i;
      event_popped_q <= event_pop_q && (event_count_i != '0);
    end
  end
  assign event_pushed = ({1'b0, event_count_i} + (EventCountWidth + 1)'(event_popped_q)) !=
      {1'b0, event_count_q};

  // Collect errors and causes
  always_comb begin
    error_set                      = '0;
    error_set[ErrStageBusy]        = stage_valid_q && stage_refused_i;
    error_set[ErrStageBad]         = wr_fire && (wr_word == RegStageWrite) && stage_bad;
    error_set[ErrCommitBusy]       = commit_valid_q && commit_refused_i;
    error_set[ErrRebase]           = wr_rebase && !rebase_ok;

    cause_set                      = '0;
    cause_set[CauseCplLow+:Rings]  = cpl_done_i;
    cause_set[CauseDoneLow+:Rings] = done_level & ~done_level_q;
    cause_set[CauseHaltLow+:Rings] = desc_err_i | cpl_err_i;
    cause_set[CauseEvent]          = event_pushed;
    cause_set[CauseError]          = |error_set;
  end

  // Error and cause registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q     <= '0;
      irq_cause_q <= '0;
    end else begin
      if (wr_fire && wr_word == RegError) begin
        error_q <= (error_q & ~ErrorWidth'(w_data_q & wr_bit_mask)) | error_set;
      end else begin
        error_q <= error_q | error_set;
      end
      if (wr_fire && wr_word == RegIrqCause) begin
        irq_cause_q <= (irq_cause_q & ~CauseWidth'(w_data_q & wr_bit_mask)) | cause_set;
      end else begin
        irq_cause_q <= irq_cause_q | cause_set;
      end
    end
  end

  assign irq_o = |(irq_cause_q & irq_enable_q);

  // Ring registers
  for (genvar ring = 0; ring < Rings; ring++) begin : gen_ring
    logic ring_write;
    logic status_write;

    assign ring_write = wr_fire && wr_ring_hit && (wr_ring == RingWidth'(ring));
    assign status_write = ring_write && (wr_offset == RingStatus) && w_strb_q[0];
    assign ring_reset_o[ring] = ring_write && wr_rebase && rebase_ok;
    assign done_level[ring] = (ctrl_q[ring][CtrlDrain] || ctrl_q[ring][CtrlAbort]) &&
        ring_idle_i[ring];
    assign ring_drained[ring] = done_level[ring];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        desc_base_q[ring]  <= '0;
        size_q[ring]       <= '0;
        cpl_base_q[ring]   <= '0;
        prod_q[ring]       <= '0;
        weight_q[ring]     <= 4'd1;
        ctrl_q[ring]       <= '0;
        halted_q[ring]     <= 1'b0;
        desc_err_q[ring]   <= 1'b0;
        cpl_err_q[ring]    <= 1'b0;
        refused_q[ring]    <= 1'b0;
        done_level_q[ring] <= 1'b0;
      end else begin
        done_level_q[ring] <= done_level[ring];

        // Host writes
        if (ring_write) begin
          unique case (wr_offset)
            RingDescLo: begin
              if (rebase_ok) begin
                desc_base_q[ring][31:DescBaseLow] <= (32 - DescBaseLow)'(
                    merge_bytes({desc_base_q[ring][31:DescBaseLow], 6'b0}, w_data_q, wr_bit_mask) >>
                        DescBaseLow);
              end
            end
            RingDescHi: begin
              if (rebase_ok) begin
                desc_base_q[ring][AddrWidth-1:32] <=
                    16'(merge_bytes(32'(desc_base_q[ring][AddrWidth-1:32]), w_data_q, wr_bit_mask));
              end
            end
            RingSize: begin
              if (rebase_ok) begin
                size_q[ring] <= 4'(merge_bytes(32'(size_q[ring]), w_data_q, wr_bit_mask));
              end
            end
            RingCplLo: begin
              if (rebase_ok) begin
                cpl_base_q[ring][31:CplBaseLow] <= (32 - CplBaseLow)
                    '(merge_bytes({cpl_base_q[ring][31:CplBaseLow], 5'b0}, w_data_q, wr_bit_mask) >>
                      CplBaseLow);
              end
            end
            RingCplHi: begin
              if (rebase_ok) begin
                cpl_base_q[ring][AddrWidth-1:32] <=
                    16'(merge_bytes(32'(cpl_base_q[ring][AddrWidth-1:32]), w_data_q, wr_bit_mask));
              end
            end
            RingProd: begin
              prod_q[ring] <= SeqWidth'(merge_bytes(32'(prod_q[ring]), w_data_q, wr_bit_mask));
            end
            RingWeight: begin
              weight_q[ring] <= 4'(merge_bytes(32'(weight_q[ring]), w_data_q, wr_bit_mask));
            end
            RingCtrl: begin
              ctrl_q[ring] <= 4'(merge_bytes(32'(ctrl_q[ring]), w_data_q, wr_bit_mask));
            end
            default: ;
          endcase
        end

        // Zero the producer index on an accepted rebase
        if (ring_reset_o[ring]) begin
          prod_q[ring] <= '0;
        end

        // Sticky status
        halted_q[ring] <= (halted_q[ring] && !(status_write && w_data_q[StatHalted])) ||
            desc_err_i[ring] || cpl_err_i[ring];
        desc_err_q[ring] <= (desc_err_q[ring] && !(status_write && w_data_q[StatDescErr])) ||
            desc_err_i[ring];
        cpl_err_q[ring] <= (cpl_err_q[ring] && !(status_write && w_data_q[StatCplErr])) ||
            cpl_err_i[ring];
        refused_q[ring] <= (refused_q[ring] && !(status_write && w_data_q[StatRefused])) ||
            (ring_write && wr_rebase && !rebase_ok);
      end
    end

    // Ring outputs
    assign ring_desc_base_o[ring] = {desc_base_q[ring], 6'b0};
    assign ring_size_o[ring] = size_q[ring];
    assign ring_cpl_base_o[ring] = {cpl_base_q[ring], 5'b0};
    assign ring_prod_o[ring] = prod_q[ring];
    assign ring_weight_o[ring] = weight_q[ring];
    assign ring_abort_o[ring] = ctrl_q[ring][CtrlAbort];
    assign ring_fetch_en_o[ring]  = ctrl_q[ring][CtrlEnable] && !ctrl_q[ring][CtrlPause] &&
        !ctrl_q[ring][CtrlDrain] && !ctrl_q[ring][CtrlAbort] && !halted_q[ring];
  end

  // Decode the read address
  assign rd_word     = {ar_addr_q, 2'b00};
  assign rd_ring_hit = ring_word(ar_addr_q[15:6]) < ring_word_t'(Rings);
  assign rd_ring     = rd_ring_hit ? RingWidth'(ring_word(ar_addr_q[15:6])) : '0;

  // Select a global register
  always_comb begin
    rd_global_hit  = 1'b1;
    rd_global_data = '0;
    unique case (rd_word)
      RegId: rd_global_data = IdValue;
      RegCaps: begin
        rd_global_data = {Cfg.quant, 7'b0, 8'(Cfg.num_jobs), 8'(Cfg.num_tables), 8'(Rings)};
      end
      RegStatus: begin
        rd_global_data = {
          19'b0, 5'(jobs_in_flight_i), 5'b0, &ring_idle_i, event_count_i != '0, commit_pending_i
        };
      end
      RegError: rd_global_data = 32'(error_q);
      RegIrqCause: rd_global_data = 32'(irq_cause_q);
      RegIrqEnable: rd_global_data = 32'(irq_enable_q);
      RegCommitMaskLo: rd_global_data = commit_mask_q[31:0];
      RegCommitMaskHi: rd_global_data = commit_mask_q[63:32];
      RegCommitStatus: rd_global_data = 32'(commit_pending_i);
      RegStageTable: rd_global_data = 32'(stage_table_q);
      RegStageBaseLo: rd_global_data = stage_base_q[31:0];
      RegStageBaseHi: rd_global_data = 32'(stage_base_q[AddrWidth-1:32]);
      RegStageRows: rd_global_data = stage_rows_q;
      RegStageStride: rd_global_data = 32'(stage_stride_q);
      RegStageDim: begin
        rd_global_data = {11'b0, stage_q8_q, 3'b0, stage_desc_valid_q, 7'b0, stage_dim_q};
      end
      RegTableSelect: rd_global_data = 32'(table_select_q);
      RegTableState: rd_global_data = {13'b0, Cfg.quant && tbl_q8_i, tbl_valid_i, tbl_gen_i};
      RegEventCount: rd_global_data = 32'(event_count_i);
      // Show zero on an empty queue, whose head slot has no reset
      RegEventHead: begin
        if (event_valid_i) begin
          rd_global_data = {1'b1, 1'b0, event_i.table_id, 8'b0, event_i.gen};
        end
      end
      RegCommit, RegStageWrite, RegEventPop: rd_global_data = '0;
      default: rd_global_hit = 1'b0;
    endcase
  end

  // Select a ring register
  always_comb begin
    rd_ring_offset_hit = 1'b1;
    rd_ring_data       = '0;
    unique case ({
      ar_addr_q[5:2], 2'b00
    })
      RingDescLo: rd_ring_data = {desc_base_q[rd_ring][31:DescBaseLow], 6'b0};
      RingDescHi: rd_ring_data = 32'(desc_base_q[rd_ring][AddrWidth-1:32]);
      RingSize: rd_ring_data = 32'(size_q[rd_ring]);
      RingCplLo: rd_ring_data = {cpl_base_q[rd_ring][31:CplBaseLow], 5'b0};
      RingCplHi: rd_ring_data = 32'(cpl_base_q[rd_ring][AddrWidth-1:32]);
      RingProd: rd_ring_data = 32'(prod_q[rd_ring]);
      RingCons: rd_ring_data = 32'(ring_cons_i[rd_ring]);
      RingCplIdx: rd_ring_data = 32'(ring_cpl_idx_i[rd_ring]);
      RingWeight: rd_ring_data = 32'(weight_q[rd_ring]);
      RingCtrl: rd_ring_data = 32'(ctrl_q[rd_ring]);
      RingStatus: begin
        rd_ring_data[StatIdle]    = ring_idle_i[rd_ring];
        rd_ring_data[StatDrained] = ring_drained[rd_ring];
        rd_ring_data[StatHalted]  = halted_q[rd_ring];
        rd_ring_data[StatDescErr] = desc_err_q[rd_ring];
        rd_ring_data[StatCplErr]  = cpl_err_q[rd_ring];
        rd_ring_data[StatRefused] = refused_q[rd_ring];
      end
      default: rd_ring_offset_hit = 1'b0;
    endcase
  end

  assign rd_hit = rd_ring_hit ? rd_ring_offset_hit : rd_global_hit;

  // Assertions
  if (Rings > 2 ** RingWidth || Cfg.num_tables > 64) begin : gen_size_check
    $error("ion_ctrl_regs: the register map holds at most 8 rings and 64 tables");
  end

  ion_ctrl_regs_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rsp_o.b_valid && !reg_req_i.b_ready |=> reg_rsp_o.b_valid && $stable(
      reg_rsp_o.b_resp
  ))
  else $error("ion_ctrl_regs: B changed before it was taken");

  ion_ctrl_regs_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rsp_o.r_valid && !reg_req_i.r_ready |=> reg_rsp_o.r_valid && $stable(
      reg_rsp_o.r
  ))
  else $error("ion_ctrl_regs: R changed before it was taken");

  ion_ctrl_regs_b_after_both :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      reg_rsp_o.b_valid
  ) |-> $past(
      aw_held_q && w_held_q
  ))
  else $error("ion_ctrl_regs: B without both AW and W");

  ion_ctrl_regs_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid_q |-> !reg_rsp_o.aw_ready && !reg_rsp_o.w_ready)
  else $error("ion_ctrl_regs: write accepted while B is pending");

  ion_ctrl_regs_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ar_pending_q || r_valid_q) |-> !reg_rsp_o.ar_ready)
  else $error("ion_ctrl_regs: read accepted while one is pending");

  ion_ctrl_regs_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !reg_rsp_o.aw_ready && !reg_rsp_o.w_ready && !reg_rsp_o.ar_ready &&
               !reg_rsp_o.b_valid && !reg_rsp_o.r_valid)
  else $error("ion_ctrl_regs: ready or valid high in reset");

  ion_ctrl_regs_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) !(stage_valid_o && commit_valid_o))
  else $error("ion_ctrl_regs: staging write and commit in one cycle");

endmodule
