// PQ reader and memory port unit test

module tb_pq_reader;
  import ion_pq_pkg::*;

  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned IdleLimit = 30_000;
  localparam int unsigned CaseLimit = 600_000;
  localparam int unsigned ReportInterval = 25_000;

  // Reads a job may still have accepted after the bench failed or aborted it:
  // those in the reader's and the port's AR registers (four), and those issued
  // before the mark reaches the issuer (three after a data beat, two after a
  // segment-table beat, one after an abort)
  localparam int unsigned DataErrorSlack = 7;
  localparam int unsigned SegErrorSlack = 6;
  localparam int unsigned AbortSlack = 5;

  // Edges from a beat's R handshake to the earliest edge that sees it released
  localparam int unsigned ReleaseLatency = 4;

  // Edges after a mark from which no beat of the job may be seen
  localparam int unsigned BubbleSlack = 6;

  localparam int unsigned BeatBytesTb = 32;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;

  // Read burst a job must issue, first names its first beat or segment entry
  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned first;
  } exp_read_t;

  // Beat a job must release
  typedef struct {
    pq_kind_e    kind;
    addr_t       addr;
    int unsigned beat;
    bit          first;
    bit          last;
    int unsigned seg;
    int unsigned pos;
    int unsigned items;
    int          arrived;
    bit          err;
  } exp_beat_t;

  // Read accepted by the memory model
  typedef struct {
    logic [IdWidth-1:0] id;
    addr_t              addr;
    int unsigned        beats;
    int unsigned        sent;
    int                 due;
    int                 job;
    int unsigned        first;
  } mem_read_t;

  // Beat routed to the descriptor or identifier port
  typedef struct {
    logic [IdWidth-1:0] id;
    data_t              data;
    logic [1:0]         resp;
    logic               last;
  } side_beat_t;

  // Write burst of the output unit model
  typedef struct {
    addr_t                addr;
    int unsigned          beats;
    logic [SlotWidth-1:0] slot;
    bit                   cpl;
  } write_t;

  // Case settings
  typedef struct {
    int unsigned lat_min;
    int unsigned lat_max;
    int unsigned ar_ready_pct;
    int unsigned r_gap_pct;
    int unsigned lut_ready_pct;
    int unsigned lut_done_min;
    int unsigned lut_done_max;
    int unsigned credit_min;
    int unsigned credit_max;
    bit          credit_hold;
    int unsigned free_min;
    int unsigned free_max;
    int unsigned err_per_100k;
    int unsigned offer_gap_max;
    bit          background;
    bit          rate_check;
    bit          lut_hold;
    // Job mix
    int unsigned dim_mask;
    int unsigned sub_mask;
    int unsigned segs_min;
    int unsigned segs_max;
    int unsigned items_max;
    int unsigned empty_pct;
    int unsigned invalid_pct;
    int unsigned cross_pct;
  } knobs_t;

  // One job, its memory image and what the bench expects of it
  class tb_job;
    int unsigned        number;
    pq_job_t            job;
    int unsigned        dim;
    int unsigned        m;
    int unsigned        segs;
    addr_t              code_addr          [];
    int unsigned        count              [];
    bit                 id_array           [];
    logic        [31:0] id_base            [];
    addr_t              id_addr            [];
    exp_read_t          seg_reads          [$ ];
    exp_read_t          data_reads         [$ ];
    exp_beat_t          beats              [$ ];
    logic        [ 1:0] data_err_plan[int];
    logic        [ 1:0] seg_err_plan[int];
    bit                 seg_entry_err      [];
    bit                 taken;
    int                 take_edge;
    int unsigned        slot;
    int unsigned        seg_read_next;
    int unsigned        data_read_next;
    int unsigned        seg_beats_taken;
    int unsigned        seg_beats_done;
    int unsigned        data_beats_taken;
    int unsigned        data_beats_done;
    int unsigned        rule_next;
    int unsigned        rel_next;
    int unsigned        first_err_beat;
    bit                 marked;
    int                 mark_edge;
    int unsigned        mark_slack;
    int unsigned        ars_after_mark;
    pq_status_t         err_bits;
    bit                 token_seen;
    int                 token_edge;
    pq_status_t         token_status;
    bit                 freed;

    function new(int unsigned number);
      this.number = number;
      mark_edge = -1;
      take_edge = -1;
      token_edge = -1;
      err_bits = '0;
    endfunction
  endclass

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  int          edge_count = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  string       case_name = "reset";
  knobs_t      knobs;

  always #5 clk = ~clk;

  // Reader ports
  logic                               job_valid;
  logic                               job_ready;
  pq_job_t                            job;
  logic                               abort;
  logic                               slot_open_valid;
  pq_slot_open_t                      slot_open;
  logic                               seg_rule_valid;
  pq_seg_rule_t                       seg_rule;
  logic                               slot_free_valid;
  logic          [SlotWidth-1:0]      slot_free;
  logic                               seg_ar_valid;
  logic                               seg_ar_ready;
  pq_rd_req_t                         seg_ar;
  logic                               seg_r_valid;
  pq_rd_rsp_t                         seg_r;
  logic                               data_ar_valid;
  logic                               data_ar_ready;
  pq_rd_req_t                         data_ar;
  logic                               data_r_valid;
  pq_rd_rsp_t                         data_r;
  pq_beat_t                           rel;
  logic                               lut_in_valid;
  logic                               lut_in_ready;
  logic                               scan_in_valid;
  logic                               lut_done;
  logic          [ItemSlots-1:0][1:0] credit_return;

  // Memory port ports
  pq_axi_req_t                        mem_req;
  pq_axi_rsp_t                        mem_rsp;
  logic                               desc_ar_valid;
  logic                               desc_ar_ready;
  pq_rd_req_t                         desc_ar;
  logic                               desc_r_valid;
  pq_rd_rsp_t                         desc_r;
  logic                               id_ar_valid;
  logic                               id_ar_ready;
  pq_rd_req_t                         id_ar;
  logic                               id_r_valid;
  pq_rd_rsp_t                         id_r;
  logic                               wr_aw_valid;
  logic                               wr_aw_ready;
  pq_wr_req_t                         wr_aw;
  logic                               wr_w_valid;
  logic                               wr_w_ready;
  pq_wr_beat_t                        wr_w;
  logic                               wr_b_valid;
  pq_wr_rsp_t                         wr_b;

  ion_pq_reader #(
      .Cfg(IonPqCfg)
  ) u_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .abort          (abort),
      .slot_open_valid(slot_open_valid),
      .slot_open      (slot_open),
      .seg_rule_valid (seg_rule_valid),
      .seg_rule       (seg_rule),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free),
      .seg_ar_valid   (seg_ar_valid),
      .seg_ar_ready   (seg_ar_ready),
      .seg_ar         (seg_ar),
      .seg_r_valid    (seg_r_valid),
      .seg_r          (seg_r),
      .data_ar_valid  (data_ar_valid),
      .data_ar_ready  (data_ar_ready),
      .data_ar        (data_ar),
      .data_r_valid   (data_r_valid),
      .data_r         (data_r),
      .rel            (rel),
      .lut_in_valid   (lut_in_valid),
      .lut_in_ready   (lut_in_ready),
      .scan_in_valid  (scan_in_valid),
      .lut_done       (lut_done),
      .credit_return  (credit_return)
  );

  ion_pq_memport #(
      .Cfg      (IonPqCfg),
      .axi_req_t(pq_axi_req_t),
      .axi_rsp_t(pq_axi_rsp_t)
  ) u_memport (
      .clk          (clk),
      .rst_n        (rst_n),
      .mem_req_o    (mem_req),
      .mem_rsp_i    (mem_rsp),
      .desc_ar_valid(desc_ar_valid),
      .desc_ar_ready(desc_ar_ready),
      .desc_ar      (desc_ar),
      .desc_r_valid (desc_r_valid),
      .desc_r       (desc_r),
      .seg_ar_valid (seg_ar_valid),
      .seg_ar_ready (seg_ar_ready),
      .seg_ar       (seg_ar),
      .seg_r_valid  (seg_r_valid),
      .seg_r        (seg_r),
      .data_ar_valid(data_ar_valid),
      .data_ar_ready(data_ar_ready),
      .data_ar      (data_ar),
      .data_r_valid (data_r_valid),
      .data_r       (data_r),
      .id_ar_valid  (id_ar_valid),
      .id_ar_ready  (id_ar_ready),
      .id_ar        (id_ar),
      .id_r_valid   (id_r_valid),
      .id_r         (id_r),
      .wr_aw_valid  (wr_aw_valid),
      .wr_aw_ready  (wr_aw_ready),
      .wr_aw        (wr_aw),
      .wr_w_valid   (wr_w_valid),
      .wr_w_ready   (wr_w_ready),
      .wr_w         (wr_w),
      .wr_b_valid   (wr_b_valid),
      .wr_b         (wr_b)
  );

  // Bench state
  tb_job                     jobs              [        $];
  int unsigned               offer_next;
  int unsigned               offer_wait;
  int unsigned               seg_ptr;
  int unsigned               data_ptr;
  int unsigned               rel_ptr;
  int                        slot_job          [    Slots];
  int unsigned               data_ar_count;
  addr_t                     heap;
  data_t                     seg_mem           [   addr_t];
  mem_read_t                 rd_queue          [       16] [$];
  int                        abort_edges       [        $];
  bit                        abort_request;

  // Memory R drive
  bit                        r_drv;
  logic        [IdWidth-1:0] r_drv_id;
  logic        [        1:0] r_drv_resp;

  // Builder, scanner and output unit models
  bit                        lut_pending;
  int                        lut_done_due;
  int                        lut_done_edge;
  int                        credit_avail      [ItemSlots];
  int unsigned               credit_lag        [ItemSlots];
  int                        credit_due        [ItemSlots] [$];
  int                        free_due          [        $];
  int                        free_job          [        $];

  // Side traffic of the memory port
  side_beat_t                desc_expect       [        $];
  side_beat_t                id_expect         [        $];
  int unsigned               id_next;
  write_t                    write_plan        [        $];
  write_t                    aw_sent           [        $];
  int unsigned               w_beat;
  int unsigned               result_open       [    Slots];
  logic        [        1:0] b_resp_q          [        $];
  bit                        b_err_expect      [        $];
  write_t                    b_owner           [        $];
  int                        b_due             [        $];
  int unsigned               w_done_bursts;
  write_t                    aw_expect         [        $];
  pq_wr_beat_t               w_expect          [        $];
  int unsigned               mem_aw_count;
  int unsigned               mem_w_bursts;
  int unsigned               b_scheduled;
  bit                        b_drv;
  bit                        job_taken;
  bit                        desc_taken;
  bit                        id_taken;
  bit                        aw_taken;
  bit                        w_taken;

  // Statistics
  int unsigned               stat_beats;
  int unsigned               stat_bubble_jobs;
  int unsigned               stat_tokens;
  int unsigned               stat_gaps;
  int unsigned               stat_owed;
  int unsigned               stat_err_beats;
  int unsigned               stat_code_stalls;
  int unsigned               stat_side_reads;
  int unsigned               stat_writes;
  int unsigned               stat_max_reserved;
  int unsigned               stat_after_mark;
  int unsigned               stat_gate_waits;
  int                        last_activity;

  // Report a failed check
  function automatic void report(input string what);
    errors++;
    if (errors <= ErrorLimit) begin
      $error("[tb_pq_reader] edge %0d, case %s: %s", edge_count, case_name, what);
    end
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      report(what);
    end
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    if (high <= low) begin
      return low;
    end
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Memory contents, a hash of the address except where a segment table lies
  function automatic logic [31:0] mix(input logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[31:0] ^ z[63:32];
  endfunction

  function automatic data_t mem_word(input addr_t addr);
    data_t word;
    if (seg_mem.exists(addr)) begin
      return seg_mem[addr];
    end
    for (int unsigned lane = 0; lane < 8; lane++) begin
      word[32*lane+:32] = mix({16'(lane), addr});
    end
    return word;
  endfunction

  // Place a region, near the end of a page when asked to cross one
  function automatic addr_t place(input int unsigned bytes, input bit across);
    addr_t base;
    base = (heap + addr_t'(4095)) & ~addr_t'(4095);
    if (across) begin
      base += addr_t'(4096 - BeatBytesTb * rand_range(1, 12));
    end else begin
      base += addr_t'(BeatBytesTb * rand_range(0, 127));
    end
    heap = base + addr_t'(bytes) + addr_t'(BeatBytesTb * rand_range(0, 64));
    return base;
  endfunction

  // Split a run into bursts of up to 16 beats inside one page
  function automatic void split(input addr_t addr, input int unsigned beats,
                                input int unsigned first, ref exp_read_t reads[$]);
    while (beats != 0) begin
      int unsigned page_left;
      int unsigned burst;
      page_left = (4096 - int'(addr[11:0])) / BeatBytesTb;
      burst = beats < 16 ? beats : 16;
      burst = burst < page_left ? burst : page_left;
      reads.push_back('{addr: addr, beats: burst, first: first});
      addr += addr_t'(burst * BeatBytesTb);
      beats -= burst;
      first += burst;
    end
  endfunction

  function automatic pq_dim_e dim_code(input int unsigned dim);
    return dim == 64 ? Dim64 : (dim == 128 ? Dim128 : Dim256);
  endfunction

  function automatic pq_sub_e sub_code(input int unsigned m);
    return m == 8 ? Sub8 : (m == 16 ? Sub16 : Sub32);
  endfunction

  // Draw a job of the case's mix
  function automatic tb_job make_job();
    tb_job       j;
    int unsigned dims[$];
    int unsigned subs[$];
    j = new(jobs.size());
    for (int unsigned index = 0; index < 3; index++) begin
      if (knobs.dim_mask[index]) dims.push_back(64 << index);
      if (knobs.sub_mask[index]) subs.push_back(8 << index);
    end
    j.dim       = dims[rand_range(0, dims.size()-1)];
    j.m         = subs[rand_range(0, subs.size()-1)];
    j.segs      = rand_range(knobs.segs_min, knobs.segs_max);
    j.code_addr = new[j.segs];
    j.count     = new[j.segs];
    j.id_array  = new[j.segs];
    j.id_base   = new[j.segs];
    j.id_addr   = new[j.segs];
    for (int unsigned seg = 0; seg < j.segs; seg++) begin
      j.count[seg]    = chance(knobs.empty_pct) ? 0 : rand_range(1, knobs.items_max);
      j.id_array[seg] = $urandom_range(1, 0);
      j.id_base[seg]  = $urandom();
      j.id_addr[seg]  = {$urandom(), $urandom()};
    end
    j.job              = '0;
    j.job.seq          = j.number;
    j.job.cookie       = $urandom();
    j.job.shape.metric = pq_metric_e'($urandom_range(1, 0));
    j.job.shape.k      = KWidth'(rand_range(1, 256));
    j.job.result_addr  = {$urandom(), $urandom()};
    j.job.cpl_addr     = {$urandom(), $urandom()};
    if (chance(knobs.invalid_pct)) begin
      // A job the control unit failed, with fields it never checked
      case ($urandom_range(
          2, 0
      ))
        0:       j.job.status.invalid_desc = 1'b1;
        1:       j.job.status.desc_read_err = 1'b1;
        default: j.job.status.aborted = 1'b1;
      endcase
      j.job.shape.dim     = pq_dim_e'($urandom_range(3, 0));
      j.job.shape.sub     = pq_sub_e'($urandom_range(3, 0));
      j.job.num_segs      = SegCountWidth'($urandom());
      j.job.query_addr    = {$urandom(), $urandom()};
      j.job.codebook_addr = {$urandom(), $urandom()};
      j.job.seg_addr      = {$urandom(), $urandom()};
    end
    return j;
  endfunction

  // Lay out a valid job in memory and derive its reads and beats
  function automatic void lay_out(input tb_job j);
    int unsigned q_beats;
    int unsigned cb_beats;
    int unsigned per_beat;
    int          last_code_seg;
    data_t       entry;

    if (j.job.status != '0) begin
      return;
    end
    j.job.shape.dim     = dim_code(j.dim);
    j.job.shape.sub     = sub_code(j.m);
    j.job.num_segs      = SegCountWidth'(j.segs);
    j.job.query_addr    = place(2 * j.dim, chance(knobs.cross_pct));
    j.job.codebook_addr = place(512 * j.dim, chance(knobs.cross_pct));
    j.job.seg_addr      = place(32 * j.segs, chance(knobs.cross_pct));
    for (int unsigned seg = 0; seg < j.segs; seg++) begin
      j.code_addr[seg] = place(j.count[seg] * j.m + 32, chance(knobs.cross_pct));
    end

    // Write the segment table with noise in every ignored bit
    for (int unsigned seg = 0; seg < j.segs; seg++) begin
      entry = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      entry[63:0] = {16'($urandom()), j.code_addr[seg][47:5], 5'($urandom())};
      entry[95:64] = {8'($urandom()), 24'(j.count[seg])};
      entry[127:96] = {31'($urandom()), j.id_array[seg]};
      entry[159:128] = j.id_base[seg];
      entry[255:192] = {16'($urandom()), j.id_addr[seg][47:2], 2'($urandom())};
      seg_mem[j.job.seg_addr+addr_t'(32*seg)] = entry;
    end
    j.seg_entry_err = new[j.segs];
    split(j.job.seg_addr, j.segs, 0, j.seg_reads);

    // Query and codebook
    q_beats  = j.dim / 16;
    cb_beats = 16 * j.dim;
    for (int unsigned beat = 0; beat < q_beats; beat++) begin
      j.beats.push_back('{kind: KindQuery, addr: j.job.query_addr + addr_t'(32 * beat),
                        beat: beat, first: beat == 0, last: beat == q_beats - 1, seg: 0,
                        pos: 0, items: 0, arrived: -1, err: 1'b0});
    end
    split(j.job.query_addr, q_beats, 0, j.data_reads);
    for (int unsigned beat = 0; beat < cb_beats; beat++) begin
      j.beats.push_back('{kind: KindCodebook, addr: j.job.codebook_addr + addr_t'(32 * beat),
                        beat: beat, first: beat == 0, last: beat == cb_beats - 1, seg: 0,
                        pos: 0, items: 0, arrived: -1, err: 1'b0});
    end
    split(j.job.codebook_addr, cb_beats, q_beats, j.data_reads);

    // Codes of every segment that has items
    per_beat = 32 / j.m;
    last_code_seg = -1;
    for (int unsigned seg = 0; seg < j.segs; seg++) begin
      if (j.count[seg] != 0) begin
        last_code_seg = seg;
      end
    end
    for (int unsigned seg = 0; seg < j.segs; seg++) begin
      int unsigned seg_beats;
      int unsigned first_index;
      seg_beats   = (j.count[seg] * j.m + 31) / 32;
      first_index = j.beats.size();
      for (int unsigned beat = 0; beat < seg_beats; beat++) begin
        int unsigned pos;
        pos = beat * per_beat;
        j.beats.push_back('{kind: KindCodes, addr: j.code_addr[seg] + addr_t'(32 * beat),
                          beat: beat, first: first_index == q_beats + cb_beats && beat == 0,
                          last: int'(seg) == last_code_seg && beat == seg_beats - 1, seg: seg,
                          pos: pos,
                          items: (j.count[seg] - pos) < per_beat ? j.count[seg] - pos : per_beat,
                          arrived: -1, err: 1'b0});
      end
      split(j.code_addr[seg], seg_beats, first_index, j.data_reads);
    end
    j.first_err_beat = j.beats.size();
  endfunction

  // Queue a job for the control unit model
  function automatic tb_job add_job(input tb_job j);
    lay_out(j);
    jobs.push_back(j);
    return j;
  endfunction

  function automatic void add_jobs(input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      void'(add_job(make_job()));
    end
  endfunction

  // Mark a job failed or aborted as the bench sees it
  function automatic void mark(input tb_job j, input int at, input int unsigned slack);
    if (!j.marked) begin
      j.marked = 1'b1;
      j.mark_edge = at;
      j.mark_slack = slack;
    end
  endfunction

  // Status the end token must carry
  // An abort within a cycle of the token's release may or may not reach it,
  // so both values are taken there.
  function automatic void check_token(input tb_job j, input pq_tag_t tag, input int at);
    pq_status_t expected;
    bit         abort_sure;
    bit         abort_near;
    expected   = j.job.status | j.err_bits;
    abort_sure = 1'b0;
    abort_near = 1'b0;
    foreach (abort_edges[index]) begin
      if (abort_edges[index] >= j.take_edge && abort_edges[index] <= at - 3) begin
        abort_sure = 1'b1;
      end else if (abort_edges[index] >= j.take_edge && abort_edges[index] <= at - 1) begin
        abort_near = 1'b1;
      end
    end
    if (abort_sure) begin
      expected.aborted = 1'b1;
    end
    check(tag.slot == SlotWidth'(j.slot) && tag.shape == j.job.shape, $sformatf(
          "job %0d: end token with slot %0d, expected %0d", j.number, tag.slot, j.slot));
    if (abort_near && !abort_sure) begin
      pq_status_t with_abort;
      with_abort = expected;
      with_abort.aborted = 1'b1;
      check(tag.status == expected || tag.status == with_abort, $sformatf(
            "job %0d: end token status %h, expected %h or %h",
            j.number,
            tag.status,
            expected,
            with_abort
            ));
    end else begin
      check(tag.status == expected, $sformatf(
            "job %0d: end token status %h, expected %h", j.number, tag.status, expected));
    end
    if (tag.status != '0) begin
      mark(j, at, 0);
    end

    // Every read of the job has retired, and a clean job released everything
    check(j.seg_beats_taken == j.seg_beats_done && j.data_beats_taken == j.data_beats_done,
          $sformatf(
          "job %0d: end token with reads outstanding (%0d of %0d segment beats, %0d of %0d data beats)",
          j.number,
          j.seg_beats_done,
          j.seg_beats_taken,
          j.data_beats_done,
          j.data_beats_taken
          ));
    if (tag.status == '0) begin
      check(
          j.rel_next == j.beats.size() && j.rule_next == j.segs
            && j.seg_read_next == j.seg_reads.size() && j.data_read_next == j.data_reads.size(),
          $sformatf(
          "job %0d: ok end token after %0d of %0d beats and %0d of %0d rules",
          j.number,
          j.rel_next,
          j.beats.size(),
          j.rule_next,
          j.segs
          ));
    end else if (j.job.status == '0) begin
      stat_bubble_jobs++;
    end
    j.token_seen   = 1'b1;
    j.token_edge   = at;
    j.token_status = tag.status;
    stat_tokens++;
    free_due.push_back(at + int'(rand_range(knobs.free_min, knobs.free_max)));
    free_job.push_back(j.number);
  endfunction

  // Check a released beat against the job's next expected beat
  function automatic void check_beat(input tb_job j, input pq_beat_t beat, input int at);
    exp_beat_t expected;
    if (j.rel_next >= j.beats.size()) begin
      report($sformatf("job %0d: beat released past its last", j.number));
      return;
    end
    expected = j.beats[j.rel_next];
    check(
        beat.tag.kind == expected.kind && beat.tag.slot == SlotWidth'(j.slot)
          && beat.tag.shape == j.job.shape && beat.tag.first == expected.first
          && beat.tag.last == expected.last
          && beat.tag.beat == BeatIdxWidth'(expected.beat) && beat.tag.status == '0,
        $sformatf(
        "job %0d beat %0d: tag kind %0d beat %0d first %0d last %0d, expected kind %0d beat %0d first %0d last %0d",
        j.number,
        j.rel_next,
        beat.tag.kind,
        beat.tag.beat,
        beat.tag.first,
        beat.tag.last,
        expected.kind,
        expected.beat,
        expected.first,
        expected.last
        ));
    if (expected.kind == KindCodes) begin
      check(
          beat.tag.seg == SegWidth'(expected.seg) && beat.tag.pos == PosWidth'(expected.pos)
            && beat.tag.items == ItemsWidth'(expected.items),
          $sformatf(
          "job %0d beat %0d: seg %0d pos %0d items %0d, expected %0d %0d %0d",
          j.number,
          j.rel_next,
          beat.tag.seg,
          beat.tag.pos,
          beat.tag.items,
          expected.seg,
          expected.pos,
          expected.items
          ));
    end
    check(beat.data == mem_word(expected.addr), $sformatf(
          "job %0d beat %0d: data of %h wrong", j.number, j.rel_next, expected.addr));
    check(expected.arrived >= 0 && expected.arrived + int'(ReleaseLatency) <= at, $sformatf(
          "job %0d beat %0d released before it arrived", j.number, j.rel_next));
    check(j.rel_next < j.first_err_beat, $sformatf(
          "job %0d beat %0d released after failed beat %0d", j.number, j.rel_next, j.first_err_beat
          ));
    check(!j.marked || at < j.mark_edge + int'(BubbleSlack), $sformatf(
          "job %0d beat %0d released %0d cycles after the job failed",
          j.number,
          j.rel_next,
          at - j.mark_edge
          ));
    j.rel_next++;
    stat_beats++;
  endfunction

  // Match an accepted read against the oldest job that may still issue it
  function automatic void match_read(input bit is_seg, input pq_axi_ax_t ar, input int at);
    int unsigned ptr;
    ptr = is_seg ? seg_ptr : data_ptr;
    forever begin
      tb_job       j;
      int unsigned next;
      exp_read_t   want;
      bit          more;
      if (ptr >= jobs.size() || !jobs[ptr].taken) begin
        report($sformatf(
               "%s read at %h with no job that may issue it", is_seg ? "segment" : "data", ar.addr
               ));
        return;
      end
      j = jobs[ptr];
      next = is_seg ? j.seg_read_next : j.data_read_next;
      more = is_seg ? next < j.seg_reads.size() : next < j.data_reads.size();
      if (more) begin
        want = is_seg ? j.seg_reads[next] : j.data_reads[next];
      end
      if (more && want.addr == ar.addr && int'(ar.len) + 1 == int'(want.beats)) begin
        mem_read_t record;
        check(!j.token_seen, $sformatf("job %0d: read after its end token", j.number));
        if (j.marked) begin
          j.ars_after_mark++;
          check(j.ars_after_mark <= j.mark_slack, $sformatf(
                "job %0d: %0d reads issued after it failed", j.number, j.ars_after_mark));
          if (j.ars_after_mark > stat_after_mark) begin
            stat_after_mark = j.ars_after_mark;
          end
        end
        record = '{
            id: ar.id,
            addr: ar.addr,
            beats: want.beats,
            sent: 0,
            due: at + int'(rand_range(knobs.lat_min, knobs.lat_max)),
            job: ptr,
            first: want.first
        };
        rd_queue[ar.id].push_back(record);
        if (is_seg) begin
          j.seg_read_next++;
          j.seg_beats_taken += want.beats;
          seg_ptr = ptr;
        end else begin
          j.data_read_next++;
          j.data_beats_taken += want.beats;
          data_ptr = ptr;
        end
        checks++;
        return;
      end
      if (!more || j.marked) begin
        ptr++;
      end else begin
        report($sformatf(
               "job %0d: %s read at %h, %0d beats, expected %h, %0d beats",
               j.number,
               is_seg ? "segment" : "data",
               ar.addr,
               ar.len + 1,
               want.addr,
               want.beats
               ));
        return;
      end
    end
  endfunction

  // Follow every handshake at the clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          !job_ready && !slot_open_valid && !seg_ar_valid && !data_ar_valid && !lut_in_valid
            && !scan_in_valid && !seg_rule_valid && !desc_ar_ready && !id_ar_ready
            && !wr_aw_ready && !wr_w_ready && !wr_b_valid && !mem_req.ar_valid
            && !mem_req.r_ready && !mem_req.aw_valid && !mem_req.w_valid,
          "handshake signal high in reset");
    end else begin
      edge_count++;
      sample ();
    end
  end

  function automatic void sample ();
    int at;
    at = edge_count;

    // Released beats and end tokens, with the builder's and the list's interlocks
    if (scan_in_valid && lut_pending) begin
      report($sformatf(
             "%s released before lut_done", rel.tag.kind == KindEnd ? "end token" : "code beat"));
    end
    if ((lut_in_valid && lut_in_ready) || scan_in_valid) begin
      last_activity = at;
      if (rel_ptr >= jobs.size() || !jobs[rel_ptr].taken) begin
        report("release with no job taken");
      end else if (rel.tag.kind == KindEnd && scan_in_valid) begin
        check_token(jobs[rel_ptr], rel.tag, at);
        rel_ptr++;
      end else begin
        check_beat(jobs[rel_ptr], rel, at);
      end
      check(!(lut_in_valid && scan_in_valid), "builder and scanner valid together");
      check(lut_in_valid == (rel.tag.kind == KindQuery || rel.tag.kind == KindCodebook),
            "beat kind sent to the wrong unit");
    end
    if (scan_in_valid && rel.tag.kind == KindCodes) begin
      logic [ItemSlots-1:0] live;
      live = rel.tag.shape.sub == Sub8 ? 4'b1111 : (rel.tag.shape.sub == Sub16 ? 4'b0011 : 4'b0001);
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        if (live[queue]) begin
          credit_avail[queue]--;
          check(credit_avail[queue] >= 0, $sformatf(
                "code beat released without a credit of queue %0d", queue));
          credit_due[queue].push_back(knobs.credit_hold ? -1 : at + int'(rand_range(
                                      knobs.credit_min, knobs.credit_max)));
        end
      end
    end
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      credit_avail[queue] += credit_lag[queue];
      credit_lag[queue] = credit_return[queue];
    end
    if (lut_pending && rel_ptr < jobs.size() && jobs[rel_ptr].taken
        && jobs[rel_ptr].rel_next < jobs[rel_ptr].beats.size()
        && jobs[rel_ptr].beats[jobs[rel_ptr].rel_next].kind == KindCodes
        && jobs[rel_ptr].beats[jobs[rel_ptr].rel_next].arrived >= 0) begin
      stat_gate_waits++;
    end
    if (lut_done) begin
      lut_pending   = 1'b0;
      lut_done_edge = at;
    end
    if (lut_in_valid && lut_in_ready && rel.tag.kind == KindCodebook && rel.tag.last) begin
      lut_pending  = 1'b1;
      lut_done_due = at + int'(rand_range(knobs.lut_done_min, knobs.lut_done_max));
    end

    check_reserved();
    check_owed(at);

    // Abort requested by the case
    if (abort) begin
      abort_edges.push_back(at);
      for (int unsigned index = rel_ptr; index < jobs.size(); index++) begin
        if (jobs[index].taken && !jobs[index].token_seen) begin
          mark(jobs[index], at, AbortSlack);
        end
      end
    end

    // Jobs taken and slots opened
    if (job_valid && job_ready) begin
      tb_job j;
      last_activity = at;
      j = jobs[offer_next];
      check(slot_open_valid && slot_open.job == job, $sformatf(
            "job %0d taken without its slot_open", j.number));
      check(slot_job[slot_open.slot] < 0, $sformatf(
            "job %0d took slot %0d, held by job %0d",
            j.number,
            slot_open.slot,
            slot_job[slot_open.slot]
            ));
      j.job = job;
      j.taken = 1'b1;
      j.take_edge = at;
      j.slot = slot_open.slot;
      slot_job[slot_open.slot] = j.number;
      if (j.job.status != '0) begin
        j.seg_reads.delete();
        j.data_reads.delete();
        j.beats.delete();
        j.first_err_beat = 0;
        j.segs = 0;
        mark(j, at, 0);
      end
      if (abort) begin
        mark(j, at, AbortSlack);
      end
      offer_next++;
      offer_wait = rand_range(0, knobs.offer_gap_max);
      job_taken  = 1'b1;
    end else begin
      check(!slot_open_valid, "slot_open without a job taken");
    end

    // Identifier rules
    if (seg_rule_valid) begin
      int index;
      index = slot_job[seg_rule.slot];
      if (index < 0) begin
        report($sformatf("rule for empty slot %0d", seg_rule.slot));
      end else begin
        tb_job       j;
        int unsigned seg;
        j   = jobs[index];
        seg = j.rule_next;
        check(seg < j.segs && seg_rule.seg == SegWidth'(seg) && seg < j.seg_beats_done, $sformatf(
              "job %0d: rule for segment %0d, expected %0d", j.number, seg_rule.seg, seg));
        if (seg < j.segs && !j.seg_entry_err[seg]) begin
          check(
              seg_rule.rule.id_array == j.id_array[seg]
                && seg_rule.rule.id_base == j.id_base[seg]
                && seg_rule.rule.id_addr == {j.id_addr[seg][47:2], 2'b00},
              $sformatf("job %0d: rule of segment %0d wrong", j.number, seg));
        end
        j.rule_next++;
      end
    end

    // Memory side
    sample_ar(at);
    sample_r(at);
    sample_side(at);
    sample_writes(at);

    // Slots freed by the output unit model
    if (slot_free_valid) begin
      slot_job[slot_free] = -1;
      last_activity = at;
    end
  endfunction

  // Lower bound of the data buffer's reservation, from what the ports show
  // A job's beats are freed only after they arrived, and a job the bench has
  // not failed frees them only by releasing them. Reads are counted up to the
  // previous edge and releases up to this one.
  function automatic void check_reserved();
    int reserved;
    reserved = 0;
    for (int unsigned index = rel_ptr; index < jobs.size() && index < rel_ptr + 8; index++) begin
      tb_job j;
      j = jobs[index];
      if (j.taken && !j.token_seen) begin
        int freed;
        freed = j.marked ? int'(j.data_beats_done) : int'(j.rel_next);
        reserved += int'(j.data_beats_taken) - freed;
      end
    end

    // A beat waiting for the builder has left the buffer already
    if (lut_in_valid && !lut_in_ready) begin
      reserved--;
    end
    if (reserved > int'(stat_max_reserved)) begin
      stat_max_reserved = reserved;
    end
    check(reserved <= int'(BufBeats), $sformatf(
          "%0d data beats accepted and not freed, the buffer holds %0d", reserved, BufBeats));
  endfunction

  // Release is owed while the next beat has arrived and no interlock holds it
  function automatic void check_owed(input int at);
    tb_job j;
    bit    owed;
    bit    released;
    if (!knobs.rate_check || rel_ptr >= jobs.size()) begin
      return;
    end
    j = jobs[rel_ptr];
    if (!j.taken || j.marked) begin
      return;
    end
    owed = 1'b0;
    if (j.rel_next < j.beats.size()) begin
      exp_beat_t next;
      next = j.beats[j.rel_next];
      owed = next.arrived >= 0 && next.arrived + int'(ReleaseLatency) <= at;
      if (next.kind == KindCodes) begin
        owed &= !lut_pending && lut_done_edge + 2 <= at;
        for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
          owed &= credit_avail[queue] >= 2;
        end
      end
    end
    released = (lut_in_valid && lut_in_ready) || scan_in_valid;
    if (owed) begin
      stat_owed++;
      if (!released) begin
        stat_gaps++;
        report($sformatf(
               "job %0d beat %0d arrived at edge %0d and waits",
               j.number,
               j.rel_next,
               j.beats[j.rel_next].arrived
               ));
      end
    end
  endfunction

  // Accepted reads and the page rule
  function automatic void sample_ar(input int at);
    pq_axi_ax_t ar;
    if (!(mem_req.ar_valid && mem_rsp.ar_ready)) begin
      return;
    end
    ar = mem_req.ar;
    last_activity = at;
    check(ar.len <= 8'd15 && ar.size == 3'd5 && ar.burst == 2'b01 && ar.addr[4:0] == '0, $sformatf(
          "AR at %h with length %0d, size %0d, burst %0d", ar.addr, ar.len, ar.size, ar.burst));
    check(int'(ar.addr[11:0]) + 32 * (int'(ar.len) + 1) <= 4096, $sformatf(
          "AR at %h, %0d beats, crosses a 4 KB page", ar.addr, ar.len + 1));
    if (ar.id < IdWidth'(DataIds)) begin
      check(int'(ar.id) == int'(data_ar_count % DataIds), $sformatf(
            "data read on ID %0d, expected %0d", ar.id, data_ar_count % DataIds));
      data_ar_count++;
      match_read(1'b0, ar, at);
    end else if (ar.id == SegId) begin
      match_read(1'b1, ar, at);
    end else begin
      mem_read_t record;
      record = '{
          id: ar.id,
          addr: ar.addr,
          beats: int'(ar.len) + 1,
          sent: 0,
          due: at + int'(rand_range(knobs.lat_min / 4, knobs.lat_max / 4)),
          job: -1,
          first: 0
      };
      rd_queue[ar.id].push_back(record);
      checks++;
    end
  endfunction

  // Delivered read beats
  function automatic void sample_r(input int at);
    mem_read_t record;
    int unsigned beat;
    bit failed_beat;
    if (!(mem_rsp.r_valid && mem_req.r_ready)) begin
      return;
    end
    last_activity = at;
    record = rd_queue[r_drv_id][0];
    beat = record.sent;
    failed_beat = r_drv_resp[1];
    if (failed_beat) begin
      stat_err_beats++;
    end
    if (record.job >= 0) begin
      tb_job j;
      j = jobs[record.job];
      if (r_drv_id == SegId) begin
        j.seg_beats_done++;
        if (failed_beat) begin
          j.seg_entry_err[record.first+beat] = 1'b1;
          j.err_bits.seg_read_err = 1'b1;
          mark(j, at, SegErrorSlack);
        end
      end else begin
        int unsigned index;
        index = record.first + beat;
        j.data_beats_done++;
        j.beats[index].arrived = at;
        if (failed_beat) begin
          j.beats[index].err = 1'b1;
          if (index < j.first_err_beat) begin
            j.first_err_beat = index;
          end
          case (j.beats[index].kind)
            KindQuery:    j.err_bits.query_read_err = 1'b1;
            KindCodebook: j.err_bits.codebook_read_err = 1'b1;
            default:      j.err_bits.code_read_err = 1'b1;
          endcase
          mark(j, at, DataErrorSlack);
        end
      end
    end else begin
      side_beat_t side;
      side = '{
          id: r_drv_id,
          data: mem_word(record.addr + addr_t'(32 * beat)),
          resp: r_drv_resp,
          last: beat + 1 == record.beats
      };
      if (r_drv_id == DescId) begin
        desc_expect.push_back(side);
      end else begin
        id_expect.push_back(side);
      end
    end
    rd_queue[r_drv_id][0].sent++;
    if (beat + 1 == record.beats) begin
      void'(rd_queue[r_drv_id].pop_front());
    end
  endfunction

  // Beats routed to the descriptor and identifier ports
  function automatic void sample_side(input int at);
    if (desc_r_valid) begin
      if (desc_expect.size() == 0) begin
        report("descriptor beat with none delivered");
      end else begin
        side_beat_t want;
        want = desc_expect.pop_front();
        check(
            desc_r.id == want.id && desc_r.data == want.data && desc_r.resp == want.resp
              && desc_r.last == want.last,
            "descriptor beat routed wrong");
        stat_side_reads++;
      end
    end
    if (id_r_valid) begin
      if (id_expect.size() == 0) begin
        report("identifier beat with none delivered");
      end else begin
        side_beat_t want;
        want = id_expect.pop_front();
        check(
            id_r.id == want.id && id_r.data == want.data && id_r.resp == want.resp
              && id_r.last == want.last,
            "identifier beat routed wrong");
        stat_side_reads++;
      end
    end
    if (desc_ar_valid && desc_ar_ready) begin
      desc_taken = 1'b1;
    end
    if (id_ar_valid && id_ar_ready) begin
      id_taken = 1'b1;
      id_next++;
    end
    if ((desc_ar_valid && desc_ar_ready) || (id_ar_valid && id_ar_ready)) begin
      last_activity = at;
    end
    check(!(seg_r_valid && data_r_valid) && !(desc_r_valid && id_r_valid),
          "one beat routed to two requesters");
  endfunction

  // Write bursts, their data and their tagged responses
  function automatic void sample_writes(input int at);
    if (wr_aw_valid && wr_aw_ready) begin
      write_t w;
      w = write_plan.pop_front();
      aw_taken = 1'b1;
      aw_sent.push_back(w);
      aw_expect.push_back(w);
      b_owner.push_back(w);
      if (!w.cpl) begin
        result_open[w.slot]++;
      end
      last_activity = at;
    end
    if (wr_w_valid && wr_w_ready) begin
      w_taken = 1'b1;
      w_expect.push_back(wr_w);
      w_beat++;
      if (wr_w.last) begin
        void'(aw_sent.pop_front());
        w_beat = 0;
      end
    end
    if (mem_req.aw_valid && mem_rsp.aw_ready) begin
      if (aw_expect.size() == 0) begin
        report("AW with no write burst taken");
      end else begin
        write_t w;
        w = aw_expect.pop_front();
        check(
            mem_req.aw.id == WriteId && mem_req.aw.addr == w.addr
              && int'(mem_req.aw.len) + 1 == int'(w.beats) && mem_req.aw.size == 3'd5
              && mem_req.aw.burst == 2'b01,
            $sformatf(
            "AW at %h, %0d beats, expected %h, %0d beats",
            mem_req.aw.addr,
            mem_req.aw.len + 1,
            w.addr,
            w.beats
            ));
        check(int'(mem_req.aw.addr[11:0]) + 32 * w.beats <= 4096, $sformatf(
              "AW at %h, %0d beats, crosses a 4 KB page", mem_req.aw.addr, w.beats));
      end
      mem_aw_count++;
    end
    if (mem_req.w_valid && mem_rsp.w_ready) begin
      if (w_expect.size() == 0) begin
        report("W beat with none taken");
      end else begin
        pq_wr_beat_t want;
        want = w_expect.pop_front();
        check(
            mem_req.w.data == want.data && mem_req.w.strb == want.strb
              && mem_req.w.last == want.last,
            "W beat passed on wrong");
        if (want.last) begin
          mem_w_bursts++;
        end
      end
    end
    while (b_scheduled < mem_aw_count && b_scheduled < mem_w_bursts) begin
      b_due.push_back(at + int'(rand_range(10, 60)));
      b_resp_q.push_back(chance(knobs.err_per_100k != 0 ? 10 : 0) ? RespSlvErr : RespOkay);
      b_scheduled++;
    end
    if (mem_rsp.b_valid && mem_req.b_ready) begin
      void'(b_due.pop_front());
      b_err_expect.push_back(b_resp_q.pop_front() != RespOkay);
      b_drv = 1'b0;
    end
    if (wr_b_valid) begin
      if (b_owner.size() == 0) begin
        report("write response with no burst");
      end else begin
        write_t owner;
        owner = b_owner.pop_front();
        check(
            b_err_expect.size() != 0 && wr_b.slot == owner.slot && wr_b.cpl == owner.cpl
              && wr_b.err == b_err_expect[0],
            $sformatf(
            "write response tagged slot %0d cpl %0d err %0d, expected %0d %0d",
            wr_b.slot,
            wr_b.cpl,
            wr_b.err,
            owner.slot,
            owner.cpl
            ));
        void'(b_err_expect.pop_front());
        if (!owner.cpl) begin
          result_open[owner.slot]--;
        end
        stat_writes++;
      end
    end
  endfunction

  // Drive the next cycle between the edges
  always @(negedge clk) begin
    drive();
  end

  function automatic void drive();
    if (!rst_n) begin
      job_valid       = 1'b0;
      abort           = 1'b0;
      slot_free_valid = 1'b0;
      lut_in_ready    = 1'b0;
      lut_done        = 1'b0;
      credit_return   = '0;
      desc_ar_valid   = 1'b0;
      id_ar_valid     = 1'b0;
      wr_aw_valid     = 1'b0;
      wr_w_valid      = 1'b0;
      mem_rsp         = '0;
      return;
    end

    // Control unit model
    abort = abort_request;
    if (abort_request) begin
      abort_request = 1'b0;
      for (int unsigned index = offer_next; index < jobs.size(); index++) begin
        jobs[index].job.status.aborted = 1'b1;
      end
    end
    if (job_taken) begin
      job_taken = 1'b0;
      job_valid = 1'b0;
    end
    if (job_valid) begin
      job = jobs[offer_next].job;
    end else if (offer_wait != 0) begin
      offer_wait--;
    end else if (offer_next < jobs.size()) begin
      job_valid = 1'b1;
      job = jobs[offer_next].job;
    end

    // Builder model
    lut_in_ready = !knobs.lut_hold && chance(knobs.lut_ready_pct);
    lut_done = lut_pending && edge_count >= lut_done_due;

    // Candidate queue model, at most two returns per queue and cycle
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      int unsigned count;
      count = 0;
      while (count < 2 && credit_due[queue].size() != 0 && credit_due[queue][0] >= 0
             && credit_due[queue][0] <= edge_count) begin
        void'(credit_due[queue].pop_front());
        count++;
      end
      credit_return[queue] = 2'(count);
    end

    // Output unit model frees slots in ring order
    slot_free_valid = 1'b0;
    if (free_due.size() != 0 && free_due[0] <= edge_count) begin
      slot_free_valid = 1'b1;
      slot_free = SlotWidth'(jobs[free_job[0]].slot);
      jobs[free_job[0]].freed = 1'b1;
      void'(free_due.pop_front());
      void'(free_job.pop_front());
    end

    drive_memory();
    drive_side();
  endfunction

  // Memory model: random acceptance, latency, reordering across IDs and gaps
  function automatic void drive_memory();
    int unsigned ready_ids[$];
    mem_rsp.ar_ready = chance(knobs.ar_ready_pct);
    mem_rsp.aw_ready = chance(70);
    mem_rsp.w_ready = chance(70);

    mem_rsp.r_valid = 1'b0;
    r_drv = 1'b0;
    if (mem_req.r_ready && !chance(knobs.r_gap_pct)) begin
      for (int unsigned id = 0; id < 16; id++) begin
        if (rd_queue[id].size() != 0 && rd_queue[id][0].due <= edge_count) begin
          ready_ids.push_back(id);
        end
      end
      if (ready_ids.size() != 0) begin
        int unsigned id;
        mem_read_t record;
        logic [1:0] resp;
        id = ready_ids[rand_range(0, ready_ids.size()-1)];
        record = rd_queue[id][0];
        resp = RespOkay;
        if (record.job >= 0) begin
          tb_job       j;
          int unsigned index;
          j = jobs[record.job];
          index = record.first + record.sent;
          if (id == SegId && j.seg_err_plan.exists(index)) begin
            resp = j.seg_err_plan[index];
          end else if (id != SegId && j.data_err_plan.exists(index)) begin
            resp = j.data_err_plan[index];
          end
        end
        if (resp == RespOkay && $urandom_range(99_999, 0) < knobs.err_per_100k) begin
          resp = chance(50) ? RespSlvErr : RespDecErr;
        end
        mem_rsp.r_valid = 1'b1;
        mem_rsp.r.id    = IdWidth'(id);
        mem_rsp.r.data  = mem_word(record.addr + addr_t'(32 * record.sent));
        mem_rsp.r.resp  = resp;
        mem_rsp.r.last  = record.sent + 1 == record.beats;
        r_drv = 1'b1;
        r_drv_id = IdWidth'(id);
        r_drv_resp = resp;
      end
    end

    // Write responses in order, after their data
    if (!b_drv) begin
      mem_rsp.b_valid = 1'b0;
      if (b_due.size() != 0 && b_due[0] <= edge_count) begin
        mem_rsp.b_valid = 1'b1;
        mem_rsp.b.id    = WriteId;
        mem_rsp.b.resp  = b_resp_q[0];
        b_drv = 1'b1;
      end
    end
  endfunction

  // Descriptor, identifier and write traffic of the other units' models
  function automatic void drive_side();
    if (desc_taken) begin
      desc_taken = 1'b0;
      desc_ar_valid = 1'b0;
    end
    if (id_taken) begin
      id_taken = 1'b0;
      id_ar_valid = 1'b0;
    end
    if (knobs.background && !desc_ar_valid && chance(1)) begin
      int unsigned beats;
      beats = rand_range(1, 8);
      desc_ar_valid = 1'b1;
      desc_ar.id = DescId;
      desc_ar.addr = place(32 * beats, 1'b0);
      desc_ar.len = 8'(beats - 1);
      if (int'(desc_ar.addr[11:0]) + 32 * beats > 4096) begin
        desc_ar.len = 8'((4096 - int'(desc_ar.addr[11:0])) / 32 - 1);
      end
    end
    if (knobs.background && !id_ar_valid && chance(3)) begin
      id_ar_valid = 1'b1;
      id_ar.id = IdReadFirst + IdWidth'(id_next % IdReadIds);
      id_ar.addr = place(32, 1'b0);
      id_ar.len = '0;
    end

    // Result bursts, then a completion once a slot's results are answered
    if (aw_taken) begin
      aw_taken = 1'b0;
      wr_aw_valid = 1'b0;
    end
    if (knobs.background && !wr_aw_valid && write_plan.size() == 0 && chance(2)) begin
      write_t w;
      w.slot  = SlotWidth'($urandom_range(Slots - 1, 0));
      w.cpl   = result_open[w.slot] == 0 && chance(40);
      w.beats = w.cpl ? 1 : rand_range(1, 16);
      w.addr  = place(32 * w.beats, 1'b0);
      if (int'(w.addr[11:0]) + 32 * w.beats > 4096) begin
        w.beats = (4096 - int'(w.addr[11:0])) / 32;
      end
      write_plan.push_back(w);
    end
    if (!wr_aw_valid && write_plan.size() != 0
        && !(write_plan[0].cpl && result_open[write_plan[0].slot] != 0)) begin
      wr_aw_valid = 1'b1;
      wr_aw.addr  = write_plan[0].addr;
      wr_aw.len   = 8'(write_plan[0].beats - 1);
      wr_aw.slot  = write_plan[0].slot;
      wr_aw.cpl   = write_plan[0].cpl;
    end
    if (w_taken) begin
      w_taken = 1'b0;
      wr_w_valid = 1'b0;
    end
    if (!wr_w_valid && aw_sent.size() != 0) begin
      wr_w_valid = 1'b1;
      wr_w.data  = mem_word(aw_sent[0].addr + addr_t'(32 * w_beat));
      wr_w.strb  = 32'(mem_word(aw_sent[0].addr));
      wr_w.last  = w_beat + 1 == aw_sent[0].beats;
    end
  endfunction

  // Report progress and stop a hung run
  always @(posedge clk) begin
    if (rst_n && edge_count % ReportInterval == 0 && edge_count != 0) begin
      $display(
          "[tb_pq_reader] edge %0d: case %s, %0d of %0d jobs ended, %0d beats released, %0d checks, %0d errors",
          edge_count, case_name, rel_ptr, jobs.size(), stat_beats, checks, errors);
    end
    if (rst_n && edge_count - last_activity > int'(IdleLimit)) begin
      report($sformatf("watchdog: no handshake for %0d cycles", IdleLimit));
      finish_run();
    end
    if (errors > ErrorLimit) begin
      $display("[tb_pq_reader] stopping after %0d errors", errors);
      finish_run();
    end
  end

  // Forget every transaction, as a reset of the block does
  function automatic void clear_state();
    jobs.delete();
    offer_next = 0;
    offer_wait = 0;
    seg_ptr = 0;
    data_ptr = 0;
    rel_ptr = 0;
    foreach (slot_job[slot]) slot_job[slot] = -1;
    data_ar_count = 0;
    for (int unsigned id = 0; id < 16; id++) begin
      rd_queue[id].delete();
    end
    abort_edges.delete();
    abort_request = 1'b0;
    r_drv = 1'b0;
    lut_pending = 1'b0;
    lut_done_edge = -100;
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      credit_avail[queue] = QueueDepth;
      credit_lag[queue]   = 0;
      credit_due[queue].delete();
    end
    free_due.delete();
    free_job.delete();
    desc_expect.delete();
    id_expect.delete();
    id_next = 0;
    write_plan.delete();
    aw_sent.delete();
    w_beat = 0;
    foreach (result_open[slot]) result_open[slot] = 0;
    b_resp_q.delete();
    b_err_expect.delete();
    b_owner.delete();
    b_due.delete();
    aw_expect.delete();
    w_expect.delete();
    mem_aw_count = 0;
    mem_w_bursts = 0;
    b_scheduled = 0;
    b_drv = 1'b0;
    job_taken = 1'b0;
    desc_taken = 1'b0;
    id_taken = 1'b0;
    aw_taken = 1'b0;
    w_taken = 1'b0;
    last_activity = edge_count;
  endfunction

  function automatic void default_knobs();
    knobs = '{
        lat_min: 150,
        lat_max: 300,
        ar_ready_pct: 80,
        r_gap_pct: 10,
        lut_ready_pct: 90,
        lut_done_min: 8,
        lut_done_max: 21,
        credit_min: 1,
        credit_max: 30,
        credit_hold: 1'b0,
        free_min: 5,
        free_max: 60,
        err_per_100k: 0,
        offer_gap_max: 20,
        background: 1'b1,
        rate_check: 1'b0,
        lut_hold: 1'b0,
        dim_mask: 3'b111,
        sub_mask: 3'b111,
        segs_min: 1,
        segs_max: 8,
        items_max: 200,
        empty_pct: 15,
        invalid_pct: 5,
        cross_pct: 30
    };
  endfunction

  function automatic void clear_stats();
    stat_beats = 0;
    stat_bubble_jobs = 0;
    stat_tokens = 0;
    stat_gaps = 0;
    stat_owed = 0;
    stat_err_beats = 0;
    stat_code_stalls = 0;
    stat_side_reads = 0;
    stat_writes = 0;
    stat_max_reserved = 0;
    stat_after_mark = 0;
    stat_gate_waits = 0;
  endfunction

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_state();

    // Release between the edges so that the next edge is the first one out of reset
    @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  int unsigned case_errors;
  int unsigned case_checks;
  int          case_start;

  task automatic start_case(input string name);
    case_name   = name;
    case_errors = errors;
    case_checks = checks;
    case_start  = edge_count;
    default_knobs();
    clear_stats();
    $display("[tb_pq_reader] case %s", name);
  endtask

  function automatic bit all_done();
    if (offer_next != jobs.size() || rel_ptr != jobs.size() || free_due.size() != 0) begin
      return 1'b0;
    end
    for (int unsigned id = 0; id < 16; id++) begin
      if (rd_queue[id].size() != 0) return 1'b0;
    end
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      if (credit_due[queue].size() != 0) return 1'b0;
    end
    return write_plan.size() == 0 && aw_sent.size() == 0 && b_owner.size() == 0
           && w_expect.size() == 0 && aw_expect.size() == 0
           && desc_expect.size() == 0 && id_expect.size() == 0 && !desc_ar_valid && !id_ar_valid
           && !lut_pending;
  endfunction

  // Wait for every job to end and every slot to be freed, then check the unit is idle
  task automatic wait_done();
    int waited;
    knobs.credit_hold = 1'b0;
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      foreach (credit_due[queue][index]) begin
        if (credit_due[queue][index] < 0) credit_due[queue][index] = edge_count;
      end
    end
    waited = 0;
    while (!all_done()) begin
      @(negedge clk);
      waited++;
      if (waited == 2000) begin
        knobs.background = 1'b0;
      end
      if (waited > int'(CaseLimit)) begin
        report(
            $sformatf(
            "case did not end: %0d of %0d jobs offered, %0d ended", offer_next, jobs.size(), rel_ptr
            ));
        break;
      end
    end
    knobs.background = 1'b0;
    repeat (20) @(negedge clk);
    check(all_done(), "traffic after the case ended");

    // The unit is back to its reset state
    check(
        u_reader.busy_q == '0 && u_reader.u_seg.jobs_q == '0 && u_reader.u_issue.jobs_q == '0
          && u_reader.u_seg.free_q == 6'(32) && u_reader.u_release.free_beats_q == 10'(BufBeats)
          && u_reader.u_release.free_tags_q == 8'(128)
          && u_reader.u_release.free_entries_q == 8'(128) && !u_reader.u_release.gate_q,
        "reader not idle after its jobs ended");
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      check(u_reader.u_release.credits_q[queue] == 6'(QueueDepth), $sformatf(
            "queue %0d credits not all returned", queue));
    end
  endtask

  task automatic end_case();
    wait_done();
    $display(
        "[tb_pq_reader] %s: %0d jobs, %0d beats and %0d end tokens released, %0d failed jobs, %0d error beats, %0d side reads, %0d writes, peak %0d beats reserved, at most %0d reads after a mark, %0d cycles",
        case_name, jobs.size(), stat_beats, stat_tokens, stat_bubble_jobs, stat_err_beats,
        stat_side_reads, stat_writes, stat_max_reserved, stat_after_mark, edge_count - case_start);
    if (knobs.rate_check || stat_owed != 0) begin
      $display("[tb_pq_reader] %s: %0d cycles owed a release, %0d without one", case_name,
               stat_owed, stat_gaps);
    end
    if (errors == case_errors) begin
      passed++;
      $display("[tb_pq_reader] %s: passed, %0d checks", case_name, checks - case_checks);
    end else begin
      failed++;
      $display("[tb_pq_reader] %s: FAILED, %0d errors", case_name, errors - case_errors);
    end
    jobs.delete();
    offer_next = 0;
    seg_ptr = 0;
    data_ptr = 0;
    rel_ptr = 0;
    abort_edges.delete();
  endtask

  function automatic void finish_run();
    $display("[tb_pq_reader] %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", passed, failed + (errors != 0 && failed == 0));
    if (errors != 0) begin
      $fatal(1, "[tb_pq_reader] %0d errors", errors);
    end
    $finish;
  endfunction

  // Wait for a bench condition, or fail the case after a limit
  task automatic wait_for(input string what, input int unsigned limit, ref bit condition);
    int unsigned waited;
    waited = 0;
    while (!condition && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(condition, $sformatf("%s did not happen within %0d cycles", what, limit));
  endtask

  // Job of a given shape and segment list
  function automatic tb_job shaped_job(input int unsigned dim, input int unsigned m,
                                       input int unsigned segs, input int unsigned items);
    tb_job j;
    int    saved_invalid;
    saved_invalid = knobs.invalid_pct;
    knobs.invalid_pct = 0;
    j = make_job();
    knobs.invalid_pct = saved_invalid;
    j.dim = dim;
    j.m = m;
    j.segs = segs;
    j.code_addr = new[segs];
    j.count = new[segs];
    j.id_array = new[segs];
    j.id_base = new[segs];
    j.id_addr = new[segs];
    for (int unsigned seg = 0; seg < segs; seg++) begin
      j.count[seg] = items;
      j.id_array[seg] = $urandom_range(1, 0);
      j.id_base[seg] = $urandom();
      j.id_addr[seg] = {$urandom(), $urandom()};
    end
    return j;
  endfunction

  // Index of a job's first code beat
  function automatic int unsigned first_code(input tb_job j);
    return j.dim / 16 + 16 * j.dim;
  endfunction

  bit cond;

  // Cases
  task automatic case_smoke();
    start_case("smoke");
    knobs.dim_mask = 3'b001;
    knobs.invalid_pct = 0;
    knobs.background = 1'b0;
    add_jobs(6);
    end_case();
  endtask

  task automatic case_shapes();
    start_case("shapes");
    knobs.cross_pct = 50;
    for (int unsigned dim = 64; dim <= 256; dim *= 2) begin
      for (int unsigned m = 8; m <= 32; m *= 2) begin
        for (int unsigned metric = 0; metric < 2; metric++) begin
          tb_job j;
          j = shaped_job(dim, m, rand_range(1, 4), rand_range(1, 120));
          j.job.shape.metric = pq_metric_e'(metric);
          void'(add_job(j));
        end
      end
    end
    end_case();
  endtask

  task automatic case_empty_invalid();
    tb_job j;
    start_case("empty and invalid jobs");
    knobs.dim_mask = 3'b001;
    void'(add_job(shaped_job(64, 8, 3, 90)));
    void'(add_job(shaped_job(64, 16, 1, 0)));
    void'(add_job(shaped_job(64, 32, 64, 0)));
    j = make_job();
    j.job.status = '0;
    j.job.status.invalid_desc = 1'b1;
    void'(add_job(j));
    void'(add_job(shaped_job(64, 8, 5, 40)));
    j = make_job();
    j.job.status = '0;
    j.job.status.desc_read_err = 1'b1;
    void'(add_job(j));
    j = make_job();
    j.job.status = '0;
    j.job.status.aborted = 1'b1;
    void'(add_job(j));
    j = shaped_job(64, 16, 6, 0);
    j.count[5] = 7;
    void'(add_job(j));
    j = shaped_job(128, 8, 6, 0);
    j.count[0] = 33;
    void'(add_job(j));
    void'(add_job(shaped_job(64, 32, 2, 50)));
    end_case();
  endtask

  task automatic case_lut_done_late();
    start_case("lut_done late");
    knobs.dim_mask = 3'b001;
    knobs.lut_done_min = 300;
    knobs.lut_done_max = 800;
    add_jobs(6);
    wait_done();
    check(stat_gate_waits > 1000, $sformatf(
          "code beats waited for lut_done in only %0d cycles", stat_gate_waits));
    end_case();
  endtask

  // Credits held back: code beats stop once the queues are full and go on when they drain
  task automatic case_credits_late(input int unsigned m);
    tb_job j;
    int    held;
    start_case($sformatf("credits late, M = %0d", m));
    knobs.background = 1'b0;
    knobs.credit_hold = 1'b1;
    j = add_job(shaped_job(64, m, 2, 100 * 32 / m));
    void'(add_job(shaped_job(64, m, 1, 20 * 32 / m)));
    cond = 1'b0;
    fork
      begin
        while (!(j.taken && j.beats[first_code(j)+60].arrived >= 0)) @(negedge clk);
        cond = 1'b1;
      end
    join_none
    wait_for("code data arrival", 50_000, cond);
    repeat (2000) @(negedge clk);
    held = int'(j.rel_next) - int'(first_code(j));
    check(held == int'(QueueDepth), $sformatf(
          "%0d code beats released while the queues held their entries, expected %0d",
          held,
          QueueDepth
          ));
    stat_code_stalls = 2000;
    end_case();
  endtask

  task automatic case_free_late();
    start_case("slot_free late");
    knobs.dim_mask = 3'b001;
    knobs.free_min = 2000;
    knobs.free_max = 4000;
    knobs.segs_max = 3;
    knobs.items_max = 40;
    knobs.invalid_pct = 20;
    add_jobs(10);
    end_case();
  endtask

  // Failed reads of every kind and place, each job followed by one that is checked
  task automatic case_read_errors();
    tb_job j;
    start_case("read errors");
    knobs.background = 1'b0;
    knobs.offer_gap_max = 0;

    j = add_job(shaped_job(64, 8, 3, 60));
    j.seg_err_plan[0] = RespSlvErr;
    void'(add_job(shaped_job(64, 16, 2, 30)));

    j = shaped_job(64, 32, 40, 3);
    knobs.cross_pct = 100;
    void'(add_job(j));
    knobs.cross_pct = 30;
    j.seg_err_plan[39] = RespDecErr;
    void'(add_job(shaped_job(64, 8, 2, 30)));

    j = add_job(shaped_job(64, 8, 2, 60));
    j.data_err_plan[0] = RespSlvErr;
    void'(add_job(shaped_job(64, 8, 2, 30)));

    j = add_job(shaped_job(128, 16, 2, 60));
    j.data_err_plan[7] = RespDecErr;
    void'(add_job(shaped_job(64, 32, 2, 30)));

    j = add_job(shaped_job(64, 8, 2, 60));
    j.data_err_plan[4] = RespSlvErr;
    void'(add_job(shaped_job(64, 8, 1, 30)));

    j = add_job(shaped_job(64, 16, 2, 60));
    j.data_err_plan[4+517] = RespDecErr;
    void'(add_job(shaped_job(64, 8, 1, 30)));

    j = add_job(shaped_job(64, 8, 2, 60));
    j.data_err_plan[first_code(j)-1] = RespSlvErr;
    void'(add_job(shaped_job(64, 8, 1, 30)));

    j = add_job(shaped_job(64, 8, 3, 100));
    j.data_err_plan[first_code(j)] = RespSlvErr;
    void'(add_job(shaped_job(64, 16, 2, 30)));

    j = add_job(shaped_job(64, 8, 3, 100));
    j.data_err_plan[first_code(j)+40] = RespDecErr;
    void'(add_job(shaped_job(64, 32, 2, 30)));

    j = add_job(shaped_job(64, 8, 3, 100));
    j.data_err_plan[j.beats.size()-1] = RespSlvErr;
    void'(add_job(shaped_job(64, 8, 2, 30)));

    j = add_job(shaped_job(64, 8, 3, 100));
    j.data_err_plan[first_code(j)+10] = RespSlvErr;
    j.data_err_plan[first_code(j)+11] = RespDecErr;
    j.data_err_plan[2] = RespDecErr;
    void'(add_job(shaped_job(64, 8, 2, 30)));
    end_case();
  endtask

  task automatic case_random_errors();
    start_case("random errors");
    knobs.dim_mask = 3'b011;
    knobs.err_per_100k = 40;
    knobs.segs_max = 12;
    add_jobs(16);
    end_case();
  endtask

  // Abort at a point of one job's life, then run clean jobs
  task automatic abort_when(input string where, input tb_job j, ref bit condition);
    wait_for(where, 100_000, condition);
    @(negedge clk);
    abort_request = 1'b1;
    repeat (5) @(negedge clk);
    void'(add_job(shaped_job(64, 16, 2, 40)));
    void'(add_job(shaped_job(64, 8, 1, 30)));
    wait_done();
    check(j.token_seen && j.token_status.aborted && j.job.status == '0, $sformatf(
          "job %0d was not aborted at its %s", j.number, where));
    check(jobs[jobs.size()-1].token_seen && jobs[jobs.size()-1].token_status == '0,
          "job after the abort did not complete cleanly");
  endtask

  task automatic case_abort_seg();
    tb_job j;
    start_case("abort during segment fetch");
    knobs.background = 1'b0;
    j = add_job(shaped_job(64, 8, 40, 20));
    cond = 1'b0;
    fork
      begin
        while (!(j.seg_read_next != 0 && j.seg_beats_done == 0)) @(negedge clk);
        cond = 1'b1;
      end
    join_none
    abort_when("segment read issued", j, cond);
    end_case();
  endtask

  task automatic case_abort_query();
    tb_job j;
    start_case("abort during query");
    knobs.background = 1'b0;
    j = add_job(shaped_job(128, 8, 2, 40));
    cond = 1'b0;
    fork
      begin
        while (!(j.beats.size() != 0 && j.beats[0].arrived >= 0)) @(negedge clk);
        cond = 1'b1;
      end
    join_none
    abort_when("query beat arrival", j, cond);
    end_case();
  endtask

  task automatic case_abort_codebook();
    tb_job j;
    start_case("abort during codebook");
    knobs.background = 1'b0;
    j = add_job(shaped_job(64, 16, 2, 40));
    void'(add_job(shaped_job(64, 8, 2, 40)));
    cond = 1'b0;
    fork
      begin
        while (!(j.rel_next >= 104)) @(negedge clk);
        cond = 1'b1;
      end
    join_none
    abort_when("codebook release", j, cond);
    end_case();
  endtask

  task automatic case_abort_gate();
    tb_job j;
    start_case("abort while waiting for lut_done");
    knobs.background = 1'b0;
    knobs.lut_done_min = 400;
    knobs.lut_done_max = 400;
    j = add_job(shaped_job(64, 32, 2, 40));
    cond = 1'b0;
    fork
      begin
        while (!lut_pending) @(negedge clk);
        repeat (50) @(negedge clk);
        cond = 1'b1;
      end
    join_none
    abort_when("codebook's last beat", j, cond);
    end_case();
  endtask

  task automatic case_abort_codes();
    tb_job j;
    start_case("abort during codes");
    knobs.background = 1'b0;
    j = add_job(shaped_job(64, 8, 4, 200));
    void'(add_job(shaped_job(64, 16, 2, 40)));
    cond = 1'b0;
    fork
      begin
        while (!(j.rel_next >= first_code(j) + 20)) @(negedge clk);
        cond = 1'b1;
      end
    join_none
    abort_when("code release", j, cond);
    end_case();
  endtask

  // Four held jobs, the oldest past its end token, and one waiting at the queue
  task automatic case_abort_held();
    tb_job j;
    start_case("abort with every slot held");
    knobs.background = 1'b0;
    knobs.free_min   = 3000;
    knobs.free_max   = 3000;
    void'(add_job(shaped_job(64, 8, 1, 10)));
    j = add_job(shaped_job(64, 16, 2, 40));
    void'(add_job(shaped_job(64, 32, 2, 40)));
    void'(add_job(shaped_job(64, 8, 2, 40)));
    void'(add_job(shaped_job(64, 8, 2, 40)));
    cond = 1'b0;
    fork
      begin
        while (!(jobs[0].token_seen && j.rel_next >= 300)) @(negedge clk);
        cond = 1'b1;
      end
    join_none
    abort_when("second job's codebook", j, cond);
    check(
        jobs[0].token_status == '0 && jobs[2].token_status.aborted && jobs[3].token_status.aborted,
        "abort reached a job past its end token or missed a held one");
    check(jobs[4].job.status.aborted, "job waiting at the queue was not marked aborted");
    end_case();
  endtask

  // Buffer filled while the builder stalls, then release at one beat per cycle
  task automatic case_release_rate();
    start_case("release rate");
    knobs.background = 1'b0;
    knobs.lut_hold = 1'b1;
    knobs.r_gap_pct = 0;
    knobs.credit_min = 0;
    knobs.credit_max = 0;
    knobs.lut_done_min = 12;
    knobs.lut_done_max = 12;
    knobs.offer_gap_max = 0;
    void'(add_job(shaped_job(64, 8, 4, 160)));
    void'(add_job(shaped_job(64, 16, 3, 100)));
    void'(add_job(shaped_job(64, 32, 2, 150)));
    repeat (3000) @(negedge clk);
    check(stat_max_reserved >= BufBeats - 16, $sformatf(
          "only %0d beats reserved while the builder stalled", stat_max_reserved));
    knobs.lut_hold = 1'b0;
    knobs.lut_ready_pct = 100;
    knobs.rate_check = 1'b1;
    wait_done();
    check(stat_owed > 2000, $sformatf("only %0d cycles owed a release", stat_owed));
    end_case();
  endtask

  // Many small and empty segments, one-beat bursts and page splits
  task automatic case_many_segments();
    start_case("many segments");
    knobs.dim_mask = 3'b001;
    knobs.segs_min = 48;
    knobs.segs_max = 64;
    knobs.items_max = 12;
    knobs.empty_pct = 40;
    knobs.cross_pct = 60;
    knobs.invalid_pct = 0;
    add_jobs(6);
    end_case();
  endtask

  // Reset with reads outstanding, then a job in the first cycle out of reset
  task automatic case_reset();
    int unsigned taken_at;
    start_case("reset in mid-traffic");
    knobs.dim_mask = 3'b001;
    add_jobs(4);
    repeat (rand_range(1500, 2500)) @(negedge clk);
    check(rd_queue[0].size() + rd_queue[1].size() + rd_queue[9].size() != 0 || stat_beats != 0,
          "no traffic when the reset came");
    apply_reset(5);
    void'(add_job(shaped_job(64, 16, 2, 40)));
    void'(add_job(shaped_job(64, 8, 1, 20)));
    taken_at = 0;
    @(negedge clk);
    while (!jobs[0].taken && taken_at < 10) begin
      @(negedge clk);
      taken_at++;
    end
    check(jobs[0].taken && taken_at <= 2, $sformatf(
          "first job after reset taken %0d cycles late", taken_at));
    end_case();
  endtask

  task automatic case_random();
    start_case("random");
    knobs.err_per_100k = 10;
    knobs.segs_max = 10;
    knobs.free_max = 300;
    add_jobs(12);
    repeat (rand_range(3000, 6000)) @(negedge clk);
    abort_request = 1'b1;
    @(negedge clk);
    add_jobs(12);
    end_case();
  endtask

  initial begin
    default_knobs();
    clear_state();
    clear_stats();
    heap = 48'h0000_1000_0000;
    job_valid = 1'b0;
    abort = 1'b0;
    lut_in_ready = 1'b0;
    lut_done = 1'b0;
    slot_free_valid = 1'b0;
    credit_return = '0;
    desc_ar_valid = 1'b0;
    id_ar_valid = 1'b0;
    wr_aw_valid = 1'b0;
    wr_w_valid = 1'b0;
    mem_rsp = '0;
    #1 rst_n = 1'b0;
    apply_reset(4);

    case_smoke();
    case_shapes();
    case_empty_invalid();
    case_lut_done_late();
    case_credits_late(8);
    case_credits_late(16);
    case_credits_late(32);
    case_free_late();
    case_read_errors();
    case_random_errors();
    case_abort_seg();
    case_abort_query();
    case_abort_codebook();
    case_abort_gate();
    case_abort_codes();
    case_abort_held();
    case_release_rate();
    case_many_segments();
    case_reset();
    case_random();
    finish_run();
  end

endmodule
