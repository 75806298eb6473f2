// PQ retrieval engine testbench classes

package ion_pq_tb_pkg;

  import ion_pkg::ion_axi_ax_t;
  import ion_pkg::ion_axi_w_t;
  import ion_pkg::ion_axi_req_t;
  import ion_pkg::ion_axi_rsp_t;
  import ion_ref_pkg::*;
  import ion_tb_pkg::*;
  import ion_pq_ref_pkg::*;

  // Traffic of the memory port
  typedef enum int {
    PqDesc,
    PqSeg,
    PqData,
    PqIdRead
  } ion_pq_traffic_e;

  // Error planned for a job
  typedef enum int {
    ErrNone,
    ErrDesc,
    ErrSeg,
    ErrQuery,
    ErrCodebook,
    ErrCode,
    ErrIdRead,
    ErrResult,
    ErrCpl
  } ion_pq_err_e;

  localparam int unsigned PqDescBytes = 64;
  localparam int unsigned PqSegBytes = 32;
  localparam int unsigned PqCplBytes = 32;
  localparam int unsigned PqBufBeats = 512;
  localparam int unsigned PqRingSizeMax = 65536;

  // One read burst with its place in the streams
  class ion_pq_read extends ion_read;
    ion_pq_traffic_e traffic;
    int unsigned owner;
    bit has_owner;
    int unsigned pos;
  endclass

  // One write burst with its strobes
  class ion_pq_write extends ion_write;
    logic [31:0] strb[$];
    bit is_cpl;
    int unsigned owner;
    bit has_owner;
  endclass

  // One posted job: descriptor, inputs, plan and what was seen of it
  class ion_pq_job_rec;
    int unsigned index;
    string name;

    // Descriptor fields as written
    logic [15:0] dim_field;
    logic [7:0] subs_field;
    logic [7:0] flags;
    logic [15:0] k_field;
    logic [15:0] segs_field;
    logic [63:0] query_field;
    logic [63:0] codebook_field;
    logic [63:0] seg_field;
    logic [63:0] result_field;
    logic [31:0] cookie;
    logic [7:0] reserved[20];

    // Effective addresses and the model's view
    bit invalid;
    addr_t query_addr;
    addr_t codebook_addr;
    addr_t seg_addr;
    addr_t result_addr;
    addr_t code_addr[$];
    addr_t id_addr[$];
    ion_pq_job job;
    string query_key;
    string codebook_key;

    // Planned error and outcome
    ion_pq_err_e err;
    addr_t err_addr;
    logic [1:0] err_code;
    int unsigned err_pos;
    logic [31:0] exp_status;
    int unsigned exp_count;
    int unsigned idfail[$];
    bit idfail_rank[int unsigned];

    // Read streams, as address ranges of beats
    addr_t data_lo[$];
    int unsigned data_len[$];
    int unsigned data_total;
    int unsigned data_read;
    addr_t seg_lo[$];
    int unsigned seg_len[$];
    int unsigned seg_total;
    int unsigned seg_read;
    int unsigned id_need[addr_t];
    int unsigned id_seen[addr_t];
    int unsigned in_flight;
    bit err_seen;

    // Observations
    bit fetched;
    longint unsigned fetch_cycle;
    bit abortable;
    bit abort_required;
    bit normal_required;
    logic [7:0] out_bytes[addr_t];
    int unsigned out_writes_open;
    int unsigned result_writes;
    longint unsigned last_out_b;
    bit cpl_seen;
    longint unsigned cpl_aw_cycle;
    logic [31:0] record[8];
    bit aborted_seen;
    bit done;

    // Read channel figures
    longint unsigned code_first;
    longint unsigned code_last;
    int unsigned code_beats;
    longint unsigned data_first;
    longint unsigned data_last;
    int unsigned data_beats;

    function bit has_reads();
      return !invalid && err != ErrDesc;
    endfunction

    function int unsigned query_beats();
      return job.dim / 16;
    endfunction

    function int unsigned codebook_beats();
      return 16 * job.dim;
    endfunction

    // Beat address at a position of a stream
    function addr_t stream_beat(bit seg_stream, int unsigned pos);
      int unsigned p;
      p = pos;
      if (seg_stream) begin
        foreach (seg_lo[i]) begin
          if (p < seg_len[i]) return seg_lo[i] + addr_t'(p) * 32;
          p -= seg_len[i];
        end
      end else begin
        foreach (data_lo[i]) begin
          if (p < data_len[i]) return data_lo[i] + addr_t'(p) * 32;
          p -= data_len[i];
        end
      end
      return '1;
    endfunction

    function void build_streams();
      data_lo.delete();
      data_len.delete();
      seg_lo.delete();
      seg_len.delete();
      data_total = 0;
      seg_total = 0;
      if (!has_reads()) return;
      seg_lo.push_back(seg_addr);
      seg_len.push_back(job.segs.size());
      seg_total = job.segs.size();
      data_lo.push_back(query_addr);
      data_len.push_back(query_beats());
      data_lo.push_back(codebook_addr);
      data_len.push_back(codebook_beats());
      foreach (job.segs[s]) begin
        int unsigned beats;
        beats = (job.segs[s].count * job.subs + 31) / 32;
        if (beats != 0) begin
          data_lo.push_back(code_addr[s]);
          data_len.push_back(beats);
        end
      end
      foreach (data_len[i]) data_total += data_len[i];
    endfunction

    // Beat of the identifier of one result
    function addr_t id_beat(int unsigned rank);
      addr_t a;
      a = id_addr[job.seg_of[rank]] + addr_t'(job.pos_of[rank]) * 4;
      return {a[47:5], 5'b0};
    endfunction

    // Identifier beats that the results of a normal outcome read
    function void build_id_reads();
      id_need.delete();
      id_seen.delete();
      idfail.delete();
      idfail_rank.delete();
      if (exp_status & PqStNoResults) return;
      for (int unsigned j = 0; j < job.count; j++) begin
        addr_t a;
        if (!job.segs[job.seg_of[j]].id_array) continue;
        a = id_beat(j);
        id_need[a] = id_need.exists(a) ? id_need[a] + 1 : 1;
        if (err == ErrIdRead && a == err_addr) begin
          idfail.push_back(j);
          idfail_rank[j] = 1;
        end
      end
    endfunction

    // Result bytes of a normal outcome
    function logic [63:0] expected_result(int unsigned rank);
      logic [31:0] id;
      id = idfail_rank.exists(rank) ? PqIdFailed : job.id[rank];
      return {id, job.score[rank]};
    endfunction

    function string describe();
      if (invalid) return $sformatf("job %0d (%s, invalid descriptor)", index, name);
      return $sformatf("job %0d (%s, D %0d M %0d %s k %0d, %0d segments, %0d items)", index, name,
                       job.dim, job.subs, job.l2 ? "l2" : "ip", job.k, job.segs.size(),
                       job.items);
    endfunction
  endclass

  typedef class ion_pq_scoreboard;

  // Memory of the PQ engine on the gather engine's AXI memory
  class ion_pq_axi_mem extends ion_axi_mem;
    ion_pq_scoreboard pq_sb;
    logic [31:0] w_strb[$];
    int unsigned b_delay_min;

    function new(virtual ion_mem_if vif, virtual ion_sys_if sys, ion_mem mem, ion_err_map errs,
                 longint unsigned seed);
      super.new(vif, sys, mem, errs, seed);
      b_delay_min = 0;
      bready_required = 0;
    endfunction

    function void pq_reset();
      reset_state();
      w_strb.delete();
    endfunction

    // Bursts must be INCR of 32-byte beats within one 4 KB page
    function void check_burst(ion_axi_ax_t ax, string channel, int unsigned max_beats);
      bit ok;
      ok = ax.burst == 2'b01 && ax.size == 3'd5 && ax.addr[4:0] == 0 &&
           int'(ax.len) + 1 <= int'(max_beats) &&
           int'(ax.addr[11:0]) + (int'(ax.len) + 1) * 32 <= 4096;
      ion_log::check(ok, $sformatf(
                     "%s burst ID %0d addr 0x%012h len %0d size %0d burst %0d breaks the rules (at most %0d beats)",
                     channel, ax.id, ax.addr, ax.len, ax.size, ax.burst, max_beats));
    endfunction

    virtual function void accept_ar(ion_axi_ax_t ax);
      ion_pq_read rd;
      rd = new();
      rd.id = ax.id;
      rd.addr = ax.addr;
      rd.len = ax.len;
      rd.sent = 0;
      rd.due = sys.cycle + rng.range(lat_min, lat_max);
      reads_accepted++;
      if (ax.id < 8) begin
        rd.kind = KindRow;
        rd.traffic = PqData;
        check_burst(ax, "data read", 16);
      end else if (ax.id == 8) begin
        rd.kind = KindDesc;
        rd.traffic = PqDesc;
        check_burst(ax, "descriptor read", 8);
      end else if (ax.id == 9) begin
        rd.kind = KindMeta;
        rd.traffic = PqSeg;
        check_burst(ax, "segment table read", 16);
      end else if (ax.id < 16) begin
        rd.kind = KindMeta;
        rd.traffic = PqIdRead;
        check_burst(ax, "identifier read", 1);
      end else begin
        ion_log::fail($sformatf("read with ID %0d, which the block does not use", ax.id));
        rd.kind = KindMeta;
        rd.traffic = PqIdRead;
      end
      if (pq_sb != null) pq_sb.note_ar(rd);
      pending[rd.id].push_back(rd);
    endfunction

    virtual function void finish_r_beat();
      ion_pq_read rd;
      if ($cast(rd, r_cur) && pq_sb != null) pq_sb.note_r(rd, rd.sent, drive.r.resp);
      super.finish_r_beat();
    endfunction

    virtual function void accept_aw(ion_axi_ax_t ax);
      ion_pq_write wr;
      ion_log::check(ax.id == 0, $sformatf("write with ID %0d", ax.id));
      check_burst(ax, "write", 16);
      wr = new();
      wr.addr = ax.addr;
      wr.len = ax.len;
      wr.aw_cycle = sys.cycle;
      aw_q.push_back(wr);
    endfunction

    virtual function void accept_w(ion_axi_w_t w);
      w_data.push_back(w.data);
      w_last.push_back(w.last);
      w_strb.push_back(w.strb);
    endfunction

    // Pair data with addresses in order and write the bytes under their strobes
    virtual function void match_writes();
      while (aw_q.size() != 0 && w_data.size() >= aw_q[0].len + 1) begin
        ion_pq_write wr;
        void'($cast(wr, aw_q.pop_front()));
        wr.resp = 2'b00;
        for (int unsigned k = 0; k <= wr.len; k++) begin
          addr_t a;
          beat_t value;
          logic [1:0] code;
          a = wr.addr + k * 32;
          ion_log::check(w_last[0] == (k == wr.len), $sformatf(
                         "WLAST %0d on beat %0d of a %0d-beat write to 0x%012h", w_last[0], k,
                         wr.len + 1, wr.addr));
          value = mem.read_beat(a);
          for (int b = 0; b < 32; b++) begin
            if (w_strb[0][b]) value[b*8+:8] = w_data[0][b*8+:8];
          end
          mem.write_beat(a, value);
          wr.data.push_back(w_data[0]);
          wr.strb.push_back(w_strb[0]);
          void'(w_data.pop_front());
          void'(w_last.pop_front());
          void'(w_strb.pop_front());
          code = errs.lookup(KindWrite, a);
          if (code != 0) wr.resp = code;
        end
        wr.b_due = sys.cycle + rng.range(b_delay_min, b_delay_max);
        if (pq_sb != null) pq_sb.note_write(wr);
        b_q.push_back(wr);
      end
    endfunction

    // Watch the edge before the memory steps: write responses and the read channel
    function void monitor();
      ion_axi_req_t req;
      ion_axi_rsp_t now;
      req = vif.req;
      now = vif.rsp;
      if (!vif.rst_n || pq_sb == null) return;
      if (now.b_valid && req.b_ready) pq_sb.note_b(now.b.resp);
      pq_sb.desc_ar_waiting = req.ar_valid && !now.ar_ready && req.ar.id == 8;
      pq_sb.tick(now.r_valid && req.r_ready);
    endfunction
  endclass

  // Scoreboard
  class ion_pq_scoreboard;
    virtual ion_sys_if sys;
    ion_mem mem;
    ion_err_map errs;
    ion_pq_dump dump;

    ion_pq_job_rec jobs[int unsigned];

    // Ring as last set up
    addr_t ring_base;
    int unsigned ring_size;
    addr_t cpl_base;
    int unsigned cons_seen;
    int unsigned next_cpl;
    int unsigned cpl_answered;
    bit fetch_closed;
    bit desc_ar_waiting;
    bit desc_ar_at_abort;

    // Read streams
    int unsigned data_job;
    int unsigned data_pos;
    int unsigned seg_job;
    int unsigned seg_pos;
    int last_data_id;
    int last_id_read_id;
    int unsigned data_beats_out;
    int unsigned max_data_beats_out;
    int unsigned reads_out;

    // Writes waiting for their responses
    int unsigned result_owner[longint unsigned];
    ion_pq_write wq[$];

    // Register-visible results
    logic [31:0] last_error;
    int unsigned halts;
    longint unsigned items_scored;
    longint unsigned inserted_min;
    bit counts_exact;

    // Interrupt window after each completion
    logic [31:0] irq_enable;
    longint unsigned irq_window_end;
    bit irq_window_seen;
    bit irq_clear_busy;
    bit irq_line;

    // Read channel
    longint unsigned r_beats;
    longint unsigned r_cycles;

    // Totals
    int unsigned jobs_done;
    int unsigned jobs_since_reset;
    int unsigned cpl_since_clear;
    int unsigned jobs_aborted;
    int unsigned results_checked;
    longint unsigned last_progress;

    function new(virtual ion_sys_if sys, ion_mem mem, ion_err_map errs);
      this.sys = sys;
      this.mem = mem;
      this.errs = errs;
      dump = new("");
      reset_state();
    endfunction

    // Forget every job, as a reset of the engine does
    function void reset_state();
      jobs.delete();
      result_owner.delete();
      wq.delete();
      ring_base = 0;
      ring_size = 0;
      cpl_base = 0;
      cons_seen = 0;
      next_cpl = 0;
      cpl_answered = 0;
      fetch_closed = 0;
      data_job = 0;
      data_pos = 0;
      seg_job = 0;
      seg_pos = 0;
      last_data_id = -1;
      last_id_read_id = -1;
      data_beats_out = 0;
      reads_out = 0;
      last_error = 0;
      halts = 0;
      items_scored = 0;
      inserted_min = 0;
      counts_exact = 1;
      irq_enable = 0;
      irq_window_end = 0;
      irq_window_seen = 0;
      irq_clear_busy = 0;
      jobs_since_reset = 0;
      cpl_since_clear = 0;
      last_progress = sys.cycle;
    endfunction

    // A ring write accepted by the engine sets its indices to zero
    function void set_ring(addr_t base, int unsigned size, addr_t cpl);
      ring_base = base;
      ring_size = size;
      cpl_base = cpl;
      cons_seen = 0;
      next_cpl = 0;
      cpl_answered = 0;
      data_job = 0;
      data_pos = 0;
      seg_job = 0;
      seg_pos = 0;
      foreach (jobs[j]) begin
        ion_log::check(jobs[j].done, $sformatf("%s left undone when the ring was set up again",
                                               jobs[j].describe()));
      end
      jobs.delete();
    endfunction

    function void add_job(ion_pq_job_rec rec);
      if (jobs.exists(rec.index)) begin
        ion_log::fail($sformatf("job %0d posted twice", rec.index));
      end
      jobs[rec.index] = rec;
      rec.build_streams();
      if (!rec.invalid && rec.err != ErrDesc) begin
        int unsigned beats;
        beats = (rec.job.k * 8 + 31) / 32;
        for (int unsigned b = 0; b < beats; b++) begin
          result_owner[(rec.result_addr >> 5) + b] = rec.index;
        end
      end
    endfunction

    // An abort's write was answered: every fetched job may end aborted
    function void note_abort();
      foreach (jobs[j]) begin
        if (jobs[j].fetched && !jobs[j].cpl_seen) begin
          jobs[j].abortable = 1;
          if (jobs[j].has_reads() && jobs[j].err == ErrNone &&
              jobs[j].data_read < jobs[j].data_total) begin
            jobs[j].abort_required = 1;
          end
          if (jobs[j].result_writes != 0) jobs[j].normal_required = 1;
        end
      end
      fetch_closed = 1;
      desc_ar_at_abort = desc_ar_waiting;
    endfunction

    function void reopen_fetch();
      fetch_closed = 0;
      desc_ar_at_abort = 0;
    endfunction

    // Read address
    function void note_ar(ion_pq_read rd);
      reads_out++;
      case (rd.traffic)
        PqDesc: note_desc_ar(rd);
        PqSeg: note_stream_ar(rd, 1);
        PqData: begin
          if (last_data_id >= 0) begin
            ion_log::check(rd.id == (last_data_id + 1) % 8, $sformatf(
                           "data read on ID %0d after ID %0d", rd.id, last_data_id));
          end
          last_data_id = rd.id;
          data_beats_out += rd.len + 1;
          if (data_beats_out > max_data_beats_out) max_data_beats_out = data_beats_out;
          ion_log::check(data_beats_out <= PqBufBeats, $sformatf(
                         "%0d data beats outstanding, more than the buffer holds", data_beats_out));
          note_stream_ar(rd, 0);
        end
        PqIdRead: note_id_ar(rd);
      endcase
      last_progress = sys.cycle;
    endfunction

    function void note_desc_ar(ion_pq_read rd);
      int unsigned count;
      int unsigned slot;
      count = (rd.len + 1) / 2;
      slot = (ring_size == 0) ? 0 : cons_seen % ring_size;
      ion_log::check((rd.len + 1) % 2 == 0 && count >= 1 && count <= 4, $sformatf(
                     "descriptor read of %0d beats", rd.len + 1));
      ion_log::check(rd.addr == ring_base + addr_t'(slot) * PqDescBytes, $sformatf(
                     "descriptor read at 0x%012h, expected slot %0d at 0x%012h", rd.addr, slot,
                     ring_base + addr_t'(slot) * PqDescBytes));
      ion_log::check(slot + count <= ring_size, $sformatf(
                     "descriptor read of %0d descriptors from slot %0d passes the end of a ring of %0d",
                     count, slot, ring_size));
      // A fetch that was waiting for the address channel at the abort is still taken
      ion_log::check(!fetch_closed || desc_ar_at_abort, $sformatf(
                     "descriptor %0d fetched while the ring is aborted and not enabled again",
                     cons_seen));
      rd.owner = cons_seen;
      rd.has_owner = 1;
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned j;
        j = cons_seen + i;
        if (!jobs.exists(j)) begin
          ion_log::fail($sformatf("descriptor %0d fetched but never posted", j));
          continue;
        end
        ion_log::check(!jobs[j].fetched, $sformatf("descriptor %0d fetched twice", j));
        jobs[j].fetched = 1;
        jobs[j].fetch_cycle = sys.cycle;
        if (fetch_closed) jobs[j].abortable = 1;
        jobs[j].in_flight += 2;
      end
      cons_seen += count;
      desc_ar_at_abort = 0;
    endfunction

    // A job's read stream may stop early after its error or an abort
    function bit may_cut(ion_pq_job_rec rec, bit seg_stream);
      if (rec.abortable) return 1;
      if (rec.err == ErrSeg) return 1;
      if (seg_stream) return rec.err inside {ErrQuery, ErrCodebook, ErrCode};
      return rec.err inside {ErrQuery, ErrCodebook, ErrCode} && rec.data_read > rec.err_pos;
    endfunction

    // Match a segment table or data read with the next beats of the job streams
    function void note_stream_ar(ion_pq_read rd, bit seg_stream);
      int unsigned j;
      int unsigned p;
      string what;
      what = seg_stream ? "segment table" : "data";
      j = seg_stream ? seg_job : data_job;
      p = seg_stream ? seg_pos : data_pos;
      forever begin
        ion_pq_job_rec rec;
        int unsigned total;
        if (!jobs.exists(j) || !jobs[j].fetched) begin
          ion_log::fail($sformatf("%s read ID %0d at 0x%012h len %0d of no fetched job (next is %0d)",
                                  what, rd.id, rd.addr, rd.len, j));
          return;
        end
        rec = jobs[j];
        total = seg_stream ? rec.seg_total : rec.data_total;
        if (p < total) begin
          if (rec.stream_beat(seg_stream, p) == rd.addr) begin
            bit ok;
            ok = 1;
            for (int unsigned b = 1; b <= rd.len; b++) begin
              if (p + b >= total || rec.stream_beat(seg_stream, p + b) != rd.addr + b * 32) ok = 0;
            end
            ion_log::check(ok, $sformatf("%s read at 0x%012h len %0d runs past the stream of %s",
                                         what, rd.addr, rd.len, rec.describe()));
            rd.owner = j;
            rd.has_owner = 1;
            rd.pos = p;
            rec.in_flight += rd.len + 1;
            if (seg_stream) begin
              rec.seg_read = p + rd.len + 1;
              seg_job = j;
              seg_pos = p + rd.len + 1;
            end else begin
              rec.data_read = p + rd.len + 1;
              data_job = j;
              data_pos = p + rd.len + 1;
            end
            return;
          end
          if (!may_cut(rec, seg_stream)) begin
            ion_log::fail($sformatf(
                          "%s read ID %0d at 0x%012h len %0d, where beat %0d of %0d of %s at 0x%012h was next",
                          what, rd.id, rd.addr, rd.len, p, total, rec.describe(),
                          rec.stream_beat(seg_stream, p)));
            return;
          end
        end
        j++;
        p = 0;
      end
    endfunction

    // Identifier reads belong to the oldest job whose results need that beat
    function void note_id_ar(ion_pq_read rd);
      if (last_id_read_id >= 0) begin
        ion_log::check(rd.id == ((last_id_read_id == 15) ? 10 : last_id_read_id + 1), $sformatf(
                       "identifier read on ID %0d after ID %0d", rd.id, last_id_read_id));
      end
      last_id_read_id = rd.id;
      for (int unsigned j = next_cpl; jobs.exists(j) && jobs[j].fetched; j++) begin
        ion_pq_job_rec rec;
        rec = jobs[j];
        if (rec.id_need.exists(rd.addr)) begin
          int unsigned seen;
          seen = rec.id_seen.exists(rd.addr) ? rec.id_seen[rd.addr] : 0;
          if (seen < rec.id_need[rd.addr]) begin
            rec.id_seen[rd.addr] = seen + 1;
            rd.owner = j;
            rd.has_owner = 1;
            rec.in_flight++;
            return;
          end
        end
      end
      ion_log::fail($sformatf("identifier read ID %0d at 0x%012h that no result needs", rd.id,
                              rd.addr));
    endfunction

    // Read data beat
    function void note_r(ion_pq_read rd, int unsigned beat, logic [1:0] resp);
      ion_pq_job_rec rec;
      addr_t a;
      reads_out -= (beat == rd.len) ? 1 : 0;
      a = rd.addr + beat * 32;
      if (rd.traffic == PqData) data_beats_out--;
      if (!rd.has_owner) return;
      if (rd.traffic == PqDesc) begin
        int unsigned j;
        j = rd.owner + beat / 2;
        if (!jobs.exists(j)) return;
        rec = jobs[j];
        rec.in_flight--;
        if (resp != 0) begin
          ion_log::check(rec.err == ErrDesc, $sformatf("descriptor beat of %s answered %0d",
                                                       rec.describe(), resp));
          rec.err_seen = 1;
        end
        return;
      end
      if (!jobs.exists(rd.owner)) return;
      rec = jobs[rd.owner];
      rec.in_flight--;
      if (resp != 0) rec.err_seen = 1;
      if (rd.traffic == PqData) begin
        int unsigned pos;
        pos = rd.pos + beat;
        if (rec.data_beats == 0) rec.data_first = sys.cycle;
        rec.data_last = sys.cycle;
        rec.data_beats++;
        if (pos >= rec.query_beats() + rec.codebook_beats()) begin
          if (rec.code_beats == 0) rec.code_first = sys.cycle;
          rec.code_last = sys.cycle;
          rec.code_beats++;
        end
      end
    endfunction

    // Every cycle: read channel use and the interrupt window
    function void tick(bit r_beat);
      r_cycles++;
      if (r_beat) r_beats++;
      if (irq_window_end != 0) begin
        if (irq_line) irq_window_seen = 1;
        if (sys.cycle >= irq_window_end) begin
          ion_log::check(irq_window_seen || irq_clear_busy || !irq_enable[0],
                         "irq_o stayed low after a completion was answered");
          irq_window_end = 0;
        end
      end
    endfunction

    // Write burst with its data
    function void note_write(ion_pq_write wr);
      addr_t cpl_end;
      cpl_end = cpl_base + addr_t'(ring_size) * PqCplBytes;
      if (ring_size != 0 && wr.addr >= cpl_base && wr.addr < cpl_end) begin
        note_cpl_write(wr);
      end else begin
        note_result_write(wr);
      end
      wq.push_back(wr);
      last_progress = sys.cycle;
    endfunction

    function void note_result_write(ion_pq_write wr);
      ion_pq_job_rec rec;
      longint unsigned first;
      first = wr.addr >> 5;
      if (!result_owner.exists(first) || !jobs.exists(result_owner[first])) begin
        ion_log::fail($sformatf("write of %0d beats at 0x%012h outside every result array and the completion area",
                                wr.len + 1, wr.addr));
        return;
      end
      rec = jobs[result_owner[first]];
      wr.owner = rec.index;
      wr.has_owner = 1;
      ion_log::check(!rec.cpl_seen, $sformatf("result write at 0x%012h after the completion of %s",
                                              wr.addr, rec.describe()));
      for (int unsigned k = 0; k <= wr.len; k++) begin
        addr_t a;
        a = wr.addr + k * 32;
        if (!result_owner.exists(a >> 5) || result_owner[a>>5] != rec.index) begin
          ion_log::fail($sformatf("result write beat at 0x%012h outside the result array of %s",
                                  a, rec.describe()));
          continue;
        end
        for (int b = 0; b < 32; b++) begin
          if (wr.strb[k][b]) rec.out_bytes[a+b] = wr.data[k][b*8+:8];
        end
      end
      rec.out_writes_open++;
      rec.result_writes++;
    endfunction

    function void note_cpl_write(ion_pq_write wr);
      ion_pq_job_rec rec;
      addr_t slot_addr;
      wr.is_cpl = 1;
      ion_log::check(wr.len == 0 && wr.strb[0] == 32'hFFFF_FFFF, $sformatf(
                     "completion write at 0x%012h of %0d beats, strobes 0x%08h", wr.addr,
                     wr.len + 1, wr.strb[0]));
      slot_addr = cpl_base + addr_t'(next_cpl % ring_size) * PqCplBytes;
      if (!jobs.exists(next_cpl)) begin
        ion_log::fail($sformatf("completion write at 0x%012h, but job %0d was never posted",
                                wr.addr, next_cpl));
        return;
      end
      rec = jobs[next_cpl];
      wr.owner = next_cpl;
      wr.has_owner = 1;
      ion_log::check(wr.addr == slot_addr, $sformatf(
                     "completion write at 0x%012h, expected the record of job %0d at 0x%012h",
                     wr.addr, next_cpl, slot_addr));
      for (int w = 0; w < 8; w++) rec.record[w] = wr.data[0][w*32+:32];
      rec.cpl_seen = 1;
      rec.cpl_aw_cycle = wr.aw_cycle;
      check_completion(rec);
      next_cpl++;
    endfunction

    // Check a completion record against the outcomes that the job may have
    function void check_completion(ion_pq_job_rec rec);
      logic [31:0] status;
      logic [31:0] count;
      string normal_why;
      string abort_why;
      bit normal_ok;
      bit abort_ok;
      status = rec.record[1];
      count = rec.record[2];

      ion_log::check(rec.fetched, $sformatf("%s completed but was never fetched", rec.describe()));
      ion_log::check(rec.record[3] == rec.index, $sformatf(
                     "%s: record gives ring index %0d", rec.describe(), rec.record[3]));
      if (rec.err != ErrDesc) begin
        ion_log::check(rec.record[0] == rec.cookie, $sformatf(
                       "%s: record cookie 0x%08h, expected 0x%08h", rec.describe(), rec.record[0],
                       rec.cookie));
      end
      ion_log::check(rec.record[4] == 0 && rec.record[5] == 0 && rec.record[6] == 0 &&
                     rec.record[7] == 0, $sformatf("%s: record bytes 16 to 31 are not zero",
                                                   rec.describe()));
      ion_log::check(rec.in_flight == 0, $sformatf(
                     "%s completed with %0d read beats still in flight", rec.describe(),
                     rec.in_flight));
      ion_log::check(rec.out_writes_open == 0 && (rec.result_writes == 0 ||
                     rec.last_out_b < rec.cpl_aw_cycle), $sformatf(
                     "%s: completion written before the responses of its result writes",
                     rec.describe()));

      // Normal outcome
      normal_why = normal_mismatch(rec, status, count);
      normal_ok = normal_why == "";

      // Aborted outcome
      abort_why = "";
      if (!rec.abortable) abort_why = "not aborted";
      else if (!status[PqStAborted]) abort_why = "status lacks aborted";
      else if ((status & ~(32'h200 | (rec.exp_status & 32'h3F))) != 0) abort_why = "extra status bits";
      else if (count != 0) abort_why = "results counted";
      else if (rec.out_bytes.size() != 0) abort_why = "results written";
      abort_ok = abort_why == "";

      if (rec.abort_required) normal_ok = 0;
      if (rec.normal_required) abort_ok = 0;
      if (!normal_ok && !abort_ok) begin
        ion_log::fail($sformatf(
                      "%s: record status 0x%03h count %0d, expected status 0x%03h count %0d (%s)%s",
                      rec.describe(), status, count, rec.exp_status, rec.exp_count, normal_why,
                      rec.abortable ? {", or aborted (", abort_why, ")"} : ""));
      end else begin
        ion_log::checks++;
        if (!normal_ok) begin
          rec.aborted_seen = 1;
          jobs_aborted++;
        end
      end

      // Every read of a normal outcome was made, and the planned error was met
      if (normal_ok && !abort_ok && rec.has_reads()) begin
        if (!(rec.exp_status & PqStNoResults)) begin
          ion_log::check(rec.data_read == rec.data_total && rec.seg_read == rec.seg_total,
                         $sformatf("%s completed after reading %0d of %0d data beats and %0d of %0d segment beats",
                                   rec.describe(), rec.data_read, rec.data_total, rec.seg_read,
                                   rec.seg_total));
          foreach (rec.id_need[a]) begin
            int unsigned seen;
            seen = rec.id_seen.exists(a) ? rec.id_seen[a] : 0;
            ion_log::check(seen == rec.id_need[a], $sformatf(
                           "%s: identifier beat 0x%012h read %0d times, its results need %0d",
                           rec.describe(), a, seen, rec.id_need[a]));
          end
        end
      end
      if (normal_ok && rec.err inside {ErrDesc, ErrSeg, ErrQuery, ErrCodebook, ErrCode, ErrIdRead}) begin
        ion_log::check(rec.err_seen, $sformatf("%s: the planned read error was never answered",
                                               rec.describe()));
      end

      // Items scored and inserted are known only for jobs that read all their codes
      if (rec.aborted_seen || (rec.has_reads() && (rec.exp_status & 32'h3C) != 0)) begin
        counts_exact = 0;
      end else if (rec.has_reads()) begin
        items_scored += rec.job.items;
        inserted_min += rec.job.count;
      end
      if (!rec.aborted_seen) results_checked += count;
      // Take the planned error away, so that the memory may be used again
      if (rec.err != ErrNone) errs.remove(err_kind(rec.err), rec.err_addr);
      write_dump(rec);
      jobs_done++;
    endfunction

    static function ion_kind_e err_kind(ion_pq_err_e err);
      case (err)
        ErrDesc: return KindDesc;
        ErrSeg, ErrIdRead: return KindMeta;
        ErrResult, ErrCpl: return KindWrite;
        default: return KindRow;
      endcase
    endfunction

    // Empty string when the record and the written results are the normal outcome
    function string normal_mismatch(ion_pq_job_rec rec, logic [31:0] status, logic [31:0] count);
      if (status != rec.exp_status) return $sformatf("status 0x%03h", status);
      if (count != rec.exp_count) return $sformatf("count %0d", count);
      if (rec.out_bytes.size() != 8 * rec.exp_count) begin
        foreach (rec.out_bytes[a]) begin
          if (a < rec.result_addr || a >= rec.result_addr + 8 * rec.exp_count) begin
            return $sformatf("%0d result bytes written for %0d results, first stray byte 0x%012h",
                             rec.out_bytes.size(), rec.exp_count, a);
          end
        end
        return $sformatf("%0d result bytes written for %0d results", rec.out_bytes.size(),
                         rec.exp_count);
      end
      for (int unsigned j = 0; j < rec.exp_count; j++) begin
        logic [63:0] want;
        logic [63:0] got;
        want = rec.expected_result(j);
        for (int b = 0; b < 8; b++) begin
          addr_t a;
          a = rec.result_addr + 8 * j + b;
          got[b*8+:8] = rec.out_bytes.exists(a) ? rec.out_bytes[a] : 8'hxx;
        end
        if (got !== want) begin
          return $sformatf("rank %0d written as score 0x%08h id 0x%08h, model score 0x%08h id 0x%08h (segment %0d position %0d)",
                           j, got[31:0], got[63:32], want[31:0], want[63:32], rec.job.seg_of[j],
                           rec.job.pos_of[j]);
        end
      end
      return "";
    endfunction

    // Write response, in order
    function void note_b(logic [1:0] resp);
      ion_pq_write wr;
      ion_pq_job_rec rec;
      if (wq.size() == 0) begin
        ion_log::fail("write response with no write outstanding");
        return;
      end
      wr = wq.pop_front();
      ion_log::check(resp == wr.resp, $sformatf("write response %0d, the memory gave %0d", resp,
                                                wr.resp));
      last_progress = sys.cycle;
      if (!wr.has_owner || !jobs.exists(wr.owner)) return;
      rec = jobs[wr.owner];
      if (!wr.is_cpl) begin
        rec.out_writes_open--;
        rec.last_out_b = sys.cycle;
        return;
      end
      cpl_answered++;
      jobs_since_reset++;
      cpl_since_clear++;
      rec.done = 1;
      if ((rec.record[1] | (wr.resp != 0 ? 32'h100 : 32'h0)) != 0) begin
        last_error = rec.record[1] | (wr.resp != 0 ? 32'h100 : 32'h0);
      end
      if (wr.resp != 0) halts++;
      if (irq_enable[0] && irq_window_end == 0) begin
        irq_window_end = sys.cycle + 8;
        irq_window_seen = 0;
      end
    endfunction

    function void write_dump(ion_pq_job_rec rec);
      logic [31:0] res_score[$];
      logic [31:0] res_id[$];
      int unsigned count;
      if (rec.invalid || rec.job == null) begin
        dump.note($sformatf("skip %0d %08h invalid descriptor", rec.index, rec.record[1]));
        return;
      end
      count = rec.record[2];
      for (int unsigned j = 0; j < count && j < PqMaxK; j++) begin
        logic [63:0] got;
        for (int b = 0; b < 8; b++) begin
          addr_t a;
          a = rec.result_addr + 8 * j + b;
          got[b*8+:8] = rec.out_bytes.exists(a) ? rec.out_bytes[a] : 8'h00;
        end
        res_score.push_back(got[31:0]);
        res_id.push_back(got[63:32]);
      end
      dump.write_job($sformatf("%0d-%s", rec.index, rec.name), rec.job, rec.query_key,
                     rec.codebook_key, rec.record[1], count, res_score, res_id, rec.idfail);
    endfunction

    // Where the traffic stands, for a hung test
    function string state();
      string text;
      text = $sformatf("%0d descriptors fetched, next completion %0d, %0d answered, %0d reads and %0d data beats outstanding, %0d writes unanswered",
                       cons_seen, next_cpl, cpl_answered, reads_out, data_beats_out, wq.size());
      if (jobs.exists(data_job)) begin
        text = {text, $sformatf(", data stream at beat %0d of %0d of %s", data_pos,
                                jobs[data_job].data_total, jobs[data_job].describe())};
      end
      if (jobs.exists(next_cpl)) begin
        text = {text, $sformatf(", job %0d has %0d result writes and %0d read beats in flight",
                                next_cpl, jobs[next_cpl].result_writes, jobs[next_cpl].in_flight)};
      end
      return text;
    endfunction

    function bit all_fetched_done();
      foreach (jobs[j]) if (jobs[j].fetched && !jobs[j].done) return 0;
      return 1;
    endfunction

    function bit all_done();
      foreach (jobs[j]) if (!jobs[j].done) return 0;
      return 1;
    endfunction

    // Checks once the engine is idle
    function void final_checks();
      foreach (jobs[j]) begin
        ion_log::check(jobs[j].done, $sformatf("%s never completed", jobs[j].describe()));
      end
      ion_log::check(wq.size() == 0, $sformatf("%0d writes never answered", wq.size()));
      ion_log::check(data_beats_out == 0 && reads_out == 0, $sformatf(
                     "%0d reads and %0d data beats still outstanding", reads_out, data_beats_out));
    endfunction
  endclass

endpackage
