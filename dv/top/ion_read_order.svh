// Row read order and versions

  // Row reads that one candidate version of a job expects, in bag and row order
  class ion_order_list;
    ion_job_expect x;
    int unsigned beats;
    int unsigned bag[$];
    int unsigned row[$];
    int unsigned idx[$];
    addr_t addr[$];
    bit required[$];
    bit discarded[$];

    function new(ion_job_expect x);
      this.x = x;
      beats = x.version.read_beats();
      for (int unsigned b = 0; b < x.bag_row_addr.size(); b++) begin
        int unsigned k;
        k = 0;
        for (int unsigned i = 0; i < x.bag_index[b].size() && k < x.bag_row_addr[b].size(); i++) begin
          if (x.bag_index[b][i] >= x.version.rows) continue;
          bag.push_back(b);
          row.push_back(i);
          idx.push_back(x.bag_index[b][i]);
          addr.push_back(x.bag_row_addr[b][k]);
          required.push_back(x.bag_row_req[b][k]);

          // Mark the rows of a bag discarded by a metadata read error, which the job may stop
          // reading at any of them
          discarded.push_back(!x.written[b] && x.status[StMetaReadErr]);
          if (x.bag_row_addr[b][k] != x.version.base + addr_t'(x.bag_index[b][i]) *
              addr_t'(x.version.stride)) begin
            ion_log::fail($sformatf("%s bag %0d row %0d: model row address 0x%012h does not fit index %0d",
                                    x.describe(), b, i, x.bag_row_addr[b][k], x.bag_index[b][i]));
          end
          k++;
        end
      end
    endfunction
  endclass

  // One row read taken on AR, placed in its table version
  class ion_order_read;
    addr_t addr;
    int unsigned len;
    longint unsigned cycle;
    ion_version version;
    int unsigned idx;
    int unsigned beat;
  endclass

  // Row reads of one admitted job
  class ion_order_job;
    ion_job_rec rec;
    ion_order_list lists[$];
    ion_version version;
    ion_version bag_version[int unsigned];
    bit started;
    longint unsigned last_key;
    int open_list;
    int open_entry;
    logic [15:0] open_mask;
    int unsigned open_reads;
    int unsigned reads;
    int unsigned rows;
    int unsigned last_bag;

    function new(ion_job_rec rec);
      this.rec = rec;
      open_list = -1;
      foreach (rec.cand[i]) begin
        ion_order_list l;
        if (!rec.cand[i].admitted_bags) continue;
        l = new(rec.cand[i]);
        lists.push_back(l);
      end
    endfunction

    function bit ambiguous();
      return rec.also.size() != 0;
    endfunction

    function bit aborted();
      return rec.record[0][StAborted];
    endfunction

    // Versions that the scoreboard accepted for the outcome
    function bit allowed(ion_version v);
      if (rec.chosen == null) return 0;
      if (same_version(rec.chosen.version, v)) return 1;
      foreach (rec.also[i]) if (same_version(rec.also[i].version, v)) return 1;
      return 0;
    endfunction

    static function bit same_version(ion_version a, ion_version b);
      if (a == null || b == null) return a == b;
      return a.table_id == b.table_id && a.gen == b.gen;
    endfunction

    static function string name(ion_version v);
      if (v == null) return "no version";
      return $sformatf("table %0d gen %0d", v.table_id, v.gen);
    endfunction

    function string describe();
      return $sformatf("ring %0d index %0d", rec.ring, rec.index);
    endfunction

    function longint unsigned key(ion_order_list l, int e);
      return {32'(l.bag[e]), 32'(l.row[e])};
    endfunction

    // Entry of list l that a read continues, -1 if none; skipped tells whether optional rows
    // were passed over, and loose passes over up to two required rows too. A row of a
    // discarded bag is never passed over, because the job reads no row after one that it left.
    function int find(ion_order_list l, ion_order_read rd, bit loose, output bit skipped);
      int unsigned missed;
      skipped = 0;
      missed = 0;
      if (open_list >= 0) begin
        if (lists[open_list] != l) return -1;
        if (l.idx[open_entry] != rd.idx || rd.beat + rd.len + 1 > l.beats) return -1;
        for (int unsigned k = rd.beat; k <= rd.beat + rd.len; k++) if (open_mask[k]) return -1;
        return open_entry;
      end
      for (int e = 0; e < l.bag.size(); e++) begin
        if (started && key(l, e) <= last_key) continue;
        if (l.idx[e] == rd.idx && rd.beat + rd.len + 1 <= l.beats) return e;
        if (l.discarded[e]) return -1;
        if (l.required[e] && (!loose || missed == 2)) return -1;
        if (l.required[e]) missed++;
        skipped = 1;
      end
      return -1;
    endfunction

    // Best place of a read in this job: 0 none, 1 the next row, 2 after optional rows; the
    // candidate of the read's own version is preferred
    function int place(ion_order_read rd, bit loose, output int list_at, output int entry_at);
      int best;
      list_at = -1;
      entry_at = -1;
      best = 0;
      if (rd.version == null) return 0;
      foreach (lists[i]) begin
        int e;
        bit skipped;
        int grade;
        e = find(lists[i], rd, loose, skipped);
        if (e < 0) continue;
        grade = skipped ? 2 : 1;
        if (!same_version(lists[i].x.version, rd.version)) grade += 2;
        if (best == 0 || grade < best) begin
          best = grade;
          list_at = i;
          entry_at = e;
        end
      end
      return best == 0 ? 0 : (best == 1 || best == 3) ? 1 : 2;
    endfunction

    // Candidate whose expected reads the job is checked against at its end
    function ion_order_list end_list();
      foreach (lists[i]) if (version != null && same_version(lists[i].x.version, version)) return lists[i];
      foreach (lists[i]) if (allowed(lists[i].x.version)) return lists[i];
      return null;
    endfunction

    // Empty string when the job may issue no further row read; rows that were required and
    // not read are allowed only where an abort cut the job, in a bag that was not written
    function string stop_problem(ion_order_list l);
      if (open_list >= 0) return "a row was read only in part";
      if (l == null) return "";
      for (int e = 0; e < l.bag.size(); e++) begin
        if (started && key(l, e) <= last_key) continue;
        if (!l.required[e]) continue;
        if (aborted() && !rec.out_beats.exists({l.bag[e], 8'd0})) continue;
        return $sformatf("bag %0d row %0d (index %0d of %s) was never read", l.bag[e], l.row[e],
                         l.idx[e], name(l.x.version));
      end
      return "";
    endfunction

    // Rows of a discarded bag that the job left unread
    function int unsigned discarded_unread();
      ion_order_list l;
      int unsigned n;
      l = end_list();
      n = 0;
      if (l == null) return 0;
      for (int e = 0; e < l.bag.size(); e++) begin
        if (started && key(l, e) <= last_key) continue;
        if (l.discarded[e]) n++;
      end
      return n;
    endfunction

    // Required rows left unread, which only an abort allows
    function bit cut();
      ion_order_list l;
      l = end_list();
      if (l == null) return 0;
      for (int e = 0; e < l.bag.size(); e++) begin
        if (started && key(l, e) <= last_key) continue;
        if (l.required[e]) return 1;
      end
      return 0;
    endfunction

    // With no read yet, any allowed outcome may be the one admitted
    function bit may_stop();
      if (started) return stop_problem(end_list()) == "";
      foreach (rec.cand[i]) begin
        ion_order_list l;
        if (!allowed(rec.cand[i].version)) continue;
        l = null;
        foreach (lists[k]) if (lists[k].x == rec.cand[i]) l = lists[k];
        if (stop_problem(l) == "") return 1;
      end
      return 0;
    endfunction
  endclass

  // Attributes every row read to its job, bag and row in admission order
  class ion_read_order;
    ion_order_job admitted[$];
    ion_order_read stream[$];
    int unsigned fetch_next[8];
    ion_order_job last_reader[int];

    // Counts of the last check
    int unsigned reads_placed;
    int unsigned bags_placed;
    int unsigned jobs_placed;
    int unsigned reads_ambiguous;
    int unsigned bags_ambiguous;
    int unsigned jobs_ambiguous;
    int unsigned jobs_ambiguous_read;
    int unsigned rows_split;
    int unsigned rows_split_page;
    int unsigned jobs_without_reads;
    int unsigned jobs_cut;
    int unsigned optional_skipped;
    int unsigned discarded_left;
    int unsigned jobs_discarded_left;
    int unsigned failures;

    function void reset_state();
      admitted.delete();
      stream.delete();
      foreach (fetch_next[r]) fetch_next[r] = 0;
    endfunction

    function void set_ring(int r);
      fetch_next[r] = 0;
    endfunction

    // Descriptors fetched by one read, which is the admission order
    function void note_desc(ion_scoreboard sb, ion_read rd);
      int r;
      int unsigned slot;
      r = -1;
      for (int q = 0; q < 8; q++) begin
        if (sb.ring_size[q] != 0 && rd.addr >= sb.desc_base[q] &&
            rd.addr < sb.desc_base[q] + sb.ring_size[q] * 64) r = q;
      end
      if (r < 0) return;
      if (rd.addr[5:0] != 0 || rd.len[0] != 1) begin
        ion_log::fail($sformatf("descriptor read 0x%012h len %0d holds part of a descriptor", rd.addr,
                                rd.len));
        return;
      end
      slot = (rd.addr - sb.desc_base[r]) / 64;
      for (int unsigned k = 0; k < (rd.len + 1) / 2; k++) begin
        int unsigned j;
        j = fetch_next[r] & 16'hFFFF;
        if ((j % sb.ring_size[r]) != slot + k) begin
          ion_log::fail($sformatf("ring %0d: descriptor slot %0d fetched where index %0d was next",
                                  r, slot + k, j));
        end else if (!sb.by_ring[r].exists(j) || sb.by_ring[r][j].done) begin
          ion_log::fail($sformatf("ring %0d: descriptor of index %0d fetched, which is not posted",
                                  r, j));
        end else begin
          ion_order_job job;
          job = new(sb.by_ring[r][j]);
          admitted.push_back(job);
        end
        fetch_next[r]++;
      end
    endfunction

    function void note_row(ion_scoreboard sb, ion_read rd, ion_region region);
      ion_order_read o;
      o = new();
      o.addr = rd.addr;
      o.len = rd.len;
      o.cycle = sb.sys.cycle;
      if (region != null && sb.versions.exists(region.table_id) &&
          sb.versions[region.table_id].exists(region.gen)) begin
        ion_version v;
        addr_t offset;
        v = sb.versions[region.table_id][region.gen];
        offset = rd.addr - v.base;
        o.version = v;
        o.idx = offset / v.stride;
        o.beat = (offset % v.stride) / 32;
      end
      stream.push_back(o);
    endfunction

    function void fail(string msg);
      failures++;
      ion_log::fail({"read order: ", msg});
    endfunction

    // Take one read into job j at entry e of list l
    function void take(ion_order_job j, int l, int e, ion_order_read rd, bit skipped);
      ion_order_list list;
      int unsigned b;
      list = j.lists[l];
      b = list.bag[e];
      if (!ion_order_job::same_version(list.x.version, rd.version)) begin
        fail($sformatf("%s bag %0d row %0d: read 0x%012h of %s, where the job's candidate reads %s",
                       j.describe(), b, list.row[e], rd.addr, ion_order_job::name(rd.version),
                       ion_order_job::name(list.x.version)));
      end
      if (j.bag_version.exists(b) && !ion_order_job::same_version(j.bag_version[b], rd.version)) begin
        fail($sformatf("%s bag %0d row %0d: read 0x%012h of %s, earlier rows of the bag read %s",
                       j.describe(), b, list.row[e], rd.addr, ion_order_job::name(rd.version),
                       ion_order_job::name(j.bag_version[b])));
      end else if (!j.bag_version.exists(b) && j.version != null &&
                   !ion_order_job::same_version(j.version, rd.version)) begin
        fail($sformatf("%s bag %0d row %0d: read 0x%012h of %s, earlier bags of the job read %s",
                       j.describe(), b, list.row[e], rd.addr, ion_order_job::name(rd.version),
                       ion_order_job::name(j.version)));
      end
      if (j.version == null) j.version = rd.version;
      if (!j.bag_version.exists(b)) begin
        j.bag_version[b] = rd.version;
        bags_placed++;
        if (j.ambiguous()) bags_ambiguous++;
      end
      if (skipped) optional_skipped++;
      reads_placed++;
      if (j.ambiguous()) reads_ambiguous++;
      j.reads++;
      j.last_bag = b;

      // Track the beats of the row until all are read
      if (j.open_list < 0) begin
        j.open_list = l;
        j.open_entry = e;
        j.open_mask = 0;
        j.open_reads = 0;
      end
      for (int unsigned k = rd.beat; k <= rd.beat + rd.len; k++) j.open_mask[k] = 1;
      j.open_reads++;
      j.started = 1;
      j.last_key = j.key(list, e);
      if (j.open_mask == (17'h1 << list.beats) - 1) begin
        j.rows++;
        if (j.open_reads > 1) begin
          addr_t first_page;
          first_page = list.addr[e] >> 12;
          rows_split++;
          if (((list.addr[e] + list.beats * 32 - 1) >> 12) != first_page) rows_split_page++;
        end
        j.open_list = -1;
      end
    endfunction

    // Checks of a job whose reads have ended
    function void close(ion_order_job j);
      string why;
      why = j.stop_problem(j.end_list());
      if (why != "") begin
        fail($sformatf("%s (status 0x%03h) issued %0d row reads and stopped, but %s", j.describe(),
                       j.rec.record[0], j.reads, why));
      end
      if (j.version != null && !j.allowed(j.version)) begin
        fail($sformatf("%s read %s, which its outcome does not allow (chosen %s, %0d others)",
                       j.describe(), ion_order_job::name(j.version),
                       ion_order_job::name(j.rec.chosen.version), j.rec.also.size()));
      end
      if (j.version == null && !j.may_stop()) begin
        fail($sformatf("%s (status 0x%03h) issued no row read", j.describe(), j.rec.record[0]));
      end

      // An aborted job writes every bag before the one that it was streaming
      if (j.aborted() && j.reads != 0) begin
        for (int unsigned b = 0; b < j.last_bag; b++) begin
          if (!j.rec.out_beats.exists({b, 8'd0})) begin
            fail($sformatf("%s aborted with reads in bag %0d but bag %0d not written", j.describe(),
                           j.last_bag, b));
            break;
          end
        end
      end
      // A later admission never reads an older version of the same table
      if (j.version != null) begin
        int t;
        t = j.version.table_id;
        if (last_reader.exists(t) && j.version.gen < last_reader[t].version.gen) begin
          fail($sformatf("%s read %s, admitted after %s, which read gen %0d", j.describe(),
                         ion_order_job::name(j.version), last_reader[t].describe(),
                         last_reader[t].version.gen));
        end
        if (!last_reader.exists(t) || j.version.gen > last_reader[t].version.gen) last_reader[t] = j;
      end
      jobs_placed++;
      if (j.reads == 0) jobs_without_reads++;
      if (j.aborted() && j.cut()) jobs_cut++;
      if (!j.aborted() && j.discarded_unread() != 0) begin
        discarded_left += j.discarded_unread();
        jobs_discarded_left++;
      end
      if (j.ambiguous()) begin
        jobs_ambiguous++;
        if (j.reads != 0) jobs_ambiguous_read++;
      end
    endfunction

    // Walk the reads in AR order against the jobs in admission order
    function void check();
      int q;
      reads_placed = 0;
      bags_placed = 0;
      jobs_placed = 0;
      reads_ambiguous = 0;
      bags_ambiguous = 0;
      jobs_ambiguous = 0;
      jobs_ambiguous_read = 0;
      rows_split = 0;
      rows_split_page = 0;
      jobs_without_reads = 0;
      jobs_cut = 0;
      optional_skipped = 0;
      discarded_left = 0;
      jobs_discarded_left = 0;
      failures = 0;
      last_reader.delete();
      foreach (admitted[k]) admitted[k] = new(admitted[k].rec);
      q = 0;
      foreach (stream[s]) begin
        ion_order_read rd;
        int grade;
        int l;
        int e;
        bit moved;
        rd = stream[s];
        if (rd.version == null) begin
          fail($sformatf("row read 0x%012h len %0d at cycle %0d lies in no committed table version",
                         rd.addr, rd.len, rd.cycle));
          continue;
        end
        grade = (q < admitted.size()) ? admitted[q].place(rd, 0, l, e) : 0;
        if (grade == 1) begin
          take(admitted[q], l, e, rd, 0);
          continue;
        end

        // The current job may have ended; find the next job that starts with this read
        moved = 0;
        if (q < admitted.size() && admitted[q].may_stop() && admitted[q].open_list < 0) begin
          for (int k = q + 1; k < admitted.size(); k++) begin
            int lk;
            int ek;
            int gk;
            gk = admitted[k].place(rd, 0, lk, ek);
            if (gk != 0) begin
              for (int m = q; m < k; m++) close(admitted[m]);
              q = k;
              take(admitted[q], lk, ek, rd, gk == 2);
              moved = 1;
              break;
            end
            if (!admitted[k].may_stop()) break;
          end
        end
        if (moved) continue;
        if (grade == 2) begin
          take(admitted[q], l, e, rd, 1);
          continue;
        end
        fail($sformatf("row read 0x%012h len %0d of %s (row %0d beat %0d) at cycle %0d fits no admitted job: %s",
                       rd.addr, rd.len, ion_order_job::name(rd.version), rd.idx, rd.beat, rd.cycle,
                       q >= admitted.size() ? "every admitted job had ended" :
                       admitted[q].open_list >= 0 ? {admitted[q].describe(),
                       " had read a row only in part"} : {admitted[q].describe(), " was streaming"}));

        // Pass over the missing rows, so that one fault is not reported for every later read
        if (q < admitted.size()) admitted[q].open_list = -1;
        for (int k = q; k < admitted.size() && k < q + 16; k++) begin
          int lk;
          int ek;
          if (admitted[k].place(rd, 1, lk, ek) == 0) continue;
          for (int m = q; m < k; m++) close(admitted[m]);
          q = k;
          take(admitted[q], lk, ek, rd, 0);
          break;
        end
      end
      for (int m = q; m < admitted.size(); m++) close(admitted[m]);
      $display("read order: %0d row reads of %0d jobs in admission order, placed in %0d bags (%0d rows split, %0d of them at a 4 KB page, %0d optional rows passed over, %0d jobs with no row read, %0d cut short by an abort)",
               reads_placed, jobs_placed, bags_placed, rows_split, rows_split_page,
               optional_skipped, jobs_without_reads, jobs_cut);
      $display("read order: %0d jobs stopped by a metadata read error and not aborted left %0d rows of their discarded bag unread",
               jobs_discarded_left, discarded_left);
      $display("read order: %0d row reads in %0d bags belong to %0d of the %0d jobs whose outcome fits more than one version",
               reads_ambiguous, bags_ambiguous, jobs_ambiguous_read, jobs_ambiguous);
      ion_log::check(failures == 0, $sformatf("read order: %0d failures", failures));
    endfunction
  endclass
