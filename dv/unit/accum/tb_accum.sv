// Accumulator array unit test

module tb_accum;
  import ion_pkg::*;
  import ion_fp_dpi_pkg::*;
  import ion_q8_dpi_pkg::*;

`ifdef ION_BUILD_Q
  localparam ion_cfg_t DutCfg = IonCfgQ;
`else
  localparam ion_cfg_t DutCfg = IonCfgS;
`endif

  localparam int unsigned PairCount = Partials * MaxRowBeats * Lanes;
  localparam int unsigned ElementWidth = 16;
  localparam int unsigned ValueWidth = 32;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned ProgressLimit = 20_000;
  localparam logic [15:0] Bf16PlusInf = 16'h7F80;
  localparam logic [15:0] Bf16MinusInf = 16'hFF80;
  localparam logic [31:0] Fp32PlusInf = 32'h7F80_0000;
  localparam logic [31:0] Fp32MinusInf = 32'hFF80_0000;

  typedef enum int {
    FlavorNormal,
    FlavorCancel,
    FlavorOverflow,
    FlavorLoneInf,
    FlavorNan,
    FlavorOppositeInf,
    FlavorWide,
    FlavorTiny,
    FlavorZeros,
    FlavorLowRange,
    FlavorSignedZero,
    FlavorNegativeComp
  } flavor_e;

  // Row formats of a bag
  // A mixed bag draws the format and the mode of each row, which the unit
  // accepts although the streamer gives every row of a bag the same.
  typedef enum int {
    FormatBf16,
    FormatQ8,
    FormatMixed
  } format_e;

  // Order of the groups of a Q8 row
  typedef enum int {
    OrderDequant,
    OrderDescending,
    OrderShuffled
  } order_e;

  // Rows that the streamer rejects and never releases
  typedef enum int {
    SkipNone,
    SkipRandom,
    SkipToPartialZero
  } skip_e;

  // Expected result of one bag or job end
  class bag_record;
    string             name;
    bit                job_end;
    int unsigned       job;
    int unsigned       bag;
    ion_mode_e         mode;
    int unsigned       dim;
    int unsigned       rows;
    bit                discard;
    ion_status_t       status;
    logic        [7:0] used;
    bit                check_data;
    int unsigned       pair_sum   [PairCount];
    int unsigned       pair_comp  [PairCount];
  endclass

  // One beat or token to release
  typedef struct {
    ion_grp_t grp;
    bit       mid_bag;
  } beat_t;

  // Responder read of one pair word
  typedef struct {
    int unsigned partial;
    int unsigned beat;
  } read_t;

  // Pending bank free
  typedef struct {
    logic            bank;
    longint unsigned due;
  } free_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic                         grp_valid;
  logic                         grp_ready;
  ion_grp_t                     grp;
  logic                         bag_valid;
  logic                         bag_ready;
  ion_bag_t                     bag;
  logic                         bank_free;
  logic                         bank_free_id;
  logic                         mrg_rd_en;
  logic                         mrg_rd_bank;
  logic     [BankAddrWidth-1:0] mrg_rd_addr;
  logic     [BankWordWidth-1:0] mrg_rd_data;

  ion_accum #(
      .Cfg(DutCfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .grp_valid_i   (grp_valid),
      .grp_ready_o   (grp_ready),
      .grp_i         (grp),
      .bag_valid_o   (bag_valid),
      .bag_ready_i   (bag_ready),
      .bag_o         (bag),
      .bank_free_i   (bank_free),
      .bank_free_id_i(bank_free_id),
      .mrg_rd_en_i   (mrg_rd_en),
      .mrg_rd_bank_i (mrg_rd_bank),
      .mrg_rd_addr_i (mrg_rd_addr),
      .mrg_rd_data_o (mrg_rd_data)
  );

  // Test state
  beat_t           beats          [$];
  bag_record       expected       [$];
  free_t           frees          [$];
  longint unsigned cycle;
  int unsigned     bags_passed;
  int unsigned     bags_failed;
  int unsigned     errors;
  int unsigned     pairs_checked;
  int unsigned     beats_sent;
  int unsigned     mid_bag_stalls;
  int unsigned     bank_waits;
  int unsigned     hazard_waits;
  int unsigned     next_bank;
  int unsigned     next_job;

  // Pacing of the current phase, in percent
  int unsigned     gap_rate;
  int unsigned     ready_rate;
  int unsigned     read_gap_rate;
  int unsigned     free_delay_max;

  task automatic report(input string what);
    errors++;
    if (errors <= MaxReports) begin
      $error("[tb_accum] cycle %0d: %s", cycle, what);
    end
    if (errors > ErrorLimit) begin
      $display("%0d passed, %0d failed", bags_passed, bags_failed + 1);
      $fatal(1, "[tb_accum] stopping after %0d errors", errors);
    end
  endtask

  // Draw bfloat16 values
  function automatic logic [15:0] bf16(input bit sign, input int unsigned exponent,
                                       input int unsigned mantissa);
    return {sign, 8'(exponent), 7'(mantissa)};
  endfunction

  function automatic logic [15:0] random_normal(input int unsigned low, input int unsigned high);
    return bf16(1'($urandom_range(1)), $urandom_range(high, low), $urandom_range(127));
  endfunction

  function automatic logic [15:0] random_nan();
    return {1'($urandom_range(1)), 8'hFF, 7'($urandom_range(127, 1))};
  endfunction

  function automatic logic [15:0] random_wide();
    logic [15:0] value;
    value = 16'($urandom);
    // Keep NaN and infinity to about one value in a thousand
    if (value[14:7] == 8'hFF && $urandom_range(3) != 0) begin
      value[14:7] = 8'hFE;
    end
    return value;
  endfunction

  // Element e of row i of a bag of the given flavor
  function automatic logic [15:0] element(
      input flavor_e flavor, input int unsigned row, input int unsigned index,
      input int unsigned rows, input int unsigned special_row, input int unsigned special_index);
    logic [15:0] value;
    value = random_normal(117, 137);
    case (flavor)
      FlavorCancel: begin
        // Rows i and i + 8 carry large values of opposite sign
        if (row % 3 != 2) begin
          value = bf16(1'((row / Partials) % 2), 127 + 60 - (index % 5), (index * 37) % 128);
        end else begin
          value = random_normal(100, 127);
        end
      end
      FlavorOverflow: begin
        value = bf16(1'((index / 3) % 2), 254, $urandom_range(127, 96));
      end
      FlavorLoneInf: begin
        if (row == special_row && (index % 7) == special_index % 7) begin
          value = (index % 2 == 0) ? Bf16PlusInf : Bf16MinusInf;
        end
      end
      FlavorNan: begin
        if (row == special_row && index == special_index) begin
          value = random_nan();
        end
      end
      FlavorOppositeInf: begin
        if (row == special_row && index % 3 == 0) begin
          value = Bf16PlusInf;
        end else if (row == special_row + Partials && index % 3 != 2) begin
          value = Bf16MinusInf;
        end else if (row + 1 == rows && index % 5 == 0) begin
          value = Bf16MinusInf;
        end
      end
      FlavorWide: begin
        value = random_wide();
      end
      FlavorTiny: begin
        value = bf16(1'($urandom_range(1)), $urandom_range(12), $urandom_range(127));
      end
      FlavorZeros: begin
        case ($urandom_range(
            3
        ))
          0: value = 16'h0000;
          1: value = 16'h8000;
          default: value = random_normal(120, 130);
        endcase
      end
      FlavorNegativeComp: begin
        value = ($urandom_range(3) != 0) ? 16'h8000 : random_normal(120, 130);
      end
      default: begin
      end
    endcase
    return value;
  endfunction

  // Weight of row i of a weighted bag
  // Q8 rows of the overflow flavor take weights near one, so that t rather
  // than the product overflows
  function automatic logic [15:0] row_weight(input flavor_e flavor, input bit q8 = 1'b0);
    if (q8 && flavor == FlavorOverflow) begin
      return bf16(1'b0, $urandom_range(127, 126), $urandom_range(127));
    end
    case (flavor)
      FlavorOverflow: return bf16(1'b0, $urandom_range(200, 180), $urandom_range(127));
      FlavorTiny: return bf16(1'($urandom_range(1)), $urandom_range(40, 1), $urandom_range(127));
      FlavorWide: return random_wide();
      FlavorNegativeComp: return ($urandom_range(1) != 0) ? 16'h3F40 : 16'h3F50;
      default: return random_normal(122, 132);
    endcase
  endfunction

  // Draw binary32 values of Q8 rows, as the dequantizer delivers them
  function automatic logic [31:0] fp32(input bit sign, input int unsigned exponent,
                                       input int unsigned mantissa);
    return {sign, 8'(exponent), 23'(mantissa)};
  endfunction

  function automatic logic [31:0] random_normal32(input int unsigned low, input int unsigned high);
    return fp32(1'($urandom_range(1)), $urandom_range(high, low), $urandom);
  endfunction

  function automatic logic [31:0] random_wide32();
    logic [31:0] value;
    value = $urandom;
    // Keep NaN and infinity to about one value in a thousand
    if (value[30:23] == 8'hFF && $urandom_range(3) != 0) begin
      value[30:23] = 8'hFE;
    end
    return value;
  endfunction

  // Element e of Q8 row i of a bag of the given flavor
  function automatic logic [31:0] element_q8(
      input flavor_e flavor, input int unsigned row, input int unsigned index,
      input int unsigned rows, input int unsigned special_row, input int unsigned special_index);
    logic [31:0] value;
    value = random_normal32(117, 137);
    case (flavor)
      FlavorCancel: begin
        // Rows i and i + 8 carry large values of opposite sign
        if (row % 3 != 2) begin
          value = fp32(1'((row / Partials) % 2), 127 + 60 - (index % 5), index * 32'h0005_3A6D);
        end else begin
          value = random_normal32(100, 127);
        end
      end
      FlavorOverflow: begin
        value = fp32(1'((index / 3) % 2), 254, $urandom_range(32'h7F_FFFF, 32'h60_0000));
      end
      FlavorLoneInf: begin
        if (row == special_row && (index % 7) == special_index % 7) begin
          value = (index % 2 == 0) ? Fp32PlusInf : Fp32MinusInf;
        end
      end
      FlavorNan: begin
        if (row == special_row && index == special_index) begin
          value = {1'($urandom_range(1)), 8'hFF, 23'($urandom_range(32'h7F_FFFF, 1))};
        end
      end
      FlavorOppositeInf: begin
        if (row == special_row && index % 3 == 0) begin
          value = Fp32PlusInf;
        end else if (row == special_row + Partials && index % 3 != 2) begin
          value = Fp32MinusInf;
        end else if (row + 1 == rows && index % 5 == 0) begin
          value = Fp32MinusInf;
        end
      end
      FlavorWide: begin
        value = random_wide32();
      end
      FlavorTiny: begin
        value = fp32(1'($urandom_range(1)), $urandom_range(12), $urandom);
      end
      FlavorZeros: begin
        case ($urandom_range(
            3
        ))
          0: value = 32'h0000_0000;
          1: value = 32'h8000_0000;
          default: value = random_normal32(120, 130);
        endcase
      end
      FlavorLowRange: begin
        // Products from the subnormal range to where the remainder is exact
        value = fp32(1'($urandom_range(1)), $urandom_range(36), $urandom);
      end
      FlavorSignedZero: begin
        // Subnormal products leave a remainder of -0 or +0
        case ($urandom_range(
            3
        ))
          0: value = 32'h0000_0000;
          1: value = 32'h8000_0000;
          default: value = fp32(1'($urandom_range(1)), $urandom_range(2), $urandom);
        endcase
      end
      FlavorNegativeComp: begin
        // A first row of -3 * 2^-149 times 0.75 or 0.8125 leaves a remainder
        // of -0, and later rows add -0
        if (row < Partials) begin
          value = 32'h8000_0003;
        end else begin
          value = ($urandom_range(3) != 0) ? 32'h8000_0000 : random_normal32(120, 130);
        end
      end
      default: begin
      end
    endcase
    return value;
  endfunction

  // Groups of a row in the order they are sent
  function automatic void group_order(input int unsigned groups, input bit q8,
                                      output int unsigned order[$]);
    order_e pick;
    order.delete();
    for (int unsigned group = 0; group < groups; group++) begin
      order.push_back(group);
    end
    if (!q8) begin
      return;
    end
    pick = order_e'($urandom_range(OrderShuffled));
    case (pick)
      OrderDequant: begin
        // The beat that holds the scale also holds the last group when D mod 32 = 16
        if (groups % 2 == 1) begin
          void'(order.pop_back());
          order.push_front(groups - 1);
        end
      end
      OrderDescending: order.reverse();
      default: order.shuffle();
    endcase
  endfunction

  // Queue one bag and compute its partials with the reference steps
  task automatic add_bag(input string name, input int unsigned job, input int unsigned bag_number,
                         input ion_mode_e mode, input int unsigned dim, input int unsigned rows,
                         input flavor_e flavor, input skip_e skip, input bit error_rows,
                         input format_e format = FormatBf16);
    bag_record          record;
    ion_grp_t           item;
    int unsigned        row_beats;
    int unsigned        special_row;
    int unsigned        special_index;
    ion_mode_e          row_mode;
    bit                 row_q8;
    bit                 q8_weighted;
    int unsigned        order         [$];
    int unsigned        beat;
    logic        [15:0] weight;
    logic        [15:0] weight_used;
    logic        [15:0] x;
    logic        [31:0] value;
    int unsigned        product;
    int unsigned        remainder;
    int unsigned        pair;
    int unsigned        sum_next;
    int unsigned        comp_next;
    bit                 released;
    bit                 row_error;
    bit                 skipped;
    logic        [ 7:0] stale;
    int unsigned        started_beats;

    record            = new();
    record.name       = name;
    record.job_end    = 1'b0;
    record.job        = job;
    record.bag        = bag_number;
    record.mode       = mode;
    record.dim        = dim;
    record.rows       = rows;
    record.discard    = ($urandom_range(9) == 0);
    record.status     = '0;
    record.used       = '0;
    record.check_data = 1'b1;
    row_beats         = dim / Lanes;
    special_row       = (rows > 0) ? $urandom_range(rows - 1) : 0;
    special_index     = $urandom_range(dim - 1);
    if (flavor == FlavorOppositeInf && rows > Partials) begin
      special_row = $urandom_range(rows - 1 - Partials);
    end
    skipped = 1'b0;
    stale = '0;
    started_beats = 0;

    for (int unsigned row = 0; row < rows; row++) begin
      case (skip)
        SkipRandom: released = ($urandom_range(3) != 0);
        SkipToPartialZero: released = (row % Partials == 0);
        default: released = 1'b1;
      endcase
      row_error = error_rows && ($urandom_range(15) == 0);
      row_mode  = mode;
      row_q8    = (format == FormatQ8);
      if (format == FormatMixed) begin
        row_mode = random_mode();
        row_q8   = 1'($urandom_range(1));
        // Start every partial with a compensation of -0
        if (flavor == FlavorNegativeComp && row < Partials) begin
          row_mode = ModeWeighted;
          row_q8   = 1'b1;
        end
      end
      q8_weighted = row_q8 && (row_mode == ModeWeighted);
      if (row_mode == ModeWeighted) begin
        weight      = row_weight(flavor, row_q8);
        weight_used = weight;
      end else begin
        // Sum and max ignore the token weight
        weight      = ($urandom_range(9) == 0) ? 16'($urandom) : Bf16One;
        weight_used = Bf16One;
      end
      group_order(row_beats, row_q8, order);

      for (int unsigned slot = 0; slot < row_beats; slot++) begin
        beat               = order[slot];
        item               = '0;
        item.group         = RowBeatWidth'(beat);
        item.err           = row_error;
        item.tok.kind      = TokRow;
        item.tok.job       = JobWidth'(job);
        item.tok.mode      = row_mode;
        item.tok.q8        = row_q8;
        item.tok.row_beats = 5'(row_beats);
        item.tok.partial   = PartialWidth'(row % Partials);
        item.tok.first     = (row < Partials);
        item.tok.weight    = weight;
        item.tok.bag       = bag_number;

        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (row_q8) begin
            value = element_q8(flavor, row, beat * Lanes + lane, rows, special_row, special_index);
          end else begin
            x     = element(flavor, row, beat * Lanes + lane, rows, special_row, special_index);
            value = {x, 16'h0000};
          end
          item.data[lane*ValueWidth+:ValueWidth] = value;
          if (!released) begin
            continue;
          end
          if (row_q8) begin
            product   = ion_q8_product(value, 32'(weight_used));
            remainder = q8_weighted ? ion_q8_remainder(value, 32'(weight_used)) : 0;
          end else begin
            product   = ion_fp_mul_bf16(32'(x), 32'(weight_used));
            remainder = 0;
          end
          pair = ((row % Partials) * MaxRowBeats + beat) * Lanes + lane;
          if (row < Partials) begin
            sum_next  = product;
            comp_next = remainder;
          end else if (row_mode == ModeMax) begin
            sum_next  = ion_fp_max(record.pair_sum[pair], product);
            comp_next = 0;
          end else if (q8_weighted) begin
            ion_q8_kahan(record.pair_sum[pair], record.pair_comp[pair], product, remainder,
                         sum_next, comp_next);
          end else begin
            ion_fp_kahan(record.pair_sum[pair], record.pair_comp[pair], product, sum_next,
                         comp_next);
          end
          record.pair_sum[pair]  = sum_next;
          record.pair_comp[pair] = comp_next;
        end

        if (released) begin
          // The second beat waits behind a first beat that waits for its bank,
          // and bags with skipped rows may wait on a pair still being written.
          beats.push_back('{grp: item, mid_bag: (started_beats >= 2) && (skip == SkipNone)});
          started_beats++;
        end
      end

      if (released) begin
        if (row >= Partials && !record.used[row%Partials]) begin
          stale[row%Partials] = 1'b1;
        end
        record.used[row%Partials] = 1'b1;
        if (row_error) begin
          record.status.row_read_err = 1'b1;
        end
      end else begin
        skipped = 1'b1;
      end
    end

    // Close the bag with its poison bits
    item                        = '0;
    item.tok.kind               = TokBagEnd;
    item.tok.job                = JobWidth'(job);
    item.tok.mode               = mode;
    item.tok.row_beats          = 5'(row_beats);
    item.tok.bag                = bag_number;
    item.tok.discard            = record.discard;
    item.tok.weight             = 16'($urandom);
    item.tok.status             = '0;
    item.tok.status.index_range = skipped;
    if ($urandom_range(19) == 0) begin
      item.tok.status.aborted = 1'b1;
    end
    beats.push_back('{grp: item, mid_bag: 1'b0});

    record.status.index_range = skipped;
    record.status.aborted     = item.tok.status.aborted;
    // A partial whose first row was skipped starts from a stale pair
    record.check_data         = (stale == '0);
    expected.push_back(record);
  endtask

  task automatic add_job_end(input int unsigned job);
    bag_record record;
    ion_grp_t  item;

    record            = new();
    record.name       = "job end";
    record.job_end    = 1'b1;
    record.job        = job;
    record.status     = ion_status_t'($urandom_range(1023));
    record.check_data = 1'b0;
    item              = '0;
    item.tok.kind     = TokJobEnd;
    item.tok.job      = JobWidth'(job);
    item.tok.status   = record.status;
    item.tok.bag      = $urandom;
    item.tok.mode     = ion_mode_e'($urandom_range(2));
    beats.push_back('{grp: item, mid_bag: 1'b0});
    expected.push_back(record);
  endtask

  // End the current job and move to the next job number
  task automatic close_job();
    add_job_end(next_job);
    next_job = (next_job + 1) % NumJobs;
  endtask

  // Watch handshakes at the clock edge
  bit       grp_taken;
  bit       bag_taken;
  ion_bag_t bag_seen;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n && (grp_ready || bag_valid)) begin
      report("handshake output high in reset");
    end
    grp_taken = grp_valid && grp_ready && rst_n;
    bag_taken = bag_valid && bag_ready && rst_n;
    if (bag_taken) begin
      bag_seen = bag;
    end
    if (grp_valid && !grp_ready && rst_n && beats.size() != 0) begin
      if (beats[0].mid_bag) begin
        mid_bag_stalls++;
      end else begin
        bank_waits++;
      end
    end
    // Count cycles in which a row read waits for a write still in the pipeline
    if (rst_n && u_dut.entry_valid && u_dut.hazard) begin
      hazard_waits++;
    end
  end

  // Stop a run that makes no progress
  // Progress is a beat taken, a bag record taken or a bank word read.
  longint unsigned last_progress;

  always @(posedge clk) begin
    if (!rst_n || (grp_valid && grp_ready) || (bag_valid && bag_ready) || mrg_rd_en) begin
      last_progress <= cycle;
    end else if (cycle - last_progress > ProgressLimit) begin
      $display("%0d passed, %0d failed", bags_passed, bags_failed + 1);
      $fatal(1, "[tb_accum] watchdog: no progress for %0d cycles, %0d beats and %0d records left",
             ProgressLimit, beats.size(), expected.size());
    end
  end

  // Release beats with random gaps
  bit holding;

  always @(negedge clk) begin
    if (!rst_n) begin
      grp_valid <= 1'b0;
      grp       <= '0;
      holding = 1'b0;
    end else begin
      if (grp_taken) begin
        void'(beats.pop_front());
        beats_sent++;
        grp_taken = 1'b0;
        holding   = 1'b0;
      end
      if (!holding) begin
        if (beats.size() != 0 && $urandom_range(99) >= gap_rate) begin
          grp_valid <= 1'b1;
          grp       <= beats[0].grp;
          holding = 1'b1;
        end else begin
          grp_valid <= 1'b0;
        end
      end
    end
  end

  // Merge-side responder
  typedef enum int {
    RespondIdle,
    RespondRead
  } respond_e;

  respond_e    respond_state;
  bag_record   current;
  logic        current_bank;
  read_t       reads         [$];
  bit          read_pending;
  read_t       read_issued;
  int unsigned bag_errors;

  task automatic check_fields(input bag_record record, input ion_bag_t seen);
    string detail;
    detail = "";
    if (seen.job_end !== record.job_end) begin
      detail = {detail, $sformatf(" job_end %0b", seen.job_end)};
    end
    if (seen.job !== JobWidth'(record.job)) begin
      detail = {detail, $sformatf(" job %0d/%0d", seen.job, record.job)};
    end
    if (seen.status !== record.status) begin
      detail = {detail, $sformatf(" status 0x%h/0x%h", seen.status, record.status)};
    end
    if (!record.job_end) begin
      if (seen.bank !== 1'(next_bank)) begin
        detail = {detail, $sformatf(" bank %0d/%0d", seen.bank, next_bank)};
      end
      if (seen.used !== record.used) begin
        detail = {detail, $sformatf(" used 0x%h/0x%h", seen.used, record.used)};
      end
      if (seen.bag !== record.bag) begin
        detail = {detail, $sformatf(" bag %0d/%0d", seen.bag, record.bag)};
      end
      if (seen.discard !== record.discard) begin
        detail = {detail, $sformatf(" discard %0b", seen.discard)};
      end
      if (seen.mode !== record.mode) begin
        detail = {detail, $sformatf(" mode %0d/%0d", seen.mode, record.mode)};
      end
      if (seen.row_beats !== 5'(record.dim / Lanes)) begin
        detail = {detail, $sformatf(" row_beats %0d", seen.row_beats)};
      end
    end
    if (detail != "") begin
      bag_errors++;
      report($sformatf("%s: bag record fields differ (seen/expected):%s", record.name, detail));
    end
  endtask

  task automatic check_pairs(input read_t where, input logic [BankWordWidth-1:0] data);
    int unsigned pair;
    logic [31:0] sum_seen;
    logic [31:0] comp_seen;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      pair      = (where.partial * MaxRowBeats + where.beat) * Lanes + lane;
      sum_seen  = data[lane*LaneWordWidth+:32];
      comp_seen = data[lane*LaneWordWidth+32+:32];
      pairs_checked++;
      if (sum_seen !== current.pair_sum[pair] || comp_seen !== current.pair_comp[pair]) begin
        bag_errors++;
        report($sformatf(
               "%s: partial %0d beat %0d lane %0d: (s, c) = (%h, %h), expected (%h, %h)",
               current.name,
               where.partial,
               where.beat,
               lane,
               sum_seen,
               comp_seen,
               current.pair_sum[pair],
               current.pair_comp[pair]
               ));
      end
    end
  endtask

  task automatic finish_bag(input logic bank);
    free_t pending;
    if (bag_errors == 0) begin
      bags_passed++;
    end else begin
      bags_failed++;
    end
    pending.bank = bank;
    pending.due  = cycle + 64'($urandom_range(free_delay_max));
    frees.push_back(pending);
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      respond_state = RespondIdle;
      bag_ready   <= 1'b0;
      mrg_rd_en   <= 1'b0;
      mrg_rd_bank <= 1'b0;
      mrg_rd_addr <= '0;
      read_pending = 1'b0;
    end else begin
      // Compare the word read in the last cycle
      if (read_pending) begin
        check_pairs(read_issued, mrg_rd_data);
        read_pending = 1'b0;
      end
      mrg_rd_en <= 1'b0;

      case (respond_state)
        RespondIdle: begin
          if (bag_taken) begin
            bag_taken = 1'b0;
            if (expected.size() == 0) begin
              report("bag record with none expected");
            end else begin
              current    = expected.pop_front();
              bag_errors = 0;
              check_fields(current, bag_seen);
              if (current.job_end) begin
                if (bag_errors == 0) begin
                  bags_passed++;
                end else begin
                  bags_failed++;
                end
              end else begin
                current_bank = bag_seen.bank;
                next_bank    = 1 - next_bank;
                reads.delete();
                // Read beat by beat, as the merge unit does, and at times
                // from the last word back
                if (current.check_data) begin
                  for (int unsigned beat = 0; beat < current.dim / Lanes; beat++) begin
                    for (int unsigned partial = 0; partial < Partials; partial++) begin
                      if (current.used[partial]) begin
                        reads.push_back('{partial: partial, beat: beat});
                      end
                    end
                  end
                  if ($urandom_range(3) == 0) begin
                    reads.reverse();
                  end
                end
                respond_state = RespondRead;
              end
            end
          end
        end
        default: begin
        end
      endcase

      if (respond_state == RespondRead) begin
        if (reads.size() == 0) begin
          finish_bag(current_bank);
          respond_state = RespondIdle;
        end else if ($urandom_range(99) >= read_gap_rate) begin
          read_issued  = reads.pop_front();
          read_pending = 1'b1;
          mrg_rd_en   <= 1'b1;
          mrg_rd_bank <= current_bank;
          mrg_rd_addr <= BankAddrWidth'(read_issued.partial * MaxRowBeats + read_issued.beat);
        end
      end

      bag_ready <= (respond_state == RespondIdle) && ($urandom_range(99) < ready_rate);
    end
  end

  // Free banks after their delay
  always @(negedge clk) begin
    if (!rst_n) begin
      bank_free    <= 1'b0;
      bank_free_id <= 1'b0;
    end else begin
      bank_free <= 1'b0;
      if (frees.size() != 0 && cycle >= frees[0].due) begin
        bank_free    <= 1'b1;
        bank_free_id <= frees[0].bank;
        void'(frees.pop_front());
      end
    end
  end

  // Wait until every queued beat is released and every record checked
  task automatic drain(input string phase);
    longint unsigned start;
    start = cycle;
    while (beats.size() != 0 || expected.size() != 0 || frees.size() != 0 ||
           respond_state != RespondIdle || holding) begin
      @(negedge clk);
      if (cycle - start > 4_000_000) begin
        report($sformatf(
               "%s: timed out with %0d beats and %0d records left",
               phase,
               beats.size(),
               expected.size()
               ));
        break;
      end
    end
    repeat (4) @(negedge clk);
    $display("[tb_accum] %s done at cycle %0d: %0d bags passed, %0d failed, %0d pairs checked",
             phase, cycle, bags_passed, bags_failed, pairs_checked);
  endtask

  task automatic set_pacing(input int unsigned gaps, input int unsigned ready,
                            input int unsigned read_gaps, input int unsigned free_delay);
    gap_rate       = gaps;
    ready_rate     = ready;
    read_gap_rate  = read_gaps;
    free_delay_max = free_delay;
  endtask

  // Draw the pacing of a random job
  task automatic random_pacing();
    set_pacing($urandom_range(2) * 20, 40 + $urandom_range(60), $urandom_range(1) * 20,
               ($urandom_range(1) != 0) ? 30 : 3);
  endtask

  function automatic ion_mode_e random_mode();
    return ion_mode_e'($urandom_range(2));
  endfunction

  // Draw the rows of a random bag: empty, short or up to 300 rows
  function automatic int unsigned random_rows();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1, 2: return $urandom_range(20);
      default: return $urandom_range(300);
    endcase
  endfunction

  // Draw the flavor of a random bag: each special one in ten, else normal
  function automatic flavor_e random_flavor(input flavor_e specials[4]);
    int unsigned pick;
    pick = $urandom_range(9);
    return (pick < 4) ? specials[pick] : FlavorNormal;
  endfunction

  // Name prefix of the phases run on Q8 rows
  function automatic string format_prefix(input format_e format);
    return (format == FormatQ8) ? "Q8 " : "";
  endfunction

  // Back-to-back short bags around the revisit distance
  task automatic phase_back_to_back(input int unsigned dim, input format_e format = FormatBf16);
    int unsigned sizes  [5] = '{1, 7, 8, 9, 17};
    string       prefix;
    prefix = format_prefix(format);
    set_pacing(0, 100, 0, 0);
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned index = 0; index < 5; index++) begin
        add_bag($sformatf("%sback-to-back D=%0d rows=%0d", prefix, dim, sizes[index]), next_job,
                round * 5 + index, ion_mode_e'((round + index) % 3), dim, sizes[index],
                (round == 3) ? FlavorCancel : FlavorNormal, SkipNone, 1'b0, format);
      end
    end
    close_job();
    drain($sformatf("%sback-to-back D=%0d", prefix, dim));
  endtask

  // Rows of large opposite values, overflow and non-finite inputs
  task automatic phase_specials();
    flavor_e flavors[8] = '{
        FlavorCancel,
        FlavorOverflow,
        FlavorLoneInf,
        FlavorNan,
        FlavorOppositeInf,
        FlavorTiny,
        FlavorZeros,
        FlavorWide
    };
    int unsigned dims[3] = '{64, 128, 256};
    int unsigned rows;
    set_pacing(20, 80, 10, 6);
    for (int unsigned flavor = 0; flavor < 8; flavor++) begin
      for (int unsigned mode = 0; mode < 3; mode++) begin
        for (int unsigned dim = 0; dim < 3; dim++) begin
          rows = $urandom_range(40, 9);
          add_bag($sformatf(
                  "%s mode %0d D=%0d rows=%0d", flavors[flavor].name(), mode, dims[dim], rows),
                  next_job, flavor * 9 + mode * 3 + dim, ion_mode_e'(mode), dims[dim], rows,
                  flavors[flavor], SkipNone, 1'b0);
        end
      end
      close_job();
    end
    drain("specials");
  endtask

  // Bags whose rejected rows bring one partial's rows close together
  task automatic phase_skipped_rows(input format_e format = FormatBf16,
                                    input flavor_e flavor = FlavorNormal);
    int unsigned waits_before;
    string       prefix;
    waits_before = hazard_waits;
    prefix = format_prefix(format);
    set_pacing(0, 100, 0, 2);
    for (int unsigned mode = 0; mode < 3; mode++) begin
      add_bag($sformatf("%spartial 0 only mode %0d", prefix, mode), next_job, mode,
              ion_mode_e'(mode), 64, $urandom_range(80, 17), flavor, SkipToPartialZero, 1'b0,
              format);
      add_bag($sformatf("%srandom skips mode %0d", prefix, mode), next_job, mode + 3,
              ion_mode_e'(mode), 64, $urandom_range(80, 17), flavor, SkipRandom, 1'b1, format);
    end
    close_job();
    drain($sformatf("%sskipped rows", prefix));
    // Rows of partial 0 alone come closer than the pipeline, so reads must wait
    $display("[tb_accum] %sskipped rows: %0d cycles of hazard wait", prefix,
             hazard_waits - waits_before);
    if (hazard_waits == waits_before) begin
      report($sformatf("%sskipped rows: the hazard wait was never reached", prefix));
    end
  endtask

  // Fill the record queue while the merge side holds bag_ready low
  // Two bags take both banks, so the job ends of empty jobs behind them fill
  // the queue, and the next job end must wait in the input register.
  task automatic phase_record_queue();
    int unsigned records_before;
    set_pacing(0, 0, 0, 0);
    add_bag("queued bag 0", next_job, 0, ModeSum, 64, 12, FlavorNormal, SkipNone, 1'b0);
    add_bag("queued bag 1", next_job, 1, ModeWeighted, 128, 9, FlavorNormal, SkipNone, 1'b0);
    close_job();
    for (int unsigned index = 0; index < 3; index++) begin
      close_job();
    end
    add_bag("queued bag 2", next_job, 0, ModeMax, 64, 20, FlavorCancel, SkipNone, 1'b0);
    close_job();
    records_before = expected.size();

    // Hold bag_ready low well past the time the queue takes to fill
    repeat (3000) @(negedge clk);
    $display("[tb_accum] record queue: %0d beats and tokens still waiting with bag_ready low",
             beats.size());
    if (beats.size() == 0) begin
      report("record queue: every token was taken while bag_ready was low");
    end
    if (expected.size() != records_before) begin
      report("record queue: a bag record was taken while bag_ready was low");
    end
    set_pacing(0, 100, 0, 0);
    drain("record queue");
  endtask

  // Random jobs of random bags
  task automatic phase_random(input int unsigned jobs);
    int unsigned dims   [3] = '{64, 128, 256};
    int unsigned bags;
    int unsigned rows;
    int unsigned dim;
    ion_mode_e   mode;
    flavor_e     flavor;
    for (int unsigned job = 0; job < jobs; job++) begin
      random_pacing();
      bags = $urandom_range(5);
      dim  = dims[$urandom_range(2)];
      mode = random_mode();
      for (int unsigned bag_number = 0; bag_number < bags; bag_number++) begin
        rows   = random_rows();
        flavor = random_flavor('{FlavorCancel, FlavorWide, FlavorZeros, FlavorTiny});
        add_bag($sformatf(
                "random job %0d bag %0d %s mode %0d D=%0d rows=%0d",
                job,
                bag_number,
                flavor.name(),
                mode,
                dim,
                rows
                ), next_job, bag_number, mode, dim, rows, flavor, ($urandom_range(11
                ) == 0) ? SkipRandom : SkipNone, $urandom_range(7) == 0);
      end
      close_job();
      if (job % 8 == 7) begin
        drain($sformatf("random jobs to %0d", job + 1));
      end
    end
    drain("random jobs");
  endtask

  // Bags of the largest size
  task automatic phase_long(input int unsigned dim, input ion_mode_e mode, input flavor_e flavor,
                            input format_e format = FormatBf16);
    string prefix;
    prefix = format_prefix(format);
    set_pacing(5, 100, 0, 3);
    add_bag($sformatf("%slong %s mode %0d D=%0d", prefix, flavor.name(), mode, dim), next_job, 0,
            mode, dim, MaxBagRows, flavor, SkipNone, 1'b0, format);
    close_job();
    drain($sformatf("%slong mode %0d D=%0d", prefix, mode, dim));
  endtask

  // Reset in the middle of traffic, then check that the unit starts clean
  task automatic phase_reset(input int unsigned dim);
    int unsigned lost;
    set_pacing(10, 90, 10, 10);
    for (int unsigned index = 0; index < 6; index++) begin
      add_bag($sformatf("before reset D=%0d bag %0d", dim, index), next_job, index, random_mode(),
              dim, $urandom_range(40), FlavorNormal, SkipNone, 1'b0);
    end
    close_job();
    repeat ($urandom_range(400, 30)) @(negedge clk);

    // Drop what the reset abandons
    lost  = expected.size();
    rst_n = 1'b0;
    beats.delete();
    expected.delete();
    frees.delete();
    reads.delete();
    next_bank = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("[tb_accum] reset at cycle %0d abandoned %0d records", cycle, lost);

    // Present the next bag in the first cycle after reset
    set_pacing(0, 100, 0, 0);
    for (int unsigned index = 0; index < 5; index++) begin
      add_bag($sformatf("after reset D=%0d bag %0d", dim, index), next_job, index, random_mode(),
              dim, 9 + index, FlavorNormal, SkipNone, 1'b0);
    end
    close_job();
    drain($sformatf("reset D=%0d", dim));
  endtask

`ifdef ION_BUILD_Q
  // Q8 rows of every flavor and mode
  task automatic phase_q8_specials();
    int unsigned dims [4] = '{64, 80, 176, 256};
    int unsigned rows;
    int unsigned dim;
    flavor_e     kind;
    set_pacing(20, 80, 10, 6);
    for (int unsigned flavor = 0; flavor <= FlavorNegativeComp; flavor++) begin
      kind = flavor_e'(flavor);
      for (int unsigned mode = 0; mode < 3; mode++) begin
        for (int unsigned index = 0; index < 3; index++) begin
          rows = $urandom_range(40, 9);
          dim  = dims[(flavor+mode+index)%4];
          add_bag($sformatf("Q8 %s mode %0d D=%0d rows=%0d", kind.name(), mode, dim, rows),
                  next_job, flavor * 9 + mode * 3 + index, ion_mode_e'(mode), dim, rows,
                  flavor_e'(flavor), SkipNone, 1'b0, FormatQ8);
        end
      end
      close_job();
    end
    drain("Q8 specials");
  endtask

  // Bags whose rows draw their own format and mode, so that a compensation
  // of -0 left by a Q8 weighted row meets rows without the remainder addition
  task automatic phase_mixed_rows();
    flavor_e flavors[7] = '{
        FlavorNegativeComp,
        FlavorSignedZero,
        FlavorLowRange,
        FlavorNormal,
        FlavorLoneInf,
        FlavorOverflow,
        FlavorCancel
    };
    int unsigned rows;
    int unsigned dim;
    set_pacing(10, 90, 10, 4);
    for (int unsigned round = 0; round < 4; round++) begin
      foreach (flavors[index]) begin
        rows = $urandom_range(60, 9);
        dim  = 64 + 16 * $urandom_range(12);
        add_bag($sformatf("mixed %s D=%0d rows=%0d", flavors[index].name(), dim, rows), next_job,
                round * 7 + index, ModeSum, dim, rows, flavors[index], SkipNone, 1'b0, FormatMixed);
      end
      close_job();
    end
    drain("mixed rows");
  endtask

  // Random jobs of bf16 and Q8 bags at every dimension
  task automatic phase_q8_random(input int unsigned jobs);
    int unsigned bags;
    int unsigned rows;
    int unsigned dim;
    ion_mode_e   mode;
    format_e     format;
    flavor_e     flavor;
    for (int unsigned job = 0; job < jobs; job++) begin
      random_pacing();
      bags   = $urandom_range(5);
      dim    = 64 + 16 * $urandom_range(12);
      mode   = random_mode();
      format = ($urandom_range(3) == 0) ? FormatBf16 : FormatQ8;
      for (int unsigned bag_number = 0; bag_number < bags; bag_number++) begin
        rows   = random_rows();
        flavor = random_flavor('{FlavorCancel, FlavorWide, FlavorLowRange, FlavorSignedZero});
        add_bag($sformatf(
                "random %s job %0d bag %0d %s mode %0d D=%0d rows=%0d",
                (format == FormatQ8) ? "Q8" : "bf16",
                job,
                bag_number,
                flavor.name(),
                mode,
                dim,
                rows
                ), next_job, bag_number, mode, dim, rows, flavor, ($urandom_range(11
                ) == 0) ? SkipRandom : SkipNone, $urandom_range(7) == 0, format);
      end
      close_job();
      if (job % 8 == 7) begin
        drain($sformatf("random Q8 jobs to %0d", job + 1));
      end
    end
    drain("random Q8 jobs");
  endtask
`endif

  // Run the phases
  int unsigned random_jobs;
  int unsigned long_bags;

  initial begin
    if (!$value$plusargs("jobs=%d", random_jobs)) begin
      random_jobs = 48;
    end
    if (!$value$plusargs("long=%d", long_bags)) begin
      long_bags = 3;
    end
    cycle          = 0;
    bags_passed    = 0;
    bags_failed    = 0;
    errors         = 0;
    pairs_checked  = 0;
    beats_sent     = 0;
    mid_bag_stalls = 0;
    bank_waits     = 0;
    hazard_waits   = 0;
    next_bank      = 0;
    next_job       = 0;
    set_pacing(0, 100, 0, 0);

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("[tb_accum] reset released");

    phase_back_to_back(64);
    phase_back_to_back(256);
    phase_specials();
    phase_skipped_rows();
    phase_record_queue();
    phase_random(random_jobs);
    phase_reset(64);
    phase_reset(256);
    if (long_bags > 0) begin
      phase_long(64, ModeSum, FlavorCancel);
    end
    if (long_bags > 1) begin
      phase_long(256, ModeWeighted, FlavorNormal);
    end
    if (long_bags > 2) begin
      phase_long(64, ModeMax, FlavorWide);
    end
`ifdef ION_BUILD_Q
    phase_back_to_back(80, FormatQ8);
    phase_back_to_back(256, FormatQ8);
    phase_q8_specials();
    phase_skipped_rows(FormatQ8, FlavorLowRange);
    phase_mixed_rows();
    phase_q8_random(random_jobs);
    if (long_bags > 0) begin
      phase_long(80, ModeWeighted, FlavorCancel, FormatQ8);
    end
`endif

    // A well-formed bag never waits once its first beat is in
    if (mid_bag_stalls != 0) begin
      report($sformatf("%0d stalls inside well-formed bags", mid_bag_stalls));
    end
    if (bags_passed + bags_failed == 0 || pairs_checked == 0) begin
      report("nothing was checked");
    end
    $display("[tb_accum] %0d beats released, %0d pairs checked, %0d cycles waiting for a bank",
             beats_sent, pairs_checked, bank_waits);
    if (errors != 0 && bags_failed == 0) begin
      bags_failed = 1;
    end
    $display("%0d passed, %0d failed", bags_passed, bags_failed);
    $finish;
  end

endmodule
