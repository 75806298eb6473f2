// Merge output writes and completions

module ion_merge_out
  import ion_pkg::*;
  import ion_merge_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           rec_valid_i,
    output logic                           rec_ready_o,
    input  ion_rec_t                       rec_i,
    input  logic                           res_valid_i,
    input  logic         [ResultWidth-1:0] res_i,
    output logic                           res_pop_o,
    input  ion_job_t                       job_table_i       [NumJobs],
    output logic                           wr_aw_valid_o,
    input  logic                           wr_aw_ready_i,
    output ion_wr_req_t                    wr_aw_o,
    output logic                           wr_w_valid_o,
    input  logic                           wr_w_ready_i,
    output ion_wr_beat_t                   wr_w_o,
    input  logic         [    NumJobs-1:0] wr_busy_i,
    input  logic         [    NumJobs-1:0] wr_err_i,
    output logic                           wr_err_clr_valid_o,
    output logic         [   JobWidth-1:0] wr_err_clr_job_o,
    input  logic                           cpl_rsp_valid_i,
    input  logic         [   JobWidth-1:0] cpl_rsp_job_i,
    input  logic                           cpl_rsp_err_i,
    output logic                           cpl_valid_o,
    output logic         [   JobWidth-1:0] cpl_job_o,
    output logic                           cpl_err_o
);

  // Fill levels and side outputs that nothing uses stay unconnected
  /* verilator lint_off PINCONNECTEMPTY */

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [RowOutBeatWidth-1:0] row_count_t;
  typedef logic [BurstLenWidth-1:0] len_t;
  typedef logic [PageBeatWidth:0] page_count_t;
  typedef logic [ResultWidth-1:0] result_t;
  typedef logic [AddrWidth-PageShift-1:0] page_t;
  typedef logic [PageBeatWidth-1:0] offset_t;
  typedef logic [AddrLowWidth-1:0] addr_low_t;
  typedef logic [AddrWidth-AddrLowWidth-1:0] addr_high_t;

  localparam logic [31:0] NoBadBag = 32'hFFFF_FFFF;

  if (Cfg.num_jobs != NumJobs || Cfg.data_width != DataWidth) begin : gen_cfg_check
    $error("ion_merge_out: configuration does not match the package sizes");
  end

  // Hold the first cycle after reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Records in bag order
  logic     order_in_ready;
  logic     order_valid;
  logic     order_pop;
  ion_rec_t order;

  assign rec_ready_o = running && order_in_ready;

  ion_fifo #(
      .data_t(ion_rec_t),
      .Depth (OrderDepth)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_valid_i),
      .in_ready (order_in_ready),
      .in_data  (rec_i),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order),
      .count    ()
  );

  // Job table fields of the record at the head
  ion_fmt_e        order_fmt;
  addr_t           order_out_addr;
  logic     [31:0] order_out_stride;

  assign order_fmt        = job_table_i[order.job].fmt;
  assign order_out_addr   = job_table_i[order.job].out_addr;
  assign order_out_stride = job_table_i[order.job].out_stride;

  // Running output address of the open job
  // Bags of a job arrive in order from bag 0, so each row address is the
  // previous one plus the stride and no multiplier is needed. The sum is
  // formed in two halves over the two cycles after a row is set up, and the
  // next row of the job waits for it.
  logic                         job_open;
  logic        [  JobWidth-1:0] job_id;
  addr_t                        job_addr;
  logic        [          31:0] job_bag;
  ion_status_t                  job_status;
  logic        [          31:0] job_first_bad;
  addr_t                        bag_addr;
  logic        [           1:0] next_wait;
  logic        [AddrLowWidth:0] next_low;

  assign bag_addr = job_open ? job_addr : order_out_addr;

  // Row being split into bursts
  // A row is set up in a cycle of its own, so that the job table lookup does
  // not reach the burst split. A row of at most 32 beats crosses at most one
  // page, so the next page number is formed once, in the cycle after setup,
  // and a crossing only switches to it.
  logic                          row_open;
  page_t                         row_page;
  page_t                         row_page_next;
  logic                          row_crossed;
  offset_t                       row_offset;
  logic        [PageBeatWidth:0] offset_sum;
  addr_t                         row_base;
  logic        [           31:0] row_stride;
  ion_fmt_e                      row_fmt;
  row_count_t                    row_left;
  row_count_t                    row_beats_out;
  addr_t                         burst_addr;
  row_count_t                    burst_left;
  page_count_t                   page_left;
  len_t                          burst_len;
  logic                          row_done;

  assign row_beats_out = (order_fmt == FmtFp32) ? row_count_t'({order.row_beats, 1'b0}) :
      row_count_t'(order.row_beats);

  always_comb begin
    burst_addr = {row_crossed ? row_page_next : row_page, row_offset, BeatShift'(0)};
    burst_left = row_left;
    page_left  = page_count_t'(PageBeats) - page_count_t'(row_offset);
    burst_len  = len_t'(MaxBurstBeats);
    if (burst_left < row_count_t'(burst_len)) begin
      burst_len = len_t'(burst_left);
    end
    if (page_left < page_count_t'(burst_len)) begin
      burst_len = len_t'(page_left);
    end
  end

  assign row_done   = (burst_left == row_count_t'(burst_len));
  assign offset_sum = {1'b0, row_offset} + (PageBeatWidth + 1)'(burst_len);

  // Completions waiting for their write responses
  logic     cplq_in_ready;
  logic     cplq_push;
  ion_cpl_t cplq_in;
  logic     cplq_valid;
  logic     cplq_pop;
  ion_cpl_t cplq_head;

  ion_fifo #(
      .data_t(ion_cpl_t),
      .Depth (CplDepth)
  ) u_cpl_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cplq_push),
      .in_ready (cplq_in_ready),
      .in_data  (cplq_in),
      .out_valid(cplq_valid),
      .out_ready(cplq_pop),
      .out_data (cplq_head),
      .count    ()
  );

  // Choose the next burst
  // A completion is taken only from the queue, and a job end enters the queue
  // only once its last AW has been accepted. The entry becomes visible a cycle
  // later, by which time wr_busy_i counts every burst of the job.
  logic                            aw_free;
  logic                            burst_in_ready;
  logic                            cpl_go;
  logic                            data_go;
  logic                            discard_go;
  logic                            job_end_go;
  logic                            is_data;
  logic                            row_setup;
  ion_burst_t                      burst_in;
  logic       [              31:0] cpl_cookie;
  logic       [              31:0] cpl_index;
  addr_t                           cpl_addr;
  logic                            cpl_ready;
  logic       [CplRecordWidth-1:0] cpl_record;
  addr_t                           cpl_record_addr;

  assign is_data = (order.kind == RecMerged) || (order.kind == RecZero) || (order.kind == RecNan);
  assign aw_free = !wr_aw_valid_o || wr_aw_ready_i;
  assign cpl_go = cpl_ready && aw_free && burst_in_ready;
  assign row_setup = order_valid && (is_data || (order.kind == RecDiscard)) && !row_open &&
      (next_wait == '0);
  assign data_go = !cpl_go && order_valid && is_data && row_open && aw_free && burst_in_ready;
  assign discard_go = order_valid && (order.kind == RecDiscard) && row_open;
  assign job_end_go = !cpl_go && order_valid && (order.kind == RecJobEnd) && !wr_aw_valid_o &&
      cplq_in_ready;
  assign order_pop = discard_go || job_end_go || (data_go && row_done);
  assign cplq_pop = cpl_go;
  assign cpl_cookie = job_table_i[cplq_head.job].cookie;
  assign cpl_index = {
    (32 - RingWidth - SeqWidth)'(0), job_table_i[cplq_head.job].ring, job_table_i[cplq_head.job].seq
  };
  assign cpl_addr = job_table_i[cplq_head.job].cpl_addr;

  // Completion status with the job's write error
  ion_status_t cpl_status;

  always_comb begin
    cpl_status = cplq_head.status;
    cpl_status.out_write_err = cplq_head.status.out_write_err || wr_err_i[cplq_head.job];
  end

  // Form the head's record a cycle ahead
  // Once the head job has no write in flight its busy flag cannot rise again
  // and its error flag is final, so both are sampled into registers to keep
  // the job select off the path into the burst queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_ready <= 1'b0;
    end else if (cplq_pop) begin
      cpl_ready <= 1'b0;
    end else begin
      cpl_ready <= cplq_valid && !wr_busy_i[cplq_head.job];
    end
  end

  always_ff @(posedge clk) begin
    if (!cpl_ready) begin
      cpl_record      <= {cpl_index, cpl_cookie, cplq_head.first_bad_bag, 32'(cpl_status)};
      cpl_record_addr <= cpl_addr;
    end
  end

  always_comb begin
    burst_in = '0;
    if (cpl_go) begin
      burst_in.len    = len_t'(1);
      burst_in.src    = SrcCpl;
      burst_in.record = cpl_record;
    end else begin
      burst_in.len = burst_len;
      burst_in.row_first = (burst_left == row_beats_out);
      burst_in.fmt = row_fmt;
      case (order.kind)
        RecZero: burst_in.src = SrcZero;
        RecNan:  burst_in.src = SrcNan;
        default: burst_in.src = SrcMerged;
      endcase
    end
  end

  // Write requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_aw_valid_o <= 1'b0;
      wr_aw_o       <= '0;
    end else if (aw_free) begin
      wr_aw_valid_o <= cpl_go || data_go;
      if (cpl_go) begin
        wr_aw_o.addr <= cpl_record_addr;
        wr_aw_o.len  <= '0;
        wr_aw_o.job  <= cplq_head.job;
        wr_aw_o.cpl  <= 1'b1;
      end else if (data_go) begin
        wr_aw_o.addr <= burst_addr;
        wr_aw_o.len  <= 8'(burst_len - len_t'(1));
        wr_aw_o.job  <= order.job;
        wr_aw_o.cpl  <= 1'b0;
      end
    end
  end

  // Row, job and completion state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open      <= 1'b0;
      row_page      <= '0;
      row_page_next <= '0;
      row_crossed   <= 1'b0;
      row_offset    <= '0;
      row_base      <= '0;
      row_stride    <= '0;
      row_fmt       <= FmtFp32;
      row_left      <= '0;
      job_open      <= 1'b0;
      job_id        <= '0;
      job_addr      <= '0;
      next_wait     <= '0;
      next_low      <= '0;
      job_bag       <= '0;
      job_status    <= '0;
      job_first_bad <= NoBadBag;
    end else begin
      row_page_next <= row_page + page_t'(1);

      if (row_setup) begin
        row_open    <= 1'b1;
        row_page    <= bag_addr[AddrWidth-1:PageShift];
        row_crossed <= 1'b0;
        row_offset  <= bag_addr[BeatShift+:PageBeatWidth];
        row_base    <= bag_addr;
        row_stride <= order_out_stride;
        row_fmt    <= order_fmt;
        row_left   <= row_beats_out;
      end else if (discard_go) begin
        row_open <= 1'b0;
      end else if (data_go) begin
        row_open   <= !row_done;
        row_offset <= offset_sum[PageBeatWidth-1:0];
        row_left   <= burst_left - row_count_t'(burst_len);
        if (offset_sum[PageBeatWidth]) begin
          row_crossed <= 1'b1;
        end
      end

      // Add the stride to the row address, low half then high half
      if (row_setup) begin
        next_wait <= 2'd2;
      end else if (next_wait != '0) begin
        next_wait <= next_wait - 2'd1;
      end
      if (next_wait == 2'd2) begin
        next_low <= {1'b0, row_base[AddrLowWidth-1:0]} + {1'b0, addr_low_t'(row_stride)};
      end
      if (next_wait == 2'd1) begin
        job_addr <= {
          row_base[AddrWidth-1:AddrLowWidth] +
              addr_high_t'(row_stride[31:AddrLowWidth]) +
              addr_high_t'(next_low[AddrLowWidth]),
          next_low[AddrLowWidth-1:0]
        };
      end

      if ((data_go && row_done) || discard_go) begin
        job_open <= 1'b1;
        job_id   <= order.job;
        job_bag  <= order.bag + 32'd1;
      end

      if (data_go && row_done) begin
        job_status.index_range  <= job_status.index_range || order.status.index_range;
        job_status.bag_too_long <= job_status.bag_too_long || order.status.bag_too_long;
        job_status.row_read_err <= job_status.row_read_err || order.status.row_read_err;
        if ((order.kind == RecNan) && (job_first_bad == NoBadBag)) begin
          job_first_bad <= order.bag;
        end
      end

      if (job_end_go) begin
        job_open      <= 1'b0;
        job_status    <= '0;
        job_first_bad <= NoBadBag;
      end
    end
  end

  assign cplq_push = job_end_go;
  assign cplq_in.job = order.job;
  assign cplq_in.status = job_status | order.status;
  assign cplq_in.first_bad_bag = job_first_bad;

  // Result buffer
  // The results of every started beat must find room here, so the buffer is
  // deep enough for a full schedule of short beats and sits in a RAM. Reads
  // run ahead into a two-entry queue that presents the head to the write
  // data.
  typedef logic [ResultPointerWidth-1:0] result_pointer_t;
  typedef logic [ResultPointerWidth:0] result_count_t;

  logic                  result_in_ready;
  logic                  result_valid;
  logic                  result_pop;
  result_t               result_head;
  result_pointer_t       result_write_pointer;
  result_pointer_t       result_read_pointer;
  result_count_t         result_stored;
  logic                  result_read;
  logic                  result_read_late;
  result_t               result_read_data;
  logic                  result_queue_ready;
  logic            [1:0] result_queue_count;

  assign result_in_ready = (result_stored != result_count_t'(ResultDepth));
  assign result_read = (result_stored != '0) &&
      ((2'(result_read_late) + result_queue_count) < 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_write_pointer <= '0;
      result_read_pointer  <= '0;
      result_stored        <= '0;
      result_read_late     <= 1'b0;
    end else begin
      if (res_valid_i) begin
        result_write_pointer <= result_write_pointer + result_pointer_t'(1);
      end
      if (result_read) begin
        result_read_pointer <= result_read_pointer + result_pointer_t'(1);
      end
      if (res_valid_i && !result_read) begin
        result_stored <= result_stored + result_count_t'(1);
      end else if (result_read && !res_valid_i) begin
        result_stored <= result_stored - result_count_t'(1);
      end
      result_read_late <= result_read;
    end
  end

  ion_ram_1r1w #(
      .Depth(ResultDepth),
      .Width(ResultWidth)
  ) u_result_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (res_valid_i),
      .wr_addr(result_write_pointer),
      .wr_data(res_i),
      .rd_en  (result_read),
      .rd_addr(result_read_pointer),
      .rd_data(result_read_data)
  );

  ion_fifo #(
      .data_t(result_t),
      .Depth (2)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_read_late),
      .in_ready (result_queue_ready),
      .in_data  (result_read_data),
      .out_valid(result_valid),
      .out_ready(result_pop),
      .out_data (result_head),
      .count    (result_queue_count)
  );

  assign res_pop_o = result_pop;

  ion_merge_wdata #(
      .Cfg(Cfg)
  ) u_wdata (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_valid_i(cpl_go || data_go),
      .burst_ready_o(burst_in_ready),
      .burst_i      (burst_in),
      .res_valid_i  (result_valid),
      .res_i        (result_head),
      .res_pop_o    (result_pop),
      .wr_w_valid_o (wr_w_valid_o),
      .wr_w_ready_i (wr_w_ready_i),
      .wr_w_o       (wr_w_o)
  );

  // Clear the job's write error as its completion is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_err_clr_valid_o <= 1'b0;
      wr_err_clr_job_o   <= '0;
    end else begin
      wr_err_clr_valid_o <= cpl_go;
      if (cpl_go) begin
        wr_err_clr_job_o <= cplq_head.job;
      end
    end
  end

  // Completion writes in flight, oldest first
  logic                cplw_in_ready;
  logic                cplw_valid;
  logic [JobWidth-1:0] cplw_head;

  ion_fifo #(
      .data_t(logic [JobWidth-1:0]),
      .Depth (CplDepth)
  ) u_cpl_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cpl_go),
      .in_ready (cplw_in_ready),
      .in_data  (cplq_head.job),
      .out_valid(cplw_valid),
      .out_ready(cpl_rsp_valid_i),
      .out_data (cplw_head),
      .count    ()
  );

  // Report each completion once its write is answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_o <= 1'b0;
      cpl_job_o   <= '0;
      cpl_err_o   <= 1'b0;
    end else begin
      cpl_valid_o <= cpl_rsp_valid_i;
      if (cpl_rsp_valid_i) begin
        cpl_job_o <= cplw_head;
        cpl_err_o <= cpl_rsp_err_i;
      end
    end
  end

  // Assertions
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_merge_out_aw_stable :
  assert property (wr_aw_valid_o && !wr_aw_ready_i |=> wr_aw_valid_o && $stable(wr_aw_o))
  else $error("ion_merge_out: AW changed while stalled");

  ion_merge_out_aw_page :
  assert property (wr_aw_valid_o |->
    (int'(wr_aw_o.addr[BeatShift+:PageBeatWidth]) + int'(wr_aw_o.len)) < PageBeats)
  else $error("ion_merge_out: burst at %h, length %0d, crosses a page", wr_aw_o.addr, wr_aw_o.len);

  ion_merge_out_aw_len :
  assert property (wr_aw_valid_o |-> (wr_aw_o.len < 8'(MaxBurstBeats)) &&
    (wr_aw_o.addr[BeatShift-1:0] == '0))
  else $error("ion_merge_out: burst of %0d beats at %h", wr_aw_o.len + 1, wr_aw_o.addr);

  ion_merge_out_results_room :
  assert property (res_valid_i |-> result_in_ready)
  else $error("ion_merge_out: result arrived with the buffer full");

  ion_merge_out_results_queue :
  assert property (result_read_late |-> result_queue_ready)
  else $error("ion_merge_out: result read with its queue full");

  ion_merge_out_cpl_order :
  assert property (cpl_rsp_valid_i |-> cplw_valid && (cpl_rsp_job_i == cplw_head))
  else $error("ion_merge_out: completion response for job %0d out of order", cpl_rsp_job_i);

  ion_merge_out_cpl_idle :
  assert property (cpl_ready |-> cplq_valid && !wr_busy_i[cplq_head.job])
  else $error("ion_merge_out: job %0d wrote again after its completion was ready", cplq_head.job);

  ion_merge_out_cpl_room :
  assert property (cpl_go |-> cplw_in_ready)
  else $error("ion_merge_out: too many completion writes in flight");

  ion_merge_out_bag_sequence :
  assert property (order_valid && (order.kind != RecJobEnd) && job_open |->
    (order.job == job_id) && (order.bag == job_bag))
  else $error("ion_merge_out: bag %0d of job %0d out of sequence", order.bag, order.job);

  ion_merge_out_one_crossing :
  assert property (data_go && row_crossed |-> !offset_sum[PageBeatWidth])
  else $error("ion_merge_out: row crossed a second page");

  ion_merge_out_first_bag :
  assert property (order_valid && (order.kind != RecJobEnd) && !job_open |-> order.bag == '0)
  else $error("ion_merge_out: job %0d starts at bag %0d", order.job, order.bag);

  ion_merge_out_job_end :
  assert property (job_end_go && job_open |-> order.job == job_id)
  else $error("ion_merge_out: job end of job %0d inside job %0d", order.job, job_id);

endmodule
