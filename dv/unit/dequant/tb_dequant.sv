// Dequantizer unit test

module tb_dequant;
  import ion_pkg::*;

  import "DPI-C" function int unsigned tb_dequant_value(
    input int unsigned scale,
    input int unsigned code,
    input int unsigned bias
  );

  localparam int ErrorLimit = 20;
  localparam int IdleLimit = 4000;
  localparam int ProgressStep = 20_000;
  localparam int RateRows = 12;
  localparam int MinDim = 64;
  localparam int MaxDim = 256;
  localparam int DimStep = 16;
  localparam int CodeWidth = 8;

  typedef logic [31:0] fp_t;

  // What an expected entry is compared on
  typedef enum logic {
    CheckToken = 1'b0,
    CheckGroup = 1'b1
  } check_e;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Unit under test
  logic     rel_valid;
  logic     rel_ready;
  ion_rel_t rel;
  logic     grp_valid;
  logic     grp_ready;
  ion_grp_t grp;

  ion_dequant #(
      .Cfg(IonCfgQ)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rel_valid_i(rel_valid),
      .rel_ready_o(rel_ready),
      .rel_i      (rel),
      .grp_valid_o(grp_valid),
      .grp_ready_i(grp_ready),
      .grp_o      (grp)
  );

  // Stimulus in release order, and the entries that each beat must give
  ion_rel_t stim_beats           [$];
  int       stim_counts          [$];
  ion_grp_t stim_entries         [$];
  check_e   stim_checks          [$];

  // Beat on the port and its entries
  ion_grp_t current_entries      [$];
  check_e   current_checks       [$];

  // Entries owed by accepted beats, in order
  ion_grp_t expected             [$];
  check_e   expected_checks      [$];

  // Traffic settings of the running phase
  int       gap_percent = 0;
  int       ready_percent = 100;
  int       stall_percent = 0;
  int       stall_left = 0;

  // Counters
  int       cycle = 0;
  int       passed = 0;
  int       failed = 0;
  int       entries_seen = 0;
  int       beats_taken = 0;
  int       idle_cycles = 0;
  int       q8_groups = 0;
  int       meta_groups = 0;
  int       wide_groups = 0;
  int       tokens_seen = 0;
  int       err_groups = 0;
  int       nonfinite_values = 0;
  int       ready_in_reset = 0;
  int       out_queue_full = 0;
  int       in_queue_full = 0;

  // Cycle of the first beat taken in a measured run
  int       first_taken = -1;

  // Output window of the rate measurement
  int       window_first = -1;
  int       window_last = -1;
  int       window_entries = 0;

  // Record a mismatch
  function automatic void fail(input string message);
    failed++;
    if (failed <= ErrorLimit) begin
      $error("%s", message);
    end
    if (failed > ErrorLimit) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "stopping after %0d mismatches", failed);
    end
  endfunction

  // Draw a token's fields
  function automatic ion_tok_t random_tok(input ion_tok_kind_e kind, input logic q8,
                                          input int groups);
    ion_tok_t tok;
    tok           = '0;
    tok.kind      = kind;
    tok.job       = JobWidth'($urandom);
    tok.mode      = ion_mode_e'($urandom_range(2));
    tok.q8        = q8;
    tok.row_beats = 5'(groups);
    tok.partial   = PartialWidth'($urandom);
    tok.first     = 1'($urandom);
    tok.weight    = 16'($urandom);
    tok.bag       = $urandom;
    tok.discard   = 1'($urandom);
    tok.status    = ion_status_t'($urandom);
    return tok;
  endfunction

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] data;
    for (int word = 0; word < DataWidth / 32; word++) begin
      data[word*32+:32] = $urandom;
    end
    return data;
  endfunction

  // Draw a bf16 element, with specials among them
  function automatic logic [15:0] random_element();
    case ($urandom_range(
        9
    ))
      0: return 16'h7F80 | 16'($urandom_range(1)) << 15;
      1: return 16'h7F81 + 16'($urandom_range(126)) | 16'($urandom_range(1)) << 15;
      2: return 16'($urandom_range(127)) | 16'($urandom_range(1)) << 15;
      default: return 16'($urandom);
    endcase
  endfunction

  // Draw a scale, mostly in the range that quantized tables use
  function automatic fp_t random_scale();
    case ($urandom_range(
        11
    ))
      0: return fp_t'($urandom);
      1: return {1'($urandom), 8'd0, 23'($urandom)};
      2: return {1'($urandom), 8'($urandom_range(230, 254)), 23'($urandom)};
      3: return special_value();
      default: return {1'b0, 8'($urandom_range(115, 130)), 23'($urandom)};
    endcase
  endfunction

  // Draw a bias, often near minus 128 codes of the scale so that values cancel
  function automatic fp_t random_bias(input fp_t scale);
    case ($urandom_range(
        11
    ))
      0: return fp_t'($urandom);
      1: return special_value();
      2: return {1'($urandom), 8'd0, 23'($urandom)};
      3: return {1'($urandom), 31'd0};
      default: begin
        if (scale[30:23] > 8'd0 && scale[30:23] < 8'd240) begin
          return {1'b1, scale[30:23] + 8'($urandom_range(5, 8)), 23'($urandom)};
        end
        return {1'($urandom), 8'($urandom_range(110, 140)), 23'($urandom)};
      end
    endcase
  endfunction

  function automatic fp_t special_value();
    fp_t values[14] = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h7FC0_0000,
        32'h7F80_0001,
        32'hFFC1_2345,
        32'h0000_0001,
        32'h807F_FFFF,
        32'h7F7F_FFFF,
        32'hFF7F_FFFF,
        32'h3F80_0000,
        32'h0080_0000,
        32'h7E80_0000
    };
    return values[$urandom_range(13)];
  endfunction

  // Draw a code, with the ends of the range often
  function automatic logic [CodeWidth-1:0] random_code();
    case ($urandom_range(
        7
    ))
      0: return '0;
      1: return '1;
      2: return CodeWidth'(1);
      default: return CodeWidth'($urandom);
    endcase
  endfunction

  // Split a row into two reads at a random beat, or leave it whole
  // Beats from the split point on belong to the second read, with its own
  // first beat and error flag.
  function automatic int random_split(input int beats);
    if (beats > 1 && $urandom_range(3) == 0) begin
      return $urandom_range(beats - 1, 1);
    end
    return beats;
  endfunction

  function automatic logic random_err(input int odds);
    return (odds != 0) && ($urandom_range(odds - 1) == 0);
  endfunction

  // Queue one beat and the entries it gives
  function automatic void push_beat(input ion_rel_t beat, input ion_grp_t entries[$],
                                    input check_e checks[$]);
    stim_beats.push_back(beat);
    stim_counts.push_back(entries.size());
    foreach (entries[index]) begin
      stim_entries.push_back(entries[index]);
      stim_checks.push_back(checks[index]);
    end
  endfunction

  // Queue a bag-end or job-end token
  function automatic void add_token(input ion_tok_kind_e kind);
    ion_rel_t beat;
    ion_grp_t entry;
    ion_grp_t entries[$];
    check_e   checks [$];
    beat.data = random_data();
    beat.beat = RowBeatWidth'($urandom);
    beat.err  = 1'b0;
    beat.tok  = random_tok(kind, 1'b0, $urandom_range(16, 4));
    entry     = '0;
    entry.tok = beat.tok;
    entries.push_back(entry);
    checks.push_back(CheckToken);
    push_beat(beat, entries, checks);
  endfunction

  // Queue a bf16 row of D elements, one group per beat
  function automatic void add_wide_row(input int dim, input int err_odds);
    int       groups;
    int       split;
    ion_tok_t tok;
    logic     part_err[2];
    ion_rel_t beat;
    ion_grp_t entry;
    groups      = dim / 16;
    split       = random_split(groups);
    tok         = random_tok(TokRow, 1'b0, groups);
    part_err[0] = random_err(err_odds);
    part_err[1] = random_err(err_odds);
    for (int index = 0; index < groups; index++) begin
      ion_grp_t entries[$];
      check_e   checks [$];
      entries.delete();
      checks.delete();
      beat.tok = tok;
      beat.tok.beat_base = (index < split) ? '0 : RowBeatWidth'(split);
      beat.beat = RowBeatWidth'(index);
      beat.err = part_err[index>=split];
      for (int lane = 0; lane < Lanes; lane++) begin
        beat.data[lane*16+:16]  = random_element();
        entry.data[lane*32+:32] = {beat.data[lane*16+:16], 16'h0000};
      end
      entry.group = beat.beat;
      entry.err   = beat.err;
      entry.tok   = beat.tok;
      entries.push_back(entry);
      checks.push_back(CheckGroup);
      push_beat(beat, entries, checks);
    end
  endfunction

  // Form the expected group of 16 codes
  function automatic ion_grp_t q8_group(input logic [CodeWidth-1:0] codes[], input int group,
                                        input fp_t scale, input fp_t bias, input logic err,
                                        input ion_tok_t tok);
    ion_grp_t entry;
    entry.group = RowBeatWidth'(group);
    entry.err   = err;
    entry.tok   = tok;
    for (int lane = 0; lane < Lanes; lane++) begin
      entry.data[lane*32+:32] = tb_dequant_value(scale, 32'(codes[group*Lanes+lane]), bias);
    end
    return entry;
  endfunction

  // Queue a Q8 row of D codes, released with its last beat first
  function automatic void add_q8_row(input int dim, input fp_t scale, input fp_t bias,
                                     input int err_odds);
    int                       groups;
    int                       beats;
    int                       split;
    int                       last;
    ion_tok_t                 tok;
    logic                     part_err [ 2];
    logic                     meta_err;
    logic     [CodeWidth-1:0] codes    [];
    ion_rel_t                 beat;

    groups      = dim / 16;
    beats       = groups / 2 + 1;
    last        = beats - 1;
    split       = random_split(beats);
    tok         = random_tok(TokRow, 1'b1, groups);
    part_err[0] = random_err(err_odds);
    part_err[1] = random_err(err_odds);
    meta_err    = part_err[last>=split];
    codes       = new[dim];
    foreach (codes[index]) begin
      codes[index] = random_code();
    end

    // Last beat: scale and bias, after the last 16 codes when D mod 32 = 16
    begin
      ion_grp_t entries[$];
      check_e   checks [$];
      beat.data = random_data();
      beat.tok = tok;
      beat.tok.beat_base = (last < split) ? '0 : RowBeatWidth'(split);
      beat.beat = RowBeatWidth'(last);
      beat.err = meta_err;
      if (groups % 2 == 1) begin
        for (int index = 0; index < 16; index++) begin
          beat.data[index*8+:8] = codes[dim-16+index];
        end
        beat.data[16*8+:32] = scale;
        beat.data[20*8+:32] = bias;
        entries.push_back(q8_group(codes, groups - 1, scale, bias, meta_err, beat.tok));
        checks.push_back(CheckGroup);
      end else begin
        beat.data[0+:32]  = scale;
        beat.data[32+:32] = bias;
      end
      push_beat(beat, entries, checks);
    end

    // Beats of 32 codes, two groups each
    for (int index = 0; index < last; index++) begin
      ion_grp_t entries[$];
      check_e   checks [$];
      entries.delete();
      checks.delete();
      beat.tok = tok;
      beat.tok.beat_base = (index < split) ? '0 : RowBeatWidth'(split);
      beat.beat = RowBeatWidth'(index);
      beat.err = part_err[index>=split];
      for (int byte_index = 0; byte_index < 32; byte_index++) begin
        beat.data[byte_index*8+:8] = codes[32*index+byte_index];
      end
      for (int half = 0; half < 2; half++) begin
        entries.push_back(q8_group(
                          codes, 2 * index + half, scale, bias, beat.err || meta_err, beat.tok));
        checks.push_back(CheckGroup);
      end
      push_beat(beat, entries, checks);
    end
  endfunction

  // Queue a random mix of rows and tokens
  function automatic void add_random_traffic(input int items);
    for (int item = 0; item < items; item++) begin
      int  choice;
      int  dim;
      fp_t scale;
      choice = $urandom_range(19);
      dim    = MinDim + DimStep * $urandom_range((MaxDim - MinDim) / DimStep);
      scale  = random_scale();
      if (choice < 12) begin
        add_q8_row(dim, scale, random_bias(scale), 16);
      end else if (choice < 16) begin
        add_wide_row(dim, 16);
      end else if (choice < 19) begin
        add_token(TokBagEnd);
      end else begin
        add_token(TokJobEnd);
      end
    end
  endfunction

  // Take a beat that the unit accepted, and expect its entries
  function automatic void accept_beat();
    beats_taken++;
    if (first_taken < 0) begin
      first_taken = cycle;
    end
    while (current_entries.size() != 0) begin
      expected.push_back(current_entries.pop_front());
      expected_checks.push_back(current_checks.pop_front());
    end
  endfunction

  // Compare an entry that left with the next one expected
  function automatic void check_entry();
    ion_grp_t want;
    check_e   check;
    entries_seen++;
    if (window_first < 0) begin
      window_first = cycle;
    end
    window_last = cycle;
    window_entries++;
    if (expected.size() == 0) begin
      fail($sformatf("cycle %0d: entry with nothing expected", cycle));
      return;
    end
    want  = expected.pop_front();
    check = expected_checks.pop_front();
    if (grp.tok !== want.tok) begin
      fail($sformatf(
           "cycle %0d: entry %0d has tok %h, expected %h", cycle, entries_seen, grp.tok, want.tok));
      return;
    end
    if (check == CheckToken) begin
      tokens_seen++;
      passed++;
      return;
    end
    if (grp.group !== want.group || grp.err !== want.err) begin
      fail($sformatf(
           "cycle %0d: entry %0d is group %0d err %0d, expected group %0d err %0d",
           cycle,
           entries_seen,
           grp.group,
           grp.err,
           want.group,
           want.err
           ));
      return;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (grp.data[lane*32+:32] !== want.data[lane*32+:32]) begin
        fail($sformatf(
             "cycle %0d: entry %0d group %0d lane %0d is %h, expected %h (q8 %0d)",
             cycle,
             entries_seen,
             grp.group,
             lane,
             grp.data[lane*32+:32],
             want.data[lane*32+:32],
             grp.tok.q8
             ));
        return;
      end
      if (want.data[lane*32+23+:8] == 8'hFF) begin
        nonfinite_values++;
      end
    end
    if (!grp.tok.q8) begin
      wide_groups++;
    end else if ((grp.tok.row_beats % 2 == 1) && (grp.group == RowBeatWidth'(grp.tok.row_beats - 1)))
      begin
      meta_groups++;
      q8_groups++;
    end else begin
      q8_groups++;
    end
    if (grp.err) begin
      err_groups++;
    end
    passed++;
    if (entries_seen % ProgressStep == 0) begin
      $display("progress: %0d entries checked in %0d cycles, %0d failed", entries_seen, cycle,
               failed);
    end
  endfunction

  // Sample the handshakes at each edge
  logic rel_taken = 1'b0;

  always @(posedge clk) begin
    cycle++;
    rel_taken = 1'b0;
    if (rst_n) begin
      if (rel_valid && rel_ready) begin
        rel_taken = 1'b1;
        accept_beat();
      end
      if (grp_valid && grp_ready) begin
        check_entry();
      end
      if ((rel_valid && rel_ready) || (grp_valid && grp_ready) || (expected.size() == 0 &&
                                                                   stim_beats.size() == 0 &&
                                                                   !rel_valid)) begin
        idle_cycles = 0;
      end else begin
        idle_cycles++;
        if (idle_cycles > IdleLimit) begin
          $display("%0d passed, %0d failed", passed, failed);
          $fatal(1, "watchdog: no handshake for %0d cycles with %0d entries owed", IdleLimit,
                 expected.size());
        end
      end
    end else if (rel_ready !== 1'b0 || grp_valid !== 1'b0) begin
      ready_in_reset++;
    end
  end

  // Count the cycles in which either queue of the unit is full
  always @(posedge clk) begin
    if (rst_n && u_dut.u_out_queue.count == u_dut.OutDepth) begin
      out_queue_full++;
    end
    if (rst_n && u_dut.u_in_queue.count == u_dut.InDepth) begin
      in_queue_full++;
    end
  end

  // Present the next queued beat
  function automatic void present_next();
    rel_valid = 1'b1;
    rel       = stim_beats.pop_front();
    repeat (stim_counts.pop_front()) begin
      current_entries.push_back(stim_entries.pop_front());
      current_checks.push_back(stim_checks.pop_front());
    end
  endfunction

  // Drive the ports between edges
  // A presented beat stays until it is taken.
  always @(negedge clk) begin
    if (!rst_n) begin
      rel_valid = 1'b0;
    end else if (!rel_valid || rel_taken) begin
      rel_valid = 1'b0;
      if (stim_beats.size() != 0 && $urandom_range(99) >= gap_percent) begin
        present_next();
      end
    end
    if (stall_left > 0) begin
      stall_left--;
      grp_ready <= 1'b0;
    end else if ($urandom_range(999) < 10 * stall_percent) begin
      stall_left = $urandom_range(40, 1);
      grp_ready <= 1'b0;
    end else begin
      grp_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // Run until every queued beat has left as its entries
  task automatic drain(input string phase);
    int start;
    start = cycle;
    while (stim_beats.size() != 0 || rel_valid || expected.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 4_000_000) begin
        $fatal(1, "watchdog: %s did not finish", phase);
      end
    end
    repeat (4) @(posedge clk);
    if (grp_valid) begin
      fail($sformatf("%s: an entry is left after every expected one", phase));
    end
  endtask

  // Measure the output rate of a run with continuous input and a ready consumer
  // Input of one beat per cycle gives a bf16 row no lead, so a scale beat with
  // no codes right after one costs a cycle. Such beats are allowed that many
  // idle cycles.
  task automatic measure(input string label, input int entries_wanted, input int idle_allowed);
    int span;
    window_first   = -1;
    window_last    = -1;
    window_entries = 0;
    first_taken    = -1;
    drain(label);
    span = window_last - window_first + 1;
    $display("rate: %s: %0d entries in %0d cycles, %0.3f per cycle, %0d idle (%0d allowed)", label,
             window_entries, span, real'(window_entries) / real'(span), span - window_entries,
             idle_allowed);
    if (window_entries != entries_wanted) begin
      fail($sformatf(
           "rate: %s gave %0d entries, expected %0d", label, window_entries, entries_wanted));
    end else if (span - window_entries > idle_allowed) begin
      fail($sformatf(
           "rate: %s left %0d idle cycles between its entries", label, span - window_entries));
    end
  endtask

  // Reset the unit in the middle of traffic
  task automatic reset_in_traffic(input int run_cycles);
    int owed;
    repeat (run_cycles) @(posedge clk);
    owed = expected.size();
    @(negedge clk);
    #2 rst_n = 1'b0;
    #1;
    if (rel_ready !== 1'b0 || grp_valid !== 1'b0) begin
      fail("reset: ready or valid did not drop at reset");
    end
    stim_beats.delete();
    stim_counts.delete();
    stim_entries.delete();
    stim_checks.delete();
    current_entries.delete();
    current_checks.delete();
    expected.delete();
    expected_checks.delete();
    repeat (3) @(negedge clk);
    $display("reset: after %0d cycles of traffic with %0d entries owed", run_cycles, owed);

    // Present a beat in the first cycle after reset
    add_q8_row(80, 32'h3C00_0000, 32'hC100_0000, 0);
    add_random_traffic(40);
    #1 rst_n = 1'b1;
    present_next();
    @(posedge clk);
    if (rel_valid !== 1'b1) begin
      fail("reset: no beat presented in the first cycle after reset");
    end else if (rel_taken) begin
      fail("reset: a beat was taken in the first cycle after reset");
    end
    drain("reset");
  endtask

  initial begin
    int   count;
    int   allowed;
    logic after_wide;

    // Assert reset with an edge, so that a random start state is cleared at once
    rst_n     = 1'b1;
    rel_valid = 1'b0;
    grp_ready = 1'b0;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Latency of one bf16 beat through an idle unit
    gap_percent = 0;
    ready_percent = 100;
    stall_percent = 0;
    add_wide_row(64, 0);
    measure("bf16 D=64 into an idle unit", 4, 0);
    $display("latency: first group taken %0d cycles after its beat", window_first - first_taken);

    // Rate of Q8 rows of every width, continuous input and a ready consumer
    $display("phase rate: Q8 rows of each width, %0d rows each", RateRows);
    for (int dim = MinDim; dim <= MaxDim; dim += DimStep) begin
      for (int row = 0; row < RateRows; row++) begin
        fp_t scale;
        scale = {1'b0, 8'($urandom_range(115, 130)), 23'($urandom)};
        add_q8_row(dim, scale, random_bias(scale), 0);
      end
      measure($sformatf("Q8 D=%0d", dim), RateRows * dim / 16, 0);
    end

    // Rows of every width back to back, then bf16 rows and tokens among them
    count = 0;
    for (int dim = MinDim; dim <= MaxDim; dim += DimStep) begin
      add_q8_row(dim, 32'h3B80_0000, 32'hBF00_0000, 0);
      add_q8_row(MaxDim + MinDim - dim, 32'h3C00_0000, 32'hC000_0000, 0);
      count += (MaxDim + MinDim) / 16;
    end
    measure("Q8 rows of every width back to back", count, 0);
    count = 0;
    for (int row = 0; row < 4 * RateRows; row++) begin
      int dim;
      dim = MinDim + DimStep * $urandom_range((MaxDim - MinDim) / DimStep);
      add_q8_row(dim, random_scale(), 32'h0000_0000, 0);
      count += dim / 16;
      if (row % 5 == 4) begin
        add_token(TokBagEnd);
        count++;
      end
    end
    add_token(TokJobEnd);
    measure("Q8 rows with tokens", count + 1, 0);
    count = 0;
    allowed = 0;
    after_wide = 1'b0;
    for (int row = 0; row < 4 * RateRows; row++) begin
      int dim;
      dim = MinDim + DimStep * $urandom_range((MaxDim - MinDim) / DimStep);
      if (row % 3 == 0) begin
        add_wide_row(dim, 0);
        after_wide = 1'b1;
      end else begin
        add_q8_row(dim, random_scale(), 32'h0000_0000, 0);
        if (after_wide && dim % 32 == 0) begin
          allowed++;
        end
        after_wide = 1'b0;
      end
      count += dim / 16;
      if (row % 5 == 4) begin
        add_token(TokBagEnd);
        count++;
      end
    end
    add_token(TokJobEnd);
    measure("Q8 and bf16 rows with tokens", count + 1, allowed);

    // Non-finite, subnormal and huge scale and bias
    $display("phase specials: non-finite, subnormal and huge scale and bias");
    gap_percent   = 20;
    ready_percent = 70;
    stall_percent = 1;
    for (int index = 0; index < 200; index++) begin
      int dim;
      dim = MinDim + DimStep * $urandom_range((MaxDim - MinDim) / DimStep);
      add_q8_row(dim, (index % 2 == 0) ? special_value() : random_scale(),
                 (index % 2 == 1) ? special_value() : random_bias(32'h3F80_0000), 8);
    end
    drain("specials");
    $display("phase specials: %0d non-finite values so far", nonfinite_values);

    // Random rows and tokens with input gaps and output backpressure
    $display("phase random: rows and tokens with gaps and backpressure");
    gap_percent   = 30;
    ready_percent = 60;
    stall_percent = 2;
    add_random_traffic(3000);
    drain("random");

    // Long stalls of the consumer with continuous input
    $display("phase stall: continuous input against a stalling consumer");
    gap_percent   = 0;
    ready_percent = 90;
    stall_percent = 10;
    add_random_traffic(600);
    drain("stall");

    // Reset in mid-traffic, three times
    $display("phase reset: reset in mid-traffic and a beat in the first cycle after it");
    gap_percent   = 10;
    ready_percent = 70;
    stall_percent = 1;
    for (int round = 0; round < 3; round++) begin
      add_random_traffic(200);
      reset_in_traffic(50 + 137 * round);
    end
    if (ready_in_reset != 0) begin
      fail($sformatf("reset: ready or valid high in %0d cycles of reset", ready_in_reset));
    end

    // Report
    $display("totals: %0d beats taken, %0d entries checked in %0d cycles", beats_taken,
             entries_seen, cycle);
    $display("totals: %0d Q8 groups (%0d from a scale beat), %0d bf16 groups, %0d tokens",
             q8_groups, meta_groups, wide_groups, tokens_seen);
    $display("totals: %0d groups with err, %0d non-finite values", err_groups, nonfinite_values);
    $display("totals: output queue full in %0d cycles, input queue full in %0d cycles",
             out_queue_full, in_queue_full);
    if (meta_groups == 0 || err_groups == 0 || nonfinite_values == 0 || tokens_seen == 0 ||
        out_queue_full == 0 || in_queue_full == 0) begin
      fail("a planned case never occurred");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "%0d mismatches", failed);
    end
    $finish;
  end

endmodule
