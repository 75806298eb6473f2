// Reorder buffer test classes

package tb_rob_pkg;
  import ion_pkg::*;

  localparam int unsigned MaxReads = 128;
  localparam int unsigned MaxBeats = 512;
  localparam int unsigned RowIds = 16;
  localparam int unsigned PageBeats = 128;
  localparam int unsigned DropLatencyMax = 2;

  // Q8 rows: D from 64 to 256 in steps of 16, read as (G >> 1) + 1 beats of G = D/16 groups
  localparam int unsigned Q8DimMin = 64;
  localparam int unsigned Q8DimMax = 256;
  localparam int unsigned Q8DimStep = 16;
  localparam int unsigned Q8Dims = (Q8DimMax - Q8DimMin) / Q8DimStep + 1;
  localparam int unsigned Q8MaxBeats = (Q8DimMax / 16 / 2) + 1;

  function automatic int unsigned q8_read_beats(input int unsigned groups);
    return (groups >> 1) + 1;
  endfunction

  // Traffic knobs of one test case
  class tb_rob_profile;
    string       name           = "default";
    int unsigned req_rate       = 100;
    int unsigned ar_rate        = 100;
    int unsigned r_rate         = 100;
    int unsigned rel_rate       = 100;
    int unsigned latency_min    = 1;
    int unsigned latency_max    = 40;
    int unsigned err_percent    = 0;
    int unsigned beats_min      = 4;
    int unsigned beats_max      = 16;
    int unsigned split_percent  = 10;
    int unsigned bags_min       = 0;
    int unsigned bags_max       = 3;
    int unsigned rows_min       = 0;
    int unsigned rows_max       = 10;
    int unsigned jobs           = 20;

    // Q8 tables: share of jobs, dimension range, and the sweeps of the directed cases
    int unsigned q8_percent     = 0;
    int unsigned dim_min        = Q8DimMin;
    int unsigned dim_max        = Q8DimMax;
    bit          dim_sweep      = 1'b0;
    bit          split_sweep    = 1'b0;

    // Extra wait before the beat that holds a Q8 row's last beat
    int unsigned last_delay_min = 0;
    int unsigned last_delay_max = 0;
  endclass

  // One row read as sent and as memory returned it
  class tb_rob_read;
    ion_row_req_t                 req;
    int unsigned                  number;
    logic         [DataWidth-1:0] data             [$];
    bit                           err;
    int unsigned                  returned;
    int unsigned                  released;
    int unsigned                  ready_cycle;
    int unsigned                  last_ready_cycle;
    bit                           holds_row_last;

    function new(input ion_row_req_t req, input int unsigned number);
      this.req = req;
      this.number = number;
      this.err = 1'b0;
      this.returned = 0;
      this.released = 0;
      this.holds_row_last = req.tok.q8
          && int'(req.tok.beat_base) + int'(req.beats) == q8_read_beats(req.tok.row_beats);
    endfunction

    function int unsigned beats();
      return int'(req.beats);
    endfunction

    function int unsigned base();
      return int'(req.tok.beat_base);
    endfunction
  endclass

  // One entry of the expected release order: a token, a bf16 read, or a Q8 row of one or two reads
  class tb_rob_entry;
    ion_row_req_t req;
    tb_rob_read   read;
    tb_rob_read   parts    [$];
    int unsigned  released;

    function bit q8();
      return req.tok.kind == TokRow && req.tok.q8;
    endfunction

    // Read beats of the whole Q8 row
    function int unsigned row_beats();
      return q8_read_beats(req.tok.row_beats);
    endfunction

    function int unsigned parts_beats();
      int unsigned sum;
      sum = 0;
      foreach (parts[index]) begin
        sum += parts[index].beats();
      end
      return sum;
    endfunction

    // Row beat of the n-th release of a Q8 row: the last beat, then the rest in order
    function int unsigned q8_beat(input int unsigned n);
      return (n == 0) ? row_beats() - 1 : n - 1;
    endfunction

    function tb_rob_read part_of(input int unsigned beat);
      foreach (parts[index]) begin
        if (beat >= parts[index].base() && beat < parts[index].base() + parts[index].beats()) begin
          return parts[index];
        end
      end
      return null;
    endfunction
  endclass

  // Request stream of whole jobs
  class tb_rob_stimulus;
    ion_row_req_t pending[$];
    int unsigned next_slot;
    int unsigned jobs_made;

    function void clear();
      pending.delete();
      next_slot = 0;
      jobs_made = 0;
    endfunction

    function ion_tok_t random_tok(input ion_tok_kind_e kind, input int unsigned slot,
                                  input int unsigned bag);
      ion_tok_t tok;
      tok         = '0;
      tok.kind    = kind;
      tok.job     = JobWidth'(slot);
      tok.mode    = ion_mode_e'($urandom_range(2));
      tok.weight  = 16'($urandom);
      tok.bag     = 32'(bag);
      tok.discard = ($urandom_range(99) < 5);
      tok.status  = ion_status_t'($urandom_range(3) == 0 ? 16'($urandom) & 16'h03FF : 16'h0);
      return tok;
    endfunction

    // Add one row: row_beats read beats, and for a Q8 row its group count
    function void add_row(input tb_rob_profile profile, input int unsigned slot,
                          input int unsigned bag, input int unsigned row,
                          input int unsigned row_beats, input bit q8, input int unsigned groups);
      ion_row_req_t req;
      int unsigned first_part;
      logic [AddrWidth-13:0] page;

      page = (AddrWidth - 12)'({$urandom, $urandom});
      req = '0;
      req.tok = random_tok(TokRow, slot, bag);
      req.tok.row_beats = 5'(q8 ? groups : row_beats);
      req.tok.q8 = q8;
      req.tok.partial = PartialWidth'(row % Partials);
      req.tok.first = (row < Partials);

      // Split a row across a page boundary, at every point in turn in the sweep
      first_part = 0;
      if (profile.split_sweep) begin
        first_part = row % row_beats;
      end else if (row_beats > 1 && $urandom_range(99) < profile.split_percent) begin
        first_part = $urandom_range(row_beats - 1, 1);
      end
      if (first_part != 0) begin
        req.addr = {page, 12'((PageBeats - first_part) * BeatBytes)};
        req.beats = BeatCountWidth'(first_part);
        req.tok.beat_base = '0;
        pending.push_back(req);
        req.addr = {page + 1'b1, 12'h000};
        req.beats = BeatCountWidth'(row_beats - first_part);
        req.tok.beat_base = RowBeatWidth'(first_part);
        pending.push_back(req);
      end else begin
        req.addr = {page, 12'($urandom_range(PageBeats - row_beats) * BeatBytes)};
        req.beats = BeatCountWidth'(row_beats);
        req.tok.beat_base = '0;
        pending.push_back(req);
      end
    endfunction

    function void add_job(input tb_rob_profile profile);
      int unsigned  slot;
      int unsigned  row_beats;
      int unsigned  bags;
      int unsigned  groups;
      bit           q8;
      ion_row_req_t token;

      slot = next_slot;
      next_slot = (next_slot + 1) % NumJobs;
      row_beats = $urandom_range(profile.beats_max, profile.beats_min);

      // A job reads one table, bf16 or Q8
      q8 = ($urandom_range(99) < profile.q8_percent);
      groups = 0;
      if (q8) begin
        if (profile.dim_sweep) begin
          groups = (Q8DimMin + Q8DimStep * (jobs_made % Q8Dims)) / 16;
        end else begin
          groups = $urandom_range(profile.dim_max / 16, profile.dim_min / 16);
        end
        row_beats = q8_read_beats(groups);
      end

      bags = $urandom_range(profile.bags_max, profile.bags_min);
      for (int unsigned bag = 0; bag < bags; bag++) begin
        int unsigned rows;
        rows = $urandom_range(profile.rows_max, profile.rows_min);
        for (int unsigned row = 0; row < rows; row++) begin
          add_row(profile, slot, bag, row, row_beats, q8, groups);
        end
        token = '0;
        token.addr = AddrWidth'({$urandom, $urandom});
        token.beats = BeatCountWidth'($urandom);
        token.tok = random_tok(TokBagEnd, slot, bag);
        pending.push_back(token);
      end
      token = '0;
      token.tok = random_tok(TokJobEnd, slot, bags);
      pending.push_back(token);
      jobs_made++;
    endfunction
  endclass

  // Row memory, stimulus driver and checker
  class tb_rob_env;
    virtual tb_rob_if                vif;
    tb_rob_profile                   profile;
    tb_rob_stimulus                  stimulus;

    tb_rob_entry                     expected           [     $];
    tb_rob_read                      awaiting_ar        [     $];
    tb_rob_read                      in_memory          [RowIds] [         $];
    int unsigned                     beat_of            [RowIds];
    int unsigned                     drops_due          [     $];
    logic             [JobWidth-1:0] drop_jobs          [     $];

    int unsigned                     cycle;
    int unsigned                     errors;
    int unsigned                     reads_accepted;
    int unsigned                     reads_issued;
    int unsigned                     reads_outstanding;
    int unsigned                     beats_outstanding;
    int unsigned                     max_reads;
    int unsigned                     max_beats;
    int unsigned                     beats_released;
    int unsigned                     tokens_released;
    int unsigned                     r_beats;
    int unsigned                     error_beats;
    int unsigned                     rel_valid_cycles;
    int unsigned                     first_ar;
    int unsigned                     last_ar;
    int unsigned                     ar_count;
    int unsigned                     first_r;
    int unsigned                     last_r;
    int unsigned                     first_rel;
    int unsigned                     last_rel;
    int unsigned                     rel_count;
    int unsigned                     live_cycles;
    bit                              req_taken;
    bit                              rel_stalled;
    ion_rel_t                        rel_held;
    bit                              force_rel_ready;
    int unsigned                     rel_grants;
    bit                              hold_memory;
    bit                              generate_more;

    // Q8 measurements
    int unsigned                     q8_rows;
    int unsigned                     q8_split_rows;
    int unsigned                     q8_tail_rows;
    int unsigned                     q8_dim_rows        [Q8Dims];
    int unsigned                     q8_dim_splits      [Q8Dims];
    bit                              q8_split_seen      [Q8Dims] [Q8MaxBeats];
    int unsigned                     q8_err_first;
    int unsigned                     q8_err_second;
    int unsigned                     q8_err_both;
    int unsigned                     q8_lead_tok_first;
    int unsigned                     q8_lead_tok_second;
    int unsigned                     second_waits;
    int unsigned                     waiting_rows;
    int unsigned                     max_waiting_rows;

    function new(input virtual tb_rob_if vif);
      this.vif = vif;
      profile  = new();
      stimulus = new();
      errors   = 0;
      cycle    = 0;
      q8_lead_tok_first  = 0;
      q8_lead_tok_second = 0;
      clear();
      clear_stats();
    endfunction

    function void report(input string what);
      errors++;
      if (errors <= 20) begin
        $error("[tb_rob] cycle %0d: %s", cycle, what);
      end
    endfunction

    // Restart the measurements of one case
    function void clear_stats();
      max_reads        = 0;
      max_beats        = 0;
      beats_released   = 0;
      tokens_released  = 0;
      r_beats          = 0;
      error_beats      = 0;
      rel_valid_cycles = 0;
      ar_count         = 0;
      rel_count        = 0;
      first_ar         = 0;
      last_ar          = 0;
      first_r          = 0;
      last_r           = 0;
      first_rel        = 0;
      last_rel         = 0;
      q8_rows          = 0;
      q8_split_rows    = 0;
      q8_tail_rows     = 0;
      q8_err_first     = 0;
      q8_err_second    = 0;
      q8_err_both      = 0;
      second_waits     = 0;
      max_waiting_rows = 0;
      foreach (q8_dim_rows[dim]) begin
        q8_dim_rows[dim]   = 0;
        q8_dim_splits[dim] = 0;
        foreach (q8_split_seen[dim][point]) begin
          q8_split_seen[dim][point] = 1'b0;
        end
      end
    endfunction

    // Split points that no released Q8 row of that dimension used, as text
    function string missing_splits();
      string text;
      text = "";
      for (int unsigned dim = 0; dim < Q8Dims; dim++) begin
        int unsigned beats;
        beats = q8_read_beats((Q8DimMin + Q8DimStep * dim) / 16);
        for (int unsigned point = 0; point < beats; point++) begin
          if (!q8_split_seen[dim][point]) begin
            text = {text, $sformatf(" D=%0d/%0d", Q8DimMin + Q8DimStep * dim, point)};
          end
        end
      end
      return text;
    endfunction

    // Forget everything in flight, as a reset does
    function void clear();
      expected.delete();
      awaiting_ar.delete();
      for (int unsigned id = 0; id < RowIds; id++) begin
        in_memory[id].delete();
        beat_of[id] = 0;
      end
      drops_due.delete();
      drop_jobs.delete();
      stimulus.clear();
      reads_accepted    = 0;
      reads_issued      = 0;
      reads_outstanding = 0;
      beats_outstanding = 0;
      waiting_rows      = 0;
      req_taken         = 1'b0;
      rel_stalled       = 1'b0;
      force_rel_ready   = 1'b0;
      rel_grants        = 0;
      hold_memory       = 1'b0;
      generate_more     = 1'b1;
    endfunction

    function bit idle();
      bit memory_empty;
      memory_empty = 1'b1;
      for (int unsigned id = 0; id < RowIds; id++) begin
        if (in_memory[id].size() != 0) begin
          memory_empty = 1'b0;
        end
      end
      return expected.size() == 0 && awaiting_ar.size() == 0 && memory_empty
             && stimulus.pending.size() == 0 && !vif.req_valid && drops_due.size() == 0;
    endfunction

    function bit all_returned();
      for (int unsigned id = 0; id < RowIds; id++) begin
        if (in_memory[id].size() != 0) begin
          return 1'b0;
        end
      end
      return awaiting_ar.size() == 0;
    endfunction

    // Drive inputs after the falling edge
    function void drive();
      int unsigned ready_ids[$];

      if (!vif.rst_n) begin
        vif.req_valid = 1'b0;
        vif.req       = '0;
        vif.ar_ready  = 1'b0;
        vif.r_valid   = 1'b0;
        vif.r         = '0;
        vif.rel_ready = 1'b0;
        return;
      end

      // Requests, held until taken
      if (!vif.req_valid || req_taken) begin
        req_taken = 1'b0;
        vif.req_valid = 1'b0;
        if (stimulus.pending.size() == 0 && generate_more && stimulus.jobs_made < profile.jobs) begin
          stimulus.add_job(profile);
        end
        if (stimulus.pending.size() != 0 && $urandom_range(99) < profile.req_rate) begin
          vif.req_valid = 1'b1;
          vif.req = stimulus.pending.pop_front();
        end
      end

      vif.ar_ready  = ($urandom_range(99) < profile.ar_rate);
      vif.rel_ready = force_rel_ready || ($urandom_range(99) < profile.rel_rate);

      // Let a counted number of offered units through while the rate holds the rest back
      if (rel_grants != 0 && vif.rel_valid) begin
        vif.rel_ready = 1'b1;
        rel_grants--;
      end

      // Read data, reordered across IDs
      vif.r_valid = 1'b0;
      // A beat that holds a Q8 row's last beat may wait longer than the rest of its read
      for (int unsigned id = 0; id < RowIds; id++) begin
        if (in_memory[id].size() != 0 && in_memory[id][0].ready_cycle <= cycle
            && (beat_of[id] + 1 < in_memory[id][0].beats()
                || in_memory[id][0].last_ready_cycle <= cycle)) begin
          ready_ids.push_back(id);
        end
      end
      if (!hold_memory && ready_ids.size() != 0 && $urandom_range(99) < profile.r_rate) begin
        int unsigned id;
        tb_rob_read  read;
        int unsigned roll;
        id = ready_ids[$urandom_range(ready_ids.size()-1)];
        read = in_memory[id][0];
        roll = $urandom_range(999);
        vif.r_valid = 1'b1;
        vif.r.id = IdWidth'(id);
        vif.r.data = {8{$urandom}};
        vif.r.resp = (roll < profile.err_percent * 5) ? RespSlvErr :
                     (roll < profile.err_percent * 10) ? RespDecErr : RespOkay;
        vif.r.last = (beat_of[id] + 1 == read.beats());
      end
    endfunction

    // Check and record at the rising edge
    function void sample ();
      cycle++;
      live_cycles = vif.rst_n ? live_cycles + 1 : 0;
      if (!vif.rst_n) begin
        if (vif.req_ready !== 1'b0 || vif.ar_valid !== 1'b0 || vif.rel_valid !== 1'b0
            || vif.drop_valid !== 1'b0) begin
          report("valid or ready high in reset");
        end
        return;
      end

      check_release();
      check_drop();
      if (vif.req_valid && !vif.req_ready && vif.req.tok.q8 && vif.req.tok.beat_base != '0) begin
        second_waits++;
      end
      take_request();
      take_ar();
      take_r();
    endfunction

    function void take_request();
      tb_rob_entry entry;
      if (!(vif.req_valid && vif.req_ready)) begin
        return;
      end
      req_taken = 1'b1;

      // The second part of a split Q8 row joins the row that its first part opened
      if (vif.req.tok.kind == TokRow && vif.req.tok.q8 && vif.req.tok.beat_base != '0) begin
        tb_rob_read read;
        entry = (expected.size() != 0) ? expected[$] : null;
        if (entry == null || !entry.q8() || entry.parts.size() != 1
            || entry.parts[0].beats() != int'(vif.req.tok.beat_base)) begin
          report($sformatf(
                 "second part at beat %0d follows no open split row", vif.req.tok.beat_base));
          return;
        end
        read = new(vif.req, reads_accepted);
        reads_accepted++;
        awaiting_ar.push_back(read);
        entry.parts.push_back(read);
        return;
      end

      entry = new();
      entry.req = vif.req;
      entry.released = 0;
      if (vif.req.tok.kind == TokRow) begin
        entry.read = new(vif.req, reads_accepted);
        reads_accepted++;
        awaiting_ar.push_back(entry.read);
        if (entry.q8()) begin
          entry.parts.push_back(entry.read);
          waiting_rows++;
          if (waiting_rows > max_waiting_rows) begin
            max_waiting_rows = waiting_rows;
          end
        end
      end
      expected.push_back(entry);
    endfunction

    function void take_ar();
      tb_rob_read  read;
      int unsigned latency;
      if (!(vif.ar_valid && vif.ar_ready)) begin
        return;
      end
      if (awaiting_ar.size() == 0) begin
        report($sformatf("AR at %h with no read request", vif.ar.addr));
        return;
      end
      read = awaiting_ar.pop_front();
      if (ar_count == 0) begin
        first_ar = cycle;
      end
      last_ar = cycle;
      ar_count++;
      if (vif.ar.addr !== read.req.addr || vif.ar.len !== 8'(read.beats() - 1)) begin
        report($sformatf(
               "AR addr %h len %0d, expected addr %h len %0d",
               vif.ar.addr,
               vif.ar.len,
               read.req.addr,
               read.beats() - 1
               ));
      end
      if (vif.ar.id !== IdWidth'(reads_issued % RowIds)) begin
        report($sformatf(
               "read %0d on ID %0d, expected ID %0d", reads_issued, vif.ar.id, reads_issued % RowIds
               ));
      end
      reads_issued++;
      reads_outstanding++;
      beats_outstanding += read.beats();
      if (reads_outstanding > MaxReads) begin
        report($sformatf("%0d reads outstanding", reads_outstanding));
      end
      if (beats_outstanding > MaxBeats) begin
        report($sformatf("%0d beats outstanding", beats_outstanding));
      end
      if (reads_outstanding > max_reads) begin
        max_reads = reads_outstanding;
      end
      if (beats_outstanding > max_beats) begin
        max_beats = beats_outstanding;
      end
      latency = $urandom_range(profile.latency_max, profile.latency_min);
      read.ready_cycle = cycle + latency;
      read.last_ready_cycle = read.ready_cycle;
      if (read.holds_row_last) begin
        read.last_ready_cycle += $urandom_range(profile.last_delay_max, profile.last_delay_min);
      end
      in_memory[vif.ar.id%RowIds].push_back(read);
    endfunction

    function void take_r();
      int unsigned id;
      tb_rob_read  read;
      if (!vif.r_valid) begin
        return;
      end
      id   = int'(vif.r.id);
      read = in_memory[id][0];
      read.data.push_back(vif.r.data);
      read.err = read.err || vif.r.resp[1];
      read.returned++;
      if (r_beats == 0) begin
        first_r = cycle;
      end
      last_r = cycle;
      r_beats++;
      if (vif.r.resp[1]) begin
        error_beats++;
      end
      beat_of[id]++;
      if (vif.r.last) begin
        void'(in_memory[id].pop_front());
        beat_of[id] = 0;
        if (read.holds_row_last) begin
          waiting_rows--;
        end
      end
    endfunction

    function void check_release();
      tb_rob_entry entry;
      ion_rel_t    want;

      vif.release_wrong = 1'b0;

      // Held output
      if (rel_stalled && (vif.rel_valid !== 1'b1 || vif.rel !== rel_held)) begin
        report("release output changed while stalled");
      end
      rel_stalled = vif.rel_valid && !vif.rel_ready;
      rel_held = vif.rel;
      if (vif.rel_valid) begin
        rel_valid_cycles++;
      end

      if (!(vif.rel_valid && vif.rel_ready)) begin
        return;
      end
      if (expected.size() == 0) begin
        vif.release_wrong = 1'b1;
        report("release with nothing expected");
        return;
      end
      if (rel_count == 0) begin
        first_rel = cycle;
      end
      last_rel = cycle;
      rel_count++;
      entry = expected[0];
      want = '0;
      want.tok = entry.req.tok;
      if (entry.q8()) begin
        check_q8_release(entry);
      end else if (entry.req.tok.kind == TokRow) begin
        if (entry.read.returned != entry.read.beats()) begin
          vif.release_wrong = 1'b1;
          report($sformatf(
                 "read %0d released with %0d of %0d beats returned",
                 entry.read.number,
                 entry.read.returned,
                 entry.read.beats()
                 ));
          void'(expected.pop_front());
          return;
        end
        want.data = entry.read.data[entry.released];
        want.beat = entry.req.tok.beat_base + RowBeatWidth'(entry.released);
        want.err  = entry.read.err;
        if (vif.rel.data !== want.data || vif.rel.beat !== want.beat || vif.rel.err !== want.err
            || vif.rel.tok !== want.tok) begin
          vif.release_wrong = 1'b1;
          report($sformatf(
                 "read %0d beat %0d: got beat %0d err %b kind %0d job %0d, expected beat %0d err %b job %0d%s",
                 entry.read.number,
                 entry.released,
                 vif.rel.beat,
                 vif.rel.err,
                 vif.rel.tok.kind,
                 vif.rel.tok.job,
                 want.beat,
                 want.err,
                 want.tok.job,
                 vif.rel.data !== want.data ? ", data differs" : ""
                 ));
        end
        entry.released++;
        beats_released++;
        if (entry.released == entry.read.beats()) begin
          void'(expected.pop_front());
          reads_outstanding--;
          beats_outstanding -= entry.read.beats();
        end
      end else begin
        if (vif.rel.tok !== want.tok) begin
          vif.release_wrong = 1'b1;
          report($sformatf(
                 "token kind %0d job %0d bag %0d, expected kind %0d job %0d bag %0d",
                 vif.rel.tok.kind,
                 vif.rel.tok.job,
                 vif.rel.tok.bag,
                 want.tok.kind,
                 want.tok.job,
                 want.tok.bag
                 ));
        end
        if (entry.req.tok.kind == TokJobEnd) begin
          drops_due.push_back(cycle);
          drop_jobs.push_back(entry.req.tok.job);
        end
        void'(expected.pop_front());
        tokens_released++;
      end
    endfunction

    // One beat of a Q8 row, against the row's own reads
    function void check_q8_release(input tb_rob_entry entry);
      tb_rob_read  part;
      ion_rel_t    want;
      int unsigned beat;
      int unsigned dim;
      bit          complete;

      // Every beat of the row, both parts of a split row included, must have arrived
      complete = (entry.parts_beats() == entry.row_beats());
      foreach (entry.parts[index]) begin
        if (entry.parts[index].returned != entry.parts[index].beats()) begin
          complete = 1'b0;
        end
      end
      if (!complete) begin
        vif.release_wrong = 1'b1;
        report($sformatf(
               "Q8 row of read %0d released at its unit %0d with %0d of %0d beats taken, not all returned",
               entry.parts[0].number,
               entry.released,
               entry.parts_beats(),
               entry.row_beats()
               ));
        void'(expected.pop_front());
        return;
      end

      beat = entry.q8_beat(entry.released);
      part = entry.part_of(beat);
      want = '0;
      want.tok = part.req.tok;
      want.data = part.data[beat-part.base()];
      want.beat = RowBeatWidth'(beat);
      want.err = part.err;

      // The beat_base of the last beat of a split row is left open by the build Q rules
      if (entry.released == 0 && entry.parts.size() == 2) begin
        if (vif.rel.tok.beat_base == entry.parts[1].req.tok.beat_base) begin
          q8_lead_tok_second++;
        end else if (vif.rel.tok.beat_base == entry.parts[0].req.tok.beat_base) begin
          q8_lead_tok_first++;
        end
        want.tok.beat_base = vif.rel.tok.beat_base;
        if (vif.rel.tok.beat_base != entry.parts[0].req.tok.beat_base
            && vif.rel.tok.beat_base != entry.parts[1].req.tok.beat_base) begin
          want.tok.beat_base = entry.parts[1].req.tok.beat_base;
        end
      end

      if (vif.rel.data !== want.data || vif.rel.beat !== want.beat || vif.rel.err !== want.err
          || vif.rel.tok !== want.tok) begin
        vif.release_wrong = 1'b1;
        report($sformatf(
               "Q8 row of read %0d, unit %0d: got beat %0d err %b kind %0d q8 %b job %0d, expected beat %0d err %b job %0d%s%s",
               entry.parts[0].number,
               entry.released,
               vif.rel.beat,
               vif.rel.err,
               vif.rel.tok.kind,
               vif.rel.tok.q8,
               vif.rel.tok.job,
               want.beat,
               want.err,
               want.tok.job,
               vif.rel.data !== want.data ? ", data differs" : "",
               vif.rel.tok !== want.tok ? ", token fields differ" : ""
               ));
      end
      // A read is done with once every one of its own beats has left
      entry.released++;
      beats_released++;
      part.released++;
      if (part.released == part.beats()) begin
        reads_outstanding--;
        beats_outstanding -= part.beats();
      end
      if (entry.released == entry.row_beats()) begin
        void'(expected.pop_front());
        dim = (int'(entry.req.tok.row_beats) * 16 - Q8DimMin) / Q8DimStep;
        q8_rows++;
        q8_dim_rows[dim]++;
        q8_split_seen[dim][entry.parts[0].beats()%entry.row_beats()] = 1'b1;
        if (entry.parts.size() == 2) begin
          q8_split_rows++;
          q8_dim_splits[dim]++;
          if (entry.parts[1].beats() == 1) begin
            q8_tail_rows++;
          end
          if (entry.parts[0].err && entry.parts[1].err) begin
            q8_err_both++;
          end else if (entry.parts[0].err) begin
            q8_err_first++;
          end else if (entry.parts[1].err) begin
            q8_err_second++;
          end
        end
      end
    endfunction

    function void check_drop();
      if (vif.drop_valid === 1'b1) begin
        if (drops_due.size() == 0) begin
          report($sformatf("drop of job %0d with no job end released", vif.drop_slot));
        end else begin
          void'(drops_due.pop_front());
          if (vif.drop_slot !== drop_jobs.pop_front()) begin
            report($sformatf("drop of job %0d out of order", vif.drop_slot));
          end
        end
      end
      if (drops_due.size() != 0 && cycle - drops_due[0] > DropLatencyMax) begin
        report("job end released with no drop");
        void'(drops_due.pop_front());
        void'(drop_jobs.pop_front());
      end
    endfunction
  endclass

endpackage
