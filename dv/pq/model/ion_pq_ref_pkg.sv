// PQ retrieval engine reference model

package ion_pq_ref_pkg;

  import ion_pq_fp_dpi_pkg::*;

  localparam logic [31:0] PqCanonNan = 32'h7FC0_0000;
  localparam logic [31:0] PqIdFailed = 32'hFFFF_FFFF;
  localparam int unsigned PqCentroids = 256;
  localparam int unsigned PqMaxK = 256;
  localparam int unsigned PqMaxSegments = 64;

  // Completion status bits
  localparam int unsigned PqStInvalidDesc = 0;
  localparam int unsigned PqStDescReadErr = 1;
  localparam int unsigned PqStSegReadErr = 2;
  localparam int unsigned PqStQueryReadErr = 3;
  localparam int unsigned PqStCodebookReadErr = 4;
  localparam int unsigned PqStCodeReadErr = 5;
  localparam int unsigned PqStIdReadErr = 6;
  localparam int unsigned PqStOutWriteErr = 7;
  localparam int unsigned PqStCplWriteErr = 8;
  localparam int unsigned PqStAborted = 9;

  // Bits that leave a job without results
  localparam logic [31:0] PqStNoResults = 32'h0000_023F;

  // One segment: its codes, item count and identifier rule
  class ion_pq_segment;
    int unsigned count;
    bit id_array;
    logic [31:0] id_base;
    logic [7:0] codes[];
    logic [31:0] ids[];
  endclass

  // One job as the model sees it, and the results the model expects
  class ion_pq_job;
    int unsigned dim;
    int unsigned subs;
    bit l2;
    int unsigned k;
    logic [15:0] query[];
    logic [15:0] codebook[];
    ion_pq_segment segs[$];

    logic [31:0] lut[];
    int unsigned items;
    int unsigned count;
    logic [31:0] score[$];
    logic [31:0] id[$];
    int unsigned seg_of[$];
    int unsigned pos_of[$];
    bit computed;

    function int unsigned width();
      return dim / subs;
    endfunction

    function void add_segment(ion_pq_segment s);
      segs.push_back(s);
    endfunction
  endclass

  class ion_pq_model;

    // Score to the unsigned order value, smaller first
    static function logic [31:0] order_map(bit l2, logic [31:0] score);
      logic [31:0] s;
      s = score;
      if (s == 32'h8000_0000) s = 32'h0;
      if (!l2) s[31] = ~s[31];
      if (s[30:23] == 8'hFF && s[22:0] != 0) return 32'hFFFF_FFFF;
      if (s[31]) return ~s;
      return s | 32'h8000_0000;
    endfunction

    // Order key: order value, segment, position
    static function longint unsigned order_key(bit l2, logic [31:0] score, int unsigned seg,
                                               int unsigned pos);
      return {2'b00, order_map(l2, score), 6'(seg), 24'(pos)};
    endfunction

    // Lookup table, entry m * 256 + r
    function void build_lut(ion_pq_job job);
      int unsigned d;
      int unsigned q[32];
      int unsigned c[32];
      d = job.width();
      job.lut = new[job.subs * PqCentroids];
      for (int unsigned m = 0; m < job.subs; m++) begin
        foreach (q[e]) q[e] = 0;
        for (int unsigned e = 0; e < d; e++) q[e] = job.query[m*d+e];
        for (int unsigned r = 0; r < PqCentroids; r++) begin
          foreach (c[e]) c[e] = 0;
          for (int unsigned e = 0; e < d; e++) c[e] = job.codebook[r*job.dim+m*d+e];
          job.lut[m*PqCentroids+r] = ion_pq_lut_entry(int'(job.l2), int'(d), q, c);
        end
      end
    endfunction

    // Score of one item from the table
    function logic [31:0] item_score(ion_pq_job job, ion_pq_segment s, int unsigned pos);
      int unsigned v[32];
      foreach (v[m]) v[m] = 0;
      for (int unsigned m = 0; m < job.subs; m++) begin
        v[m] = job.lut[m*PqCentroids+s.codes[pos*job.subs+m]];
      end
      return ion_pq_pair(int'(job.subs), v);
    endfunction

    static function logic [31:0] identifier(ion_pq_segment s, int unsigned pos);
      if (s.id_array) return s.ids[pos];
      return s.id_base + pos;
    endfunction

    // Rank every item and keep the k best, best first
    function void run(ion_pq_job job);
      longint unsigned best[$];
      build_lut(job);
      job.items = 0;
      foreach (job.segs[s]) begin
        for (int unsigned pos = 0; pos < job.segs[s].count; pos++) begin
          longint unsigned key;
          key = order_key(job.l2, item_score(job, job.segs[s], pos), s, pos);
          job.items++;
          if (best.size() < job.k || key < best[$]) begin
            int lo;
            int hi;
            lo = 0;
            hi = best.size();
            while (lo < hi) begin
              int mid;
              mid = (lo + hi) / 2;
              if (best[mid] < key) lo = mid + 1;
              else hi = mid;
            end
            best.insert(lo, key);
            if (best.size() > job.k) void'(best.pop_back());
          end
        end
      end

      job.count = best.size();
      job.score.delete();
      job.id.delete();
      job.seg_of.delete();
      job.pos_of.delete();
      foreach (best[j]) begin
        int unsigned s;
        int unsigned pos;
        s = best[j][29:24];
        pos = best[j][23:0];
        job.seg_of.push_back(s);
        job.pos_of.push_back(pos);
        job.score.push_back(item_score(job, job.segs[s], pos));
        job.id.push_back(identifier(job.segs[s], pos));
      end
      job.computed = 1;
    endfunction
  endclass

  // Dump of jobs for the independent replay
  //   query <key> <D bf16 words in hex>
  //   codebook <key> <D>, then 256 lines: row <r> <D bf16 words in hex>
  //   job <name> <D> <M> <metric> <k> <segments> <query key> <codebook key> <status> <count>
  //   seg <s> <items> <id_array> <id_base>
  //   codes <s> <items * M code bytes in hex, item 0 first> (only for a segment with items)
  //   ids <s> <one identifier word in hex per item> (only for an identifier array)
  //   idfail <rank> (an identifier read of this rank was given an error)
  //   res <rank> <score> <identifier> (as written by the design, or by the model in its own dump)
  //   model <rank> <score> <identifier> (as the reference model expects)
  //   end
  class ion_pq_dump;
    int fd;
    bit query_done[string];
    bit codebook_done[string];

    function new(string path);
      fd = (path == "") ? 0 : $fopen(path, "w");
      if (path != "" && fd == 0) $error("cannot open the dump %s", path);
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction

    function void note(string line);
      if (fd != 0) $fwrite(fd, "%s\n", line);
    endfunction

    // Write one job; results are given as rank-ordered score and identifier words
    function void write_job(string name, ion_pq_job job, string query_key, string codebook_key,
                            logic [31:0] status, int unsigned count, logic [31:0] res_score[$],
                            logic [31:0] res_id[$], int unsigned idfail[$]);
      string line;
      if (fd == 0) return;
      if (!query_done.exists(query_key)) begin
        query_done[query_key] = 1;
        line = $sformatf("query %s", query_key);
        foreach (job.query[e]) line = {line, $sformatf(" %04h", job.query[e])};
        $fwrite(fd, "%s\n", line);
      end
      if (!codebook_done.exists(codebook_key)) begin
        codebook_done[codebook_key] = 1;
        $fwrite(fd, "codebook %s %0d\n", codebook_key, job.dim);
        for (int unsigned r = 0; r < PqCentroids; r++) begin
          line = $sformatf("row %0d", r);
          for (int unsigned e = 0; e < job.dim; e++) begin
            line = {line, $sformatf(" %04h", job.codebook[r*job.dim+e])};
          end
          $fwrite(fd, "%s\n", line);
        end
      end
      $fwrite(fd, "job %s %0d %0d %0d %0d %0d %s %s %08h %0d\n", name, job.dim, job.subs, job.l2,
              job.k, job.segs.size(), query_key, codebook_key, status, count);
      foreach (job.segs[s]) begin
        ion_pq_segment sg;
        sg = job.segs[s];
        $fwrite(fd, "seg %0d %0d %0d %08h\n", s, sg.count, sg.id_array, sg.id_base);
        // Write long arrays a piece at a time
        if (sg.count != 0) begin
          $fwrite(fd, "codes %0d ", s);
          for (int unsigned i = 0; i < sg.codes.size(); i += 32) begin
            string hex;
            hex = "";
            for (int unsigned b = i; b < i + 32 && b < sg.codes.size(); b++) begin
              hex = {hex, $sformatf("%02h", sg.codes[b])};
            end
            $fwrite(fd, "%s", hex);
          end
          $fwrite(fd, "\n");
        end
        if (sg.id_array && sg.count != 0) begin
          $fwrite(fd, "ids %0d", s);
          for (int unsigned i = 0; i < sg.ids.size(); i += 8) begin
            line = "";
            for (int unsigned b = i; b < i + 8 && b < sg.ids.size(); b++) begin
              line = {line, $sformatf(" %08h", sg.ids[b])};
            end
            $fwrite(fd, "%s", line);
          end
          $fwrite(fd, "\n");
        end
      end
      foreach (idfail[i]) $fwrite(fd, "idfail %0d\n", idfail[i]);
      foreach (res_score[j]) $fwrite(fd, "res %0d %08h %08h\n", j, res_score[j], res_id[j]);
      if (job.computed) begin
        foreach (job.score[j]) $fwrite(fd, "model %0d %08h %08h\n", j, job.score[j], job.id[j]);
      end
      $fwrite(fd, "end\n");
    endfunction
  endclass

endpackage
