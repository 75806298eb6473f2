// PQ lookup table builder and scanner unit test

module tb_pq_lut;
  import ion_pq_pkg::*;

  import "DPI-C" function int tb_pq_self_check();
  import "DPI-C" function int unsigned tb_pq_mul2(
    input int unsigned a16,
    input int unsigned b16
  );
  import "DPI-C" function void tb_pq_set_query(
    input int          element,
    input int unsigned value
  );
  import "DPI-C" function void tb_pq_set_centroid_pair(
    input int          row,
    input int          element,
    input int unsigned pair
  );
  import "DPI-C" function void tb_pq_build(
    input int dim,
    input int sub,
    input int l2
  );
  import "DPI-C" function int unsigned tb_pq_lut(
    input int subspace,
    input int row
  );
  import "DPI-C" function void tb_pq_set_code(
    input int subspace,
    input int code
  );
  import "DPI-C" function int unsigned tb_pq_score(input int sub);

  localparam int ErrorLimit = 20;
  localparam int StallLimit = 4000;
  localparam int Rows = 256;
  localparam int MaxDim = 256;
  localparam int ElemsPerBeat = 16;
  localparam int CodesPerBeat = 32;
  localparam int EntriesPerJob = LutBanks * Rows;

  typedef logic [15:0] bf16_t;
  typedef logic [31:0] word_t;

  // Operand sets of a job
  typedef enum int {
    ProfileNormal,
    ProfileMixed
  } profile_e;

  typedef struct {
    int         id;
    pq_dim_e    dim;
    pq_sub_e    sub;
    bit         l2;
    profile_e   profile;
    int         cut;
    bit         sweep;
    int         segments;
    int         gap_percent;
    bit         hold_end;
    pq_status_t status;
  } job_t;

  // A write cycle owed by one accepted codebook beat
  typedef struct {
    int                      job;
    int                      accepted;
    logic [LutBanks-1:0]     mask;
    logic [LutAddrWidth-1:0] row;
    word_t [LutBanks-1:0]    data;
  } write_exp_t;

  // A scanner output owed by one released beat or end token
  typedef struct {
    bit         is_end;
    int         job;
    int         released;
    pq_scored_t scored;
    pq_end_t    end_tok;
  } scan_exp_t;

  // Directed operands
  // The first two form q = 1.5 * 2^-75 and c = 2^-74, whose product rounds
  // and whose -2qc differs from -2 times the rounded product. 2^64 squared
  // and doubled overflows.
  localparam int DirectedCount = 17;
  localparam bf16_t DirectedCentroid[DirectedCount] = '{
      16'h1A80,
      16'h1A40,
      16'h5F80,
      16'h5FC0,
      16'h0001,
      16'h0080,
      16'h8080,
      16'h7F7F,
      16'hFF7F,
      16'h3F80,
      16'h0040,
      16'h2000,
      16'h7F80,
      16'h7FC0,
      16'h8000,
      16'h00FF,
      16'h007F
  };

  localparam int SpecialCount = 22;
  localparam bf16_t Specials[SpecialCount] = '{
      16'h0000,
      16'h8000,
      16'h7F80,
      16'hFF80,
      16'h7FC0,
      16'hFFA1,
      16'h0001,
      16'h807F,
      16'h0080,
      16'h8080,
      16'h7F7F,
      16'hFF7F,
      16'h3F80,
      16'hBF80,
      16'h1A40,
      16'h1A80,
      16'h5F80,
      16'h5FC0,
      16'h0040,
      16'h2000,
      16'hDF80,
      16'h9A40
  };

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Units under test
  pq_beat_t                  rel;
  logic                      lut_in_valid;
  logic                      lut_in_ready;
  logic                      scan_in_valid;
  logic                      lut_done;
  logic       [LutBanks-1:0] lut_wr_en;
  pq_lut_wr_t [LutBanks-1:0] lut_wr;
  logic                      end_lookup;
  logic                      scored_valid;
  pq_scored_t                scored;
  logic                      end_valid;
  pq_end_t                   end_tok;
  logic       [         2:0] items_scanned;

  tb_pq_lut_dut u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rel          (rel),
      .lut_in_valid (lut_in_valid),
      .lut_in_ready (lut_in_ready),
      .scan_in_valid(scan_in_valid),
      .lut_done     (lut_done),
      .lut_wr_en    (lut_wr_en),
      .lut_wr       (lut_wr),
      .end_lookup   (end_lookup),
      .scored_valid (scored_valid),
      .scored       (scored),
      .end_valid    (end_valid),
      .end_tok      (end_tok),
      .items_scanned(items_scanned)
  );

  // The -2qc product leaf, checked alone first
  logic         mul2_valid;
  bf16_t        mul2_a;
  bf16_t        mul2_b;
  logic         mul2_out_valid;
  word_t        mul2_prod;
  logic  [31:0] mul2_operands;

  ion_bf16_mul #(
      .side_t   (logic [31:0]),
      .NegDouble(1'b1)
  ) u_mul2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul2_valid),
      .a        (mul2_a),
      .b        (mul2_b),
      .in_side  ({mul2_a, mul2_b}),
      .out_valid(mul2_out_valid),
      .prod     (mul2_prod),
      .out_side (mul2_operands)
  );

  // Operands of the job being driven
  bf16_t      query_value                  [  MaxDim];
  bf16_t      centroid                     [    Rows] [MaxDim];

  // Expected outputs in order
  write_exp_t writes_owed                  [       $];
  int         dones_owed                   [       $];
  scan_exp_t  scans_owed                   [       $];
  int         ends_released                [       $];

  // End tokens released and not yet looked up, lowered by the lookup monitor
  // after the clock edge so that the driver reads the count of the cycle
  int         ends_in_flight = 0;

  // End token held back until the next job's query has been released
  bit         end_held = 1'b0;
  pq_beat_t   held_end;

  // Driver state
  int         cycle = 0;
  int         last_done_job = -1;
  bit         present_now = 1'b0;
  int         next_job_id = 0;
  bit         quick = 1'b0;

  // Entries of the job whose writes are arriving
  int         written_job = -1;
  bit         written                      [LutBanks] [  Rows];
  int         written_count = 0;
  int         last_write_cycle = 0;

  // Counters
  int         failed = 0;
  int         mul2_checked = 0;
  int         entries_checked = 0;
  int         write_cycles = 0;
  int         builds_done = 0;
  int         tables_complete = 0;
  int         scores_checked = 0;
  int         beats_scanned = 0;
  int         ends_checked = 0;
  int         lookups_seen = 0;
  int         items_counted = 0;
  int         items_expected = 0;
  int         waits_seen = 0;
  int         end_waits = 0;
  int         resets_applied = 0;
  int         jobs_run = 0;
  int         truncated_jobs = 0;
  int         build_latency_min = 1 << 30;
  int         build_latency_max = -1;
  int         scan_latency_min = 1 << 30;
  int         scan_latency_max = -1;
  int         lookup_latency_min = 1 << 30;
  int         lookup_latency_max = -1;
  int         done_delay_min = 1 << 30;
  int         done_delay_max = -1;

  // Record a mismatch
  function automatic void fail(input string message);
    failed++;
    if (failed <= ErrorLimit) begin
      $error("cycle %0d: %s", cycle, message);
    end
    if (failed > ErrorLimit) begin
      $fatal(1, "stopping after %0d mismatches", failed);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Shape helpers
  function automatic int dim_of(input pq_dim_e dim);
    return 64 << int'(dim);
  endfunction

  function automatic int sub_of(input pq_sub_e sub);
    return 8 << int'(sub);
  endfunction

  function automatic int items_per_beat(input pq_sub_e sub);
    return CodesPerBeat / sub_of(sub);
  endfunction

  function automatic logic [ItemSlots-1:0] live_of(input pq_sub_e sub);
    return ItemSlots'((1 << items_per_beat(sub)) - 1);
  endfunction

  function automatic pq_shape_t shape_of(input job_t job);
    pq_shape_t shape;
    shape.metric = job.l2 ? MetricL2 : MetricIp;
    shape.dim    = job.dim;
    shape.sub    = job.sub;
    shape.k      = KWidth'(1 + (job.id * 37) % 256);
    return shape;
  endfunction

  function automatic string job_name(input job_t job);
    return $sformatf("job %0d (D=%0d M=%0d %s)", job.id, dim_of(job.dim), sub_of(job.sub),
                     job.l2 ? "L2" : "IP");
  endfunction

  // Operand values
  function automatic bf16_t bf16_of(input bit sign, input int exponent, input int fraction);
    return {sign, exponent[7:0], fraction[6:0]};
  endfunction

  function automatic bf16_t random_normal(input int low, input int high);
    return bf16_of(1'($urandom_range(1)), $urandom_range(high, low), $urandom_range(127));
  endfunction

  function automatic bf16_t random_special();
    return Specials[$urandom_range(SpecialCount-1)];
  endfunction

  // Draw a job's query and codebook
  // Mixed jobs place directed values at fixed query positions and give each
  // band of codebook rows its own value range: directed single products,
  // the exact PQ case pairs, signed zeros, values whose products fall below
  // the normal range, values whose products overflow, and ordinary values.
  function automatic void make_operands(input job_t job);
    int dim;
    int span;
    dim  = dim_of(job.dim);
    span = dim / sub_of(job.sub);

    for (int element = 0; element < MaxDim; element++) begin
      if (job.profile == ProfileNormal) begin
        query_value[element] = random_normal(118, 136);
      end else begin
        case (element % 8)
          4: query_value[element] = random_normal(100, 126);
          5: query_value[element] = $urandom_range(1) ? 16'h1A40 : 16'h9A40;
          6: query_value[element] = $urandom_range(1) ? 16'h5F80 : 16'hDF80;
          7: query_value[element] = random_special();
          default: query_value[element] = random_normal(120, 134);
        endcase
      end
    end

    for (int row = 0; row < Rows; row++) begin
      for (int element = 0; element < MaxDim; element++) begin
        bf16_t value;
        bit    query_sign;
        query_sign = query_value[element][15];
        if (job.profile == ProfileNormal) begin
          value = random_normal(118, 136);
        end else if (row < 32) begin
          value = {1'($urandom_range(1)), 15'd0};
        end else if (row < 34) begin
          if (query_value[element][14:0] == 15'h1A40) begin
            value = 16'h1A80;
          end else if (query_value[element][14:0] == 15'h5F80) begin
            value = 16'h5F80;
          end else begin
            value = (row == 32) ? 16'h8000 : 16'h0000;
          end
        end else if (row < 48) begin
          value = {!query_sign, 15'd0};
        end else if (row < 64) begin
          value = {1'($urandom_range(1)), 15'd0};
        end else if (row < 128) begin
          value = random_normal(0, 12);
        end else if (row < 192) begin
          value = random_normal(190, 254);
        end else if ($urandom_range(15) == 0) begin
          value = random_special();
        end else begin
          value = random_normal(110, 144);
        end
        centroid[row][element] = value;
      end

      // Give each directed entry one nonzero product
      if ((job.profile == ProfileMixed) && (row < 32)) begin
        for (int subspace = 0; subspace < sub_of(job.sub); subspace++) begin
          centroid[row][subspace*span+row%span] = DirectedCentroid[(row+subspace)%DirectedCount];
        end
      end
    end

    // Load the model
    for (int element = 0; element < dim; element++) begin
      tb_pq_set_query(element, 32'(query_value[element]));
    end
    for (int row = 0; row < Rows; row++) begin
      for (int element = 0; element < dim; element += 2) begin
        tb_pq_set_centroid_pair(row, element, {centroid[row][element+1], centroid[row][element]});
      end
    end
    tb_pq_build(dim, sub_of(job.sub), int'(job.l2));
  endfunction

  // Form the entries and banks that one codebook beat completes
  function automatic bit beat_writes(input job_t job, input int beat, output write_exp_t owed);
    int dim;
    int subspaces;
    int span;
    int chunk;
    int entries;
    int first;
    dim       = dim_of(job.dim);
    subspaces = sub_of(job.sub);
    span      = dim / subspaces;
    chunk     = beat % (dim / ElemsPerBeat);
    owed.job  = job.id;
    owed.row  = LutAddrWidth'(beat / (dim / ElemsPerBeat));
    owed.mask = '0;
    owed.data = '0;
    if (span <= ElemsPerBeat) begin
      entries = ElemsPerBeat / span;
      first   = chunk * entries;
    end else begin
      entries = chunk % 2;
      first   = chunk / 2;
    end
    for (int bank = 0; bank < LutBanks; bank++) begin
      int subspace;
      subspace = bank % subspaces;
      if ((subspace >= first) && (subspace < first + entries)) begin
        owed.mask[bank] = 1'b1;
        owed.data[bank] = tb_pq_lut(subspace, int'(owed.row));
      end
    end
    return owed.mask != '0;
  endfunction

  // Release stream
  task automatic wait_slot();
    if (present_now) begin
      present_now = 1'b0;
    end else begin
      @(negedge clk);
    end
  endtask

  task automatic idle(input int cycles);
    for (int index = 0; index < cycles; index++) begin
      wait_slot();
      lut_in_valid  = 1'b0;
      scan_in_valid = 1'b0;
    end
  endtask

  task automatic random_gap(input int percent);
    if ((percent > 0) && ($urandom_range(99) < percent)) begin
      idle($urandom_range(3, 1));
    end
  endtask

  // Present one beat to the builder and return once it is taken
  task automatic send_builder(input pq_beat_t beat, output int accepted);
    int waited;
    wait_slot();
    rel           = beat;
    lut_in_valid  = 1'b1;
    scan_in_valid = 1'b0;
    waited        = 0;
    @(posedge clk);
    while (!lut_in_ready) begin
      waited++;
      if (waited > StallLimit) begin
        $fatal(1, "cycle %0d: builder refused a beat for %0d cycles", cycle, waited);
      end
      @(posedge clk);
    end
    if (waited > 0) begin
      waits_seen++;
    end
    if ((beat.tag.kind == KindCodebook) && beat.tag.first) begin
      if (ends_in_flight != 0) begin
        fail($sformatf(
             "first codebook beat taken with %0d end tokens not yet looked up", ends_in_flight));
      end else if (waited > 0) begin
        end_waits++;
      end
    end
    accepted = cycle;
  endtask

  // Present one beat or end token to the scanner, which never stalls
  task automatic send_scanner(input pq_beat_t beat, input int job, input pq_sub_e sub);
    scan_exp_t owed;
    wait_slot();
    rel           = beat;
    lut_in_valid  = 1'b0;
    scan_in_valid = 1'b1;
    owed          = '{default: '0};
    owed.is_end   = (beat.tag.kind == KindEnd);
    owed.job      = job;
    owed.released = cycle;
    if (owed.is_end) begin
      owed.end_tok.slot   = beat.tag.slot;
      owed.end_tok.shape  = beat.tag.shape;
      owed.end_tok.status = beat.tag.status;
      ends_released.push_back(cycle);
      ends_in_flight++;
    end else begin
      owed.scored.live  = live_of(sub);
      owed.scored.slot  = beat.tag.slot;
      owed.scored.shape = beat.tag.shape;
      for (int item = 0; item < items_per_beat(sub); item++) begin
        if (item < int'(beat.tag.items)) begin
          owed.scored.valid[item] = 1'b1;
          for (int subspace = 0; subspace < sub_of(sub); subspace++) begin
            tb_pq_set_code(subspace, int'(beat.data[8*(item*sub_of(sub)+subspace)+:8]));
          end
          owed.scored.cand[item].score = tb_pq_score(sub_of(sub));
          owed.scored.cand[item].seg   = beat.tag.seg;
          owed.scored.cand[item].pos   = beat.tag.pos + PosWidth'(item);
          items_expected++;
        end
      end
    end
    scans_owed.push_back(owed);
    @(posedge clk);
  endtask

  function automatic pq_beat_t end_token(input job_t job);
    pq_beat_t beat;
    beat            = '0;
    beat.tag.kind   = KindEnd;
    beat.tag.slot   = SlotWidth'(job.id);
    beat.tag.shape  = shape_of(job);
    beat.tag.status = job.status;
    return beat;
  endfunction

  // Code beats of one job, in release order
  task automatic make_code_beats(input job_t job, ref pq_beat_t beats[$]);
    int       per_beat;
    int       subspaces;
    pq_beat_t beat;
    per_beat  = items_per_beat(job.sub);
    subspaces = sub_of(job.sub);

    // Read every entry of every bank
    if (job.sweep) begin
      for (int row = 0; row < Rows; row++) begin
        beat           = '0;
        beat.tag.kind  = KindCodes;
        beat.tag.slot  = SlotWidth'(job.id);
        beat.tag.shape = shape_of(job);
        beat.tag.beat  = BeatIdxWidth'(row);
        beat.tag.pos   = PosWidth'(row * per_beat);
        beat.tag.items = ItemsWidth'(per_beat);
        for (int index = 0; index < CodesPerBeat; index++) begin
          beat.data[8*index+:8] = 8'(row);
        end
        beats.push_back(beat);
      end
    end

    // Random segments, some ending in a partial beat and some at the top of
    // the position range
    for (int segment = 1; segment <= job.segments; segment++) begin
      int count;
      int start;
      int beat_count;
      case ($urandom_range(
          7
      ))
        0: count = $urandom_range(3, 1);
        1: count = per_beat + 1;
        2: count = 2 * per_beat - 1;
        3: count = 0;
        default: count = $urandom_range(90, 1);
      endcase
      start = ($urandom_range(5) == 0) ? (1 << PosWidth) - count : 0;
      beat_count = (count * subspaces + CodesPerBeat - 1) / CodesPerBeat;
      for (int index = 0; index < beat_count; index++) begin
        int items;
        items          = count - index * per_beat;
        items          = (items > per_beat) ? per_beat : items;
        beat           = '0;
        beat.tag.kind  = KindCodes;
        beat.tag.slot  = SlotWidth'(job.id);
        beat.tag.shape = shape_of(job);
        beat.tag.beat  = BeatIdxWidth'(index);
        beat.tag.seg   = SegWidth'(segment);
        beat.tag.pos   = PosWidth'(start + index * per_beat);
        beat.tag.items = ItemsWidth'(items);
        for (int word = 0; word < DataWidth / 32; word++) begin
          beat.data[32*word+:32] = $urandom();
        end
        beats.push_back(beat);
      end
    end

    if (beats.size() > 0) begin
      beats[0].tag.first = 1'b1;
      beats[beats.size()-1].tag.last = 1'b1;
    end
  endtask

  // Drive one job as the reader releases it
  task automatic run_job(input job_t job);
    int       dim;
    int       query_beats;
    int       codebook_beats;
    int       accepted;
    int       waited;
    pq_beat_t beat;
    pq_beat_t code_beats     [$];

    dim            = dim_of(job.dim);
    query_beats    = dim / ElemsPerBeat;
    codebook_beats = ElemsPerBeat * dim;
    make_operands(job);
    jobs_run++;
    if (job.cut < codebook_beats) begin
      truncated_jobs++;
    end

    // Query
    for (int index = 0; index < query_beats; index++) begin
      random_gap(job.gap_percent);
      beat           = '0;
      beat.tag.kind  = KindQuery;
      beat.tag.slot  = SlotWidth'(job.id);
      beat.tag.shape = shape_of(job);
      beat.tag.first = (index == 0);
      beat.tag.last  = (index == query_beats - 1);
      beat.tag.beat  = BeatIdxWidth'(index);
      for (int lane = 0; lane < ElemsPerBeat; lane++) begin
        beat.data[16*lane+:16] = query_value[ElemsPerBeat*index+lane];
      end
      send_builder(beat, accepted);
    end

    // Release a previous job's end token now, so that this job's first
    // codebook beat follows it at once
    if (end_held) begin
      end_held = 1'b0;
      send_scanner(held_end, next_job_id - 2, Sub8);
    end

    // Codebook
    for (int index = 0; index < job.cut; index++) begin
      write_exp_t owed;
      bit         writes;
      random_gap(job.gap_percent);
      beat           = '0;
      beat.tag.kind  = KindCodebook;
      beat.tag.slot  = SlotWidth'(job.id);
      beat.tag.shape = shape_of(job);
      beat.tag.first = (index == 0);
      beat.tag.last  = (index == codebook_beats - 1);
      beat.tag.beat  = BeatIdxWidth'(index);
      for (int lane = 0; lane < ElemsPerBeat; lane++) begin
        beat.data[16*lane+:16] = centroid[index/query_beats][ElemsPerBeat*(index%query_beats)+lane];
      end
      writes = beat_writes(job, index, owed);
      send_builder(beat, accepted);
      if (writes) begin
        owed.accepted = accepted;
        writes_owed.push_back(owed);
      end
      if (beat.tag.last) begin
        dones_owed.push_back(job.id);
      end
    end

    // Hold code beats and the end token until the table is written
    if (job.cut == codebook_beats) begin
      idle(1);
      waited = 0;
      while (last_done_job != job.id) begin
        @(negedge clk);
        waited++;
        if (waited > StallLimit) begin
          $fatal(1, "cycle %0d: no lut_done for %s", cycle, job_name(job));
        end
      end
      present_now = 1'b1;

      make_code_beats(job, code_beats);
      foreach (code_beats[index]) begin
        random_gap(job.gap_percent);
        send_scanner(code_beats[index], job.id, job.sub);
      end
      beats_scanned += code_beats.size();
    end

    // End token
    random_gap(job.gap_percent);
    if (job.hold_end) begin
      end_held = 1'b1;
      held_end = end_token(job);
    end else begin
      send_scanner(end_token(job), job.id, job.sub);
    end
  endtask

  function automatic job_t new_job(input pq_dim_e dim, input pq_sub_e sub, input bit l2,
                                   input profile_e profile);
    job_t job;
    job.id          = next_job_id++;
    job.dim         = dim;
    job.sub         = sub;
    job.l2          = l2;
    job.profile     = profile;
    job.cut         = ElemsPerBeat * dim_of(dim);
    job.sweep       = 1'b0;
    job.segments    = 0;
    job.gap_percent = 0;
    job.hold_end    = 1'b0;
    job.status      = '0;
    return job;
  endfunction

  // Wait for every owed output
  task automatic drain();
    int waited;
    idle(1);
    waited = 0;
    while ((writes_owed.size() != 0) || (dones_owed.size() != 0) || (scans_owed.size() != 0)
           || (ends_released.size() != 0)) begin
      @(negedge clk);
      waited++;
      if (waited > StallLimit) begin
        $fatal(
            1,
            "cycle %0d: %0d writes, %0d lut_done, %0d scanner outputs and %0d lookups still owed",
            cycle, writes_owed.size(), dones_owed.size(), scans_owed.size(), ends_released.size());
      end
    end
  endtask

  // Reset, forgetting everything owed
  task automatic apply_reset(input int cycles);
    wait_slot();
    rst_n         = 1'b0;
    lut_in_valid  = 1'b0;
    scan_in_valid = 1'b0;
    rel           = '0;
    resets_applied++;
    #1;
    check_reset_outputs();
    foreach (scans_owed[index]) begin
      items_expected -= $countones(scans_owed[index].scored.valid);
    end
    writes_owed.delete();
    dones_owed.delete();
    scans_owed.delete();
    ends_released.delete();
    ends_in_flight = 0;
    end_held       = 1'b0;
    last_done_job  = -1;
    written_job    = -1;
    repeat (cycles) @(negedge clk);
    rst_n       = 1'b1;
    present_now = 1'b1;
  endtask

  // Every ready and valid output is low in reset
  function automatic void check_reset_outputs();
    if (lut_in_ready || lut_done || (lut_wr_en != '0) || end_lookup || scored_valid || end_valid ||
        (items_scanned != '0)) begin
      fail($sformatf(
           "outputs active in reset: ready %0b done %0b writes %08x lookup %0b scored %0b end %0b items %0d",
           lut_in_ready,
           lut_done,
           lut_wr_en,
           end_lookup,
           scored_valid,
           end_valid,
           items_scanned
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      check_reset_outputs();
    end
  end

  // Check the -2qc leaf
  always @(posedge clk) begin
    if (rst_n && mul2_out_valid) begin
      word_t expected;
      expected = tb_pq_mul2(32'(mul2_operands[31:16]), 32'(mul2_operands[15:0]));
      mul2_checked++;
      if (mul2_prod !== expected) begin
        fail($sformatf(
             "mul2(%04x, %04x) = %08x, expected %08x",
             mul2_operands[31:16],
             mul2_operands[15:0],
             mul2_prod,
             expected
             ));
      end
    end
  end

  task automatic mul2_vector(input bf16_t a, input bf16_t b);
    @(negedge clk);
    mul2_valid = 1'b1;
    mul2_a     = a;
    mul2_b     = b;
  endtask

  task automatic run_mul2_sweep();
    int vectors;
    $display("phase: -2qc product leaf");

    // Every exponent pair, each with its own fractions and signs
    for (int a_exp = 0; a_exp < 256; a_exp++) begin
      for (int b_exp = 0; b_exp < 256; b_exp++) begin
        mul2_vector(bf16_of(1'($urandom_range(1)), a_exp, $urandom_range(127)), bf16_of(
                    1'($urandom_range(1)), b_exp, $urandom_range(127)));
      end
    end

    // Every pair of directed values
    for (int a_index = 0; a_index < SpecialCount; a_index++) begin
      for (int b_index = 0; b_index < SpecialCount; b_index++) begin
        mul2_vector(Specials[a_index], Specials[b_index]);
      end
    end

    // Products near the bottom of the subnormal range and near overflow
    vectors = quick ? 4000 : 40000;
    for (int index = 0; index < vectors; index++) begin
      int a_exp;
      int sum;
      sum   = $urandom_range(1) ? $urandom_range(135, 96) : $urandom_range(384, 378);
      a_exp = $urandom_range((sum > 254) ? 254 : sum, (sum > 254) ? sum - 254 : 0);
      mul2_vector(bf16_of(1'($urandom_range(1)), a_exp, $urandom_range(127)), bf16_of(
                  1'($urandom_range(1)), sum - a_exp, $urandom_range(127)));
    end

    @(negedge clk);
    mul2_valid = 1'b0;
    repeat (4) @(negedge clk);
    $display("  %0d products checked", mul2_checked);
  endtask

  // Check the LUT writes
  always @(posedge clk) begin
    if (rst_n && (lut_wr_en != '0)) begin
      write_cycles++;
      if (writes_owed.size() == 0) begin
        fail($sformatf("LUT write to banks %08x with none owed", lut_wr_en));
      end else begin
        write_exp_t owed;
        int         latency;
        owed    = writes_owed.pop_front();
        latency = cycle - owed.accepted;
        build_latency_min = (latency < build_latency_min) ? latency : build_latency_min;
        build_latency_max = (latency > build_latency_max) ? latency : build_latency_max;
        if (owed.job != written_job) begin
          written_job   = owed.job;
          written_count = 0;
          foreach (written[bank, row]) begin
            written[bank][row] = 1'b0;
          end
        end
        if (lut_wr_en != owed.mask) begin
          fail($sformatf(
               "job %0d row %0d: banks %08x written, expected %08x",
               owed.job,
               owed.row,
               lut_wr_en,
               owed.mask
               ));
        end
        for (int bank = 0; bank < LutBanks; bank++) begin
          if (owed.mask[bank] && lut_wr_en[bank]) begin
            entries_checked++;
            if (written[bank][owed.row]) begin
              fail($sformatf("job %0d: bank %0d row %0d written twice", owed.job, bank, owed.row));
            end
            written[bank][owed.row] = 1'b1;
            written_count++;
            if ((lut_wr[bank].addr !== owed.row) || (lut_wr[bank].data !== owed.data[bank])) begin
              fail($sformatf(
                   "job %0d bank %0d: wrote %08x at %0d, expected %08x at %0d",
                   owed.job,
                   bank,
                   lut_wr[bank].data,
                   lut_wr[bank].addr,
                   owed.data[bank],
                   owed.row
                   ));
            end
          end
        end
        last_write_cycle = cycle;
      end
    end
  end

  // Check lut_done against the writes of its job
  always @(posedge clk) begin
    if (rst_n && lut_done) begin
      if (dones_owed.size() == 0) begin
        fail("lut_done with no complete codebook owed");
      end else begin
        int job;
        int delay;
        job = dones_owed.pop_front();
        builds_done++;
        if ((writes_owed.size() != 0) && (writes_owed[0].job == job)) begin
          fail($sformatf("job %0d: lut_done before its writes", job));
        end else if (written_job != job) begin
          fail($sformatf("job %0d: lut_done without its writes", job));
        end else if (written_count != EntriesPerJob) begin
          fail($sformatf(
               "job %0d: %0d of %0d entries written at lut_done", job, written_count, EntriesPerJob
               ));
        end else begin
          tables_complete++;
        end
        delay = cycle - last_write_cycle;
        done_delay_min = (delay < done_delay_min) ? delay : done_delay_min;
        done_delay_max = (delay > done_delay_max) ? delay : done_delay_max;
        if (delay < 1) begin
          fail($sformatf("job %0d: lut_done in the cycle of its last write", job));
        end
        last_done_job <= job;
      end
    end
  end

  // Check end token lookups
  always @(posedge clk) begin
    if (rst_n && end_lookup) begin
      lookups_seen++;
      ends_in_flight <= ends_in_flight - 1;
      if (ends_released.size() == 0) begin
        fail("end_lookup with no end token released");
      end else begin
        int latency;
        latency = cycle - ends_released.pop_front();
        lookup_latency_min = (latency < lookup_latency_min) ? latency : lookup_latency_min;
        lookup_latency_max = (latency > lookup_latency_max) ? latency : lookup_latency_max;
      end
    end
  end

  // Check the scanner's outputs
  always @(posedge clk) begin
    if (rst_n) begin
      int expected_items;
      expected_items = scored_valid ? $countones(scored.valid) : 0;
      if (int'(items_scanned) != expected_items) begin
        fail($sformatf(
             "items_scanned %0d, %0d valid items on the output", items_scanned, expected_items));
      end
      items_counted += int'(items_scanned);
      if (scored_valid && end_valid) begin
        fail("scored beat and end token in one cycle");
      end else if (scored_valid || end_valid) begin
        if (scans_owed.size() == 0) begin
          fail("scanner output with nothing released");
        end else begin
          scan_exp_t owed;
          int        latency;
          owed    = scans_owed.pop_front();
          latency = cycle - owed.released;
          scan_latency_min = (latency < scan_latency_min) ? latency : scan_latency_min;
          scan_latency_max = (latency > scan_latency_max) ? latency : scan_latency_max;
          if (owed.is_end != end_valid) begin
            fail($sformatf(
                 "job %0d: %s out, expected %s",
                 owed.job,
                 end_valid ? "end token" : "scored beat",
                 owed.is_end ? "end token" : "scored beat"
                 ));
          end else if (end_valid) begin
            ends_checked++;
            if (end_tok !== owed.end_tok) begin
              fail($sformatf("job %0d: end token %p, expected %p", owed.job, end_tok, owed.end_tok
                   ));
            end
          end else begin
            check_scored(owed);
          end
        end
      end
    end
  end

  function automatic void check_scored(input scan_exp_t owed);
    if ((scored.live !== owed.scored.live) || (scored.valid !== owed.scored.valid) ||
        (scored.slot !== owed.scored.slot) || (scored.shape !== owed.scored.shape)) begin
      fail($sformatf(
           "job %0d: beat live %04b valid %04b slot %0d shape %p, expected %04b %04b %0d %p",
           owed.job,
           scored.live,
           scored.valid,
           scored.slot,
           scored.shape,
           owed.scored.live,
           owed.scored.valid,
           owed.scored.slot,
           owed.scored.shape
           ));
    end
    for (int item = 0; item < ItemSlots; item++) begin
      if (owed.scored.valid[item]) begin
        scores_checked++;
        if (scored.cand[item] !== owed.scored.cand[item]) begin
          fail($sformatf(
               "job %0d item %0d: score %08x key %0d.%0d, expected %08x key %0d.%0d",
               owed.job,
               item,
               scored.cand[item].score,
               scored.cand[item].seg,
               scored.cand[item].pos,
               owed.scored.cand[item].score,
               owed.scored.cand[item].seg,
               owed.scored.cand[item].pos
               ));
        end
      end
    end
  endfunction

  // Phases
  task automatic run_shapes();
    $display("phase: every shape and metric, every entry and a sweep of every bank");
    for (int dim = 0; dim < 3; dim++) begin
      for (int sub = 0; sub < 3; sub++) begin
        for (int l2 = 0; l2 < 2; l2++) begin
          job_t job;
          job          = new_job(pq_dim_e'(dim), pq_sub_e'(sub), 1'(l2), ProfileMixed);
          job.sweep    = 1'b1;
          job.segments = 2;
          run_job(job);
          $display("  %s: %0d entries, %0d scores checked so far", job_name(job), entries_checked,
                   scores_checked);
        end
      end
    end
    drain();
  endtask

  // Jobs follow each other with no code beats between builds, and some stop
  // part way through their codebook, so that each build starts as soon as
  // the release stream allows after a build of another shape and metric
  task automatic run_back_to_back();
    int rounds;
    $display("phase: back-to-back builds cycling through shapes and metrics");
    rounds = quick ? 1 : 2;
    for (int round = 0; round < rounds; round++) begin
      for (int shape = 0; shape < 18; shape++) begin
        job_t job;
        int   index;
        index = (round == 0) ? shape : 17 - shape;
        job =
            new_job(pq_dim_e'(index / 6), pq_sub_e'((index / 2) % 3), 1'(index % 2), ProfileMixed);
        job.gap_percent = round * 5;
        case (shape % 6)
          0: begin
            job.cut = $urandom_range(ElemsPerBeat * dim_of(job.dim) - 1, 1);
            job.status.codebook_read_err = 1'b1;
          end
          1: begin
            job.cut = ElemsPerBeat * dim_of(job.dim) - 1;
            job.status.codebook_read_err = 1'b1;
          end
          2: begin
            job.segments = 1;
            job.hold_end = 1'b1;
          end
          default: ;
        endcase
        run_job(job);
        $display("  %s%s: %0d entries checked so far", job_name(job),
                 (job.cut < ElemsPerBeat * dim_of(job.dim)) ? $sformatf
                 (", stopped after %0d codebook beats", job.cut) : "", entries_checked);
      end
    end
    if (end_held) begin
      end_held = 1'b0;
      send_scanner(held_end, next_job_id - 1, Sub8);
    end
    drain();
  endtask

  task automatic run_scans();
    int jobs;
    $display("phase: scores of random codes with partial last beats");
    jobs = quick ? 4 : 12;
    for (int index = 0; index < jobs; index++) begin
      job_t job;
      job = new_job(
          pq_dim_e'($urandom_range(
              2
          )),
          pq_sub_e'($urandom_range(
              2
          )),
          1'($urandom_range(
              1
          )),
          (index % 3 == 2) ? ProfileMixed : ProfileNormal
      );
      job.segments = $urandom_range(6, 2);
      job.gap_percent = (index % 2) ? 20 : 0;
      if ($urandom_range(4) == 0) begin
        job.status.code_read_err = 1'b1;
      end
      run_job(job);
      $display("  %s: %0d scores, %0d items counted so far", job_name(job), scores_checked,
               items_counted);
    end
    drain();
  endtask

  // Reset in each phase of a job, then release a beat in the first cycle
  // after reset
  task automatic run_resets();
    $display("phase: reset in mid-traffic");
    for (int index = 0; index < 4; index++) begin
      job_t job;
      int   delay;
      job = new_job(pq_dim_e'(index % 3), pq_sub_e'(index % 3), 1'(index % 2), ProfileNormal);
      job.segments = 3;
      delay = (index == 0) ? 3 : (index == 1) ? 700 : (index == 2) ? 1400 : 1100;
      fork
        run_job(job);
        repeat (delay) @(negedge clk);
      join_any
      disable fork;
      apply_reset($urandom_range(6, 2));
      $display("  reset %0d cycles into %s", delay, job_name(job));

      // First cycle out of reset
      if (index % 2 == 0) begin
        job_t empty;
        empty = new_job(Dim64, Sub8, 1'b0, ProfileNormal);
        empty.status.query_read_err = 1'b1;
        send_scanner(end_token(empty), empty.id, empty.sub);
      end
      job = new_job(pq_dim_e'((index + 1) % 3), pq_sub_e'(index % 3), 1'(index % 2), ProfileNormal);
      job.segments = 2;
      run_job(job);
      drain();
    end
  endtask

  initial begin
    int failures;
    // Assert reset with an edge, so that a random start state is cleared at once
    quick         = $test$plusargs("quick");
    rst_n         = 1'b1;
    rel           = '0;
    lut_in_valid  = 1'b0;
    scan_in_valid = 1'b0;
    mul2_valid    = 1'b0;
    mul2_a        = '0;
    mul2_b        = '0;

    #1 rst_n = 1'b0;
    #1 check_reset_outputs();

    failures = tb_pq_self_check();
    if (failures != 0) begin
      $fatal(1, "the C model's float conversions fail %0d of their checks on this host", failures);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_mul2_sweep();
    run_shapes();
    run_back_to_back();
    run_scans();
    run_resets();

    // Constant latencies
    if (build_latency_min != build_latency_max) begin
      fail($sformatf(
           "builder latency varies from %0d to %0d cycles", build_latency_min, build_latency_max));
    end
    if (scan_latency_min != scan_latency_max) begin
      fail($sformatf(
           "scanner latency varies from %0d to %0d cycles", scan_latency_min, scan_latency_max));
    end
    if (items_counted != items_expected) begin
      fail($sformatf(
           "items_scanned totals %0d, %0d valid items released", items_counted, items_expected));
    end
    if ((tables_complete == 0) || (scores_checked == 0) || (mul2_checked == 0)) begin
      fail("a phase checked nothing");
    end
    if (end_waits == 0) begin
      fail("no first codebook beat met an end token before its lookup");
    end

    $display("jobs %0d (%0d stopped in their codebook), resets %0d", jobs_run, truncated_jobs,
             resets_applied);
    $display("mul2 products checked: %0d", mul2_checked);
    $display("LUT entries checked: %0d in %0d write cycles, %0d complete tables of %0d entries",
             entries_checked, write_cycles, tables_complete, EntriesPerJob);
    $display("scores checked: %0d in %0d beats, end tokens %0d, lookups %0d, items counted %0d",
             scores_checked, beats_scanned, ends_checked, lookups_seen, items_counted);
    $display(
        "beats held by the builder: %0d, of them first codebook beats behind an end token: %0d",
        waits_seen, end_waits);
    $display("latency: codebook beat to LUT write %0d, lut_done %0d to %0d after the last write",
             build_latency_max, done_delay_min, done_delay_max);
    $display("latency: release to scored beat or end token %0d, release to end_lookup %0d to %0d",
             scan_latency_max, lookup_latency_min, lookup_latency_max);
    if (failed != 0) begin
      $fatal(1, "%0d checks failed", failed);
    end
    $display("PASSED");
    $finish;
  end

endmodule
