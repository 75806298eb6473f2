// Index streamer

module ion_stream
  import ion_pkg::*;
  import ion_stream_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        admit_valid_i,
    output logic                        admit_ready_o,
    input  ion_admit_t                  admit_i,
    input  logic         [NumRings-1:0] ring_abort_i,
    output logic                        meta_ar_valid_o,
    input  logic                        meta_ar_ready_i,
    output ion_rd_req_t                 meta_ar_o,
    input  logic                        meta_r_valid_i,
    input  ion_rd_rsp_t                 meta_r_i,
    output logic                        req_valid_o,
    input  logic                        req_ready_i,
    output ion_row_req_t                req_o
);

  typedef logic [JobQueueWidth-1:0] job_ptr_t;
  typedef logic [JobCountWidth-1:0] job_count_t;

  // Admission stage
  logic                             running;
  logic                             admit_take;
  logic                             staged_valid;
  ion_stream_job_t                  staged_job;

  // Job queue
  ion_stream_job_t                  jobs               [JobQueueDepth];
  array_marks_t                     end_marks          [JobQueueDepth];
  job_ptr_t                         write_ptr;
  job_ptr_t                         walk_ptr;
  job_ptr_t                         fetch_ptr;
  job_count_t                       job_count;
  job_count_t                       fetch_count;
  logic                             fetch_job_valid;
  logic                             fetch_on_walk;
  logic                             fetch_next;
  logic                             fetch_abandon;
  logic                             fetch_advance;
  logic                             walk_job_valid;
  logic                             walk_done;

  // Prefetch buffers
  logic             [NumArrays-1:0] buffer_push;
  ion_meta_beat_t                   buffer_in;
  logic             [NumArrays-1:0] buffer_in_ready;
  logic             [NumArrays-1:0] buffer_valid;
  logic             [NumArrays-1:0] buffer_pop;
  ion_meta_beat_t                   buffer_head        [    NumArrays];
  array_counts_t                    buffer_count;
  array_marks_t                     issued;
  array_marks_t                     popped;
  array_marks_t                     drop_left;
  array_marks_t                     drop_target;
  array_marks_t                     target_left;
  array_marks_t                     target_left_popped;
  logic             [NumArrays-1:0] drop_pop;
  logic             [NumArrays-1:0] walk_pop;
  logic             [NumArrays-1:0] head_valid;

  // Walk to address pipeline
  logic                             item_valid;
  logic                             item_ready;
  ion_stream_item_t                 item;

  // Count the beats that each array needs
  function automatic ion_stream_job_t make_job(input ion_admit_t admit);
    ion_stream_job_t        job;
    logic            [32:0] offsets_end;
    logic            [32:0] index_end;
    logic            [32:0] weight_end;
    logic                   no_indices;
    logic                   weighted;

    job.slot = admit.slot;
    job.ring = admit.job.ring;
    job.status = admit.job.status;
    job.no_read = (admit.job.status != '0) || (admit.job.num_bags == '0);
    job.mode = admit.job.mode;
    job.num_bags = admit.job.num_bags;
    job.num_indices = admit.job.num_indices;
    job.offsets_addr = admit.job.offsets_addr;
    job.index_addr = admit.job.index_addr;
    job.weight_addr = admit.job.weight_addr;
    job.tbl_base = admit.job.tbl_base;
    job.tbl_rows = admit.job.tbl_rows;
    job.tbl_stride = admit.job.tbl_stride;
    job.tbl_q8 = Cfg.quant && admit.job.tbl_q8;
    job.row_beats = admit.job.row_beats;

    // Round each span up to whole beats
    offsets_end = 33'(admit.job.offsets_addr[BeatShift-1:2]) + 33'(admit.job.num_bags) +
        33'(WordsPerBeat);
    index_end = 33'(admit.job.index_addr[BeatShift-1:2]) + 33'(admit.job.num_indices) +
        33'(WordsPerBeat - 1);
    weight_end = 33'(admit.job.weight_addr[BeatShift-1:1]) + 33'(admit.job.num_indices) +
        33'(WeightsPerBeat - 1);
    no_indices = (admit.job.num_indices == '0);
    weighted = (admit.job.mode == ModeWeighted);

    job.beats[ArrayOffsets] = job.no_read ? '0 : ArrayBeatWidth'(offsets_end >> WordSlotWidth);
    job.beats[ArrayIndex] = (job.no_read || no_indices) ? '0 :
        ArrayBeatWidth'(index_end >> WordSlotWidth);
    job.beats[ArrayWeight] = (job.no_read || no_indices || !weighted) ? '0 :
        ArrayBeatWidth'(weight_end >> WeightSlotWidth);
    return job;
  endfunction

  // Take a job while the queue has room for it, never in reset
  assign admit_ready_o = running &&
      ((job_count + job_count_t'(staged_valid)) < job_count_t'(JobQueueDepth));
  assign admit_take = admit_valid_i && admit_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running      <= 1'b0;
      staged_valid <= 1'b0;
    end else begin
      running      <= 1'b1;
      staged_valid <= admit_take;
    end
  end

  always_ff @(posedge clk) begin
    if (admit_take) begin
      staged_job <= make_job(admit_i);
    end
  end

  // Move both readers of the job queue
  // The fetcher never trails the walk, so a job that the walk finishes while the
  // fetcher still works on it is abandoned and the fetcher moves on with it.
  assign fetch_job_valid = (fetch_count != '0);
  assign walk_job_valid  = (job_count != '0);
  assign fetch_on_walk   = (fetch_count == job_count);
  assign fetch_abandon   = walk_done && fetch_on_walk;
  assign fetch_advance   = fetch_next || fetch_abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr   <= '0;
      walk_ptr    <= '0;
      fetch_ptr   <= '0;
      job_count   <= '0;
      fetch_count <= '0;
    end else begin
      if (staged_valid) begin
        write_ptr <= write_ptr + job_ptr_t'(1);
      end
      if (walk_done) begin
        walk_ptr <= walk_ptr + job_ptr_t'(1);
      end
      if (fetch_advance) begin
        fetch_ptr <= fetch_ptr + job_ptr_t'(1);
      end
      job_count   <= job_count + job_count_t'(staged_valid) - job_count_t'(walk_done);
      fetch_count <= fetch_count + job_count_t'(staged_valid) - job_count_t'(fetch_advance);
    end
  end

  always_ff @(posedge clk) begin
    if (staged_valid) begin
      jobs[write_ptr] <= staged_job;
    end
    if (fetch_next) begin
      end_marks[fetch_ptr] <= issued;
    end
  end

  // Metadata fetch
  ion_stream_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid_i    (fetch_job_valid),
      .job_i          (jobs[fetch_ptr]),
      .abandon_i      (fetch_abandon),
      .job_next_o     (fetch_next),
      .issued_o       (issued),
      .buffer_count_i (buffer_count),
      .meta_ar_valid_o(meta_ar_valid_o),
      .meta_ar_ready_i(meta_ar_ready_i),
      .meta_ar_o      (meta_ar_o),
      .meta_r_valid_i (meta_r_valid_i),
      .meta_r_i       (meta_r_i),
      .push_o         (buffer_push),
      .push_beat_o    (buffer_in)
  );

  // Prefetch buffers
  // The error flags sit in a FIFO of their own that moves in step with the
  // data, so a 16-beat data array stays within the 4,096-bit memory limit.
  for (genvar array = 0; array < NumArrays; array++) begin : gen_buffer
    localparam int unsigned Depth = (array == ArrayOffsets) ? OffsetsDepth :
        (array == ArrayIndex) ? IndexDepth : WeightDepth;

    logic [$clog2(Depth+1)-1:0] count;
    logic [$clog2(Depth+1)-1:0] err_count;
    logic                       err_in_ready;
    logic                       err_valid;

    ion_fifo #(
        .data_t(logic [DataWidth-1:0]),
        .Depth (Depth)
    ) u_data (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (buffer_push[array]),
        .in_ready (buffer_in_ready[array]),
        .in_data  (buffer_in.data),
        .out_valid(buffer_valid[array]),
        .out_ready(buffer_pop[array]),
        .out_data (buffer_head[array].data),
        .count    (count)
    );

    ion_fifo #(
        .data_t(logic),
        .Depth (Depth)
    ) u_err (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (buffer_push[array]),
        .in_ready (err_in_ready),
        .in_data  (buffer_in.err),
        .out_valid(err_valid),
        .out_ready(buffer_pop[array]),
        .out_data (buffer_head[array].err),
        .count    (err_count)
    );

    assign buffer_count[array] = BufferCountWidth'(count);

    ion_stream_buffer_in_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      (err_count == count) && (err_valid == buffer_valid[array]) &&
          (err_in_ready == buffer_in_ready[array]))
    else $error("ion_stream: error flags out of step with buffer %0d", array);
  end

  // Drop the beats of finished jobs
  // Each array counts the beats that it has popped. When the walk finishes a job,
  // every beat issued for that job and not yet popped is dropped as it reaches
  // the head, and the next job sees its own beats only after that.
  // The job end and the walk's pop come late in the cycle, so the count left
  // to drop is formed ahead for both pop cases and they only select it.
  assign drop_target = fetch_on_walk ? issued : end_marks[walk_ptr];

  for (genvar array = 0; array < NumArrays; array++) begin : gen_drop
    assign drop_pop[array]           = buffer_valid[array] && (drop_left[array] != '0);
    assign head_valid[array]         = buffer_valid[array] && (drop_left[array] == '0);
    assign buffer_pop[array]         = drop_pop[array] || walk_pop[array];
    assign target_left[array]        = drop_target[array] - popped[array];
    assign target_left_popped[array] = target_left[array] - MarkWidth'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped    <= '0;
      drop_left <= '0;
    end else begin
      for (int unsigned array = 0; array < NumArrays; array++) begin
        popped[array] <= popped[array] + MarkWidth'(buffer_pop[array]);
        if (walk_done) begin
          drop_left[array] <= buffer_pop[array] ? target_left_popped[array] : target_left[array];
        end else begin
          drop_left[array] <= drop_left[array] - MarkWidth'(drop_pop[array]);
        end
      end
    end
  end

  // Offsets check and row walk
  ion_stream_walk #(
      .MaxRows(Cfg.max_bag_rows),
      .Quant  (Cfg.quant)
  ) u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid_i (walk_job_valid),
      .job_i       (jobs[walk_ptr]),
      .job_done_o  (walk_done),
      .ring_abort_i(ring_abort_i),
      .head_valid_i(head_valid),
      .head_i      (buffer_head),
      .pop_o       (walk_pop),
      .item_valid_o(item_valid),
      .item_ready_i(item_ready),
      .item_o      (item)
  );

  // Row addresses and request queue
  ion_stream_addr #(
      .Quant(Cfg.quant)
  ) u_addr (
      .clk         (clk),
      .rst_n       (rst_n),
      .item_valid_i(item_valid),
      .item_ready_o(item_ready),
      .item_i      (item),
      .req_valid_o (req_valid_o),
      .req_ready_i (req_ready_i),
      .req_o       (req_o)
  );

  // Assertions
  ion_stream_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("ion_stream: request changed while stalled");

  ion_stream_meta_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_ar_valid_o && !meta_ar_ready_i |=> meta_ar_valid_o && $stable(
      meta_ar_o
  ))
  else $error("ion_stream: metadata read changed while stalled");

  ion_stream_meta_ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_ar_valid_o |-> (9'(meta_ar_o.addr[11:BeatShift]) + 9'(meta_ar_o.len)) < 9'(PageBeats))
  else $error("ion_stream: metadata read crosses a 4 KB page");

  ion_stream_meta_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_ar_valid_o |-> (meta_ar_o.id == MetaId) && (meta_ar_o.addr[BeatShift-1:0] == '0) &&
        (meta_ar_o.len < 8'(MaxBurstBeats)))
  else $error("ion_stream: malformed metadata read");

  ion_stream_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (buffer_push & ~buffer_in_ready) == '0)
  else $error("ion_stream: prefetch buffer overflow");

  ion_stream_walk_pops_usable :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_pop & ~head_valid) == '0)
  else $error("ion_stream: walk popped a beat that is not its own");

  ion_stream_job_end_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_done == (item_valid && item_ready && (item.kind == TokJobEnd)))
  else $error("ion_stream: job end token without job completion, or the reverse");

  ion_stream_walk_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> walk_job_valid)
  else $error("ion_stream: job finished with an empty job queue");

  ion_stream_fetch_not_behind :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_count <= job_count)
  else $error("ion_stream: fetcher fell behind the walk");

  ion_stream_job_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) job_count <= job_count_t'(JobQueueDepth))
  else $error("ion_stream: job queue overflow");

endmodule
