// Index streamer unit test

package tb_stream_pkg;

  import ion_pkg::*;

  typedef bit [AddrWidth-1:0] addr_t;
  typedef bit [AddrWidth-6:0] beat_t;

  localparam int unsigned ArrayOffsets = 0;
  localparam int unsigned ArrayIndex = 1;
  localparam int unsigned ArrayWeight = 2;
  localparam int unsigned NoArray = 3;

  localparam bit [15:0] StIndexRange = 16'h0001;
  localparam bit [15:0] StTooLong = 16'h0002;
  localparam bit [15:0] StBadOffsets = 16'h0004;
  localparam bit [15:0] StMetaErr = 16'h0010;
  localparam bit [15:0] StAborted = 16'h0080;

  // Build under test: Q reads Q8 rows, S reads every table as bf16
`ifdef ION_BUILD_Q
  localparam bit BuildQ = 1'b1;
  localparam ion_cfg_t TbCfg = IonCfgQ;
`else
  localparam bit BuildQ = 1'b0;
  localparam ion_cfg_t TbCfg = IonCfgS;
`endif

  // Beats of one row read: G = D / 16 for bf16, (G >> 1) + 1 for Q8 (codes, scale and bias)
  function automatic int unsigned read_beats(bit q8, int unsigned groups);
    return q8 ? (groups >> 1) + 1 : groups;
  endfunction

  // Sparse metadata memory with per-beat responses
  class tb_memory;
    bit [DataWidth-1:0] data   [beat_t];
    bit [          1:0] resp   [beat_t];
    bit                 allowed[beat_t];

    function void clear();
      data.delete();
      resp.delete();
      allowed.delete();
    endfunction

    function bit [DataWidth-1:0] beat(beat_t address);
      if (!data.exists(address)) begin
        bit [DataWidth-1:0] fill;
        for (int word = 0; word < DataWidth / 32; word++) begin
          fill[word*32+:32] = $urandom;
        end
        data[address] = fill;
      end
      return data[address];
    endfunction

    function void write(addr_t address, int unsigned bytes, bit [31:0] value);
      for (int unsigned index = 0; index < bytes; index++) begin
        addr_t                 byte_address;
        bit    [DataWidth-1:0] line;
        byte_address = address + addr_t'(index);
        line = beat(byte_address[AddrWidth-1:5]);
        line[byte_address[4:0]*8+:8] = value[index*8+:8];
        data[byte_address[AddrWidth-1:5]] = line;
      end
    endfunction

    function bit failed(addr_t address);
      beat_t line = address[AddrWidth-1:5];
      return resp.exists(line) && resp[line][1];
    endfunction

    function void allow(addr_t first, addr_t last);
      for (beat_t line = first[AddrWidth-1:5]; line <= last[AddrWidth-1:5]; line++) begin
        allowed[line] = 1'b1;
      end
    endfunction
  endclass

  // One job, its arrays and the request stream that it must produce
  class tb_job;
    int unsigned         number;
    ion_admit_t          admit;
    bit           [31:0] offsets       [$];
    bit           [31:0] indices       [$];
    bit           [15:0] weights       [$];
    int unsigned         error_array;
    bit                  hold_abort;

    // Expected stream and the tails that an abort may put in its place
    ion_row_req_t        expected      [$];
    int unsigned         alt_at        [$];
    ion_row_req_t        alt_first     [$];
    ion_row_req_t        alt_second    [$];
    bit                  alt_two       [$];

    // Matching state
    bit                  abort_seen;
    bit                  main_alive;
    int unsigned         main_pos;
    int unsigned         alt_next;
    int unsigned         cursor_alt    [$];
    int unsigned         cursor_pos    [$];
    int unsigned         rows_expected;
    int unsigned         rows_seen;
    bit                  took_abort;

    function new(int unsigned number);
      this.number = number;
      admit = '0;
      error_array = NoArray;
      hold_abort = 1'b0;
    endfunction
  endclass

  // Reference model of the request stream
  class tb_model;
    static function ion_row_req_t token(tb_job job, ion_tok_kind_e kind, bit [31:0] bag,
                                        bit discard, bit [15:0] status);
      ion_row_req_t item = '0;
      item.tok.kind = kind;
      item.tok.job = job.admit.slot;
      item.tok.mode = job.admit.job.mode;
      item.tok.row_beats = job.admit.job.row_beats;
      item.tok.bag = bag;
      item.tok.discard = discard;
      item.tok.status = ion_status_t'(status);
      return item;
    endfunction

    static function void add_alt(tb_job job, ion_row_req_t first, bit two, ion_row_req_t second);
      int unsigned at = job.expected.size();
      int last = int'(job.alt_at.size()) - 1;
      if (last >= 0 && job.alt_at[last] == at && job.alt_first[last] == first &&
          job.alt_two[last] == two) begin
        return;
      end
      job.alt_at.push_back(at);
      job.alt_first.push_back(first);
      job.alt_second.push_back(second);
      job.alt_two.push_back(two);
    endfunction

    static function bit entry_failed(tb_job job, tb_memory memory, bit [31:0] entry);
      ion_job_t desc = job.admit.job;
      if (memory.failed(desc.index_addr + addr_t'(entry) * 4)) begin
        return 1'b1;
      end
      return (desc.mode == ModeWeighted) && memory.failed(desc.weight_addr + addr_t'(entry) * 2);
    endfunction

    static function void add_row(tb_job job, bit [31:0] bag, int unsigned row, bit [31:0] index,
                                 bit [15:0] weight);
      ion_job_t            desc = job.admit.job;
      bit                  q8 = BuildQ && desc.tbl_q8;
      int unsigned         beats = read_beats(q8, desc.row_beats);
      bit           [63:0] full;
      addr_t               address;
      int unsigned         page_beat;
      ion_row_req_t        item = '0;
      full = 64'(index) * 64'(desc.tbl_stride) + 64'(desc.tbl_base);
      address = full[AddrWidth-1:0];
      page_beat = address[11:5];
      item.tok.kind = TokRow;
      item.tok.job = job.admit.slot;
      item.tok.mode = desc.mode;
      item.tok.q8 = q8;
      item.tok.row_beats = desc.row_beats;
      item.tok.partial = PartialWidth'(row % 8);
      item.tok.first = (row < 8);
      item.tok.weight = weight;
      item.tok.bag = bag;
      item.addr = address;
      if (page_beat + beats > 128) begin
        item.beats = BeatCountWidth'(128 - page_beat);
        job.expected.push_back(item);
        item.addr = {address[AddrWidth-1:12] + 36'd1, 12'h000};
        item.beats = BeatCountWidth'(beats - (128 - page_beat));
        item.tok.beat_base = RowBeatWidth'(128 - page_beat);
        job.expected.push_back(item);
      end else begin
        item.beats = BeatCountWidth'(beats);
        job.expected.push_back(item);
      end
      job.rows_expected++;
    endfunction

    static function void build(tb_job job, tb_memory memory);
      ion_job_t            desc = job.admit.job;
      bit                  weighted = (desc.mode == ModeWeighted);
      bit           [15:0] flags = '0;
      bit           [15:0] poison;
      bit           [31:0] base;
      bit           [31:0] previous;
      bit           [31:0] value;
      bit           [31:0] length;
      bit           [31:0] entry;
      ion_row_req_t        discard;

      job.expected.delete();
      job.alt_at.delete();
      job.alt_first.delete();
      job.alt_second.delete();
      job.alt_two.delete();
      job.rows_expected = 0;

      if (desc.status != '0 || desc.num_bags == 0) begin
        job.expected.push_back(token(job, TokJobEnd, 0, 0, 16'(desc.status)));
        return;
      end

      add_alt(job, token(job, TokJobEnd, 0, 0, StAborted), 0, '0);
      if (memory.failed(desc.offsets_addr)) begin
        job.expected.push_back(token(job, TokJobEnd, 0, 0, StMetaErr));
        return;
      end
      base = job.offsets[0];
      previous = base;
      entry = 0;

      for (bit [31:0] bag = 0; bag < desc.num_bags; bag++) begin
        if (bag != 0) begin
          add_alt(job, token(job, TokJobEnd, 0, 0, flags | StAborted), 0, '0);
        end
        if (memory.failed(desc.offsets_addr + addr_t'(bag + 1) * 4)) begin
          job.expected.push_back(token(job, TokJobEnd, 0, 0, flags | StMetaErr));
          return;
        end
        value = job.offsets[bag+1];
        if (value < previous || (value - base) > desc.num_indices) begin
          job.expected.push_back(token(job, TokJobEnd, 0, 0, flags | StBadOffsets));
          return;
        end
        length  = value - previous;
        discard = token(job, TokBagEnd, bag, 1, 0);

        if (length > MaxBagRows) begin
          // Skipped entries still stop the job when their beat failed
          add_alt(job, discard, 1, token(job, TokJobEnd, 0, 0, flags | StAborted));
          for (bit [31:0] row = 0; row < length; row++) begin
            if (entry_failed(job, memory, entry + row)) begin
              job.expected.push_back(discard);
              job.expected.push_back(token(job, TokJobEnd, 0, 0, flags | StMetaErr));
              return;
            end
          end
          job.expected.push_back(token(job, TokBagEnd, bag, 0, StTooLong));
          flags |= StTooLong;
        end else begin
          poison = '0;
          for (int unsigned row = 0; row < length; row++) begin
            bit [31:0] index;
            add_alt(job, discard, 1, token(job, TokJobEnd, 0, 0, flags | StAborted));
            if (entry_failed(job, memory, entry + row)) begin
              job.expected.push_back(discard);
              job.expected.push_back(token(job, TokJobEnd, 0, 0, flags | StMetaErr));
              return;
            end
            index = job.indices[entry+row];
            if (index >= desc.tbl_rows) begin
              poison |= StIndexRange;
              continue;
            end
            add_row(job, bag, row, index, weighted ? job.weights[entry+row] : 16'h3F80);
          end
          job.expected.push_back(token(job, TokBagEnd, bag, 0, poison));
          flags |= poison;
        end
        previous = value;
        entry += length;
      end
      job.expected.push_back(token(job, TokJobEnd, 0, 0, flags));
    endfunction
  endclass

endpackage

module tb_stream;

  import ion_pkg::*;
  import tb_stream_pkg::*;

  localparam int unsigned TimeoutCycles = 400_000;
  localparam int unsigned ErrorLimit = 20;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Streamer ports
  logic                        admit_valid;
  logic                        admit_ready;
  ion_admit_t                  admit;
  logic         [NumRings-1:0] ring_abort;
  logic                        meta_ar_valid;
  logic                        meta_ar_ready;
  ion_rd_req_t                 meta_ar;
  logic                        meta_r_valid;
  ion_rd_rsp_t                 meta_r;
  logic                        req_valid;
  logic                        req_ready;
  ion_row_req_t                req;

  ion_stream #(
      .Cfg(TbCfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .admit_valid_i  (admit_valid),
      .admit_ready_o  (admit_ready),
      .admit_i        (admit),
      .ring_abort_i   (ring_abort),
      .meta_ar_valid_o(meta_ar_valid),
      .meta_ar_ready_i(meta_ar_ready),
      .meta_ar_o      (meta_ar),
      .meta_r_valid_i (meta_r_valid),
      .meta_r_i       (meta_r),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready),
      .req_o          (req)
  );

  // Phase settings
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     ar_ready_pct;
  int unsigned     r_gap_pct;
  int unsigned     req_ready_pct;
  int unsigned     admit_pct;
  bit              channel_model;
  int unsigned     channel_slack;

  // Shared state
  tb_memory        memory;
  tb_job           to_admit          [ $];
  tb_job           pending           [ $];
  tb_job           offered;
  int unsigned     errors;
  int unsigned     phase_errors;
  int unsigned     passed;
  int unsigned     failed;
  int unsigned     job_number;
  addr_t           cursor;

  // Statistics of one phase
  int unsigned     stat_jobs_done;
  int unsigned     stat_requests;
  int unsigned     stat_rows;
  int unsigned     stat_splits;
  int unsigned     stat_empty_bags;
  int unsigned     stat_poisoned;
  int unsigned     stat_too_long;
  int unsigned     stat_discards;
  int unsigned     stat_bad_offsets;
  int unsigned     stat_meta_err     [ 4];
  int unsigned     stat_aborted;
  int unsigned     stat_took_abort;
  int unsigned     stat_page_bursts;
  int unsigned     stat_ar;
  int unsigned     stat_full_4096;
  int unsigned     stat_q8_rows;
  int unsigned     stat_q8_splits;
  int unsigned     stat_q8_groups    [17];
  int unsigned     stat_split_aborts;
  longint unsigned first_request;
  longint unsigned last_request;
  longint unsigned row_beats_taken;
  longint unsigned idle_cycles;
  longint unsigned idle_at_last_row;
  longint unsigned first_row;
  longint unsigned last_row;

  task automatic report(input string what);
    errors++;
    phase_errors++;
    if (phase_errors <= 10) begin
      $error("[tb_stream] cycle %0d: %s", cycle, what);
    end
    if (errors > ErrorLimit) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "[tb_stream] stopping after %0d errors", errors);
    end
  endtask

  // Check that reset leaves no register of the unit unknown
  // Every register below is written before it is read, so a lost reset shows
  // at no port. Only the four-state run starts them unknown, so it catches it.
  task automatic check_reset_state();
    string unknown[$];
    if ($isunknown(u_dut.running)) unknown.push_back("running");
    if ($isunknown(u_dut.staged_valid)) unknown.push_back("staged_valid");
    if ($isunknown(u_dut.write_ptr)) unknown.push_back("write_ptr");
    if ($isunknown(u_dut.walk_ptr)) unknown.push_back("walk_ptr");
    if ($isunknown(u_dut.fetch_ptr)) unknown.push_back("fetch_ptr");
    if ($isunknown(u_dut.job_count)) unknown.push_back("job_count");
    if ($isunknown(u_dut.fetch_count)) unknown.push_back("fetch_count");
    if ($isunknown(u_dut.popped)) unknown.push_back("popped");
    if ($isunknown(u_dut.drop_left)) unknown.push_back("drop_left");

    if ($isunknown(u_dut.u_walk.abort_seen)) unknown.push_back("u_walk.abort_seen");
    if ($isunknown(u_dut.u_walk.job_slot)) unknown.push_back("u_walk.job_slot");
    if ($isunknown(u_dut.u_walk.job_ring)) unknown.push_back("u_walk.job_ring");
    if ($isunknown(u_dut.u_walk.job_status)) unknown.push_back("u_walk.job_status");
    if ($isunknown(u_dut.u_walk.job_no_read)) unknown.push_back("u_walk.job_no_read");
    if ($isunknown(u_dut.u_walk.job_mode)) unknown.push_back("u_walk.job_mode");
    if ($isunknown(u_dut.u_walk.job_weighted)) unknown.push_back("u_walk.job_weighted");
    if ($isunknown(u_dut.u_walk.job_num_indices)) unknown.push_back("u_walk.job_num_indices");
    if ($isunknown(u_dut.u_walk.job_last_bag)) unknown.push_back("u_walk.job_last_bag");
    if ($isunknown(u_dut.u_walk.job_tbl_base)) unknown.push_back("u_walk.job_tbl_base");
    if ($isunknown(u_dut.u_walk.job_tbl_rows)) unknown.push_back("u_walk.job_tbl_rows");
    if ($isunknown(u_dut.u_walk.job_tbl_stride)) unknown.push_back("u_walk.job_tbl_stride");
    if ($isunknown(u_dut.u_walk.job_row_beats)) unknown.push_back("u_walk.job_row_beats");
    if ($isunknown(u_dut.u_walk.job_q8)) unknown.push_back("u_walk.job_q8");
    if ($isunknown(u_dut.u_walk.check_state)) unknown.push_back("u_walk.check_state");
    if ($isunknown(u_dut.u_walk.check_bag)) unknown.push_back("u_walk.check_bag");
    if ($isunknown(u_dut.u_walk.offsets_slot)) unknown.push_back("u_walk.offsets_slot");
    if ($isunknown(u_dut.u_walk.read_valid)) unknown.push_back("u_walk.read_valid");
    if ($isunknown(u_dut.u_walk.read_base)) unknown.push_back("u_walk.read_base");
    if ($isunknown(u_dut.u_walk.read_err)) unknown.push_back("u_walk.read_err");
    if ($isunknown(u_dut.u_walk.read_value)) unknown.push_back("u_walk.read_value");
    if ($isunknown(u_dut.u_walk.prev_offset)) unknown.push_back("u_walk.prev_offset");
    if ($isunknown(u_dut.u_walk.prev_limit)) unknown.push_back("u_walk.prev_limit");
    if ($isunknown(u_dut.u_walk.end_limit)) unknown.push_back("u_walk.end_limit");
    if ($isunknown(u_dut.u_walk.bag_write)) unknown.push_back("u_walk.bag_write");
    if ($isunknown(u_dut.u_walk.bag_read)) unknown.push_back("u_walk.bag_read");
    if ($isunknown(u_dut.u_walk.bag_count)) unknown.push_back("u_walk.bag_count");
    if ($isunknown(u_dut.u_walk.walk_state)) unknown.push_back("u_walk.walk_state");
    if ($isunknown(u_dut.u_walk.bag)) unknown.push_back("u_walk.bag");
    if ($isunknown(u_dut.u_walk.row)) unknown.push_back("u_walk.row");
    if ($isunknown(u_dut.u_walk.rows_left)) unknown.push_back("u_walk.rows_left");
    if ($isunknown(u_dut.u_walk.index_slot)) unknown.push_back("u_walk.index_slot");
    if ($isunknown(u_dut.u_walk.weight_slot)) unknown.push_back("u_walk.weight_slot");
    if ($isunknown(u_dut.u_walk.stop_status)) unknown.push_back("u_walk.stop_status");
    if ($isunknown(u_dut.u_walk.bag_status)) unknown.push_back("u_walk.bag_status");

    for (int unsigned array = 0; array < ion_stream_pkg::NumArrays; array++) begin
      if ($isunknown(u_dut.u_fetch.chunk[array])) unknown.push_back("u_fetch.chunk");
      if ($isunknown(u_dut.u_fetch.next_addr[array])) unknown.push_back("u_fetch.next_addr");
      if ($isunknown(u_dut.u_fetch.beats_left[array])) unknown.push_back("u_fetch.beats_left");
      if ($isunknown(u_dut.u_fetch.in_flight[array])) unknown.push_back("u_fetch.in_flight");
    end
    if ($isunknown(u_dut.u_fetch.loaded)) unknown.push_back("u_fetch.loaded");
    if ($isunknown(u_dut.u_fetch.busy)) unknown.push_back("u_fetch.busy");
    if ($isunknown(u_dut.u_fetch.last_grant)) unknown.push_back("u_fetch.last_grant");
    if ($isunknown(u_dut.u_fetch.meta_ar_valid_o)) unknown.push_back("u_fetch.meta_ar_valid_o");
    if ($isunknown(u_dut.u_fetch.meta_ar_o)) unknown.push_back("u_fetch.meta_ar_o");
    if ($isunknown(u_dut.u_fetch.beat_in_burst)) unknown.push_back("u_fetch.beat_in_burst");
    if ($isunknown(u_dut.u_fetch.issued_o)) unknown.push_back("u_fetch.issued_o");

    if ($isunknown(u_dut.u_addr.s1_valid)) unknown.push_back("u_addr.s1_valid");
    if ($isunknown(u_dut.u_addr.bag_poison)) unknown.push_back("u_addr.bag_poison");
    if ($isunknown(u_dut.u_addr.job_flags)) unknown.push_back("u_addr.job_flags");
    if ($isunknown(u_dut.u_addr.s2_valid)) unknown.push_back("u_addr.s2_valid");
    if ($isunknown(u_dut.u_addr.s3_valid)) unknown.push_back("u_addr.s3_valid");
    if ($isunknown(u_dut.u_addr.s4_valid)) unknown.push_back("u_addr.s4_valid");
    if ($isunknown(u_dut.u_addr.queue_head)) unknown.push_back("u_addr.queue_head");
    if ($isunknown(u_dut.u_addr.queue_tail)) unknown.push_back("u_addr.queue_tail");
    if ($isunknown(u_dut.u_addr.queue_count)) unknown.push_back("u_addr.queue_count");

    foreach (unknown[index]) begin
      report($sformatf("%s unknown in reset", unknown[index]));
    end
    $display("[tb_stream] reset state: %0d registers unknown", unknown.size());
  endtask

  // Place an array, sometimes across a 4 KB page
  function automatic addr_t place(int unsigned bytes, int unsigned align, bit across);
    addr_t start;
    cursor = ((cursor + 64) & ~addr_t'(31)) + addr_t'(32 * $urandom_range(0, 3));
    if (across && bytes > 8) begin
      // End some entries before a page boundary past the cursor
      addr_t       page_end = (cursor | addr_t'(4095)) + 1;
      int unsigned room = int'((page_end - cursor) / align);
      int unsigned most = bytes / align - 1;
      if (room == 0) begin
        page_end += addr_t'(4096);
        room = 4096 / align;
      end
      start = page_end - addr_t'(align * $urandom_range(1, (room < most) ? room : most));
    end else begin
      start = cursor + addr_t'(align * $urandom_range(0, (32 / align) - 1));
    end
    cursor = start + addr_t'(bytes);
    return start;
  endfunction

  // Build one job from a list of bag lengths
  function automatic tb_job make_job(int unsigned lengths[$], ion_mode_e mode, int unsigned dim,
                                     int unsigned stride, int unsigned bad_pct, bit across,
                                     bit q8 = 1'b0);
    tb_job              job = new(job_number++);
    ion_job_t           desc = '0;
    int unsigned        used = 0;
    int unsigned        slack = $urandom_range(0, 3) == 0 ? $urandom_range(1, 20) : 0;
    bit          [31:0] first_offset = $urandom_range(0, 3) == 0 ? 32'd0 : $urandom;

    desc.ring = RingWidth'($urandom_range(0, NumRings - 1));
    desc.mode = mode;
    desc.num_bags = lengths.size();
    desc.tbl_base = {$urandom, $urandom} & ~48'd31;
    desc.tbl_rows = ($urandom_range(0, 1) == 1) ? $urandom_range(100, 5000) : $urandom;
    if (desc.tbl_rows == 0) begin
      desc.tbl_rows = 1;
    end
    desc.tbl_stride = 20'(stride);
    desc.tbl_q8     = q8;
    desc.row_beats  = 5'(dim / 16);

    // Offsets count from any first value
    job.offsets.push_back(first_offset);
    foreach (lengths[bag]) begin
      used += lengths[bag];
      job.offsets.push_back(first_offset + used);
    end
    desc.num_indices = used + slack;

    for (int unsigned entry = 0; entry < desc.num_indices; entry++) begin
      bit [31:0] index;
      if ($urandom_range(0, 99) < bad_pct) begin
        index = desc.tbl_rows + ($urandom_range(0, 1) == 1 ? 32'd0 : $urandom_range(0, 1000));
        if (index < desc.tbl_rows) begin
          index = 32'hFFFF_FFFF;
        end
      end else begin
        index = $urandom_range(0, desc.tbl_rows - 1);
      end
      job.indices.push_back(index);
      job.weights.push_back(16'($urandom));
    end

    desc.offsets_addr = place(4 * job.offsets.size(), 4, across);
    desc.index_addr = (desc.num_indices == 0) ? place(4, 4, 0) :
        place(4 * desc.num_indices, 4, across);
    desc.weight_addr = (desc.num_indices == 0) ? place(2, 2, 0) :
        place(2 * desc.num_indices, 2, across);
    job.admit.job = desc;
    job.admit.slot = JobWidth'(job.number % NumJobs);
    return job;
  endfunction

  // Write a job's arrays and open their beats to reads
  function automatic void store_job(tb_job job);
    ion_job_t desc = job.admit.job;
    foreach (job.offsets[entry]) begin
      memory.write(desc.offsets_addr + addr_t'(4 * entry), 4, job.offsets[entry]);
    end
    foreach (job.indices[entry]) begin
      memory.write(desc.index_addr + addr_t'(4 * entry), 4, job.indices[entry]);
      memory.write(desc.weight_addr + addr_t'(2 * entry), 2, 32'(job.weights[entry]));
    end
    if (desc.status == '0 && desc.num_bags != 0) begin
      memory.allow(desc.offsets_addr, desc.offsets_addr + addr_t'(4 * job.offsets.size() - 1));
      if (desc.num_indices != 0) begin
        memory.allow(desc.index_addr, desc.index_addr + addr_t'(4 * desc.num_indices - 1));
        if (desc.mode == ModeWeighted) begin
          memory.allow(desc.weight_addr, desc.weight_addr + addr_t'(2 * desc.num_indices - 1));
        end
      end
    end
  endfunction

  // Fail one beat of an array
  function automatic void inject_error(tb_job job, int unsigned array, int unsigned entry);
    ion_job_t desc = job.admit.job;
    addr_t    address;
    unique case (array)
      ArrayOffsets: address = desc.offsets_addr + addr_t'(4 * entry);
      ArrayIndex: address = desc.index_addr + addr_t'(4 * entry);
      default: address = desc.weight_addr + addr_t'(2 * entry);
    endcase
    memory.resp[address[AddrWidth-1:5]] = ($urandom_range(0, 1) == 1) ? RespSlvErr : RespDecErr;
    job.error_array = array;
  endfunction

  function automatic void queue_job(tb_job job);
    tb_model::build(job, memory);
    to_admit.push_back(job);
  endfunction

  // Random bag lengths
  function automatic void random_lengths(ref int unsigned lengths[$], input int unsigned bags,
                                         input int unsigned max_rows, input int unsigned empty_pct);
    lengths.delete();
    for (int unsigned bag = 0; bag < bags; bag++) begin
      lengths.push_back(($urandom_range(0, 99) < empty_pct) ? 0 : $urandom_range(1, max_rows));
    end
  endfunction

  function automatic ion_mode_e random_mode();
    int unsigned pick = $urandom_range(0, 2);
    return (pick == 0) ? ModeSum : (pick == 1) ? ModeWeighted : ModeMax;
  endfunction

  function automatic int unsigned random_dim();
    return 16 * $urandom_range(4, 16);
  endfunction

  function automatic int unsigned random_stride(int unsigned dim);
    if ($urandom_range(0, 3) == 0) begin
      return 32 * $urandom_range((dim * 2 + 31) / 32, 32767);
    end
    return 32 * $urandom_range((dim * 2 + 31) / 32, (dim * 2 + 31) / 32 + 8);
  endfunction

  // Admission driver
  always @(posedge clk) begin
    if (!rst_n) begin
      admit_valid <= 1'b0;
      offered = null;
    end else begin
      if (admit_valid && admit_ready) begin
        pending.push_back(offered);
        offered = null;
        admit_valid <= 1'b0;
      end
      if (offered == null && to_admit.size() != 0 && $urandom_range(0, 99) < admit_pct) begin
        offered = to_admit.pop_front();
        admit <= offered.admit;
        admit_valid <= 1'b1;
      end
    end
  end

  // Metadata responder, in order on one ID
  typedef struct {
    addr_t           address;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned ready_at;
  } burst_t;

  burst_t          bursts        [$];
  longint unsigned last_ready_at;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_ar_ready <= 1'b0;
      meta_r_valid  <= 1'b0;
      meta_r        <= '0;
      bursts.delete();
      last_ready_at = 0;
    end else begin
      // Take and check a read
      if (meta_ar_valid && meta_ar_ready) begin
        burst_t burst;
        burst.address = meta_ar.addr;
        burst.beats = int'(meta_ar.len) + 1;
        burst.sent = 0;
        burst.ready_at = cycle + $urandom_range(latency_min, latency_max);
        if (burst.ready_at < last_ready_at) begin
          burst.ready_at = last_ready_at;
        end
        last_ready_at = burst.ready_at;
        stat_ar++;
        if (meta_ar.id != MetaId) begin
          report($sformatf("metadata read with ID %0d", meta_ar.id));
        end
        if (meta_ar.addr[4:0] != 0 || meta_ar.len > 15) begin
          report($sformatf("malformed metadata read 0x%h len %0d", meta_ar.addr, meta_ar.len));
        end
        if (int'(meta_ar.addr[11:5]) + burst.beats > 128) begin
          report($sformatf("metadata read 0x%h of %0d beats crosses 4 KB", meta_ar.addr, burst.beats
                 ));
        end
        if (int'(meta_ar.addr[11:5]) + burst.beats == 128) begin
          stat_page_bursts++;
        end
        for (int unsigned beat = 0; beat < burst.beats; beat++) begin
          addr_t line;
          line = meta_ar.addr + addr_t'(32 * beat);
          if (!memory.allowed.exists(line[AddrWidth-1:5])) begin
            report($sformatf("metadata read of beat 0x%h outside every array", line));
          end
        end
        bursts.push_back(burst);
      end
      meta_ar_ready <= ($urandom_range(0, 99) < ar_ready_pct);

      // Return one beat
      meta_r_valid  <= 1'b0;
      if (bursts.size() != 0 && bursts[0].ready_at <= cycle && $urandom_range(
              0, 99
          ) >= r_gap_pct) begin
        addr_t line;
        line = bursts[0].address + addr_t'(32 * bursts[0].sent);
        meta_r_valid <= 1'b1;
        meta_r.id <= MetaId;
        meta_r.data <= memory.beat(line[AddrWidth-1:5]);
        meta_r.resp <= memory.resp.exists(
            line[AddrWidth-1:5]
        ) ? memory.resp[line[AddrWidth-1:5]] : RespOkay;
        meta_r.last <= (bursts[0].sent + 1 == bursts[0].beats);
        bursts[0].sent++;
        if (bursts[0].sent == bursts[0].beats) begin
          void'(bursts.pop_front());
        end
      end
    end
  end

  // Request side: random ready, or a read channel that takes one beat per cycle
  // With stall_on_split set, the port stops right after the first read of a split row and stays
  // stopped until the phase clears split_stalled.
  longint       channel_owed;
  bit           stall_on_split;
  bit           split_stalled;
  bit           second_due;
  ion_row_req_t stalled_first;

  int unsigned  port_read_beats;

  assign port_read_beats = read_beats(req.tok.q8, req.tok.row_beats);

  // The second read of a split row, from its first
  function automatic ion_row_req_t second_part(ion_row_req_t first);
    ion_row_req_t second = first;
    second.addr = {first.addr[AddrWidth-1:12] + 36'd1, 12'h000};
    second.beats = BeatCountWidth'(read_beats(first.tok.q8, first.tok.row_beats) - first.beats);
    second.tok.beat_base = RowBeatWidth'(first.beats);
    return second;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      req_ready <= 1'b0;
      channel_owed = 0;
    end else begin
      if (channel_model && req_valid && req_ready && req.tok.kind == TokRow) begin
        channel_owed += req.beats;
        row_beats_taken += req.beats;
      end
      if (channel_owed > 0) begin
        channel_owed--;
      end else if (first_row != 0) begin
        idle_cycles++;
      end
      if (stall_on_split && !split_stalled && req_valid && req_ready &&
          req.tok.kind == TokRow && req.tok.beat_base == 0 &&
          int'(req.beats) < port_read_beats) begin
        split_stalled = 1'b1;
        stalled_first = req;
      end
      if (split_stalled) begin
        req_ready <= 1'b0;
      end else if (channel_model) begin
        req_ready <= (channel_owed <= channel_slack);
      end else begin
        req_ready <= ($urandom_range(0, 99) < req_ready_pct);
      end
    end
  end

  // Watch aborts for every job in flight
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (pending[index]) begin
        if (ring_abort[pending[index].admit.job.ring]) begin
          pending[index].abort_seen = 1'b1;
        end
      end
      if (offered != null && ring_abort[offered.admit.job.ring]) begin
        offered.abort_seen = 1'b1;
      end
    end
  end

  // Compare one request with the job at the head of the order
  task automatic check_request(input ion_row_req_t actual);
    tb_job job;
    bit    matched;
    bit    complete;

    if (pending.size() == 0) begin
      report($sformatf(
             "request with no job admitted: kind %s job %0d", actual.tok.kind.name(), actual.tok.job
             ));
      return;
    end
    job = pending[0];

    // Open the abort tails that start here
    if (job.main_alive) begin
      while (job.alt_next < job.alt_at.size() && job.alt_at[job.alt_next] < job.main_pos) begin
        job.alt_next++;
      end
      while (job.alt_next < job.alt_at.size() && job.alt_at[job.alt_next] == job.main_pos) begin
        if (job.abort_seen) begin
          job.cursor_alt.push_back(job.alt_next);
          job.cursor_pos.push_back(0);
        end
        job.alt_next++;
      end
    end

    // Advance every cursor that matches
    matched  = 1'b0;
    complete = 1'b0;
    if (job.main_alive) begin
      if (job.main_pos < job.expected.size() && job.expected[job.main_pos] == actual) begin
        job.main_pos++;
        matched  = 1'b1;
        complete = (job.main_pos == job.expected.size());
      end else begin
        job.main_alive = 1'b0;
      end
    end
    for (int index = int'(job.cursor_alt.size()) - 1; index >= 0; index--) begin
      int unsigned  alt = job.cursor_alt[index];
      ion_row_req_t want = (job.cursor_pos[index] == 0) ? job.alt_first[alt] : job.alt_second[alt];
      int unsigned  length = job.alt_two[alt] ? 2 : 1;
      if (job.cursor_pos[index] < length && want == actual) begin
        job.cursor_pos[index]++;
        matched = 1'b1;
        if (job.cursor_pos[index] == length) begin
          complete = 1'b1;
          if (!job.main_alive) begin
            job.took_abort = 1'b1;
          end
        end
      end else begin
        job.cursor_alt.delete(index);
        job.cursor_pos.delete(index);
      end
    end

    if (!matched) begin
      if (job.main_pos < job.expected.size()) begin
        report($sformatf(
               "job %0d: got kind %s bag %0d addr 0x%h beats %0d status 0x%h discard %0d, expected kind %s bag %0d addr 0x%h beats %0d status 0x%h discard %0d",
               job.number,
               actual.tok.kind.name(),
               actual.tok.bag,
               actual.addr,
               actual.beats,
               actual.tok.status,
               actual.tok.discard,
               job.expected[job.main_pos].tok.kind.name(),
               job.expected[job.main_pos].tok.bag,
               job.expected[job.main_pos].addr,
               job.expected[job.main_pos].beats,
               job.expected[job.main_pos].tok.status,
               job.expected[job.main_pos].tok.discard
               ));
      end else begin
        report($sformatf("job %0d: request past its end", job.number));
      end
      if (actual.tok.kind != TokJobEnd) begin
        return;
      end
    end

    if (actual.tok.kind == TokRow) begin
      job.rows_seen++;
    end
    if (actual.tok.kind == TokJobEnd) begin
      if (matched && !complete) begin
        report($sformatf("job %0d: job end before its stream was complete", job.number));
      end
      void'(pending.pop_front());
      stat_jobs_done++;
      if (job.took_abort) begin
        stat_took_abort++;
      end
      if (actual.tok.status.meta_read_err) begin
        stat_meta_err[job.error_array]++;
      end
    end
  endtask

  // Monitor the request port
  always @(posedge clk) begin
    if (!rst_n) begin
      if (cycle > 1 && (req_valid || meta_ar_valid || admit_ready)) begin
        report("streamer offers a transfer in reset");
      end
    end else if (req_valid && req_ready) begin
      stat_requests++;
      if (first_request == 0) begin
        first_request = cycle;
      end
      last_request = cycle;
      unique case (req.tok.kind)
        TokRow: begin
          stat_rows++;
          if (first_row == 0) begin
            first_row = cycle;
          end
          last_row = cycle;
          idle_at_last_row = idle_cycles;
          if (req.tok.beat_base != 0) begin
            stat_splits++;
          end
          if (req.tok.q8) begin
            stat_q8_rows++;
            if (req.tok.beat_base != 0) begin
              stat_q8_splits++;
            end else if (req.tok.row_beats <= 16) begin
              stat_q8_groups[req.tok.row_beats]++;
            end
          end
        end
        TokBagEnd: begin
          if (req.tok.discard) begin
            stat_discards++;
          end
          if (req.tok.status.index_range) begin
            stat_poisoned++;
          end
          if (req.tok.status.bag_too_long) begin
            stat_too_long++;
          end
        end
        default: begin
          if (req.tok.status.bad_offsets) begin
            stat_bad_offsets++;
          end
          if (req.tok.status.aborted) begin
            stat_aborted++;
          end
        end
      endcase
      if (second_due) begin
        second_due = 1'b0;
        if (req != second_part(stalled_first)) begin
          report($sformatf(
                 "after the first read of a split row at 0x%h, got kind %s addr 0x%h beats %0d",
                 stalled_first.addr,
                 req.tok.kind.name(),
                 req.addr,
                 req.beats
                 ));
        end else begin
          stat_split_aborts++;
        end
      end
      check_request(req);
    end
  end

  // Count empty bags and full-length bags as they are expected
  function automatic void count_bags(tb_job job);
    for (int unsigned bag = 0; bag + 1 < job.offsets.size(); bag++) begin
      bit [31:0] length = job.offsets[bag+1] - job.offsets[bag];
      if (length == 0) begin
        stat_empty_bags++;
      end
      if (length == MaxBagRows) begin
        stat_full_4096++;
      end
    end
  endfunction

  // Run the jobs queued so far and wait for every job end
  task automatic run_phase(input string name, input longint unsigned limit);
    longint unsigned start = cycle;
    int unsigned     jobs = to_admit.size();
    foreach (to_admit[index]) begin
      to_admit[index].main_alive = 1'b1;
      count_bags(to_admit[index]);
    end
    $display("[tb_stream] %s: %0d jobs queued", name, jobs);
    while ((to_admit.size() != 0 || pending.size() != 0 || offered != null) &&
           (cycle - start) < limit) begin
      @(posedge clk);
      if ((cycle - start) % 20000 == 0) begin
        $display("[tb_stream] %s: cycle %0d, %0d of %0d jobs done", name, cycle - start,
                 stat_jobs_done, jobs);
      end
    end
    if (to_admit.size() != 0 || pending.size() != 0 || offered != null) begin
      report($sformatf(
             "%s: timeout with %0d jobs unfinished", name, to_admit.size() + pending.size()));
    end
    repeat (50) @(posedge clk);
    if (req_valid) begin
      report($sformatf("%s: request left after the last job end", name));
    end
  endtask

  task automatic reset_stats();
    stat_jobs_done = 0;
    stat_requests = 0;
    stat_rows = 0;
    stat_splits = 0;
    stat_empty_bags = 0;
    stat_poisoned = 0;
    stat_too_long = 0;
    stat_discards = 0;
    stat_bad_offsets = 0;
    foreach (stat_meta_err[index]) stat_meta_err[index] = 0;
    stat_aborted = 0;
    stat_took_abort = 0;
    stat_page_bursts = 0;
    stat_ar = 0;
    stat_full_4096 = 0;
    stat_q8_rows = 0;
    stat_q8_splits = 0;
    foreach (stat_q8_groups[groups]) stat_q8_groups[groups] = 0;
    stat_split_aborts = 0;
    first_request = 0;
    last_request = 0;
    row_beats_taken = 0;
    idle_cycles = 0;
    idle_at_last_row = 0;
    channel_owed = 0;
    first_row = 0;
    last_row = 0;
    phase_errors = 0;
  endtask

  task automatic set_traffic(input int unsigned latency_low, input int unsigned latency_high,
                             input int unsigned ar_pct, input int unsigned gap_pct,
                             input int unsigned ready_pct);
    latency_min   = latency_low;
    latency_max   = latency_high;
    ar_ready_pct  = ar_pct;
    r_gap_pct     = gap_pct;
    req_ready_pct = ready_pct;
    admit_pct     = 60;
    channel_model = 1'b0;
  endtask

  task automatic require(input bit condition, input string what);
    if (!condition) begin
      report($sformatf("coverage not reached: %s", what));
    end
  endtask

  task automatic close_phase(input string name);
    $display(
        "[tb_stream] %s: %0d jobs, %0d requests, %0d rows, %0d split, %0d poisoned, %0d too long, %0d discarded, %0d bad offsets, meta errors %0d/%0d/%0d, %0d aborted, %0d page-end bursts",
        name, stat_jobs_done, stat_requests, stat_rows, stat_splits, stat_poisoned, stat_too_long,
        stat_discards, stat_bad_offsets, stat_meta_err[ArrayOffsets], stat_meta_err[ArrayIndex],
        stat_meta_err[ArrayWeight], stat_aborted, stat_page_bursts);
    if (phase_errors == 0) begin
      passed++;
      $display("[tb_stream] %s: passed", name);
    end else begin
      failed++;
      $display("[tb_stream] %s: FAILED with %0d errors", name, phase_errors);
    end
  endtask

  // Phases
  task automatic phase_basic(input string name, input int unsigned jobs, input bit across,
                             input int unsigned bad_pct);
    int unsigned lengths[$];
    reset_stats();
    for (int unsigned count = 0; count < jobs; count++) begin
      int unsigned dim = random_dim();
      tb_job job;
      random_lengths(lengths, $urandom_range(1, 6), 40, 15);
      job = make_job(lengths, random_mode(), dim, random_stride(dim), bad_pct, across);
      store_job(job);
      queue_job(job);
    end
    run_phase(name, TimeoutCycles);
    require(stat_rows > 0, "rows");
    require(stat_empty_bags > 0, "empty bags");
    if (bad_pct != 0) begin
      require(stat_poisoned > 0, "bags poisoned by an index");
    end
    if (across) begin
      require(stat_page_bursts > 0, "metadata bursts ending at a page");
      require(stat_splits > 0, "rows split at a page");
    end
    close_phase(name);
  endtask

  task automatic phase_long_bags();
    int unsigned lengths[$];
    reset_stats();
    lengths = '{MaxBagRows, MaxBagRows + 1, 3, 0};
    queue_stored(make_job(lengths, ModeWeighted, 64, 128, 0, 1));
    lengths = '{MaxBagRows + 1, MaxBagRows};
    queue_stored(make_job(lengths, ModeSum, 128, 256, 1, 0));
    lengths = '{5000};
    queue_stored(make_job(lengths, ModeMax, 64, 128, 0, 0));
    run_phase("long bags", TimeoutCycles);
    require(stat_too_long == 3, "three bags over 4,096 rows");
    require(stat_full_4096 == 2, "two bags of exactly 4,096 rows");
    close_phase("long bags");
  endtask

  function automatic void queue_stored(tb_job job);
    store_job(job);
    queue_job(job);
  endfunction

  task automatic phase_bad_offsets();
    int unsigned lengths[$];
    int unsigned bad_jobs = 0;
    reset_stats();
    for (int unsigned count = 0; count < 24; count++) begin
      tb_job job;
      int unsigned bag;
      random_lengths(lengths, $urandom_range(2, 6), 12, 10);
      job = make_job(lengths, random_mode(), 64, 128, 0, 0);
      bag = $urandom_range(0, lengths.size() - 1);
      unique case (count % 3)
        0: begin
          // Decrease one offset
          job.offsets[bag+1] = job.offsets[bag] - 32'($urandom_range(1, 3));
        end
        1: begin
          // Run the last offset past the index count
          bit [31:0] total = job.offsets[job.offsets.size()-1] - job.offsets[0];
          if (total == 0) begin
            job.offsets[job.offsets.size()-1] = job.offsets[0] + 1;
            job.admit.job.num_indices = 0;
          end else begin
            job.admit.job.num_indices = total - 1;
          end
        end
        default: begin
          // Wrap the first offset near 2^32 so the offsets wrap through zero
          int unsigned shift = 32'hFFFF_FFFF - job.offsets[0] - 5;
          foreach (job.offsets[entry]) job.offsets[entry] += shift;
        end
      endcase
      queue_stored(job);
      if (job.expected[job.expected.size()-1].tok.status.bad_offsets) begin
        bad_jobs++;
      end
    end
    run_phase("bad offsets", TimeoutCycles);
    require(bad_jobs >= 16, "jobs with bad offsets");
    require(stat_bad_offsets == bad_jobs, "one bad-offsets job end per bad job");
    close_phase("bad offsets");
  endtask

  task automatic phase_page_rows();
    int unsigned lengths[$];
    reset_stats();
    // D = 96 with a 192-byte stride from a page-aligned base crosses at row 21
    for (int unsigned count = 0; count < 12; count++) begin
      tb_job job;
      random_lengths(lengths, 2, 30, 0);
      job = make_job(lengths, random_mode(), 96, 192, 0, 1);
      job.admit.job.tbl_base = {$urandom, 12'h000} & 48'hFFFF_FFFF_F000;
      job.admit.job.tbl_rows = 64;
      foreach (job.indices[entry]) begin
        job.indices[entry] = (entry % 3 == 0) ? 21 : $urandom_range(0, 63);
      end
      queue_stored(job);
    end
    // Tables that wrap the 48-bit address space
    for (int unsigned count = 0; count < 6; count++) begin
      tb_job job;
      random_lengths(lengths, 2, 20, 0);
      job = make_job(lengths, ModeSum, 256, 32 * 1000, 0, 1);
      job.admit.job.tbl_base = 48'hFFFF_FFF0_0000;
      queue_stored(job);
    end
    run_phase("page rows", TimeoutCycles);
    require(stat_splits > 10, "rows split at a page");
    require(stat_page_bursts > 0, "metadata bursts ending at a page");
    close_phase("page rows");
  endtask

  task automatic phase_meta_errors();
    int unsigned lengths[$];
    reset_stats();
    for (int unsigned count = 0; count < 36; count++) begin
      tb_job job;
      int unsigned array = count % 3;
      random_lengths(lengths, $urandom_range(2, 5), 30, 10);
      if (count % 9 == 8) begin
        lengths.push_back(MaxBagRows + 10);
      end
      job = make_job(
          lengths,
          (array == ArrayWeight) ? ModeWeighted : random_mode(),
          64,
          128,
          2,
          $urandom_range(
              0, 1)
      );
      store_job(job);
      if (array == ArrayOffsets) begin
        inject_error(job, array, $urandom_range(0, lengths.size()));
      end else if (job.admit.job.num_indices != 0) begin
        inject_error(job, array, $urandom_range(0, job.admit.job.num_indices - 1));
      end
      queue_job(job);
    end
    run_phase("metadata errors", TimeoutCycles);
    require(stat_meta_err[ArrayOffsets] > 0, "offsets read error");
    require(stat_meta_err[ArrayIndex] > 0, "index read error");
    require(stat_meta_err[ArrayWeight] > 0, "weight read error");
    require(stat_discards > 0, "bags discarded after a read error");
    close_phase("metadata errors");
  endtask

  task automatic phase_failed_jobs();
    int unsigned lengths[$];
    int unsigned special = 0;
    reset_stats();
    for (int unsigned count = 0; count < 40; count++) begin
      tb_job job;
      random_lengths(lengths, $urandom_range(1, 4), 10, 20);
      if (count % 4 == 1) begin
        lengths.delete();
      end
      job = make_job(lengths, random_mode(), 128, 256, 0, 0);
      if (count % 4 == 3) begin
        job.admit.job.status = ion_status_t'(16'(1) << $urandom_range(5, 9));
      end
      if (count % 4 == 1 || count % 4 == 3) begin
        special++;
      end
      queue_stored(job);
    end
    run_phase("failed and empty jobs", TimeoutCycles);
    require(stat_jobs_done == 40, "every job ends");
    close_phase("failed and empty jobs");
  endtask

  task automatic phase_abort();
    int unsigned lengths[$];
    tb_job       victim;
    reset_stats();
    set_traffic(20, 80, 100, 0, 100);
    // A long job on ring 3, then more jobs on ring 3 and other rings
    lengths = '{2000, 3000, 1000};
    victim = make_job(lengths, ModeWeighted, 64, 128, 1, 0);
    victim.admit.job.ring = 3;
    queue_stored(victim);
    for (int unsigned count = 0; count < 8; count++) begin
      tb_job job;
      random_lengths(lengths, 2, 20, 10);
      job = make_job(lengths, random_mode(), 64, 128, 0, 0);
      job.admit.job.ring = (count % 2 == 0) ? 3'd3 : 3'd5;
      queue_stored(job);
    end
    foreach (to_admit[index]) begin
      to_admit[index].main_alive = 1'b1;
    end
    fork
      run_phase("abort", TimeoutCycles);
      begin
        while (victim.rows_seen <= 1500) begin
          @(posedge clk);
        end
        repeat ($urandom_range(0, 7)) @(posedge clk);
        $display("[tb_stream] abort: ring 3 aborted after %0d rows of job %0d", victim.rows_seen,
                 victim.number);
        ring_abort <= 8'h08;
        while (stat_jobs_done < 9) begin
          @(posedge clk);
        end
        ring_abort <= '0;
      end
    join
    require(victim.took_abort, "the streaming job stopped on abort");
    require(victim.rows_seen < victim.rows_expected, "the aborted job stopped early");
    require(stat_aborted >= 5, "the waiting jobs of the ring ended as aborted");
    require(stat_discards >= 1, "the bag in progress was discarded");
    close_phase("abort");
  endtask

  task automatic phase_random(input string name, input int unsigned jobs,
                              input int unsigned q8_pct = 0);
    int unsigned lengths[$];
    reset_stats();
    for (int unsigned count = 0; count < jobs; count++) begin
      int unsigned dim = random_dim();
      tb_job       job;
      bit          q8 = (q8_pct != 0) && ($urandom_range(0, 99) < q8_pct);
      random_lengths(lengths, $urandom_range(0, 5), ($urandom_range(0, 9) == 0) ? 300 : 25, 10);
      job = make_job(
          lengths,
          random_mode(),
          dim,
          q8 ? q8_stride(
              dim, 1'b1
          ) : random_stride(
              dim
          ),
          $urandom_range(
              0, 1
          ) * 5,
          $urandom_range(
              0, 3
          ) == 0,
          q8
      );
      if ($urandom_range(0, 19) == 0) begin
        job.admit.job.status = ion_status_t'(16'h0100);
      end
      if ($urandom_range(0, 14) == 0 && lengths.size() != 0) begin
        job.offsets[$urandom_range(1, lengths.size())] -= 1;
      end
      store_job(job);
      if ($urandom_range(0, 9) == 0 && job.admit.job.num_indices != 0) begin
        inject_error(job, $urandom_range(1, 2) == 1 ? ArrayIndex : ArrayOffsets, $urandom_range(
                     0, job.admit.job.num_indices - 1) % job.offsets.size());
      end
      queue_job(job);
    end
    run_phase(name, TimeoutCycles);
    require(stat_rows > 0, "rows");
    close_phase(name);
  endtask

  // Streamer rate with an always-ready consumer, and latency hiding against a read channel
  task automatic phase_rate(input string name, input int unsigned jobs, input int unsigned bags,
                            input int unsigned rows, input int unsigned dim,
                            input int unsigned latency, input bit channel, input real floor);
    int unsigned lengths  [$];
    real         rate;
    real         row_rate;
    real         fill;
    reset_stats();
    set_traffic(latency, latency, 100, 0, 100);
    admit_pct = 100;
    channel_model = channel;
    channel_slack = 2 * dim / 16;
    for (int unsigned count = 0; count < jobs; count++) begin
      lengths.delete();
      for (int unsigned bag = 0; bag < bags; bag++) begin
        lengths.push_back(rows);
      end
      queue_stored(make_job(lengths, ModeWeighted, dim, 2 * dim, 0, 0));
    end
    run_phase(name, TimeoutCycles);
    rate = real'(stat_requests) / real'(last_request - first_request + 1);
    row_rate = real'(stat_rows) / real'(last_request - first_request + 1);
    fill = 1.0 - real'(idle_at_last_row) / real'(last_row - first_row + 1);
    if (channel) begin
      $display("[tb_stream] %s: read channel busy %.3f of %0d cycles (floor %.2f)", name, fill,
               last_row - first_row + 1, floor);
      if (fill < floor) begin
        report($sformatf("%s: read channel busy %.3f, below %.2f", name, fill, floor));
      end
    end else begin
      $display(
          "[tb_stream] %s: %.3f requests and %.3f rows per cycle over %0d cycles (floor %.2f requests)",
          name, rate, row_rate, last_request - first_request + 1, floor);
      if (rate < floor) begin
        report($sformatf("%s: %.3f requests per cycle, below %.2f", name, rate, floor));
      end
    end
    channel_model = 1'b0;
    close_phase(name);
  endtask

  // Smallest Q8 stride of a dimension, or a random one above it
  function automatic int unsigned q8_stride(int unsigned dim, bit wide);
    int unsigned least = (dim + 8 + 31) / 32;
    return 32 * (wide ? $urandom_range(least, least + 8) : least);
  endfunction

  // Rows of a table whose read crosses a 4 KB page
  function automatic void crossing_rows(ref bit [31:0] rows[$], input addr_t base,
                                        input int unsigned stride, input int unsigned beats,
                                        input int unsigned limit);
    rows.delete();
    for (int unsigned row = 0; row < limit; row++) begin
      addr_t address = base + addr_t'(row) * addr_t'(stride);
      if (int'(address[11:5]) + beats > 128) begin
        rows.push_back(row);
      end
    end
  endfunction

  // Aim a job's indices at rows that cross a page, with some others between them
  function automatic void aim_at_pages(tb_job job, int unsigned limit);
    ion_job_t    desc = job.admit.job;
    int unsigned beats = read_beats(BuildQ && desc.tbl_q8, desc.row_beats);
    bit   [31:0] rows [$];
    crossing_rows(rows, desc.tbl_base, desc.tbl_stride, beats, limit);
    job.admit.job.tbl_rows = limit;
    foreach (job.indices[entry]) begin
      job.indices[entry] = (rows.size() == 0 || entry % 4 == 3) ? $urandom_range(0, limit - 1) :
          rows[$urandom_range(0, rows.size()-1)];
    end
  endfunction

  // Q8 rows of every dimension: read beats, format mark, poison and page splits
  task automatic phase_q8_dims();
    int unsigned lengths[$];
    reset_stats();
    for (int unsigned dim = 64; dim <= 256; dim += 16) begin
      for (int unsigned count = 0; count < 2; count++) begin
        random_lengths(lengths, $urandom_range(1, 4), 30, 10);
        queue_stored(make_job(
                     lengths, random_mode(), dim, q8_stride(dim, count == 1), 3, count == 1, 1'b1));
      end
    end
    run_phase("q8 dimensions", TimeoutCycles);
    require(stat_rows > 0, "rows");
    require(stat_poisoned > 0, "bags poisoned by an index");
    if (BuildQ) begin
      for (int unsigned groups = 4; groups <= 16; groups++) begin
        require(stat_q8_groups[groups] > 0, $sformatf("Q8 rows of %0d dimensions", 16 * groups));
      end
    end else if (stat_q8_rows != 0) begin
      report($sformatf("%0d rows marked Q8 in build S", stat_q8_rows));
    end
    close_phase("q8 dimensions");
  endtask

  // Q8 rows split at a 4 KB page
  task automatic phase_q8_pages();
    int unsigned lengths[$];
    int unsigned dims   [9] = '{64, 80, 128, 144, 160, 176, 192, 208, 256};
    reset_stats();
    foreach (dims[pick]) begin
      for (int unsigned count = 0; count < 2; count++) begin
        tb_job job;
        random_lengths(lengths, 2, 24, 0);
        job = make_job(lengths, random_mode(), dims[pick], q8_stride(dims[pick], count == 1), 0, 1,
                       1'b1);
        job.admit.job.tbl_base = {16'($urandom), $urandom} & ~48'hFFF;
        job.admit.job.tbl_base += 48'(32 * count * $urandom_range(0, 127));
        aim_at_pages(job, 2000);
        queue_stored(job);
      end
    end
    run_phase("q8 pages", TimeoutCycles);
    if (BuildQ) begin
      require(stat_q8_splits > 50, "Q8 rows split at a page");
    end else begin
      require(stat_splits > 50, "rows split at a page");
    end
    close_phase("q8 pages");
  endtask

  // Abort a job between the two reads of a split row
  task automatic phase_split_abort();
    int unsigned lengths[$];
    tb_job       victim;
    tb_job       other;
    reset_stats();
    set_traffic(20, 80, 100, 0, 100);
    lengths = '{1500, 1500, 1500};
    victim = make_job(lengths, ModeWeighted, 176, 192, 0, 0, 1'b1);
    victim.admit.job.ring = 6;
    victim.admit.job.tbl_base = 48'h0000_4567_8000;
    aim_at_pages(victim, 4000);
    queue_stored(victim);
    lengths = '{20, 20};
    other = make_job(lengths, ModeSum, 128, 160, 0, 0, 1'b1);
    other.admit.job.ring = 2;
    queue_stored(other);
    foreach (to_admit[index]) begin
      to_admit[index].main_alive = 1'b1;
    end
    fork
      run_phase("abort between split reads", TimeoutCycles);
      begin
        while (victim.rows_seen <= 200) begin
          @(posedge clk);
        end
        stall_on_split = 1'b1;
        while (!split_stalled) begin
          @(posedge clk);
        end
        stall_on_split = 1'b0;
        $display(
            "[tb_stream] split abort: ring 6 aborted after the first read at 0x%h of %0d beats",
            stalled_first.addr, stalled_first.beats);
        ring_abort <= 8'h40;
        repeat (40) @(posedge clk);
        if (!req_valid) begin
          report("no request waits at the port after the first read of a split row");
        end
        second_due    = 1'b1;
        split_stalled = 1'b0;
        while (pending.size() != 0 && pending[0] == victim) begin
          @(posedge clk);
        end
        ring_abort <= '0;
      end
    join
    require(stat_split_aborts == 1, "second read of a split row taken after the abort");
    require(victim.took_abort, "the job stopped on the abort");
    require(victim.rows_seen < victim.rows_expected, "the aborted job stopped early");
    require(stat_discards >= 1, "the bag in progress was discarded");
    require(stat_jobs_done == 2, "both jobs ended");
    close_phase("abort between split reads");
  endtask

  // Reset in mid-traffic, then run clean jobs
  task automatic phase_reset();
    int unsigned lengths[$];
    reset_stats();
    for (int unsigned count = 0; count < 20; count++) begin
      random_lengths(lengths, 3, 30, 10);
      queue_stored(make_job(lengths, random_mode(), 64, 128, 0, 0));
    end
    foreach (to_admit[index]) begin
      to_admit[index].main_alive = 1'b1;
    end
    repeat ($urandom_range(400, 900)) @(posedge clk);
    $display("[tb_stream] reset: reset at cycle %0d with %0d jobs admitted", cycle, pending.size());
    rst_n <= 1'b0;
    @(posedge clk);
    to_admit.delete();
    pending.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned count = 0; count < 20; count++) begin
      random_lengths(lengths, 3, 30, 10);
      queue_stored(make_job(lengths, random_mode(), 64, 128, 2, 0));
    end
    run_phase("reset", TimeoutCycles);
    require(stat_jobs_done >= 20, "jobs after reset");
    close_phase("reset");
  endtask

  // Select phases with +only=NAME
  function automatic bit run(input string name);
    string only;
    if (!$value$plusargs("only=%s", only)) begin
      return 1'b1;
    end
    return (only == name);
  endfunction

  initial begin
    memory = new();
    errors = 0;
    passed = 0;
    failed = 0;
    job_number = 0;
    cursor = 48'h0000_7FF0_0000;
    ring_abort = '0;
    reset_stats();
    set_traffic(10, 60, 100, 0, 100);

    repeat (4) @(posedge clk);
    check_reset_state();
    if (phase_errors == 0) begin
      passed++;
    end else begin
      failed++;
    end
    phase_errors = 0;
    rst_n <= 1'b1;
    @(posedge clk);

    if (run("basic")) phase_basic("basic", 60, 0, 0);
    set_traffic(5, 400, 60, 20, 40);
    if (run("backpressure")) phase_basic("backpressure", 60, 0, 0);
    set_traffic(10, 120, 80, 10, 70);
    if (run("bad_indices")) phase_basic("bad indices", 40, 0, 10);
    if (run("pages")) phase_basic("metadata across pages", 40, 1, 0);
    if (run("long")) phase_long_bags();
    if (run("offsets")) phase_bad_offsets();
    if (run("rows")) phase_page_rows();
    set_traffic(5, 200, 70, 10, 60);
    if (run("errors")) phase_meta_errors();
    if (run("failed")) phase_failed_jobs();
    if (run("abort")) phase_abort();
    set_traffic(5, 300, 70, 15, 60);
    if (run("random")) phase_random("random", 150);
    if (run("rate")) begin
      phase_rate("rate 128 x 20, latency 20", 60, 1, 20, 128, 20, 0, 0.70);
      phase_rate("rate 128 x 20, latency 300", 60, 1, 20, 128, 300, 0, 0.20);
    end
    if (run("channel")) begin
      phase_rate("channel 128 x 20", 60, 1, 20, 128, 300, 1, 0.95);
      phase_rate("channel 64 x 500", 4, 4, 500, 64, 300, 1, 0.95);
      phase_rate("channel 64 x 20", 60, 1, 20, 64, 300, 1, 0.90);
    end
    set_traffic(10, 120, 80, 10, 70);
    if (run("reset")) phase_reset();

    // Q8 tables, which build S reads as bf16
    set_traffic(10, 120, 80, 10, 70);
    if (run("q8")) phase_q8_dims();
    if (run("q8_pages")) phase_q8_pages();
    if (run("split_abort")) phase_split_abort();
    set_traffic(5, 300, 70, 15, 60);
    if (run("mixed")) phase_random("random, mixed formats", 120, 40);

    $display("[tb_stream] %0d errors in all", errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("[tb_stream] %0d phases failed", failed);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (40 * TimeoutCycles) @(posedge clk);
    $fatal(1, "[tb_stream] timeout");
  end

endmodule
