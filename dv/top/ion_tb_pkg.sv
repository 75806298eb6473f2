// Ionia-EMB top-level testbench classes

package ion_tb_pkg;

  import ion_pkg::*;
  import ion_ref_pkg::*;
  import ion_cov_pkg::*;

  // Check counts shared by every component
  class ion_log;
    static int checks;
    static int errors;
    static int max_printed = 40;
    static int max_errors = 200;
    static int expected_failures;

    static function void fail(string msg);
      if (expected_failures > 0) begin
        expected_failures--;
        $display("flagged as expected: %s", msg);
        return;
      end
      errors++;
      if (errors <= max_printed) $error("%s", msg);
      else if (errors == max_printed + 1) $error("further errors are counted, not printed");
      if (errors >= max_errors) $fatal(1, "stopping after %0d errors", errors);
    endfunction

    static function void check(bit ok, string msg);
      if (ok) checks++;
      else fail(msg);
    endfunction
  endclass

  // Random source of one component, independent of the stimulus
  class ion_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = mix64(seed) | 64'h1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[31:0] ^ state[63:32];
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      if (hi <= lo) return lo;
      return lo + next() % (hi - lo + 1);
    endfunction

    function bit percent(int unsigned p);
      return (next() % 100) < p;
    endfunction
  endclass

  // One read burst held by the memory model
  class ion_read;
    logic [IdWidth-1:0] id;
    ion_kind_e kind;
    addr_t addr;
    int unsigned len;
    int unsigned sent;
    longint unsigned due;
    bit poison;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
  endclass

  // One write burst held by the memory model
  class ion_write;
    addr_t addr;
    int unsigned len;
    beat_t data[$];
    longint unsigned aw_cycle;
    longint unsigned b_due;
    logic [1:0] resp;
  endclass

  // Memory region of one table version
  class ion_region;
    int table_id;
    int gen;
    addr_t lo;
    addr_t hi;
    bit retired;
  endclass

  typedef class ion_scoreboard;

  // AXI4 memory, whose virtual methods the PQ testbench overrides
  class ion_axi_mem;
    virtual ion_mem_if vif;
    virtual ion_sys_if sys;
    ion_mem mem;
    ion_err_map errs;
    ion_rng rng;
    ion_scoreboard sb;

    // Timing settings
    int unsigned lat_min = 150;
    int unsigned lat_max = 300;
    int unsigned ar_stall_pct = 10;
    int unsigned r_gap_pct = 5;
    int unsigned interleave_pct = 10;
    int unsigned aw_stall_pct = 10;
    int unsigned w_stall_pct = 10;
    int unsigned b_delay_max = 20;

    // A block that may hold BREADY low clears this
    bit bready_required = 1;

    // Hold AR after the first read of a split Q8 row, while a test acts between the two reads
    bit split_hold_armed;
    bit ar_hold;
    ion_read split_first;
    ion_read after_split;

    // Hold the response of a write to one address, while a test acts with that write outstanding
    bit b_hold;
    addr_t b_hold_addr;

    // Row reads kept with the cycles of their first and last beats, where a test asks
    bit keep_row_reads;
    ion_read kept_reads[$];

    ion_region regions[$];
    ion_read pending[32][$];
    ion_read r_cur;
    ion_write aw_q[$];
    beat_t w_data[$];
    bit w_last[$];
    ion_write b_q[$];
    ion_axi_rsp_t drive;

    // Counters
    int unsigned row_reads_out;
    int unsigned row_beats_out;
    int unsigned max_row_reads_out;
    int unsigned max_row_beats_out;
    longint unsigned row_beat_cycles[$];
    longint unsigned reads_accepted;
    int unsigned err_beats_sent[addr_t];

    function new(virtual ion_mem_if vif, virtual ion_sys_if sys, ion_mem mem, ion_err_map errs,
                 longint unsigned seed);
      this.vif = vif;
      this.sys = sys;
      this.mem = mem;
      this.errs = errs;
      rng = new(seed);
      drive = '0;
    endfunction

    function void reseed(longint unsigned seed);
      rng = new(seed);
    endfunction

    // Drop everything in flight; the memory is reset with the engine
    function void reset_state();
      foreach (pending[i]) pending[i].delete();
      r_cur = null;
      aw_q.delete();
      w_data.delete();
      w_last.delete();
      b_q.delete();
      row_reads_out = 0;
      row_beats_out = 0;
      ar_hold = 0;
      split_hold_armed = 0;
      b_hold = 0;
      drive = '0;
    endfunction

    function void add_region(int table_id, int gen, addr_t lo, addr_t hi);
      ion_region r;
      r = new();
      r.table_id = table_id;
      r.gen = gen;
      r.lo = lo;
      r.hi = hi;
      regions.push_back(r);
    endfunction

    function ion_region find_region(addr_t addr);
      foreach (regions[i]) begin
        if (addr >= regions[i].lo && addr < regions[i].hi) return regions[i];
      end
      return null;
    endfunction

    // Mark a version retired; nothing may be in flight to it
    function void retire(int table_id, int gen);
      foreach (regions[i]) begin
        if (regions[i].table_id == table_id && regions[i].gen == gen) begin
          regions[i].retired = 1;
          foreach (pending[id]) begin
            for (int k = 0; k < pending[id].size(); k++) begin
              if (pending[id][k].kind == KindRow && pending[id][k].addr >= regions[i].lo &&
                  pending[id][k].addr < regions[i].hi) begin
                ion_log::fail($sformatf(
                              "retire event of table %0d gen %0d with a read of 0x%012h in flight",
                              table_id, gen, pending[id][k].addr));
              end
            end
          end
        end
      end
    endfunction

    function bit axi_burst_ok(ion_axi_ax_t ax, string channel);
      bit ok;
      ok = 1;
      if (ax.burst != 2'b01 || ax.size != 3'd5) ok = 0;
      if (ax.addr[4:0] != 0 || ax.len > 15) ok = 0;
      if (int'(ax.addr[11:0]) + (int'(ax.len) + 1) * 32 > 4096) ok = 0;
      if (ax.lock != 0 || ax.prot != 0 || ax.qos != 0 || ax.cache != 4'b0010) ok = 0;
      ion_log::check(ok, $sformatf(
                     "%s burst breaks the rules: addr 0x%012h len %0d size %0d burst %0d lock %0d cache %0d prot %0d qos %0d",
                     channel, ax.addr, ax.len, ax.size, ax.burst, ax.lock, ax.cache, ax.prot,
                     ax.qos));
      return ok;
    endfunction

    virtual function void accept_ar(ion_axi_ax_t ax);
      ion_read rd;
      rd = new();
      rd.id = ax.id;
      rd.addr = ax.addr;
      rd.len = ax.len;
      rd.sent = 0;
      rd.due = sys.cycle + rng.range(lat_min, lat_max);
      reads_accepted++;
      void'(axi_burst_ok(ax, "AR"));
      if (ax.id < NumRowIds) rd.kind = KindRow;
      else if (ax.id == DescId) rd.kind = KindDesc;
      else if (ax.id == MetaId) rd.kind = KindMeta;
      else begin
        ion_log::fail($sformatf("read with unused ID %0d", ax.id));
        rd.kind = KindMeta;
      end

      if (rd.kind == KindRow) begin
        ion_region r;
        if (split_first != null && after_split == null) after_split = rd;
        if (keep_row_reads) kept_reads.push_back(rd);
        row_reads_out++;
        row_beats_out += rd.len + 1;
        if (row_reads_out > max_row_reads_out) max_row_reads_out = row_reads_out;
        if (row_beats_out > max_row_beats_out) max_row_beats_out = row_beats_out;
        ion_log::check(row_reads_out <= NumTags, $sformatf("%0d row reads outstanding",
                                                           row_reads_out));
        ion_log::check(row_beats_out <= BufBeats, $sformatf("%0d row beats outstanding",
                                                            row_beats_out));
        r = find_region(rd.addr);
        if (r == null || rd.addr + (rd.len + 1) * 32 > r.hi) begin
          ion_log::fail($sformatf("row read 0x%012h len %0d outside every table version",
                                  rd.addr, rd.len));
          rd.poison = 1;
        end else if (r.retired) begin
          ion_log::fail($sformatf("row read 0x%012h of table %0d gen %0d after its retire event",
                                  rd.addr, r.table_id, r.gen));
          rd.poison = 1;
        end
        if (r != null && split_hold_armed && split_first_part(rd, r)) begin
          split_hold_armed = 0;
          ar_hold = 1;
          split_first = rd;
        end
      end
      if (sb != null) sb.note_read(rd);
      pending[rd.id].push_back(rd);
    endfunction

    // A read of the first part of a Q8 row that crosses a 4 KB page
    function bit split_first_part(ion_read rd, ion_region r);
      ion_version v;
      longint unsigned offset;
      if (sb == null || !sb.versions.exists(r.table_id) || !sb.versions[r.table_id].exists(r.gen)) begin
        return 0;
      end
      v = sb.versions[r.table_id][r.gen];
      offset = rd.addr - v.base;
      return v.fmt == 1 && (offset % v.stride) == 0 && rd.len + 1 < v.read_beats();
    endfunction

    // Pick the next read beat; same ID in order, any order across IDs
    function ion_read pick_read();
      int unsigned ids[$];
      int unsigned pick;
      bit in_burst;
      in_burst = r_cur != null && r_cur.sent != 0 && r_cur.sent <= r_cur.len;
      if (in_burst && !rng.percent(interleave_pct)) return r_cur;
      for (int id = 0; id < 32; id++) begin
        if (pending[id].size() != 0 && pending[id][0].due <= sys.cycle) ids.push_back(id);
      end
      if (ids.size() == 0) return in_burst ? r_cur : null;
      pick = ids[rng.range(0, ids.size() - 1)];
      return pending[pick][0];
    endfunction

    virtual function void finish_r_beat();
      ion_read rd;
      rd = r_cur;
      if (rd.sent == 0) rd.first_cycle = sys.cycle;
      if (rd.sent == rd.len) rd.last_cycle = sys.cycle;
      if (rd.kind == KindRow) begin
        row_beats_out--;
        row_beat_cycles.push_back(sys.cycle);
      end
      rd.sent++;
      if (rd.sent == rd.len + 1) begin
        void'(pending[rd.id].pop_front());
        if (rd.kind == KindRow) row_reads_out--;
      end
    endfunction

    virtual function void accept_aw(ion_axi_ax_t ax);
      ion_write wr;
      void'(axi_burst_ok(ax, "AW"));
      ion_log::check(ax.id == WriteId, $sformatf("write with ID %0d", ax.id));
      wr = new();
      wr.addr = ax.addr;
      wr.len = ax.len;
      wr.aw_cycle = sys.cycle;
      aw_q.push_back(wr);
    endfunction

    virtual function void accept_w(ion_axi_w_t w);
      ion_log::check(&w.strb, $sformatf("write beat with strobes 0x%08h", w.strb));
      w_data.push_back(w.data);
      w_last.push_back(w.last);
    endfunction

    // Pair write data with addresses in order
    virtual function void match_writes();
      while (aw_q.size() != 0 && w_data.size() >= aw_q[0].len + 1) begin
        ion_write wr;
        wr = aw_q.pop_front();
        wr.resp = 2'b00;
        for (int k = 0; k <= wr.len; k++) begin
          addr_t a;
          logic [1:0] code;
          a = wr.addr + k * 32;
          ion_log::check(w_last[0] == (k == wr.len), $sformatf(
                         "WLAST %0d on beat %0d of a %0d-beat write to 0x%012h", w_last[0], k,
                         wr.len + 1, wr.addr));
          wr.data.push_back(w_data[0]);
          mem.write_beat(a, w_data[0]);
          void'(w_data.pop_front());
          void'(w_last.pop_front());
          code = errs.lookup(KindWrite, a);
          if (code != 0) wr.resp = code;
        end
        wr.b_due = sys.cycle + rng.range(0, b_delay_max);
        if (sb != null) sb.note_write(wr);
        b_q.push_back(wr);
      end
    endfunction

    // One clock edge of every channel
    task step();
      ion_axi_req_t req;
      ion_axi_rsp_t now;
      req = vif.req;
      now = vif.rsp;

      if (!vif.rst_n) begin
        reset_state();
        vif.rsp <= '0;
        return;
      end

      // Take the transfers of this edge
      if (req.ar_valid && now.ar_ready) accept_ar(req.ar);
      if (req.aw_valid && now.aw_ready) accept_aw(req.aw);
      if (req.w_valid && now.w_ready) accept_w(req.w);
      match_writes();
      if (now.r_valid) begin
        if (req.r_ready) begin
          finish_r_beat();
          drive.r_valid = 0;
        end else begin
          ion_log::fail("RREADY low while read data is valid");
        end
      end
      if (now.b_valid) begin
        if (req.b_ready) begin
          ion_write wr;
          wr = b_q.pop_front();
          if (sb != null) sb.note_b(wr);
          drive.b_valid = 0;
        end else if (bready_required) begin
          ion_log::fail("BREADY low while a write response is valid");
        end
      end

      // Drive the next cycle
      drive.ar_ready = !rng.percent(ar_stall_pct) && !ar_hold;
      drive.aw_ready = !rng.percent(aw_stall_pct);
      drive.w_ready = !rng.percent(w_stall_pct);
      if (!drive.r_valid && !rng.percent(r_gap_pct)) begin
        r_cur = pick_read();
        if (r_cur != null) begin
          addr_t a;
          ion_region reg_now;
          a = r_cur.addr + r_cur.sent * 32;
          drive.r_valid = 1;
          drive.r.id = r_cur.id;
          drive.r.last = (r_cur.sent == r_cur.len);
          drive.r.resp = errs.lookup(r_cur.kind, a);
          if (drive.r.resp != RespOkay) begin
            err_beats_sent[a] = err_beats_sent.exists(a) ? err_beats_sent[a] + 1 : 1;
            if (sb != null) sb.cov.read_error(r_cur.kind, a, drive.r.resp);
          end
          drive.r.data = mem.read_beat(a);
          if (r_cur.kind == KindRow) begin
            reg_now = find_region(a);
            if (reg_now != null && reg_now.retired && !r_cur.poison) begin
              ion_log::fail($sformatf("row data 0x%012h returned after its retire event", a));
              r_cur.poison = 1;
            end
          end
          if (r_cur.poison) drive.r.data = {8{32'hDEAD_7FA1}};
        end
      end
      if (!drive.b_valid && b_q.size() != 0 && b_q[0].b_due <= sys.cycle &&
          !(b_hold && b_q[0].addr == b_hold_addr)) begin
        drive.b_valid = 1;
        drive.b.id = WriteId;
        drive.b.resp = b_q[0].resp;
      end
      vif.rsp <= drive;
    endtask

    task run();
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask
  endclass

  // AXI4-Lite register driver
  class ion_lite_drv;
    localparam int unsigned HandshakeLimit = 20000;
    virtual ion_reg_if vif;
    virtual ion_sys_if sys;
    ion_rng rng;
    semaphore read_lock;
    semaphore write_lock;
    int unsigned delay_pct = 30;

    // Interrupt line at the last read
    bit irq_at_ar;
    bit irq_after_r;

    function new(virtual ion_reg_if vif, virtual ion_sys_if sys, longint unsigned seed);
      this.vif = vif;
      this.sys = sys;
      rng = new(seed);
      read_lock = new(1);
      write_lock = new(1);
    endfunction

    function void reset_outputs();
      vif.req <= '0;
    endfunction

    task random_delay();
      while (rng.percent(delay_pct)) @(posedge vif.clk);
    endtask

    // Write one register and return its response
    task write_resp(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                    output logic [1:0] resp);
      bit aw_done;
      bit w_done;
      longint unsigned start;
      write_lock.get();
      random_delay();
      vif.req.aw.addr <= addr;
      vif.req.aw.prot <= '0;
      vif.req.aw_valid <= 1;
      vif.req.w.data <= data;
      vif.req.w.strb <= strb;
      vif.req.w_valid <= 1;
      aw_done = 0;
      w_done = 0;
      start = sys.cycle;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (sys.cycle - start > HandshakeLimit) begin
          $fatal(1, "register write 0x%04h not accepted after %0d cycles", addr, HandshakeLimit);
        end
        if (vif.req.aw_valid && vif.rsp.aw_ready) begin
          aw_done = 1;
          vif.req.aw_valid <= 0;
        end
        if (vif.req.w_valid && vif.rsp.w_ready) begin
          w_done = 1;
          vif.req.w_valid <= 0;
        end
      end
      vif.req.b_ready <= !rng.percent(delay_pct);
      start = sys.cycle;
      forever begin
        @(posedge vif.clk);
        if (vif.rsp.b_valid && vif.req.b_ready) break;
        if (sys.cycle - start > HandshakeLimit) begin
          $fatal(1, "register write 0x%04h not answered after %0d cycles", addr, HandshakeLimit);
        end
        vif.req.b_ready <= !rng.percent(delay_pct);
      end
      resp = vif.rsp.b_resp;
      vif.req.b_ready <= 0;
      write_lock.put();
    endtask

    task write(logic [15:0] addr, logic [31:0] data);
      logic [1:0] resp;
      write_resp(addr, data, 4'hF, resp);
      ion_log::check(resp == RespOkay, $sformatf("register write 0x%04h answered %0d", addr,
                                                  resp));
    endtask

    // Read one register and return its response
    task read_resp(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      longint unsigned start;
      read_lock.get();
      random_delay();
      vif.req.ar.addr <= addr;
      vif.req.ar.prot <= '0;
      vif.req.ar_valid <= 1;
      start = sys.cycle;
      forever begin
        @(posedge vif.clk);
        if (vif.req.ar_valid && vif.rsp.ar_ready) break;
        if (sys.cycle - start > HandshakeLimit) begin
          $fatal(1, "register read 0x%04h not accepted after %0d cycles", addr, HandshakeLimit);
        end
      end
      irq_at_ar = vif.irq;
      vif.req.ar_valid <= 0;
      vif.req.r_ready <= !rng.percent(delay_pct);
      start = sys.cycle;
      forever begin
        @(posedge vif.clk);
        if (vif.rsp.r_valid && vif.req.r_ready) break;
        if (sys.cycle - start > HandshakeLimit) begin
          $fatal(1, "register read 0x%04h not answered after %0d cycles", addr, HandshakeLimit);
        end
        vif.req.r_ready <= !rng.percent(delay_pct);
      end
      data = vif.rsp.r.data;
      resp = vif.rsp.r.resp;
      vif.req.r_ready <= 0;
      @(posedge vif.clk);
      irq_after_r = vif.irq;
      read_lock.put();
    endtask

    task read(logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      read_resp(addr, data, resp);
      ion_log::check(resp == RespOkay, $sformatf("register read 0x%04h answered %0d", addr,
                                                  resp));
    endtask

    // Read until (value & mask) == want or the cycle limit passes
    task poll(logic [15:0] addr, logic [31:0] mask, logic [31:0] want, int unsigned limit,
              output logic [31:0] data);
      longint unsigned start;
      start = sys.cycle;
      forever begin
        read(addr, data);
        if ((data & mask) == want) return;
        if (sys.cycle - start > limit) begin
          ion_log::fail($sformatf("register 0x%04h reads 0x%08h, waited for 0x%08h under 0x%08h",
                                  addr, data, want, mask));
          return;
        end
        repeat (20) @(posedge vif.clk);
      end
    endtask
  endclass

  // Output beat owner
  class ion_out_ref;
    int job_key;
    int unsigned bag;
    int unsigned beat;
  endclass

  // One posted job and what was seen of it
  class ion_job_rec;
    int key;
    int ring;
    int unsigned index;
    ion_job_expect cand[$];
    bit alive[$];
    bit abort_ok;
    bit done;
    beat_t out_beats[longint unsigned];
    int unsigned out_writes_open;
    longint unsigned last_out_b;
    longint unsigned post_cycle;
    ion_job_expect chosen;
    ion_job_expect also[$];
    int unsigned bags_seen;
    logic [31:0] record[4];
    bit mismatch_reported;
  endclass

`include "ion_read_order.svh"

  // Scoreboard
  class ion_scoreboard;
    virtual ion_sys_if sys;
    ion_ref_model model;
    ion_mem mem;
    ion_axi_mem axi;
    ion_job_cov cov;
    ion_read_order order;

    ion_job_rec jobs[int];
    ion_job_rec by_ring[8][int unsigned];
    ion_out_ref out_map[addr_t];
    int next_key;

    // Ring areas
    addr_t cpl_base[8];
    addr_t desc_base[8];
    int unsigned ring_size[8];
    int unsigned next_cpl[8];
    int unsigned cpl_b_count[8];
    int unsigned last_cpl_idx[8];
    int unsigned posted[8];
    addr_t cpl_pending_addr[$];
    int cpl_pending_ring[$];

    // Legal metadata beats
    int unsigned meta_ok[addr_t];

    // Versions and events
    ion_version versions[int][int];
    int requested_gen[64];
    int event_seen[int][int];

    // Row beat reads
    int unsigned reads_seen[addr_t];
    int unsigned reads_required[addr_t];
    int unsigned reads_optional[addr_t];

    // Results kept for order comparisons, keyed by output beat address
    beat_t results[addr_t];

    int unsigned jobs_done;
    int unsigned ambiguous_jobs;
    int unsigned bags_checked;
    longint unsigned elements_checked;
    longint unsigned last_progress;
    int dump_fd;
    bit dump_rows_done[string];

    function new(virtual ion_sys_if sys, ion_mem mem);
      this.sys = sys;
      this.mem = mem;
      model = new();
      cov = new(mem);
      order = new();
      dump_fd = 0;
    endfunction

    // Forget everything of the run before a reset
    function void reset_state();
      // Mark the reset in the dump, because tables made again reuse their numbers
      if (dump_fd != 0) $fwrite(dump_fd, "reset\n");
      dump_rows_done.delete();
      jobs.delete();
      foreach (by_ring[r]) by_ring[r].delete();
      out_map.delete();
      meta_ok.delete();
      versions.delete();
      event_seen.delete();
      reads_seen.delete();
      reads_required.delete();
      reads_optional.delete();
      order.reset_state();
      foreach (requested_gen[t]) requested_gen[t] = 0;
      foreach (next_cpl[r]) begin
        next_cpl[r] = 0;
        cpl_b_count[r] = 0;
        last_cpl_idx[r] = 0;
        posted[r] = 0;
        ring_size[r] = 0;
      end
      cpl_pending_addr.delete();
      cpl_pending_ring.delete();
      jobs_done = 0;
      bags_checked = 0;
      elements_checked = 0;
      last_progress = sys.cycle;
    endfunction

    function void set_ring(int r, addr_t desc, int unsigned size, addr_t cpl);
      desc_base[r] = desc;
      ring_size[r] = size;
      cpl_base[r] = cpl;
      next_cpl[r] = 0;
      cpl_b_count[r] = 0;
      last_cpl_idx[r] = 0;
      posted[r] = 0;
      order.set_ring(r);
    endfunction

    // Version bookkeeping
    function void add_version(ion_version v);
      versions[v.table_id][v.gen] = v;
      requested_gen[v.table_id] = v.gen;
    endfunction

    function ion_version active_version(int table_id);
      if (!versions.exists(table_id)) return null;
      if (!versions[table_id].exists(requested_gen[table_id])) return null;
      return versions[table_id][requested_gen[table_id]];
    endfunction

    function void allow_meta(addr_t first, addr_t last);
      for (addr_t a = {first[47:5], 5'b0}; a <= last; a += 32) meta_ok[a] = 1;
    endfunction

    // Register a job with its candidate versions
    function ion_job_rec add_job(int ring, int unsigned index, ion_err_map errs,
                                 ion_version cands[$], bit abort_ok);
      ion_job_rec rec;
      addr_t desc_addr;
      addr_t cpl_addr;
      rec = new();
      rec.key = next_key++;
      rec.ring = ring;
      rec.index = index;
      rec.abort_ok = abort_ok;
      rec.post_cycle = sys.cycle;
      desc_addr = desc_base[ring] + (index % ring_size[ring]) * 64;
      cpl_addr = cpl_base[ring] + (index % ring_size[ring]) * 32;
      if (cands.size() == 0) cands.push_back(null);
      foreach (cands[i]) begin
        ion_job_expect x;
        x = model.eval_job(mem, errs, ring, index, desc_addr, cpl_addr, cands[i]);
        rec.cand.push_back(x);
        rec.alive.push_back(1);
        map_outputs(rec, x);
      end
      jobs[rec.key] = rec;
      by_ring[ring][index] = rec;
      cov.note_job(rec.cand[0].desc);
      return rec;
    endfunction

    // Another version may have become active while the job waited
    function void add_candidate(ion_job_rec rec, ion_err_map errs, ion_version v);
      ion_job_expect x;
      x = model.eval_job(mem, errs, rec.ring, rec.index, rec.cand[0].desc_addr,
                         rec.cand[0].cpl_addr, v);
      rec.cand.push_back(x);
      rec.alive.push_back(1);
      map_outputs(rec, x);
    endfunction

    function void map_outputs(ion_job_rec rec, ion_job_expect x);
      ion_job_desc d;
      d = x.desc;
      if (!x.admitted_bags) return;

      // Metadata beats that the job may read
      allow_meta(d.offsets_addr, d.offsets_addr + 4 * d.num_bags);
      if (d.num_indices != 0) begin
        allow_meta(d.index_addr, d.index_addr + 4 * (d.num_indices - 1));
        if (d.mode == 1) allow_meta(d.weight_addr, d.weight_addr + 2 * (d.num_indices - 1));
      end
      for (int unsigned b = 0; b < d.num_bags; b++) begin
        for (int unsigned k = 0; k < x.row_bytes / 32; k++) begin
          ion_out_ref o;
          addr_t a;
          a = x.bag_addr(b) + k * 32;
          if (out_map.exists(a) && out_map[a].job_key != rec.key) begin
            ion_log::fail($sformatf("testbench placed two output rows on 0x%012h", a));
          end
          o = new();
          o.job_key = rec.key;
          o.bag = b;
          o.beat = k;
          out_map[a] = o;
        end
      end
    endfunction

    // Reads seen on the AR channel
    function void note_read(ion_read rd);
      last_progress = sys.cycle;
      if (rd.kind == KindRow) begin
        for (int k = 0; k <= rd.len; k++) begin
          addr_t a;
          a = rd.addr + k * 32;
          reads_seen[a] = reads_seen.exists(a) ? reads_seen[a] + 1 : 1;
        end
        order.note_row(this, rd, axi == null ? null : axi.find_region(rd.addr));
      end else if (rd.kind == KindMeta) begin
        for (int k = 0; k <= rd.len; k++) begin
          ion_log::check(meta_ok.exists(rd.addr + k * 32), $sformatf(
                         "metadata read of beat 0x%012h that no job needs", rd.addr + k * 32));
        end
      end else begin
        bit ok;
        ok = 0;
        for (int r = 0; r < 8; r++) begin
          if (ring_size[r] != 0 && rd.addr >= desc_base[r] &&
              rd.addr + (rd.len + 1) * 32 <= desc_base[r] + ring_size[r] * 64) ok = 1;
        end
        ion_log::check(ok, $sformatf("descriptor read 0x%012h len %0d outside every ring",
                                     rd.addr, rd.len));
        order.note_desc(this, rd);
      end
    endfunction

    // Compare one output beat with the candidates
    function void check_out_beat(ion_job_rec rec, ion_out_ref o, beat_t data);
      bit any;
      any = 0;
      foreach (rec.cand[i]) begin
        ion_job_expect x;
        bit ok;
        if (!rec.alive[i]) continue;
        x = rec.cand[i];
        ok = x.admitted_bags && o.bag < x.written.size() && x.written[o.bag] &&
             (o.beat + 1) * 32 <= x.row_bytes;
        if (ok) begin
          if (x.desc.fmt == 0) begin
            for (int e = 0; e < 8; e++) if (data[e*32+:32] !== x.data[o.bag][o.beat*8+e]) ok = 0;
          end else begin
            for (int e = 0; e < 16; e++) begin
              if (data[e*16+:16] !== x.data[o.bag][o.beat*16+e][15:0]) ok = 0;
            end
          end
        end
        if (ok) any = 1;
        else rec.alive[i] = 0;
      end
      if (any) elements_checked += (rec.cand[0].desc.fmt == 0) ? 8 : 16;
      if (!any && !rec.mismatch_reported) begin
        rec.mismatch_reported = 1;
        ion_log::fail($sformatf("ring %0d index %0d bag %0d beat %0d: output differs from the model: got %h, %s",
                                rec.ring, rec.index, o.bag, o.beat, data,
                                describe_expected(rec, o)));
      end else begin
        ion_log::checks++;
      end
    endfunction

    function string describe_expected(ion_job_rec rec, ion_out_ref o);
      string s;
      s = "";
      foreach (rec.cand[i]) begin
        ion_job_expect x;
        beat_t want;
        x = rec.cand[i];
        if (!x.admitted_bags || o.bag >= x.written.size() || !x.written[o.bag]) begin
          s = {s, $sformatf("[version %0d: bag not written]", i)};
          continue;
        end
        want = '0;
        if ((o.beat + 1) * 32 <= x.row_bytes) begin
          for (int e = 0; e < 8 && x.desc.fmt == 0; e++) want[e*32+:32] = x.data[o.bag][o.beat*8+e];
          for (int e = 0; e < 16 && x.desc.fmt == 1; e++) begin
            want[e*16+:16] = x.data[o.bag][o.beat*16+e][15:0];
          end
        end
        s = {s, $sformatf("[version %0d expected %h]", i, want)};
      end
      return s;
    endfunction

    // Writes seen when their data is complete
    function void note_write(ion_write wr);
      last_progress = sys.cycle;
      for (int k = 0; k <= wr.len; k++) begin
        addr_t a;
        a = wr.addr + k * 32;
        if (out_map.exists(a)) begin
          ion_out_ref o;
          ion_job_rec rec;
          o = out_map[a];
          rec = jobs[o.job_key];
          results[a] = wr.data[k];
          if (rec.done) ion_log::fail($sformatf("output write to 0x%012h after its job completed", a));
          if (rec.out_beats.exists({o.bag, o.beat[7:0]})) begin
            ion_log::fail($sformatf("ring %0d index %0d bag %0d beat %0d written twice", rec.ring,
                                    rec.index, o.bag, o.beat));
          end
          rec.out_beats[{o.bag, o.beat[7:0]}] = wr.data[k];
          check_out_beat(rec, o, wr.data[k]);
        end else if (k == 0 && wr.len == 0 && is_cpl_addr(a) >= 0) begin
          note_completion(is_cpl_addr(a), wr);
        end else begin
          ion_log::fail($sformatf("write to 0x%012h outside every output row and completion area", a));
        end
      end
      if (out_map.exists(wr.addr)) jobs[out_map[wr.addr].job_key].out_writes_open++;
    endfunction

    function void note_b(ion_write wr);
      if (wr.resp != RespOkay) cov.write_error(!out_map.exists(wr.addr), wr.resp);
      if (out_map.exists(wr.addr)) begin
        ion_job_rec rec;
        rec = jobs[out_map[wr.addr].job_key];
        rec.out_writes_open--;
        rec.last_out_b = sys.cycle;
      end else begin
        int r;
        r = is_cpl_addr(wr.addr);
        if (r >= 0) cpl_b_count[r]++;
      end
    endfunction

    function int is_cpl_addr(addr_t a);
      for (int r = 0; r < 8; r++) begin
        if (ring_size[r] != 0 && a >= cpl_base[r] && a < cpl_base[r] + ring_size[r] * 32) return r;
      end
      return -1;
    endfunction

    // Check one completion record against the model
    function void note_completion(int r, ion_write wr);
      ion_job_rec rec;
      int unsigned j;
      logic [31:0] status;
      logic [31:0] first_bad;
      logic [31:0] cookie;
      logic [31:0] index_field;
      int accepted;
      string why;

      j = next_cpl[r];
      ion_log::check(wr.addr == cpl_base[r] + (j % ring_size[r]) * 32, $sformatf(
                     "ring %0d: completion written to 0x%012h, expected index %0d at 0x%012h", r,
                     wr.addr, j, cpl_base[r] + (j % ring_size[r]) * 32));
      if (!by_ring[r].exists(j)) begin
        ion_log::fail($sformatf("ring %0d: completion of index %0d, which was never posted", r, j));
        next_cpl[r]++;
        return;
      end
      rec = by_ring[r][j];
      next_cpl[r]++;
      rec.done = 1;
      jobs_done++;
      status = wr.data[0][31:0];
      first_bad = wr.data[0][63:32];
      cookie = wr.data[0][95:64];
      index_field = wr.data[0][127:96];
      rec.record = '{status, first_bad, cookie, index_field};
      ion_log::check(index_field == {13'b0, 3'(r), 16'(j)}, $sformatf(
                     "ring %0d index %0d: completion index field 0x%08h", r, j, index_field));
      ion_log::check(wr.data[0][255:128] == 0, $sformatf(
                     "ring %0d index %0d: completion reserved bytes not zero", r, j));
      ion_log::check(rec.out_writes_open == 0 && (rec.last_out_b < wr.aw_cycle ||
                     rec.out_beats.size() == 0), $sformatf(
                     "ring %0d index %0d: completion written before its output responses", r, j));

      // Find the outcome that the record and the writes show
      accepted = -1;
      why = "";
      foreach (rec.cand[i]) begin
        string reason;
        if (!rec.alive[i]) begin
          why = {why, $sformatf(" [version %0d: output data differs]", i)};
          continue;
        end
        reason = outcome_mismatch(rec, rec.cand[i], status, first_bad, cookie);
        if (reason == "") begin
          accepted = i;
          break;
        end
        why = {why, $sformatf(" [version %0d: %s]", i, reason)};
      end
      if (accepted < 0) begin
        ion_log::fail($sformatf("ring %0d index %0d: record status 0x%03h first_bad_bag 0x%08h cookie 0x%08h fits no allowed outcome:%s",
                                r, j, status, first_bad, cookie, why));
        rec.chosen = rec.cand[0];
      end else begin
        ion_log::checks++;
        rec.chosen = rec.cand[accepted];

        // An outcome that fits another version too leaves the version unknown, so the reads
        // of each fitting version are allowed and none is required
        for (int i = accepted + 1; i < rec.cand.size(); i++) begin
          if (rec.alive[i] && rec.cand[i].version != rec.chosen.version &&
              outcome_mismatch(rec, rec.cand[i], status, first_bad, cookie) == "") begin
            rec.also.push_back(rec.cand[i]);
          end
        end
        if (rec.also.size() != 0) ambiguous_jobs++;

        cov.job_done(rec.chosen, status);
      end
      count_reads(rec, rec.chosen, status, rec.also.size() != 0);
      foreach (rec.also[i]) count_reads(rec, rec.also[i], status, 1);
      bags_checked += bags_written(rec, rec.chosen) == 32'hFFFF_FFFF ? 0 : bags_written(rec, rec.chosen);
      write_dump(rec);
      last_progress = sys.cycle;
    endfunction

    // Empty string when the observed job fits candidate x
    function string outcome_mismatch(ion_job_rec rec, ion_job_expect x, logic [31:0] status,
                                     logic [31:0] first_bad, logic [31:0] cookie);
      int unsigned nbags;
      int unsigned seen;
      logic [31:0] need;
      logic [31:0] may;
      logic [31:0] lowest_bad;
      nbags = x.written.size();
      seen = bags_written(rec, x);
      if (seen == 32'hFFFF_FFFF) return "an output row is incomplete";
      if (cookie != x.cookie) return $sformatf("cookie, expected 0x%08h", x.cookie);

      // Normal outcome
      if (!status[StAborted] || x.status[StAborted]) begin
        bit all;
        all = 1;
        for (int unsigned b = 0; b < nbags; b++) begin
          if (x.written[b] != rec.out_beats.exists({b, 8'd0})) all = 0;
        end
        if (!all) return "the set of written bags differs";
        if ((status & x.status) != x.status ||
            (status & ~(x.status | x.status_optional)) != 0) return $sformatf(
              "status, expected 0x%03h (optional 0x%03h)", x.status, x.status_optional);
        if (first_bad != x.first_bad_bag) return $sformatf("first_bad_bag, expected 0x%08h",
                                                           x.first_bad_bag);
        return "";
      end

      // Aborted: bags before the stop point written, none after
      if (!rec.abort_ok) return "aborted on a ring that was not aborted";
      need = 32'h0;
      need[StAborted] = 1;
      may = x.status | x.status_optional;
      lowest_bad = 32'hFFFF_FFFF;
      for (int unsigned b = 0; b < nbags; b++) begin
        bit w;
        w = rec.out_beats.exists({b, 8'd0});
        if (b < seen) begin
          if (!w || !x.written[b]) return "aborted job wrote a bag out of order";
          need |= x.bag_cond[b];
          if (x.poisoned[b] && lowest_bad == 32'hFFFF_FFFF) lowest_bad = b;
        end else if (w) begin
          return "aborted job wrote bags after a gap";
        end
      end
      if ((status & need) != need || (status & ~(need | may)) != 0) return $sformatf(
            "aborted status, required 0x%03h allowed 0x%03h", need, need | may);
      if (first_bad != lowest_bad) return $sformatf("aborted first_bad_bag, expected 0x%08h",
                                                    lowest_bad);
      return "";
    endfunction

    // Count written bags; all-ones if a written bag is incomplete
    function int unsigned bags_written(ion_job_rec rec, ion_job_expect x);
      int unsigned n;
      n = 0;
      for (int unsigned b = 0; b < x.written.size(); b++) begin
        int unsigned beats;
        beats = 0;
        for (int unsigned k = 0; k < x.row_bytes / 32; k++) begin
          if (rec.out_beats.exists({b, 8'(k)})) beats++;
        end
        if (beats != 0 && beats != x.row_bytes / 32) return 32'hFFFF_FFFF;
        if (beats != 0) n++;
      end
      return n;
    endfunction

    // Add the reads of the chosen outcome
    function void count_reads(ion_job_rec rec, ion_job_expect x, logic [31:0] status,
                              bit only_allowed);
      int unsigned written;
      if (!x.admitted_bags) return;
      written = 0;
      for (int unsigned b = 0; b < x.written.size(); b++) begin
        if (rec.out_beats.exists({b, 8'd0})) written = b + 1;
      end
      for (int unsigned b = 0; b < x.bag_row_addr.size(); b++) begin
        for (int unsigned i = 0; i < x.bag_row_addr[b].size(); i++) begin
          bit required;
          required = x.bag_row_req[b][i] && !(status[StAborted] && b >= written) && !only_allowed;
          for (int unsigned k = 0; k < x.version.read_beats(); k++) begin
            addr_t a;
            a = x.bag_row_addr[b][i] + k * 32;
            if (required) reads_required[a] = reads_required.exists(a) ? reads_required[a] + 1 : 1;
            else reads_optional[a] = reads_optional.exists(a) ? reads_optional[a] + 1 : 1;
          end
        end
      end
    endfunction

    // Completion index read from a ring
    function void note_cpl_idx(int r, int unsigned idx);
      int unsigned advanced;
      advanced = (idx - last_cpl_idx[r]) & 16'hFFFF;
      ion_log::check(advanced <= ((cpl_b_count[r] - last_cpl_idx[r]) & 16'hFFFF), $sformatf(
                     "ring %0d: completion index %0d ahead of %0d answered completion writes", r,
                     idx, cpl_b_count[r]));
      last_cpl_idx[r] = idx;
    endfunction

    // Retire event read from the queue
    function void note_event(int table_id, int gen);
      bit existed;
      existed = versions.exists(table_id) && versions[table_id].exists(gen) &&
                versions[table_id][gen].valid;
      ion_log::check(existed, $sformatf("retire event of table %0d gen %0d, which never existed",
                                        table_id, gen));
      ion_log::check(gen < requested_gen[table_id], $sformatf(
                     "retire event of table %0d gen %0d, which is still active", table_id, gen));
      if (event_seen.exists(table_id) && event_seen[table_id].exists(gen)) begin
        ion_log::fail($sformatf("second retire event of table %0d gen %0d", table_id, gen));
      end
      event_seen[table_id][gen] = 1;
      if (axi != null) axi.retire(table_id, gen);
      last_progress = sys.cycle;
    endfunction

    function bit all_done();
      foreach (jobs[k]) if (!jobs[k].done) return 0;
      return 1;
    endfunction

    // Checks once the engine is idle
    function void final_checks(bit expect_events);
      int unsigned bad;
      $display("[%0d] scoreboard: %0d jobs completed, checking reads and events", sys.cycle,
               jobs_done);
      foreach (jobs[k]) begin
        ion_log::check(jobs[k].done, $sformatf("ring %0d index %0d never completed", jobs[k].ring,
                                               jobs[k].index));
      end

      // Every required row beat read exactly once, optional ones at most once
      bad = 0;
      foreach (reads_seen[a]) begin
        int unsigned need;
        int unsigned may;
        need = reads_required.exists(a) ? reads_required[a] : 0;
        may = reads_optional.exists(a) ? reads_optional[a] : 0;
        if (reads_seen[a] < need || reads_seen[a] > need + may) begin
          bad++;
          if (bad <= 10) ion_log::fail($sformatf("row beat 0x%012h read %0d times, expected %0d to %0d",
                                                 a, reads_seen[a], need, need + may));
        end
      end
      foreach (reads_required[a]) begin
        if (!reads_seen.exists(a)) begin
          bad++;
          if (bad <= 10) ion_log::fail($sformatf("row beat 0x%012h never read, expected %0d reads",
                                                 a, reads_required[a]));
        end
      end
      ion_log::check(bad == 0, $sformatf("%0d row beats read a wrong number of times", bad));

      // Every row read in admission, bag and row order, each job from one version
      order.check();

      // One event per replaced version
      if (expect_events) begin
        foreach (versions[t]) begin
          for (int g = 0; g < requested_gen[t]; g++) begin
            if (versions[t].exists(g) && versions[t][g].valid) begin
              ion_log::check(event_seen.exists(t) && event_seen[t].exists(g), $sformatf(
                             "no retire event of table %0d gen %0d", t, g));
            end
          end
        end
      end
    endfunction

    // Dump of one job for the independent replay
    //   version <table> <gen> <dim> <rows> <stride> <fmt> (fmt 0 bfloat16, 1 Q8)
    //   row <table> <gen> <row> <D bf16 words in hex, element 0 first>
    //   qrow <table> <gen> <row> <scale> <bias> <D codes in hex, element 0 first> (a Q8 row)
    //   job <ring> <index> <table> <gen> <mode> <fmt> <num_bags> <status> <first_bad_bag>
    //   bag <ring> <index> <bag> <written> <poisoned> <rows> then one "<row> <weight>" pair per row
    //   length <ring> <index> <bag> <rows> (a bag of more than 4,096 rows, whose rows are not listed)
    //   out <ring> <index> <bag> <D output words in hex, as written by the design>
    //   model <ring> <index> <bag> <D output words in hex, as the model expects>
    //   reset (the versions and rows above it no longer apply)
    function void write_dump(ion_job_rec rec);
      ion_job_expect x;
      x = rec.chosen;
      if (dump_fd == 0) return;
      $fwrite(dump_fd, "job %0d %0d %0d %0d %0d %0d %0d %03h %08h\n", rec.ring, rec.index,
              x.version == null ? -1 : x.version.table_id, x.version == null ? -1 : x.version.gen,
              x.desc.mode, x.desc.fmt, x.written.size(), rec.record[0], rec.record[1]);
      if (!x.admitted_bags) return;
      for (int unsigned b = 0; b < x.written.size(); b++) begin
        string line;
        for (int unsigned i = 0; i < x.bag_index[b].size(); i++) dump_row(x.version, x.bag_index[b][i]);
        line = $sformatf("bag %0d %0d %0d %0d %0d %0d", rec.ring, rec.index, b, x.written[b],
                         x.poisoned[b], x.bag_index[b].size());
        for (int unsigned i = 0; i < x.bag_index[b].size(); i++) begin
          line = {line, $sformatf(" %0d %04h", x.bag_index[b][i], x.bag_weight[b][i])};
        end
        $fwrite(dump_fd, "%s\n", line);

        // Give the length of a bag too long to list its rows
        if (x.bag_rows[b] > x.bag_index[b].size()) begin
          $fwrite(dump_fd, "length %0d %0d %0d %0d\n", rec.ring, rec.index, b, x.bag_rows[b]);
        end
        if (x.written[b] && rec.out_beats.exists({b, 8'd0})) begin
          string out_line;
          string model_line;
          out_line = $sformatf("out %0d %0d %0d", rec.ring, rec.index, b);
          model_line = $sformatf("model %0d %0d %0d", rec.ring, rec.index, b);
          for (int unsigned e = 0; e < x.version.dim; e++) begin
            beat_t beat;
            int unsigned k;
            k = (x.desc.fmt == 0) ? e / 8 : e / 16;
            beat = rec.out_beats.exists({b, 8'(k)}) ? rec.out_beats[{b, 8'(k)}] : '0;
            if (x.desc.fmt == 0) begin
              out_line = {out_line, $sformatf(" %08h", beat[(e%8)*32+:32])};
              model_line = {model_line, $sformatf(" %08h", x.data[b][e])};
            end else begin
              out_line = {out_line, $sformatf(" %04h", beat[(e%16)*16+:16])};
              model_line = {model_line, $sformatf(" %04h", x.data[b][e][15:0])};
            end
          end
          $fwrite(dump_fd, "%s\n%s\n", out_line, model_line);
        end
      end
    endfunction

    function void dump_row(ion_version v, int unsigned row);
      string key;
      string line;
      addr_t a;
      if (row >= v.rows) return;
      key = $sformatf("%0d.%0d.%0d", v.table_id, v.gen, row);
      if (dump_rows_done.exists(key)) return;
      dump_rows_done[key] = 1;
      a = v.base + addr_t'(row) * addr_t'(v.stride);
      if (v.fmt == 1) begin
        dump_q8_row(v, row, a);
        return;
      end
      line = $sformatf("row %0d %0d %0d", v.table_id, v.gen, row);
      for (int unsigned k = 0; k < v.dim / 16; k++) begin
        beat_t beat;
        beat = mem.read_beat(a + k * 32);
        for (int e = 0; e < 16; e++) line = {line, $sformatf(" %04h", beat[e*16+:16])};
      end
      $fwrite(dump_fd, "%s\n", line);
    endfunction

    // Read the beats of a Q8 row and write its scale, bias and codes
    function void dump_q8_row(ion_version v, int unsigned row, addr_t a);
      logic [7:0] bytes[$];
      string line;
      for (int unsigned k = 0; k < v.read_beats(); k++) begin
        beat_t beat;
        beat = mem.read_beat(a + k * 32);
        for (int e = 0; e < 32; e++) bytes.push_back(beat[e*8+:8]);
      end
      line = $sformatf("qrow %0d %0d %0d %08h %08h", v.table_id, v.gen, row,
                       {bytes[v.dim+3], bytes[v.dim+2], bytes[v.dim+1], bytes[v.dim]},
                       {bytes[v.dim+7], bytes[v.dim+6], bytes[v.dim+5], bytes[v.dim+4]});
      for (int unsigned e = 0; e < v.dim; e++) line = {line, $sformatf(" %02h", bytes[e])};
      $fwrite(dump_fd, "%s\n", line);
    endfunction

    function void dump_version(ion_version v);
      if (dump_fd == 0) return;
      $fwrite(dump_fd, "version %0d %0d %0d %0d %0d %0d\n", v.table_id, v.gen, v.dim, v.rows,
              v.stride, v.fmt);
    endfunction
  endclass

endpackage
