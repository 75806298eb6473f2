// Accumulator and merge testbench

module tb_accmerge;
  import ion_pkg::*;
  import ion_fp_dpi_pkg::*;
  import ion_ref_pkg::*;
  import ion_q8_dpi_pkg::*;

`ifdef ION_BUILD_Q
  localparam ion_cfg_t DutCfg = IonCfgQ;
`else
  localparam ion_cfg_t DutCfg = IonCfgS;
`endif

  localparam int unsigned ValueWidth = 32;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned CplBytes = 32;
  localparam longint unsigned Timeout = 20_000_000;
  localparam logic [15:0] Bf16PlusInf = 16'h7F80;
  localparam logic [15:0] Bf16MinusInf = 16'hFF80;
  localparam logic [15:0] Bf16Max = 16'h7F7F;

  typedef logic [47:0] addr_t;
  typedef logic [255:0] wbeat_t;

  // How a bag is closed
  typedef enum int {
    BagNormal,
    BagDiscard,
    BagIndexRange,
    BagTooLong,
    BagRowError
  } bag_kind_e;

  // Value patterns
  typedef enum int {
    FlavorRandom,
    FlavorCancel,
    FlavorWide,
    FlavorSpecial,
    FlavorFixed,
    FlavorTiny
  } flavor_e;

  // One bag of a job and what it must write
  class bag_spec;
    bag_kind_e          kind;
    int unsigned        rows;
    logic        [15:0] data        [$] [$];
    logic        [31:0] values      [$] [$];
    logic        [15:0] weights     [$];
    logic        [31:0] expect_words[$];
    ion_status_t        status;
    bit                 written;
    bit                 poisoned;
    addr_t              addr;
    string              name;
  endclass

  // One job, from its tokens to its completion record
  class job_spec;
    int unsigned        number;
    int unsigned        slot;
    ion_mode_e          mode;
    ion_fmt_e           fmt;
    bit                 q8;
    int unsigned        dim;
    bag_spec            bags             [$];
    ion_status_t        end_status;
    ion_status_t        expect_status;
    logic        [31:0] first_bad;
    addr_t              out_addr;
    int unsigned        out_stride;
    int unsigned        row_bytes;
    addr_t              cpl_addr;
    logic        [31:0] cookie;
    logic        [15:0] seq;
    logic        [ 2:0] ring;
    bit                 write_error;
    bit                 write_error_seen;
    bit                 cpl_error;
    bit                 failed;
    string              name;
  endclass

  // Write burst seen on AW
  typedef struct {
    addr_t               addr;
    int unsigned         beats;
    logic [JobWidth-1:0] job;
    bit                  cpl;
  } aw_t;

  // Write response waiting for its time
  typedef struct {
    longint unsigned     due;
    logic [JobWidth-1:0] job;
    bit                  cpl;
    bit                  err;
  } b_t;

  // Clock and reset
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Accumulator and merge
  logic                             grp_valid;
  logic                             grp_ready;
  ion_grp_t                         grp;
  logic                             bag_valid;
  logic                             bag_ready;
  ion_bag_t                         bag;
  logic                             bank_free;
  logic                             bank_free_id;
  logic                             mrg_rd_en;
  logic                             mrg_rd_bank;
  logic         [BankAddrWidth-1:0] mrg_rd_addr;
  logic         [BankWordWidth-1:0] mrg_rd_data;
  ion_job_t                         job_table        [NumJobs];
  logic                             wr_aw_valid;
  logic                             wr_aw_ready;
  ion_wr_req_t                      wr_aw;
  logic                             wr_w_valid;
  logic                             wr_w_ready;
  ion_wr_beat_t                     wr_w;
  logic         [      NumJobs-1:0] wr_busy;
  logic         [      NumJobs-1:0] wr_err;
  logic                             wr_err_clr_valid;
  logic         [     JobWidth-1:0] wr_err_clr_job;
  logic                             cpl_rsp_valid;
  logic         [     JobWidth-1:0] cpl_rsp_job;
  logic                             cpl_rsp_err;
  logic                             cpl_valid;
  logic         [     JobWidth-1:0] cpl_job;
  logic                             cpl_err;

  ion_accum #(
      .Cfg(DutCfg)
  ) u_accum (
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

  ion_merge #(
      .Cfg(DutCfg)
  ) u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .bag_valid_i       (bag_valid),
      .bag_ready_o       (bag_ready),
      .bag_i             (bag),
      .bank_free_o       (bank_free),
      .bank_free_id_o    (bank_free_id),
      .mrg_rd_en_o       (mrg_rd_en),
      .mrg_rd_bank_o     (mrg_rd_bank),
      .mrg_rd_addr_o     (mrg_rd_addr),
      .mrg_rd_data_i     (mrg_rd_data),
      .job_table_i       (job_table),
      .wr_aw_valid_o     (wr_aw_valid),
      .wr_aw_ready_i     (wr_aw_ready),
      .wr_aw_o           (wr_aw),
      .wr_w_valid_o      (wr_w_valid),
      .wr_w_ready_i      (wr_w_ready),
      .wr_w_o            (wr_w),
      .wr_busy_i         (wr_busy),
      .wr_err_i          (wr_err),
      .wr_err_clr_valid_o(wr_err_clr_valid),
      .wr_err_clr_job_o  (wr_err_clr_job),
      .cpl_rsp_valid_i   (cpl_rsp_valid),
      .cpl_rsp_job_i     (cpl_rsp_job),
      .cpl_rsp_err_i     (cpl_rsp_err),
      .cpl_valid_o       (cpl_valid),
      .cpl_job_o         (cpl_job),
      .cpl_err_o         (cpl_err)
  );

  // Scoreboard state
  ion_ref_model model;
  int unsigned passed;
  int unsigned failed;
  int unsigned jobs_done;
  int unsigned job_count;
  job_spec pending[$];
  job_spec slot_job[NumJobs];
  bit slot_busy[NumJobs];
  ion_grp_t grp_queue[$];
  wbeat_t written[addr_t];
  int unsigned write_count[addr_t];
  bit expected_addr[addr_t];
  addr_t next_region;

  // Pacing, in percent
  int unsigned grp_gap_rate;
  int unsigned aw_ready_rate;
  int unsigned w_ready_rate;
  int unsigned b_delay_max;
  int unsigned write_error_rate;
  bit lowest_slot;

  // Run limits
  // Stop once the errors pass a small count, or when no handshake of the
  // accumulator or merge unit has moved for a long time.
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned ProgressLimit = 20_000;
  int unsigned idle_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || (grp_valid && grp_ready) || (bag_valid && bag_ready) || mrg_rd_en ||
        (wr_aw_valid && wr_aw_ready) || (wr_w_valid && wr_w_ready) || cpl_valid) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
    end
    if (idle_cycles > ProgressLimit) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "[tb_accmerge] watchdog: no progress for %0d cycles, %0d jobs pending",
             ProgressLimit, pending.size());
    end
    if (failed > ErrorLimit) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "[tb_accmerge] stopping after %0d errors", failed);
    end
  end

  function automatic void fail(input string what);
    failed++;
    $error("[tb_accmerge] cycle %0d: %s", cycle, what);
  endfunction

  // Values
  function automatic logic [15:0] bf16(input bit sign, input int unsigned exponent,
                                       input int unsigned mantissa);
    return {sign, 8'(exponent), 7'(mantissa)};
  endfunction

  function automatic logic [15:0] random_value(input flavor_e flavor, input int unsigned row);
    int unsigned pick;
    pick = $urandom_range(99);
    case (flavor)
      FlavorCancel: begin
        if (pick < 60) begin
          return bf16(row[0], 127 + 40 + $urandom_range(3), $urandom);
        end
        return bf16($urandom_range(1), 127 - 30 + $urandom_range(40), $urandom);
      end
      FlavorWide: begin
        if (pick < 5) return bf16($urandom_range(1), 0, $urandom);
        if (pick < 10) return bf16($urandom_range(1), 250 + $urandom_range(4), $urandom);
        return bf16($urandom_range(1), 1 + $urandom_range(252), $urandom);
      end
      FlavorSpecial: begin
        if (pick < 4) return Bf16PlusInf;
        if (pick < 8) return Bf16MinusInf;
        if (pick < 10) return 16'h7FC1 | 16'($urandom_range(63));
        if (pick < 20) return bf16($urandom_range(1), 0, 0);
        return bf16($urandom_range(1), 127 - 8 + $urandom_range(16), $urandom);
      end
      default: begin
        if (pick < 3) return bf16($urandom_range(1), 0, 0);
        return bf16($urandom_range(1), 127 - 12 + $urandom_range(24), $urandom);
      end
    endcase
  endfunction

  function automatic logic [15:0] random_weight();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 5) return 16'h0000;
    if (pick < 10) return 16'hBF80;
    return bf16($urandom_range(1), 127 - 4 + $urandom_range(8), $urandom);
  endfunction

  // Draw a dequantized value: a bf16 pattern with random low bits where finite and nonzero
  function automatic logic [31:0] random_value_q8(input flavor_e flavor, input int unsigned row);
    logic [15:0] high;
    if (flavor == FlavorTiny) begin
      // Products near and below the normal range, whose remainders are
      // rounded, often to -0
      if ($urandom_range(9) == 0) return {1'($urandom_range(1)), 31'd0};
      return {1'($urandom_range(1)), 8'($urandom_range(40)), 23'($urandom)};
    end
    high = random_value(flavor, row);
    if (high[14:0] == '0 || high[14:7] == 8'hFF) return {high, 16'h0000};
    return {high, 16'($urandom)};
  endfunction

  // Build a bag of random rows
  function automatic bag_spec make_bag(input job_spec job, input bag_kind_e kind,
                                       input int unsigned rows, input flavor_e flavor);
    bag_spec b;
    b = new();
    b.kind = kind;
    b.rows = rows;
    b.name = $sformatf("%s bag %0d", job.name, job.bags.size());
    for (int unsigned row = 0; row < rows; row++) begin
      logic [15:0] values[$];
      logic [31:0] values_q8[$];
      if (job.q8) begin
        for (int unsigned e = 0; e < job.dim; e++) begin
          values_q8.push_back(random_value_q8(flavor, row));
        end
        b.values.push_back(values_q8);
      end else begin
        for (int unsigned e = 0; e < job.dim; e++) values.push_back(random_value(flavor, row));
        b.data.push_back(values);
      end
      b.weights.push_back(random_weight());
    end
    return b;
  endfunction

  // Build a Q8 bag whose every element of row i is values[i], with weight weights[i]
  function automatic bag_spec fixed_bag_q8(input job_spec job, input logic [31:0] values[$],
                                           input logic [15:0] weights[$], input string name);
    bag_spec b;
    b = new();
    b.kind = BagNormal;
    b.rows = values.size();
    b.name = $sformatf("%s %s", job.name, name);
    foreach (values[row]) begin
      logic [31:0] row_values[$];
      for (int unsigned e = 0; e < job.dim; e++) row_values.push_back(values[row]);
      b.values.push_back(row_values);
      b.weights.push_back(weights[row]);
    end
    return b;
  endfunction

  // Build a bag whose every element of row i is values[i]
  function automatic bag_spec fixed_bag(input job_spec job, input logic [15:0] values[$],
                                        input string name);
    bag_spec b;
    b = new();
    b.kind = BagNormal;
    b.rows = values.size();
    b.name = $sformatf("%s %s", job.name, name);
    foreach (values[row]) begin
      logic [15:0] row_values[$];
      for (int unsigned e = 0; e < job.dim; e++) row_values.push_back(values[row]);
      b.data.push_back(row_values);
      b.weights.push_back(Bf16One);
    end
    return b;
  endfunction

  function automatic job_spec new_job(input string name, input ion_mode_e mode, input ion_fmt_e fmt,
                                      input int unsigned dim, input bit q8 = 1'b0);
    job_spec job;
    job = new();
    job.number = job_count++;
    job.name =
        $sformatf("job %0d (%s, mode %0d, fmt %0d, D=%0d)", job.number, name, mode, fmt, dim);
    if (q8) job.name = {job.name, " Q8"};
    job.mode = mode;
    job.fmt = fmt;
    job.q8 = q8;
    job.dim = dim;
    job.end_status = '0;
    job.row_bytes = (fmt == FmtFp32) ? 4 * dim : 2 * dim;
    job.write_error = ($urandom_range(99) < write_error_rate);
    job.cpl_error = ($urandom_range(99) < write_error_rate);
    job.cookie = $urandom;
    job.seq = 16'($urandom);
    job.ring = 3'($urandom);
    return job;
  endfunction

  // Groups of a row in the order they are sent
  // A Q8 row comes in the dequantizer's order, the beat holding the scale
  // first, or in any other order, which the accumulator must not depend on.
  function automatic void group_order(input int unsigned groups, input bit q8,
                                      output int unsigned order[$]);
    order.delete();
    for (int unsigned group = 0; group < groups; group++) order.push_back(group);
    if (!q8) return;
    case ($urandom_range(
        3
    ))
      0: order.shuffle();
      1: order.reverse();
      default: begin
        if (groups % 2 == 1) begin
          void'(order.pop_back());
          order.push_front(groups - 1);
        end
      end
    endcase
  endfunction

  // Pool a bag of Q8 rows with the binary32 steps of the specification
  // Weighted rows carry the product's remainder into the compensation. The
  // merge tree is the same as for bf16 rows.
  function automatic void pool_q8_bag(input ion_mode_e mode, input int unsigned dim,
                                      input logic [31:0] rows[$][$], input logic [15:0] weights[$],
                                      output logic [31:0] result[$]);
    int unsigned s[Partials][];
    int unsigned c[Partials][];
    bit present[Partials];
    int unsigned width;

    result.delete();
    if (rows.size() == 0) begin
      for (int unsigned e = 0; e < dim; e++) result.push_back(32'h0);
      return;
    end
    for (int unsigned part = 0; part < Partials; part++) begin
      s[part] = new[dim];
      c[part] = new[dim];
      present[part] = 1'b0;
    end

    // Accumulate rows into partial i mod 8
    foreach (rows[row]) begin
      int unsigned part;
      logic [15:0] weight;
      part   = row % Partials;
      weight = (mode == ModeWeighted) ? weights[row] : Bf16One;
      for (int unsigned e = 0; e < dim; e++) begin
        int unsigned product;
        int unsigned remainder;
        int unsigned s_next;
        int unsigned c_next;
        product   = ion_q8_product(rows[row][e], 32'(weight));
        remainder = (mode == ModeWeighted) ? ion_q8_remainder(rows[row][e], 32'(weight)) : 0;
        if (!present[part]) begin
          s[part][e] = product;
          c[part][e] = remainder;
        end else if (mode == ModeMax) begin
          s[part][e] = ion_fp_max(s[part][e], product);
          c[part][e] = 0;
        end else begin
          if (mode == ModeWeighted) begin
            ion_q8_kahan(s[part][e], c[part][e], product, remainder, s_next, c_next);
          end else begin
            ion_fp_kahan(s[part][e], c[part][e], product, s_next, c_next);
          end
          s[part][e] = s_next;
          c[part][e] = c_next;
        end
      end
      present[part] = 1'b1;
    end

    // Merge through the fixed tree
    width = Partials;
    while (width > 1) begin
      for (int unsigned node = 0; node < width / 2; node++) begin
        int unsigned left;
        int unsigned right;
        left  = 2 * node;
        right = 2 * node + 1;
        for (int unsigned e = 0; e < dim; e++) begin
          int unsigned s_out;
          int unsigned c_out;
          if (present[left] && present[right]) begin
            if (mode == ModeMax) begin
              s_out = ion_fp_max(s[left][e], s[right][e]);
              c_out = 0;
            end else begin
              ion_fp_node(s[left][e], c[left][e], s[right][e], c[right][e], s_out, c_out);
            end
          end else if (present[left] || present[right]) begin
            int unsigned only;
            only = present[left] ? left : right;
            if (mode == ModeMax) begin
              s_out = s[only][e];
              c_out = 0;
            end else begin
              ion_fp_pass(s[only][e], c[only][e], s_out, c_out);
            end
          end else begin
            s_out = 0;
            c_out = 0;
          end
          s[node][e] = s_out;
          c[node][e] = c_out;
        end
        present[node] = present[left] || present[right];
      end
      width = width / 2;
    end

    for (int unsigned e = 0; e < dim; e++) begin
      result.push_back((mode == ModeMax) ? s[0][e] : ion_fp_final(s[0][e], c[0][e]));
    end
  endfunction

  // Work out the expected rows, status and addresses of a job
  function automatic void finish_job(job_spec job);
    logic [31:0] result[$];
    job.out_stride = job.row_bytes + 32 * $urandom_range(0, 3);
    // Start each job somewhere in a fresh region, often close to a page end
    job.out_addr = next_region + addr_t'(32 * $urandom_range(0, 127));
    next_region = next_region + addr_t'(64 * 1024 * 1024);
    job.cpl_addr = next_region - addr_t'(PageBytes) + addr_t'(32 * $urandom_range(0, 127));
    job.expect_status = job.end_status;
    job.first_bad = 32'hFFFF_FFFF;
    foreach (job.bags[index]) begin
      bag_spec b;
      b = job.bags[index];
      // A row error needs a row to fail
      if (b.kind == BagRowError && b.rows == 0) b.kind = BagNormal;
      b.addr = job.out_addr + addr_t'(index) * addr_t'(job.out_stride);
      b.written = (b.kind != BagDiscard);
      b.poisoned = (b.kind == BagIndexRange) || (b.kind == BagTooLong) || (b.kind == BagRowError);
      b.status = '0;
      b.status.index_range = (b.kind == BagIndexRange);
      b.status.bag_too_long = (b.kind == BagTooLong);
      b.status.row_read_err = (b.kind == BagRowError);
      b.expect_words.delete();
      if (b.written) begin
        job.expect_status |= b.status;
        if (b.poisoned) begin
          for (int unsigned e = 0; e < job.dim; e++) begin
            b.expect_words.push_back(model.format(job.fmt, CanonNan));
          end
          if (job.first_bad == 32'hFFFF_FFFF) job.first_bad = index;
        end else begin
          if (job.q8) pool_q8_bag(job.mode, job.dim, b.values, b.weights, result);
          else model.pool_bag(job.mode, job.dim, b.data, b.weights, result);
          foreach (result[e]) b.expect_words.push_back(model.format(job.fmt, result[e]));
        end
      end
      for (int unsigned offset = 0; offset < job.row_bytes; offset += 32) begin
        if (b.written) expected_addr[b.addr+offset] = 1'b1;
      end
    end
    expected_addr[job.cpl_addr] = 1'b1;
  endfunction

  // Queue a job's beats and tokens behind the earlier jobs
  task automatic post_job(job_spec job);
    int unsigned slot;
    int unsigned row_beats;
    if (lowest_slot) begin
      // Take the lowest free slot, as admission does
      slot = NumJobs;
      while (slot == NumJobs) begin
        foreach (slot_busy[candidate]) begin
          if (!slot_busy[candidate] && slot == NumJobs) slot = candidate;
        end
        if (slot == NumJobs) @(posedge clk);
      end
    end else begin
      slot = job.number % NumJobs;
      while (slot_busy[slot]) @(posedge clk);
    end
    job.slot = slot;
    finish_job(job);
    row_beats = job.dim / Lanes;

    job_table[slot] = '0;
    job_table[slot].ring = job.ring;
    job_table[slot].seq = job.seq;
    job_table[slot].cookie = job.cookie;
    job_table[slot].cpl_addr = job.cpl_addr;
    job_table[slot].status = job.end_status;
    // Leave the row fields of a job that failed at admission zero
    if (!job.failed) begin
      job_table[slot].mode = job.mode;
      job_table[slot].fmt = job.fmt;
      job_table[slot].num_bags = job.bags.size();
      job_table[slot].out_addr = job.out_addr;
      job_table[slot].out_stride = job.out_stride;
      job_table[slot].row_beats = 5'(row_beats);
    end
    slot_busy[slot] = 1'b1;
    slot_job[slot]  = job;
    pending.push_back(job);

    foreach (job.bags[index]) begin
      bag_spec b;
      int unsigned error_row;
      int unsigned skip_row;
      b = job.bags[index];
      error_row = (b.rows > 0) ? $urandom_range(b.rows - 1) : 0;
      skip_row = error_row;
      for (int unsigned row = 0; row < b.rows && b.kind != BagTooLong; row++) begin
        int unsigned order[$];
        if (b.kind == BagIndexRange && row == skip_row) continue;
        group_order(row_beats, job.q8, order);
        foreach (order[slot_index]) begin
          ion_grp_t item;
          int unsigned beat;
          beat = order[slot_index];
          item = '0;
          item.group = RowBeatWidth'(beat);
          item.err = (b.kind == BagRowError) && (row == error_row);
          item.tok.kind = TokRow;
          item.tok.job = JobWidth'(slot);
          item.tok.mode = job.mode;
          item.tok.q8 = job.q8;
          item.tok.row_beats = 5'(row_beats);
          item.tok.partial = PartialWidth'(row % Partials);
          item.tok.first = (row < Partials);
          item.tok.weight = (job.mode == ModeWeighted) ? b.weights[row] : 16'($urandom);
          item.tok.bag = index;
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            item.data[lane*ValueWidth+:ValueWidth] = job.q8 ? b.values[row][beat*Lanes+lane] :
                {b.data[row][beat*Lanes+lane], 16'h0000};
          end
          grp_queue.push_back(item);
        end
      end
      begin
        ion_grp_t item;
        item = '0;
        item.tok.kind = TokBagEnd;
        item.tok.job = JobWidth'(slot);
        item.tok.mode = job.mode;
        item.tok.row_beats = 5'(row_beats);
        item.tok.bag = index;
        item.tok.discard = (b.kind == BagDiscard);
        item.tok.status.index_range = (b.kind == BagIndexRange);
        item.tok.status.bag_too_long = (b.kind == BagTooLong);
        grp_queue.push_back(item);
      end
    end
    begin
      ion_grp_t item;
      item = '0;
      item.tok.kind = TokJobEnd;
      item.tok.job = JobWidth'(slot);
      item.tok.status = job.end_status;
      grp_queue.push_back(item);
    end
  endtask

  // Queue a job of equal bags
  task automatic post_equal_bags(
      input string name, input ion_mode_e mode, input ion_fmt_e fmt, input int unsigned dim,
      input int unsigned bags, input int unsigned rows, input flavor_e flavor, input bit q8 = 1'b0);
    job_spec job;
    job = new_job(name, mode, fmt, dim, q8);
    for (int unsigned index = 0; index < bags; index++) begin
      job.bags.push_back(make_bag(job, BagNormal, rows, flavor));
    end
    post_job(job);
  endtask

  // A job of random mode, output format and dimension
  function automatic job_spec random_job(input string name);
    return new_job(
        name,
        ion_mode_e'($urandom_range(
            2
        )),
        ion_fmt_e'($urandom_range(
            1
        )),
        64 + 16 * $urandom_range(
            12)
    );
  endfunction

  // Draw the rows of a random bag: empty, short, medium or up to big_rows
  function automatic int unsigned random_rows(input int unsigned big_rows);
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 10) return 0;
    else if (pick < 60) return $urandom_range(1, 12);
    else if (pick < 97) return $urandom_range(13, 64);
    else return $urandom_range(65, big_rows);
  endfunction

  // Release driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_valid <= 1'b0;
      grp <= '0;
    end else if (!grp_valid || grp_ready) begin
      if (grp_queue.size() != 0 && $urandom_range(99) >= grp_gap_rate) begin
        grp_valid <= 1'b1;
        grp <= grp_queue.pop_front();
      end else begin
        grp_valid <= 1'b0;
      end
    end
  end

  // Write side of the memory port
  aw_t aw_queue[$];
  wbeat_t w_data[$];
  bit w_last[$];
  b_t b_queue[$];
  int unsigned job_bursts[NumJobs];
  longint unsigned last_b_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_aw_ready <= 1'b0;
      wr_w_ready <= 1'b0;
      wr_busy <= '0;
      wr_err <= '0;
      cpl_rsp_valid <= 1'b0;
      cpl_rsp_job <= '0;
      cpl_rsp_err <= 1'b0;
      aw_queue.delete();
      w_data.delete();
      w_last.delete();
      b_queue.delete();
      last_b_due = 0;
      foreach (job_bursts[job]) job_bursts[job] = 0;
    end else begin
      logic [NumJobs-1:0] err_next;
      err_next = wr_err;

      // Take requests and beats
      if (wr_aw_valid && wr_aw_ready) begin
        aw_t aw;
        aw.addr  = wr_aw.addr;
        aw.beats = int'(wr_aw.len) + 1;
        aw.job   = wr_aw.job;
        aw.cpl   = wr_aw.cpl;
        if (aw.addr[4:0] != 0) fail($sformatf("AW address %h not beat aligned", aw.addr));
        if (aw.beats > 16) fail($sformatf("AW of %0d beats", aw.beats));
        if ((aw.addr % PageBytes) + 32 * aw.beats > PageBytes) begin
          fail($sformatf("AW at %h of %0d beats crosses a page", aw.addr, aw.beats));
        end
        if (aw.cpl && aw.beats != 1) fail("completion write longer than one beat");
        if (!aw.cpl) job_bursts[aw.job]++;
        aw_queue.push_back(aw);
      end
      if (wr_w_valid && wr_w_ready) begin
        w_data.push_back(wr_w.data);
        w_last.push_back(wr_w.last);
      end

      // Complete bursts whose beats have all arrived
      while (aw_queue.size() != 0 && w_data.size() >= aw_queue[0].beats) begin
        aw_t aw;
        b_t  b;
        aw = aw_queue.pop_front();
        for (int unsigned beat = 0; beat < aw.beats; beat++) begin
          addr_t a;
          bit last;
          a = aw.addr + addr_t'(32 * beat);
          last = w_last.pop_front();
          if (last != (beat == aw.beats - 1))
            fail($sformatf("W last wrong in burst at %h", aw.addr));
          if (!expected_addr.exists(a)) fail($sformatf("write to unexpected address %h", a));
          written[a] = w_data.pop_front();
          write_count[a] = write_count.exists(a) ? write_count[a] + 1 : 1;
        end
        b.job = aw.job;
        b.cpl = aw.cpl;
        b.err = aw.cpl ? slot_job[aw.job].cpl_error :
            (slot_job[aw.job].write_error && ($urandom_range(1) == 0));
        b.due = cycle + $urandom_range(b_delay_max);
        if (b.due < last_b_due) b.due = last_b_due;
        last_b_due = b.due;
        b_queue.push_back(b);
      end

      // Answer one burst a cycle, in order
      cpl_rsp_valid <= 1'b0;
      if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        b_t b;
        b = b_queue.pop_front();
        if (b.cpl) begin
          cpl_rsp_valid <= 1'b1;
          cpl_rsp_job   <= b.job;
          cpl_rsp_err   <= b.err;
        end else begin
          job_bursts[b.job]--;
          if (b.err) begin
            err_next[b.job] = 1'b1;
            slot_job[b.job].write_error_seen = 1'b1;
          end
        end
      end

      // A clear and an error of one job in one cycle keep the error
      if (wr_err_clr_valid && !(err_next[wr_err_clr_job] && !wr_err[wr_err_clr_job])) begin
        err_next[wr_err_clr_job] = 1'b0;
      end
      wr_err <= err_next;
      for (int unsigned job = 0; job < NumJobs; job++) wr_busy[job] <= (job_bursts[job] != 0);

      wr_aw_ready <= ($urandom_range(99) < aw_ready_rate);
      wr_w_ready  <= ($urandom_range(99) < w_ready_rate);
    end
  end

  // Check each completion against the oldest job
  task automatic check_job(job_spec job, logic [JobWidth-1:0] seen_job, logic seen_err);
    int unsigned errors;
    wbeat_t record;
    ion_status_t want_status;
    errors = failed;
    want_status = job.expect_status;
    want_status.out_write_err = job.write_error_seen;
    if (seen_job != JobWidth'(job.slot)) begin
      fail($sformatf("%s: completion for slot %0d, expected slot %0d", job.name, seen_job, job.slot
           ));
    end
    if (seen_err != job.cpl_error) begin
      fail($sformatf("%s: completion error %0d, expected %0d", job.name, seen_err, job.cpl_error));
    end

    // Completion record
    if (!written.exists(job.cpl_addr)) begin
      fail($sformatf("%s: no completion record at %h", job.name, job.cpl_addr));
    end else begin
      record = written[job.cpl_addr];
      if (record[31:0] !== 32'(want_status)) begin
        fail($sformatf("%s: status %h, expected %h", job.name, record[31:0], 32'(want_status)));
      end
      if (record[63:32] !== job.first_bad) begin
        fail($sformatf("%s: first bad bag %h, expected %h", job.name, record[63:32], job.first_bad
             ));
      end
      if (record[95:64] !== job.cookie) fail($sformatf("%s: cookie %h", job.name, record[95:64]));
      if (record[127:96] !== {13'd0, job.ring, job.seq}) begin
        fail($sformatf("%s: index %h", job.name, record[127:96]));
      end
      if (record[255:128] !== '0) fail($sformatf("%s: reserved bytes not zero", job.name));
      if (write_count[job.cpl_addr] != 1) fail($sformatf("%s: completion written twice", job.name));
    end

    // Output rows
    foreach (job.bags[index]) begin
      bag_spec b;
      int unsigned mismatches;
      b = job.bags[index];
      mismatches = 0;
      for (int unsigned offset = 0; offset < job.row_bytes; offset += 32) begin
        addr_t a;
        a = b.addr + addr_t'(offset);
        if (!b.written) begin
          if (written.exists(a)) fail($sformatf("%s: discarded row written at %h", b.name, a));
          continue;
        end
        if (!written.exists(a)) begin
          fail($sformatf("%s: row beat at %h not written", b.name, a));
          continue;
        end
        if (write_count[a] != 1)
          fail($sformatf("%s: row beat at %h written %0d times", b.name, a, write_count[a]));
        for (
            int unsigned byte_index = 0; byte_index < 32; byte_index += (job.fmt == FmtFp32) ? 4 : 2
        ) begin
          int unsigned element;
          logic [31:0] got;
          logic [31:0] want;
          element = (offset + byte_index) / ((job.fmt == FmtFp32) ? 4 : 2);
          want = b.expect_words[element];
          got = (job.fmt == FmtFp32) ? written[a][byte_index*8+:32] :
              32'(written[a][byte_index*8+:16]);
          if (got !== want) begin
            mismatches++;
            if (mismatches <= 4) begin
              fail($sformatf("%s: element %0d is %h, expected %h", b.name, element, got, want));
            end
          end
        end
      end
      if (b.written && mismatches == 0) passed++;
    end
    if (failed == errors) passed++;
    jobs_done++;
  endtask

  always @(posedge clk) begin
    if (rst_n && cpl_valid) begin
      if (pending.size() == 0) begin
        fail("completion with no job pending");
      end else begin
        job_spec job;
        job = pending.pop_front();
        check_job(job, cpl_job, cpl_err);
        slot_busy[job.slot] = 1'b0;
        if (jobs_done % 25 == 0) begin
          $display("[tb_accmerge] cycle %0d: %0d jobs complete, %0d passed, %0d failed", cycle,
                   jobs_done, passed, failed);
        end
      end
    end
  end

  // Wait for every posted job to complete
  task automatic drain(input string phase);
    longint unsigned start;
    start = cycle;
    while (pending.size() != 0 || grp_queue.size() != 0) begin
      @(posedge clk);
      if (cycle - start > Timeout) begin
        fail($sformatf("%s: timed out with %0d jobs pending", phase, pending.size()));
        break;
      end
    end
    repeat (8) @(posedge clk);
    $display("[tb_accmerge] %s done at cycle %0d: %0d passed, %0d failed", phase, cycle, passed,
             failed);
  endtask

  task automatic set_pacing(input int unsigned gaps, input int unsigned aw, input int unsigned w,
                            input int unsigned b_delay, input int unsigned errors);
    grp_gap_rate = gaps;
    aw_ready_rate = aw;
    w_ready_rate = w;
    b_delay_max = b_delay;
    write_error_rate = errors;
  endtask

  // Directed arithmetic corners, all elements of a row equal
  task automatic phase_corners();
    logic [15:0] cases[$][$];
    string names[$];
    cases.push_back('{Bf16Max, Bf16Max});
    names.push_back("overflow at a leaf");
    cases.push_back('{16'h7EC0, 16'h7EC0, 16'h7EC0, 16'h7EC0});
    names.push_back("overflow at the second level");
    cases.push_back('{16'h7E40, 16'h7E40, 16'h7E40, 16'h7E40, 16'h7E40, 16'h7E40, 16'h7E40, 16'h7E40
                    });
    names.push_back("overflow at the root");
    cases.push_back('{16'h7F7F, 16'h7300, 16'h7B7F, 16'h777F});
    names.push_back("overflow at the final addition, four rows");
    cases.push_back('{16'h7F7F, 16'h7300, 16'h7B7F, 16'h777F, 16'h0000, 16'h0000, 16'h0000, 16'h0000
                    });
    names.push_back("overflow at the final addition, eight rows");
    cases.push_back('{16'h3F80, Bf16PlusInf, 16'h4000, 16'hC000, 16'h3F80});
    names.push_back("lone infinity in one partial");
    cases.push_back('{16'h3F80, Bf16MinusInf, 16'h4000, 16'hC000, 16'h3F80, 16'h0000, 16'h3F80,
                    16'h3F80, 16'h4000});
    names.push_back("lone negative infinity, nine rows");
    cases.push_back('{16'h3F80, 16'h7FC1, 16'h4000});
    names.push_back("NaN row");
    cases.push_back('{Bf16PlusInf, 16'h3F80, 16'h4000, Bf16MinusInf, 16'h4000});
    names.push_back("opposite infinities in two partials");
    cases.push_back('{Bf16PlusInf, 16'h3F80, 16'h4000, 16'h3F80, 16'h4000, 16'h3F80, 16'h4000,
                    16'h3F80, Bf16MinusInf});
    names.push_back("opposite infinities in one partial");
    cases.push_back('{16'h7A00, 16'hFA00, 16'h3F80, 16'h7A00, 16'hFA00, 16'h3400, 16'h7A00,
                    16'hFA00, 16'hB400, 16'h3C00});
    names.push_back("large opposite values");
    cases.push_back('{16'h8000, 16'h8000});
    names.push_back("negative zeros");
    cases.push_back('{16'h8000});
    names.push_back("single negative zero");
    cases.push_back('{16'h8000, 16'h8000, 16'h8000, 16'h8000, 16'h8000, 16'h8000, 16'h8000,
                    16'h8000, 16'h8000});
    names.push_back("nine negative zeros");
    cases.push_back('{16'h0000, 16'h8000, 16'h8000});
    names.push_back("zeros of both signs");
    cases.push_back('{16'h0001, 16'h8001, 16'h0003});
    names.push_back("subnormals");

    for (int unsigned mode = 0; mode < 3; mode++) begin
      for (int unsigned fmt = 0; fmt < 2; fmt++) begin
        for (int unsigned dim_index = 0; dim_index < 2; dim_index++) begin
          job_spec job;
          int unsigned dim;
          dim = (dim_index == 0) ? 64 : 256;
          job = new_job("corners", ion_mode_e'(mode), ion_fmt_e'(fmt), dim);
          foreach (cases[index]) job.bags.push_back(fixed_bag(job, cases[index], names[index]));
          post_job(job);
        end
      end
    end

    // Check that the stimulus reaches the corners it is named for
    begin
      logic [15:0] rows[$][$];
      logic [15:0] weights[$];
      logic [31:0] result[$];
      for (int unsigned row = 0; row < cases[3].size(); row++) begin
        rows.push_back('{cases[3][row]});
        weights.push_back(Bf16One);
      end
      model.pool_bag(0, 1, rows, weights, result);
      if (result[0] != 32'h7F80_0000) fail($sformatf("final overflow case gives %h", result[0]));
      else passed++;
    end
    drain("corners");
  endtask

  // Back-to-back bags around the partial count
  task automatic phase_back_to_back(input int unsigned dims[$], input bit q8 = 1'b0);
    int unsigned sizes[5] = '{1, 7, 8, 9, 17};
    string name;
    name = q8 ? "Q8 back to back" : "back to back";
    foreach (dims[dim_index]) begin
      for (int unsigned mode = 0; mode < 3; mode++) begin
        job_spec job;
        job = new_job(name, ion_mode_e'(mode), ion_fmt_e'(mode % 2), dims[dim_index], q8);
        for (int unsigned round = 0; round < 3; round++) begin
          foreach (sizes[index]) begin
            job.bags.push_back(
                make_bag(job, BagNormal, sizes[index], (round == 2) ? FlavorCancel : FlavorRandom));
          end
        end
        post_job(job);
      end
    end
    drain(name);
  endtask

  // Poisoned, empty and discarded bags, job statuses and write errors
  task automatic phase_errors();
    for (int unsigned index = 0; index < 24; index++) begin
      job_spec job;
      job = random_job("errors");
      if ($urandom_range(2) == 0) begin
        job.end_status = ion_status_t'(16'(1 << $urandom_range(9)));
        job.end_status.out_write_err = 1'b0;
      end
      for (int unsigned bag_index = 0; bag_index < $urandom_range(0, 7); bag_index++) begin
        bag_kind_e kind;
        kind = bag_kind_e'($urandom_range(BagRowError));
        job.bags.push_back(
            make_bag(job, kind, (kind == BagTooLong) ? 0 : $urandom_range(0, 12), FlavorRandom));
      end
      post_job(job);
    end
    drain("errors");
  endtask

  // Random jobs over every dimension, mode and format
  task automatic phase_random(input int unsigned jobs, input int unsigned big_rows);
    for (int unsigned index = 0; index < jobs; index++) begin
      job_spec job;
      int unsigned bags;
      job = new_job("random", ion_mode_e'(index % 3), ion_fmt_e'((index / 3) % 2),
                    64 + 16 * (index % 13));
      bags = $urandom_range(0, 6);
      for (int unsigned bag_index = 0; bag_index < bags; bag_index++) begin
        int unsigned rows;
        rows = random_rows(big_rows);
        job.bags.push_back(make_bag(
                           job,
                           ($urandom_range(
                               19
                           ) == 0) ? BagDiscard : BagNormal,
                           rows,
                           flavor_e'($urandom_range(
                               FlavorSpecial))
                           ));
      end
      post_job(job);
    end
    drain("random");
  endtask

  // Largest bags
  task automatic phase_big();
    post_equal_bags("4096 rows", ModeSum, FmtFp32, 64, 1, 4096, FlavorCancel);
    post_equal_bags("4096 rows", ModeWeighted, FmtBf16, 256, 1, 4096, FlavorRandom);
    drain("4096 rows");
  endtask

  // Merge time and release stalls for bags of one size
  task automatic phase_throughput(input int unsigned dim, input int unsigned rows,
                                  input bit check_release);
    longint unsigned start;
    longint unsigned stalls;
    longint unsigned beats;
    longint unsigned cycles;
    longint unsigned merge_total;
    longint unsigned merge_bags;
    longint unsigned taken_at;
    bit taking;
    int unsigned row_beats;
    real utilization;
    real per_bag;

    set_pacing(0, 100, 100, 20, 0);
    row_beats = dim / Lanes;
    for (int unsigned index = 0; index < 4; index++) begin
      post_equal_bags("throughput", ModeSum, FmtFp32, dim, 10, rows, FlavorRandom);
    end

    // Measure from the second bag on, while release still has beats queued
    while (u_merge.bag_take !== 1'b1) @(posedge clk);
    @(posedge clk);
    start = cycle;
    stalls = 0;
    beats = 0;
    merge_total = 0;
    merge_bags = 0;
    taking = 1'b0;
    while (grp_queue.size() > 4) begin
      @(posedge clk);
      if (grp_valid && !grp_ready) stalls++;
      if (grp_valid && grp_ready) beats++;
      if (u_merge.bag_take && !bag.job_end) begin
        taken_at = cycle;
        taking   = 1'b1;
      end
      if (taking && bank_free) begin
        merge_total += cycle - taken_at;
        merge_bags++;
        taking = 1'b0;
      end
    end
    cycles = cycle - start;
    drain($sformatf("throughput, D=%0d, %0d-row bags", dim, rows));
    utilization = 100.0 * real'(beats) / real'(cycles);
    per_bag = (merge_bags != 0) ? real'(merge_total) / real'(merge_bags) : 0.0;
    $display(
        "[tb_accmerge] throughput D=%0d rows=%0d: release %0.1f%% of %0d cycles (%0d stalls), merge %0.1f cycles a bag against %0d reads",
        dim, rows, utilization, cycles, stalls, per_bag, 8 * row_beats);
    // Bags of nine rows or more read eight partials a beat, plus the drain and the free
    if (merge_bags == 0 || per_bag > real'(8 * row_beats + 12)) begin
      fail($sformatf("merge of a %0d-row bag took %0.1f cycles", rows, per_bag));
    end else begin
      passed++;
    end
    if (check_release) begin
      if (utilization < 95.0) begin
        fail($sformatf("release ran %0.1f%% of cycles behind %0d-row bags", utilization, rows));
      end else begin
        passed++;
      end
    end
  endtask

  // Merge rate for bags of one size, from the spacing of bank frees
  // Output is bfloat16, one write beat a result, so that the write channel
  // does not set the pace. The rate is taken from the third free to the last.
  task automatic merge_rate(input int unsigned dim, input int unsigned rows, output real per_bag);
    localparam int unsigned Jobs = 2;
    localparam int unsigned BagsPerJob = 12;
    longint unsigned first_at;
    longint unsigned last_at;
    int unsigned frees;

    set_pacing(0, 100, 100, 20, 0);
    for (int unsigned index = 0; index < Jobs; index++) begin
      post_equal_bags("merge rate", ModeSum, FmtBf16, dim, BagsPerJob, rows, FlavorRandom);
    end

    // Time every bank free until the last bag is merged
    frees = 0;
    first_at = 0;
    last_at = 0;
    while (frees < Jobs * BagsPerJob) begin
      @(posedge clk);
      if (bank_free) begin
        frees++;
        if (frees == 3) first_at = cycle;
        last_at = cycle;
      end
    end
    drain($sformatf("merge rate, D=%0d, %0d-row bags", dim, rows));
    per_bag = real'(last_at - first_at) / real'(Jobs * BagsPerJob - 3);
  endtask

  // Cycles a beat for bags of one size, at 64 and 256 dimensions
  // A bag may take a fixed allowance beyond its reads, for the accumulator
  // drain and for the late read of a pass-through partial, which holds the
  // bank a little longer. The steady-state cost of one more beat is the
  // difference of the two sizes and must not exceed the reads of a beat.
  task automatic phase_merge_rate(input int unsigned rows);
    localparam int unsigned SmallDim = 64;
    localparam int unsigned LargeDim = 256;
    localparam int unsigned BagAllowance = 32;
    localparam real SlopeAllowance = 0.25;
    int unsigned reads;
    real per_bag[2];
    real slope;

    reads = (rows < Partials) ? rows : Partials;
    merge_rate(SmallDim, rows, per_bag[0]);
    merge_rate(LargeDim, rows, per_bag[1]);
    slope = (per_bag[1] - per_bag[0]) / real'((LargeDim - SmallDim) / Lanes);
    $display(
        "[tb_accmerge] merge rate of %0d-row bags: %0.1f cycles a bag at D=%0d, %0.1f at D=%0d, %0.2f cycles a beat against %0d reads",
        rows, per_bag[0], SmallDim, per_bag[1], LargeDim, slope, reads);
    for (int unsigned index = 0; index < 2; index++) begin
      int unsigned beats;
      beats = ((index == 0) ? SmallDim : LargeDim) / Lanes;
      if (per_bag[index] > real'(reads * beats + BagAllowance)) begin
        fail($sformatf(
             "%0d-row bags of %0d beats take %0.1f cycles, above %0d reads a beat and %0d",
             rows,
             beats,
             per_bag[index],
             reads,
             BagAllowance
             ));
      end else begin
        passed++;
      end
    end
    if (slope > real'(reads) + SlopeAllowance) begin
      fail($sformatf("%0d-row bags merge at %0.2f cycles a beat, above %0d", rows, slope, reads));
    end else begin
      passed++;
    end
  endtask

  // Jobs that fail at admission, jobs stopped in mid-bag and slot reuse
  // A failed job has only a job end and zero row fields in its slot. Slots
  // are taken lowest first, so a slot is reused while older completions wait.
  task automatic phase_failed_jobs(input int unsigned jobs);
    lowest_slot = 1'b1;
    for (int unsigned index = 0; index < jobs; index++) begin
      job_spec job;
      int unsigned pick;
      int unsigned bags;
      pick = $urandom_range(3);
      job  = random_job("failed and stopped");
      case (pick)
        0: begin
          job.failed = 1'b1;
          case ($urandom_range(
              3
          ))
            0: begin
              job.end_status.desc_read_err = 1'b1;
              job.cookie = '0;
            end
            1: job.end_status.invalid_table = 1'b1;
            2: job.end_status.invalid_desc = 1'b1;
            default: job.end_status.aborted = 1'b1;
          endcase
        end
        1, 2: begin
          // Bags, then one cut short by an abort or a metadata error
          bags = $urandom_range(0, 2 * pick - 1);
          for (int unsigned bag_index = 0; bag_index < bags; bag_index++) begin
            job.bags.push_back(make_bag(job, BagNormal, $urandom_range(0, 10), FlavorRandom));
          end
          job.bags.push_back(make_bag(job, BagDiscard, $urandom_range(0, 10), FlavorRandom));
          if ($urandom_range(1) == 0) job.end_status.aborted = 1'b1;
          else job.end_status.meta_read_err = 1'b1;
        end
        default: begin
          bags = $urandom_range(1, 3);
          for (int unsigned bag_index = 0; bag_index < bags; bag_index++) begin
            job.bags.push_back(make_bag(job, BagNormal, $urandom_range(0, 12), FlavorRandom));
          end
        end
      endcase
      post_job(job);
    end
    drain("failed and stopped jobs");
    lowest_slot = 1'b0;
  endtask

  // Reset in mid-traffic, then traffic in the first cycle after reset
  task automatic phase_reset();
    job_spec job;
    set_pacing(10, 70, 70, 30, 0);
    for (int unsigned index = 0; index < 3; index++) begin
      post_equal_bags("cut by reset", ModeSum, FmtFp32, 128, 1, 20, FlavorRandom);
    end
    repeat (150) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    // Forget everything that was in flight
    pending.delete();
    grp_queue.delete();
    foreach (slot_busy[slot]) slot_busy[slot] = 1'b0;
    job = new_job("after reset", ModeMax, FmtBf16, 64);
    job.bags.push_back(make_bag(job, BagNormal, 3, FlavorRandom));
    job.bags.push_back(make_bag(job, BagNormal, 0, FlavorRandom));
    post_job(job);
    rst_n <= 1'b1;
    drain("reset in traffic");
  endtask

`ifdef ION_BUILD_Q
  // Directed Q8 corners, all elements of row i equal
  task automatic phase_q8_corners();
    logic [31:0] cases[$][$];
    logic [15:0] weights[$][$];
    string names[$];

    // A remainder that only the compensation keeps: rows 0 and 1 cancel in
    // their high parts and leave 2^-30
    cases.push_back('{32'h3F80_0001, 32'hBF81_0001});
    weights.push_back('{16'h3F81, 16'h3F80});
    names.push_back("remainder left after cancellation");
    // Dequantized q = 1 with scale 1 + 2^-23 and bias -1.0
    cases.push_back('{32'h3400_0000, 32'h3400_0000, 32'hB400_0000});
    weights.push_back('{16'h3F81, 16'h3F81, 16'h3F80});
    names.push_back("small dequantized value");
    // Remainders carried through later rows of one partial
    cases.push_back('{32'h3F80_0001, 32'h3F80_0003, 32'h3F80_0005, 32'h3F80_0007, 32'h3F80_0009,
                    32'h3F80_000B, 32'h3F80_000D, 32'h3F80_000F, 32'hBF80_0001, 32'h3F80_0003,
                    32'hBF80_0005, 32'h3F80_0007, 32'hBF80_0009, 32'h3F80_000B, 32'hBF80_000D,
                    32'h3F80_000F, 32'h3F80_0011});
    weights.push_back('{16'h3F81, 16'h3F83, 16'h3F85, 16'h3F87, 16'h3F89, 16'h3F8B, 16'h3F8D,
                      16'h3F8F, 16'h3F91, 16'h3F93, 16'h3F95, 16'h3F97, 16'h3F99, 16'h3F9B,
                      16'h3F9D, 16'h3F9F, 16'h3FA1});
    names.push_back("remainders over seventeen rows");
    // t overflows in partial 0 at row 8
    cases.push_back('{32'h7F7F_FFFF, 32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001,
                    32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001, 32'h7F7F_FFFF, 32'h3F80_0001});
    weights.push_back('{16'h3F80, 16'h3F81, 16'h3F81, 16'h3F81, 16'h3F81, 16'h3F81, 16'h3F81,
                      16'h3F81, 16'h3F80, 16'h3F81});
    names.push_back("overflow of t");
    // The product overflows, so its remainder is +0
    cases.push_back('{32'h7F00_0001, 32'h3F80_0001, 32'hFF00_0001});
    weights.push_back('{16'h4080, 16'h3F81, 16'h3F80});
    names.push_back("product overflow");
    cases.push_back('{32'h3F80_0001, 32'h7F80_0000, 32'h3F80_0003, 32'h3F80_0001, 32'h3F80_0005,
                    32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001});
    weights.push_back('{16'h3F81, 16'h3F81, 16'h3F81, 16'h3F81, 16'h3F81, 16'h3F81, 16'h3F81,
                      16'h3F81, 16'h3F81, 16'h3F81});
    names.push_back("lone infinity");
    cases.push_back('{32'h7F80_0000, 32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001,
                    32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001, 32'hFF80_0000});
    weights.push_back('{16'h3F80, 16'h3F81, 16'h3F81, 16'h3F81, 16'h3F81, 16'h3F81, 16'h3F81,
                      16'h3F81, 16'h3F80});
    names.push_back("opposite infinities in one partial");
    cases.push_back('{32'h3F80_0001, 32'h7FC0_1234, 32'h3F80_0001});
    weights.push_back('{16'h3F81, 16'h3F81, 16'h3F81});
    names.push_back("NaN row");
    // A subnormal product whose remainder rounds to -0, then zero rows
    cases.push_back('{32'h8000_0003, 32'h8000_0000, 32'h0000_0000, 32'h8000_0000, 32'h8000_0000,
                    32'h8000_0000, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000, 32'h8000_0003});
    weights.push_back('{16'h3F40, 16'h3F80, 16'h3F80, 16'h3F80, 16'h3F80, 16'h3F80, 16'h3F80,
                      16'h3F80, 16'h3F80, 16'h3F40});
    names.push_back("negative zero remainder");
    cases.push_back('{32'h8000_0000, 32'h8000_0000, 32'h8000_0000});
    weights.push_back('{16'h3F80, 16'hBF80, 16'h3F80});
    names.push_back("negative zeros");
    cases.push_back('{32'h0040_0001, 32'h80C0_0003, 32'h0100_0001, 32'h0080_0007});
    weights.push_back('{16'h3F81, 16'h3F7F, 16'h3E81, 16'h3F01});
    names.push_back("products near the normal range");

    for (int unsigned mode = 0; mode < 3; mode++) begin
      for (int unsigned fmt = 0; fmt < 2; fmt++) begin
        for (int unsigned dim_index = 0; dim_index < 2; dim_index++) begin
          job_spec job;
          int unsigned dim;
          dim = (dim_index == 0) ? 80 : 256;
          job = new_job("Q8 corners", ion_mode_e'(mode), ion_fmt_e'(fmt), dim, 1'b1);
          foreach (cases[index]) begin
            job.bags.push_back(fixed_bag_q8(job, cases[index], weights[index], names[index]));
          end
          post_job(job);
        end
      end
    end

    // Check that the first case depends on the remainder
    begin
      logic [31:0] rows  [$] [$];
      logic [31:0] result[$];
      rows.push_back('{cases[0][0]});
      rows.push_back('{cases[0][1]});
      pool_q8_bag(ModeWeighted, 1, rows, weights[0], result);
      if (result[0] != 32'h3080_0000) fail($sformatf("remainder case gives %h", result[0]));
      else passed++;
    end
    drain("Q8 corners");
  endtask

  // Random Q8 jobs over every dimension, mode and format, with bf16 jobs between them
  task automatic phase_q8_random(input int unsigned jobs, input int unsigned big_rows);
    for (int unsigned index = 0; index < jobs; index++) begin
      job_spec job;
      int unsigned bags;
      job = new_job(
          "Q8 random",
          ion_mode_e'(index % 3),
          ion_fmt_e'((index / 3) % 2),
          64 + 16 * (index % 13),
          (index % 4) != 3
      );
      bags = $urandom_range(0, 6);
      for (int unsigned bag_index = 0; bag_index < bags; bag_index++) begin
        int unsigned rows;
        int unsigned pick;
        bag_kind_e   kind;
        rows = random_rows(big_rows);
        pick = $urandom_range(19);
        if (pick == 0) kind = BagDiscard;
        else if (pick == 1) kind = BagRowError;
        else if (pick == 2) kind = BagIndexRange;
        else kind = BagNormal;
        job.bags.push_back(
            make_bag(
            job, kind, rows, (pick % 5 == 4) ? FlavorTiny : flavor_e'($urandom_range(FlavorSpecial))
            ));
      end
      post_job(job);
    end
    drain("Q8 random");
  endtask

  // Largest Q8 bags
  task automatic phase_q8_big();
    post_equal_bags("Q8 4096 rows", ModeWeighted, FmtFp32, 80, 1, 4096, FlavorCancel, 1'b1);
    post_equal_bags("Q8 4096 rows", ModeSum, FmtBf16, 64, 1, 4096, FlavorRandom, 1'b1);
    drain("Q8 4096 rows");
  endtask
`endif

  initial begin
    int unsigned scale;
    model = new();
    passed = 0;
    failed = 0;
    jobs_done = 0;
    job_count = 0;
    next_region = 48'h10_0000_0000;
    foreach (slot_busy[slot]) slot_busy[slot] = 1'b0;
    foreach (job_table[slot]) job_table[slot] = '0;
    lowest_slot = 1'b0;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    set_pacing(20, 70, 70, 40, 0);

    rst_n = 1'b0;
    cycle = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("[tb_accmerge] directed arithmetic corners");
    phase_corners();
    $display("[tb_accmerge] back-to-back bags of 1, 7, 8, 9 and 17 rows");
    set_pacing(0, 80, 80, 30, 0);
    phase_back_to_back('{64, 256});
    $display("[tb_accmerge] poisoned, empty and discarded bags and write errors");
    set_pacing(15, 60, 60, 60, 15);
    phase_errors();
    $display("[tb_accmerge] jobs failed at admission or stopped in mid-bag, slots reused");
    set_pacing(5, 80, 80, 120, 10);
    phase_failed_jobs(60);
    $display("[tb_accmerge] random jobs");
    set_pacing(10, 75, 75, 50, 5);
    phase_random(80 * scale, 300);
    $display("[tb_accmerge] 4096-row bags");
    set_pacing(0, 90, 90, 20, 0);
    phase_big();
    $display("[tb_accmerge] merge throughput");
    phase_throughput(128, 20, 1'b1);
    phase_throughput(64, 12, 1'b0);
    phase_throughput(256, 9, 1'b0);
    $display("[tb_accmerge] merge rate of bags of 1 to 8 rows");
    for (int unsigned rows = 1; rows <= Partials; rows++) phase_merge_rate(rows);
    $display("[tb_accmerge] reset in traffic");
    phase_reset();
`ifdef ION_BUILD_Q
    $display("[tb_accmerge] Q8 arithmetic corners");
    set_pacing(20, 70, 70, 40, 0);
    phase_q8_corners();
    $display("[tb_accmerge] back-to-back Q8 bags of 1, 7, 8, 9 and 17 rows");
    set_pacing(0, 80, 80, 30, 0);
    phase_back_to_back('{64, 80, 256}, 1'b1);
    $display("[tb_accmerge] random Q8 and bf16 jobs");
    set_pacing(10, 75, 75, 50, 5);
    phase_q8_random(60 * scale, 300);
    $display("[tb_accmerge] 4096-row Q8 bags");
    set_pacing(0, 90, 90, 20, 0);
    phase_q8_big();
`endif

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
