// Row read order and versions

  // Row read bursts that one job issues under one candidate version, in issue order
  class ion_order_plan;
    ion_job_expect x;
    bit allowed;
    addr_t addr[$];
    int unsigned len[$];
    int unsigned bag[$];
    int unsigned row[$];
    int unsigned idx[$];
    bit row_end[$];
    bit split[$];
    bit after_range[$];
    bit failed_bag[$];

    // Bursts that must be read, and those of the bags that the job writes without an abort
    int unsigned need;
    int unsigned full;

    // The bursts past need are the rows of a bag discarded by a failed metadata beat
    bit discarded;

    function new(ion_job_expect x, bit allowed, bit aborted, ion_job_rec rec);
      int unsigned stop;
      int unsigned model_stop;
      this.x = x;
      this.allowed = allowed;
      need = 0;
      full = 0;
      discarded = 0;
      if (!x.admitted_bags || x.version == null) return;

      // Find the first bag that is not written, which ends the job's reads
      model_stop = x.written.size();
      for (int unsigned b = 0; b < x.written.size(); b++) begin
        if (!x.written[b]) begin
          model_stop = b;
          break;
        end
      end

      // An abort stops the job in the bag that it was streaming, the first one with no output
      stop = model_stop;
      for (int unsigned b = 0; b < model_stop && aborted; b++) begin
        if (!rec.out_beats.exists({b, 8'd0})) begin
          stop = b;
          break;
        end
      end

      // Take every row of the written bags, then any first rows of the bag where the job stops
      for (int unsigned b = 0; b < x.bag_row_addr.size() && b <= stop; b++) begin
        add_bag(b);
        if (b < stop) need = addr.size();
      end
      for (int unsigned b = 0; b < model_stop; b++) begin
        for (int unsigned k = 0; k < x.bag_row_addr[b].size(); k++) begin
          full += bursts(x.bag_row_addr[b][k]);
        end
      end
      discarded = stop == model_stop && need != addr.size();
    endfunction

    function int unsigned bursts(addr_t a);
      return ((a & 48'hFFF) + x.version.read_bytes() > 48'h1000) ? 2 : 1;
    endfunction

    function void add_bag(int unsigned b);
      ion_version v;
      int unsigned k;
      bit range_seen;
      bit failed;
      v = x.version;
      k = 0;
      range_seen = 0;
      failed = b < x.bag_cond.size() && x.bag_cond[b][StRowReadErr] === 1'b1;
      for (int unsigned i = 0; i < x.bag_index[b].size() && k < x.bag_row_addr[b].size(); i++) begin
        addr_t a;
        if (x.bag_index[b][i] >= v.rows) begin
          range_seen = 1;
          continue;
        end
        a = x.bag_row_addr[b][k];
        if (a != v.base + addr_t'(x.bag_index[b][i]) * addr_t'(v.stride)) begin
          ion_log::fail($sformatf("%s bag %0d row %0d: model row address 0x%012h does not fit index %0d",
                                  x.describe(), b, i, a, x.bag_index[b][i]));
        end
        add_row(b, i, x.bag_index[b][i], a, range_seen, failed);
        k++;
      end
      if (k != x.bag_row_addr[b].size()) begin
        ion_log::fail($sformatf("%s bag %0d: model lists %0d row reads where its indices give %0d",
                                x.describe(), b, x.bag_row_addr[b].size(), k));
      end
    endfunction

    // Split a row that crosses a 4 KB page into two bursts at the page
    function void add_row(int unsigned b, int unsigned i, int unsigned index, addr_t a, bit after,
                          bit failed);
      int unsigned beats;
      int unsigned first;
      addr_t page_end;
      beats = x.version.read_beats();
      page_end = {a[47:12], 12'h000} + 48'h1000;
      first = bursts(a) == 2 ? int'((page_end - a) / 32) : beats;
      push(a, first, b, i, index, first == beats, first != beats, after, failed);
      if (first != beats) push(page_end, beats - first, b, i, index, 1, 1, after, failed);
    endfunction

    function void push(addr_t a, int unsigned beats, int unsigned b, int unsigned i,
                       int unsigned index, bit last, bit in_two, bit after, bit failed);
      addr.push_back(a);
      len.push_back(beats - 1);
      bag.push_back(b);
      row.push_back(i);
      idx.push_back(index);
      row_end.push_back(last);
      split.push_back(in_two);
      after_range.push_back(after);
      failed_bag.push_back(failed);
    endfunction

    function int unsigned size();
      return addr.size();
    endfunction

    // The job may end after its first n bursts
    function bit may_stop(int unsigned n);
      return n >= need && n <= addr.size() && (n == 0 || row_end[n-1]);
    endfunction

    function string describe(int unsigned e);
      return $sformatf("bag %0d row %0d (index %0d of %s, 0x%012h len %0d)", bag[e], row[e], idx[e],
                       name(x.version), addr[e], len[e]);
    endfunction

    static function bit same_version(ion_version a, ion_version b);
      if (a == null || b == null) return a == b;
      return a.table_id == b.table_id && a.gen == b.gen;
    endfunction

    static function string name(ion_version v);
      if (v == null) return "no version";
      return $sformatf("table %0d gen %0d", v.table_id, v.gen);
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

  // Plans of one admitted job, one per candidate version
  class ion_order_job;
    ion_job_rec rec;
    ion_order_plan plans[$];
    bit empty_ok;

    function new(ion_job_rec rec);
      this.rec = rec;
      empty_ok = 0;
      foreach (rec.cand[i]) begin
        ion_order_plan p;
        p = new(rec.cand[i], allowed(rec.cand[i].version), aborted(), rec);
        plans.push_back(p);
        if (p.allowed && p.need == 0) empty_ok = 1;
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
      if (ion_order_plan::same_version(rec.chosen.version, v)) return 1;
      foreach (rec.also[i]) if (ion_order_plan::same_version(rec.also[i].version, v)) return 1;
      return 0;
    endfunction

    // Plan of the outcome that the scoreboard chose
    function ion_order_plan chosen_plan();
      foreach (plans[c]) if (plans[c].x == rec.chosen) return plans[c];
      return null;
    endfunction

    function string describe();
      return $sformatf("ring %0d index %0d", rec.ring, rec.index);
    endfunction

    // Fewest bursts that any plan must read
    function int unsigned least();
      int unsigned n;
      n = 0;
      foreach (plans[c]) if (c == 0 || plans[c].need < n) n = plans[c].need;
      return n;
    endfunction

    function string first_reads();
      string s;
      s = "";
      foreach (plans[c]) begin
        if (plans[c].size() == 0) continue;
        s = {s, s == "" ? "" : " or ", plans[c].describe(0)};
      end
      return s == "" ? "no row read" : s;
    endfunction
  endclass

  // Reads of one job along one way of splitting the stream, linked by index to the span of the
  // job that read before it
  class ion_order_span;
    int job;
    int plan;
    int previous;
    int unsigned previous_at;

    // Begun after a failed read, passing over the jobs from passed_from on
    bit resync;
    int passed_from;
  endclass

  // One way of splitting the reads so far among the admitted jobs: the job that reads next, its
  // plan (-1 before its first read) and the bursts of the plan already read
  class ion_order_path;
    int job;
    int plan;
    int unsigned at;
    int span;
    int unsigned done_at;

    function ion_order_path moved(int unsigned to);
      ion_order_path p;
      p = new();
      p.job = job;
      p.plan = plan;
      p.at = to;
      p.span = span;
      p.done_at = done_at;
      return p;
    endfunction

    function ion_order_path ended();
      ion_order_path p;
      p = moved(0);
      p.job = job + 1;
      p.plan = -1;
      p.done_at = plan >= 0 ? at : done_at;
      return p;
    endfunction

    function longint unsigned key();
      return {24'(job), 8'(plan + 1), 32'(at)};
    endfunction
  endclass

  // Walks the row reads in AR order through the expected reads of the jobs in admission order
  class ion_read_order;
    localparam int unsigned MaxPaths = 64;
    localparam int unsigned ResyncJobs = 16;
    localparam int unsigned Lookahead = 4;

    ion_job_rec admitted[$];
    ion_order_read stream[$];
    int unsigned fetch_next[8];

    ion_order_job jobs[$];
    ion_order_span spans[$];
    ion_order_path paths[$];
    ion_order_path found[$];
    bit found_key[longint unsigned];
    bit probing;

    // Counts of the last check
    int unsigned reads_placed;
    int unsigned bags_placed;
    int unsigned jobs_placed;
    int unsigned reads_ambiguous;
    int unsigned bags_ambiguous;
    int unsigned jobs_ambiguous;
    int unsigned jobs_ambiguous_read;
    int unsigned rows_split_page;
    int unsigned jobs_without_reads;
    int unsigned jobs_cut;
    int unsigned rows_after_range;
    int unsigned rows_failed_bag;
    int unsigned discarded_left;
    int unsigned jobs_discarded_left;
    int unsigned splits_open;
    int unsigned failures;

    // Row read bursts of each job in admission order, as last placed
    int unsigned job_reads[$];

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
          admitted.push_back(sb.by_ring[r][j]);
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

    // Path p goes on in plan to_plan of job to_job, after its first to bursts
    function ion_order_path started(ion_order_path p, int to_job, int to_plan, int unsigned to,
                                    bit resync);
      ion_order_path n;
      ion_order_span s;
      s = new();
      s.job = to_job;
      s.plan = to_plan;
      s.previous = p.span;
      s.previous_at = p.plan >= 0 ? p.at : p.done_at;
      s.resync = resync;
      s.passed_from = p.job;
      spans.push_back(s);
      n = new();
      n.job = to_job;
      n.plan = to_plan;
      n.at = to;
      n.span = spans.size() - 1;
      n.done_at = 0;
      return n;
    endfunction

    function bit fits(ion_order_plan l, int unsigned e, ion_order_read rd);
      return e < l.size() && l.addr[e] == rd.addr && l.len[e] == rd.len &&
             ion_order_plan::same_version(l.x.version, rd.version);
    endfunction

    // Ways in which path p takes read s: the next burst of its job, or, where the job may end,
    // the first burst of a later job. Returns how many, and keeps them in found when asked.
    function int unsigned step(ion_order_path p, int unsigned s, bit keep);
      ion_order_path at;
      int unsigned n;
      n = 0;
      at = p;
      while (at.job < jobs.size()) begin
        ion_order_job j;
        j = jobs[at.job];
        if (at.plan >= 0) begin
          if (fits(j.plans[at.plan], at.at, stream[s])) begin
            n++;
            if (keep) add(at.moved(at.at + 1));
          end
          if (!j.plans[at.plan].may_stop(at.at)) break;
        end else begin
          foreach (j.plans[c]) begin
            if (!fits(j.plans[c], 0, stream[s])) continue;
            n++;
            if (keep) add(started(at, at.job, c, 1, 0));
          end
          if (!j.empty_ok) break;
        end
        at = at.ended();
      end
      return n;
    endfunction

    // Keep one path per state; two that meet split the reads before them in two ways
    function void add(ion_order_path p);
      if (found_key.exists(p.key())) begin
        if (!probing) splits_open++;
        return;
      end
      found_key[p.key()] = 1;
      found.push_back(p);
    endfunction

    // The jobs from the path's on may all end with no further read
    function bit can_finish(ion_order_path p);
      for (int q = p.job; q < jobs.size(); q++) begin
        if (q == p.job && p.plan >= 0) begin
          if (!jobs[q].plans[p.plan].may_stop(p.at)) return 0;
        end else if (!jobs[q].empty_ok) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // What the first path expected next
    function string expected();
      ion_order_path p;
      ion_order_job j;
      string s;
      bit ends;
      p = paths[0];
      if (p.job >= jobs.size()) return "every admitted job had read all its rows";
      j = jobs[p.job];
      if (p.plan >= 0) begin
        ion_order_plan l;
        l = j.plans[p.plan];
        ends = l.may_stop(p.at);
        if (p.at < l.size()) begin
          s = {j.describe(), " expected ", l.describe(p.at), ends ? " or its end" : ""};
        end else begin
          s = {j.describe(), " had read all its rows"};
        end
      end else begin
        ends = j.empty_ok;
        s = {j.describe(), " expected ", j.first_reads(), ends ? " or no read" : ""};
      end
      if (ends) begin
        if (p.job + 1 < jobs.size()) begin
          s = {s, ", then ", jobs[p.job+1].describe(), " expected ", jobs[p.job+1].first_reads()};
        end else begin
          s = {s, ", and no job was admitted after it"};
        end
      end
      if (paths.size() > 1) s = {s, $sformatf(" (first of %0d ways to split the reads so far)",
                                              paths.size())};
      return s;
    endfunction

    // After a failed read, go on from where the read fits best, so that one fault is reported
    // once: as an extra read, in place of the expected burst or row, or at the nearest burst of
    // this job or of the next jobs that it fits. The choice that takes the most of the following
    // reads wins.
    function void resume(int unsigned s);
      ion_order_path options[$];
      int unsigned costs[$];
      int best;
      int unsigned best_rank;
      foreach (paths[i]) begin
        ion_order_path p;
        int unsigned passed;
        p = paths[i];
        options.push_back(p);
        costs.push_back(1);
        if (p.job < jobs.size() && p.plan >= 0 && p.at < jobs[p.job].plans[p.plan].size()) begin
          int unsigned row_end;
          row_end = p.at;
          while (!jobs[p.job].plans[p.plan].row_end[row_end]) row_end++;
          options.push_back(p.moved(p.at + 1));
          costs.push_back(1);
          if (row_end != p.at) begin
            options.push_back(p.moved(row_end + 1));
            costs.push_back(1);
          end
        end
        passed = 0;
        for (int q = p.job; q < jobs.size() && q <= p.job + ResyncJobs; q++) begin
          int unsigned left;
          if (q == p.job && p.plan >= 0) left = jobs[q].plans[p.plan].size() - p.at;
          else left = jobs[q].least();
          foreach (jobs[q].plans[c]) begin
            ion_order_plan l;
            int unsigned from;
            l = jobs[q].plans[c];
            from = (q == p.job && p.plan >= 0) ? p.at : 0;
            for (int unsigned e = 0; e < l.size(); e++) begin
              if (!fits(l, e, stream[s])) continue;
              if (q == p.job && c == p.plan) begin
                if (e < p.at) continue;
                options.push_back(p.moved(e + 1));
              end else begin
                options.push_back(started(p, q, c, e + 1, 1));
              end
              costs.push_back(passed + (e >= from ? e - from : from - e) + 1);
              break;
            end
          end
          passed += left + 1;
        end
      end
      best = -1;
      best_rank = 0;
      foreach (options[k]) begin
        int unsigned rank;
        rank = costs[k] + (Lookahead - taken(options[k], s + 1)) * 32'h1_0000;
        if (best < 0 || rank < best_rank) begin
          best = k;
          best_rank = rank;
        end
      end
      paths.delete();
      paths.push_back(options[best]);
    endfunction

    // How many of the reads from s on path p takes, up to Lookahead, all of them where it takes
    // every read left and its jobs may then end
    function int unsigned taken(ion_order_path p, int unsigned s);
      ion_order_path now[$];
      ion_order_path kept[$];
      bit kept_key[longint unsigned];
      int unsigned n;
      kept = found;
      kept_key = found_key;
      probing = 1;
      now.push_back(p);
      n = 0;
      while (n < Lookahead) begin
        bit done;
        if (s + n >= stream.size()) begin
          done = 0;
          foreach (now[i]) if (can_finish(now[i])) done = 1;
          if (done) n = Lookahead;
          break;
        end
        found.delete();
        found_key.delete();
        foreach (now[i]) void'(step(now[i], s + n, 1));
        if (found.size() == 0) break;
        now = found;
        n++;
      end
      probing = 0;
      found = kept;
      found_key = kept_key;
      return n;
    endfunction

    // Report the jobs that could not end where the reads ran out
    function void report_unfinished(ion_order_path p);
      for (int q = p.job; q < jobs.size(); q++) begin
        ion_order_job j;
        j = jobs[q];
        if (q == p.job && p.plan >= 0) begin
          ion_order_plan l;
          l = j.plans[p.plan];
          if (l.may_stop(p.at)) continue;
          fail($sformatf("%s (status 0x%03h) issued %0d row reads and stopped, but %s was never read",
                         j.describe(), j.rec.record[0], p.at, l.describe(p.at)));
        end else if (!j.empty_ok) begin
          fail($sformatf("%s (status 0x%03h) issued no row read, where its outcome needs %s",
                         j.describe(), j.rec.record[0], j.first_reads()));
        end
      end
    endfunction

    // Checks and counts of the jobs along the chosen split of the reads
    function void close(ion_order_path p);
      int plan_of[];
      int unsigned at_of[];
      bit passed[];
      int last_gen[int];
      int last_job[int];
      int unsigned at;
      plan_of = new[jobs.size()];
      at_of = new[jobs.size()];
      passed = new[jobs.size()];
      foreach (plan_of[q]) begin
        plan_of[q] = -1;
        at_of[q] = 0;
        passed[q] = 0;
      end

      // Collect each job's last plan and its bursts from the chain
      at = p.plan >= 0 ? p.at : p.done_at;
      for (int k = p.span; k >= 0; k = spans[k].previous) begin
        ion_order_span sp;
        sp = spans[k];
        if (plan_of[sp.job] < 0) begin
          plan_of[sp.job] = sp.plan;
          at_of[sp.job] = at;
        end
        if (sp.resync) for (int q = sp.passed_from; q < sp.job; q++) passed[q] = 1;
        at = sp.previous_at;
      end

      job_reads.delete();
      foreach (jobs[q]) begin
        ion_order_job j;
        ion_order_plan l;
        int unsigned last_bag;
        int table_id;
        j = jobs[q];
        job_reads.push_back(at_of[q]);
        jobs_placed++;
        if (j.ambiguous()) jobs_ambiguous++;
        l = plan_of[q] >= 0 ? j.plans[plan_of[q]] : j.chosen_plan();
        if (j.aborted() && l != null && at_of[q] < l.full) jobs_cut++;
        if (!j.aborted() && l != null && l.discarded && !passed[q]) begin
          int unsigned left;
          left = 0;
          for (int unsigned e = at_of[q]; e < l.size(); e++) if (l.row_end[e]) left++;
          if (left != 0) begin
            discarded_left += left;
            jobs_discarded_left++;
          end
        end
        if (plan_of[q] < 0) begin
          jobs_without_reads++;
          continue;
        end

        // Check the version against the outcome and against earlier admissions
        if (!l.allowed) begin
          fail($sformatf("%s read %s, which its outcome does not allow (chosen %s, %0d others)",
                         j.describe(), ion_order_plan::name(l.x.version),
                         j.rec.chosen == null ? "none" : ion_order_plan::name(j.rec.chosen.version),
                         j.rec.also.size()));
        end
        table_id = l.x.version.table_id;
        if (last_gen.exists(table_id) && l.x.version.gen < last_gen[table_id]) begin
          fail($sformatf("%s read %s, admitted after %s, which read gen %0d", j.describe(),
                         ion_order_plan::name(l.x.version), jobs[last_job[table_id]].describe(),
                         last_gen[table_id]));
        end else begin
          last_gen[table_id] = l.x.version.gen;
          last_job[table_id] = q;
        end

        // Count the reads
        last_bag = 32'hFFFF_FFFF;
        for (int unsigned e = 0; e < at_of[q]; e++) begin
          reads_placed++;
          if (j.ambiguous()) reads_ambiguous++;
          if (l.bag[e] != last_bag) begin
            bags_placed++;
            if (j.ambiguous()) bags_ambiguous++;
            last_bag = l.bag[e];
          end
          if (!l.row_end[e]) continue;
          if (l.split[e]) rows_split_page++;
          if (l.after_range[e]) rows_after_range++;
          if (l.failed_bag[e]) rows_failed_bag++;
        end
        if (j.ambiguous()) jobs_ambiguous_read++;
      end
    endfunction

    // Walk the reads in AR order through the jobs in admission order
    function void check();
      ion_order_path start;
      reads_placed = 0;
      bags_placed = 0;
      jobs_placed = 0;
      reads_ambiguous = 0;
      bags_ambiguous = 0;
      jobs_ambiguous = 0;
      jobs_ambiguous_read = 0;
      rows_split_page = 0;
      jobs_without_reads = 0;
      jobs_cut = 0;
      rows_after_range = 0;
      rows_failed_bag = 0;
      discarded_left = 0;
      jobs_discarded_left = 0;
      splits_open = 0;
      failures = 0;
      probing = 0;

      // Expected reads of every candidate of every job
      jobs.delete();
      foreach (admitted[k]) begin
        ion_order_job j;
        j = new(admitted[k]);
        jobs.push_back(j);
      end
      start = new();
      start.job = 0;
      start.plan = -1;
      start.at = 0;
      start.span = -1;
      start.done_at = 0;
      spans.delete();
      paths.delete();
      paths.push_back(start);

      foreach (stream[s]) begin
        ion_order_read rd;
        rd = stream[s];
        if (rd.version == null) begin
          fail($sformatf("row read 0x%012h len %0d at cycle %0d lies in no committed table version",
                         rd.addr, rd.len, rd.cycle));
          continue;
        end
        found.delete();
        found_key.delete();
        foreach (paths[i]) void'(step(paths[i], s, 1));
        if (found.size() == 0) begin
          fail($sformatf("row read 0x%012h len %0d of %s (row %0d beat %0d) at cycle %0d fits no admitted job: %s",
                         rd.addr, rd.len, ion_order_plan::name(rd.version), rd.idx, rd.beat,
                         rd.cycle, expected()));
          resume(s);
          continue;
        end
        if (found.size() > MaxPaths) begin
          fail($sformatf("row read 0x%012h at cycle %0d leaves more than %0d ways to split the reads among jobs, so the check cannot go on",
                         rd.addr, rd.cycle, MaxPaths));
          break;
        end
        paths = found;
      end

      // Let every job after the last read end, along the first split that allows it
      begin
        ion_order_path last;
        last = null;
        foreach (paths[i]) begin
          if (can_finish(paths[i])) begin
            last = paths[i];
            break;
          end
        end
        if (last == null) begin
          last = paths[0];
          report_unfinished(last);
        end
        close(last);
      end

      $display("read order: %0d row reads of %0d jobs in admission order, placed in %0d bags (%0d rows split at a 4 KB page, %0d jobs with no row read, %0d cut short by an abort)",
               reads_placed, jobs_placed, bags_placed, rows_split_page, jobs_without_reads, jobs_cut);
      $display("read order: %0d rows read after an index past the row count in their bag, %0d rows read in bags with a failed row read",
               rows_after_range, rows_failed_bag);
      $display("read order: %0d jobs stopped by a metadata read error and not aborted left %0d rows of their discarded bag unread",
               jobs_discarded_left, discarded_left);
      $display("read order: %0d row reads in %0d bags belong to %0d of the %0d jobs whose outcome fits more than one version",
               reads_ambiguous, bags_ambiguous, jobs_ambiguous_read, jobs_ambiguous);
      $display("read order: %0d times two splits of the reads among jobs met in one state",
               splits_open);
      ion_log::check(failures == 0, $sformatf("read order: %0d failures", failures));
    endfunction
  endclass
