// Ionia-EMB job and data coverage

package ion_cov_pkg;

  // Import the built-in package by name, because Verilator stops finding its semaphore
  // class after a covergroup has been parsed
  import std::*;
  import ion_pkg::*;
  import ion_ref_pkg::*;
  import ion_fp_dpi_pkg::*;

  // Largest bag whose binary32 results are recomputed to look for bfloat16 ties
  localparam int unsigned TieBagMax = 16;

  // Kinds of access that an error response can hit
  typedef enum int {
    AccDesc,
    AccOffsets,
    AccIndices,
    AccWeights,
    AccRows,
    AccOutput,
    AccCompletion
  } ion_access_e;

  // Non-finite events of sum and weighted-sum bags
  typedef enum int {
    SpNanInput,
    SpLoneInf,
    SpBothInf,
    SpKahanOverflow,
    SpNodeOverflow
  } ion_special_e;

  // Metadata arrays of the posted jobs, for naming the array of a failed beat
  class ion_meta_range;
    addr_t lo;
    addr_t hi;
    ion_access_e kind;
  endclass

  class ion_job_cov;
    ion_mem mem;
    ion_ref_model model;
    ion_meta_range meta[$];

    // Sampled values
    int unsigned mode;
    int unsigned fmt;
    int unsigned bag_rows;
    int unsigned dim;
    int unsigned status_bit;
    int unsigned access;
    int unsigned resp;
    int unsigned cross_kind;
    int unsigned special;
    int unsigned max_special;
    int unsigned tie;
    int unsigned commit_where;
    int unsigned q8_dim;

    // Pooling mode by output format
    covergroup ion_cg_job;
      cp_mode: coverpoint mode {bins sum = {0}; bins weighted = {1}; bins max = {2};}
      cp_fmt: coverpoint fmt {bins fp32 = {0}; bins bf16 = {1};}
      x_mode_fmt: cross cp_mode, cp_fmt;
    endgroup

    // Bag size classes by table dimension and by mode
    covergroup ion_cg_bag;
      cp_rows: coverpoint bag_rows {
        bins empty = {0};
        bins one = {1};
        bins two_to_seven = {[2 : 7]};
        bins eight = {8};
        bins nine_up = {[9 : 4096]};
      }
      cp_dim: coverpoint dim {
        bins d64 = {64};
        bins d128 = {128};
        bins d192 = {192};
        bins d256 = {256};
      }
      cp_bag_mode: coverpoint mode {bins sum = {0}; bins weighted = {1}; bins max = {2};}
      x_rows_dim: cross cp_rows, cp_dim;
      x_rows_mode: cross cp_rows, cp_bag_mode;
    endgroup

    // Status bits of completion records
    covergroup ion_cg_status;
      cp_status: coverpoint status_bit {
        bins index_range = {0};
        bins bag_too_long = {1};
        bins bad_offsets = {2};
        bins row_read_err = {3};
        bins meta_read_err = {4};
        bins desc_read_err = {5};
        bins out_write_err = {6};
        bins aborted = {7};
        bins invalid_table = {8};
        bins invalid_desc = {9};
      }
    endgroup

    // Error responses by access kind
    covergroup ion_cg_error;
      cp_access: coverpoint access {
        bins desc = {AccDesc};
        bins offsets = {AccOffsets};
        bins indices = {AccIndices};
        bins weights = {AccWeights};
        bins rows = {AccRows};
        bins out_write = {AccOutput};
        bins completion = {AccCompletion};
      }
      cp_resp: coverpoint resp {bins slverr = {2}; bins decerr = {3};}
      x_access_resp: cross cp_access, cp_resp;
    endgroup

    // Arrays and rows across a 4 KB page
    covergroup ion_cg_page;
      cp_page: coverpoint cross_kind {
        bins row = {0};
        bins offsets = {1};
        bins indices = {2};
        bins weights = {3};
      }
    endgroup

    // Non-finite inputs and overflow, sum modes by weighting
    covergroup ion_cg_special;
      cp_special: coverpoint special {
        bins nan_input = {SpNanInput};
        bins lone_inf = {SpLoneInf};
        bins both_inf = {SpBothInf};
        bins kahan_overflow = {SpKahanOverflow};
        bins node_overflow = {SpNodeOverflow};
      }
      cp_weighted: coverpoint mode {bins sum = {0}; bins weighted = {1};}
      x_special_weighted: cross cp_special, cp_weighted;
    endgroup

    covergroup ion_cg_max_special;
      cp_max_special: coverpoint max_special {bins nan_input = {0}; bins inf_input = {1};}
    endgroup

    // Ties of the bfloat16 rounding
    covergroup ion_cg_tie;
      cp_tie: coverpoint tie {bins to_even_down = {0}; bins to_even_up = {1};}
    endgroup

    // Commits that apply while a job on the table is streaming
    covergroup ion_cg_commit;
      cp_commit: coverpoint commit_where {bins idle_table = {0}; bins between_bags = {1};}
    endgroup

    // Q8 tables by dimension and mode, and jobs of each table format by mode
    covergroup ion_cg_q8;
      cp_q8_dim: coverpoint q8_dim {
        bins d[] = {64, 80, 96, 112, 128, 144, 160, 176, 192, 208, 224, 240, 256};
      }
      cp_q8_mode: coverpoint mode {bins sum = {0}; bins weighted = {1}; bins max = {2};}
      x_q8_dim_mode: cross cp_q8_dim, cp_q8_mode;
    endgroup

    function new(ion_mem mem);
      this.mem = mem;
      model = new();
      ion_cg_job = new();
      ion_cg_bag = new();
      ion_cg_status = new();
      ion_cg_error = new();
      ion_cg_page = new();
      ion_cg_special = new();
      ion_cg_max_special = new();
      ion_cg_tie = new();
      ion_cg_commit = new();
      ion_cg_q8 = new();
    endfunction

    // Keep the metadata arrays of a posted job
    function void note_job(ion_job_desc d);
      add_meta(d.offsets_addr, d.offsets_addr + 4 * (longint'(d.num_bags) + 1), AccOffsets);
      add_meta(d.index_addr, d.index_addr + 4 * longint'(d.num_indices), AccIndices);
      if (d.mode == 1) begin
        add_meta(d.weight_addr, d.weight_addr + 2 * longint'(d.num_indices), AccWeights);
      end
    endfunction

    function void add_meta(addr_t lo, addr_t hi, ion_access_e kind);
      ion_meta_range m;
      if (hi <= lo) return;
      m = new();
      m.lo = {lo[47:5], 5'b0};
      m.hi = hi;
      m.kind = kind;
      meta.push_back(m);
    endfunction

    // Error response on a read beat
    function void read_error(ion_kind_e kind, addr_t addr, logic [1:0] code);
      resp = code;
      case (kind)
        KindRow: access = AccRows;
        KindDesc: access = AccDesc;
        default: begin
          access = AccOffsets;
          for (int i = meta.size() - 1; i >= 0; i--) begin
            if (addr >= meta[i].lo && addr < meta[i].hi) begin
              access = meta[i].kind;
              break;
            end
          end
        end
      endcase
      ion_cg_error.sample();
    endfunction

    // Error response on a write
    function void write_error(bit completion, logic [1:0] code);
      resp = code;
      access = completion ? AccCompletion : AccOutput;
      ion_cg_error.sample();
    endfunction

    function void commit_applied(bit streaming);
      commit_where = streaming;
      ion_cg_commit.sample();
    endfunction

    // A completed job with the outcome that the scoreboard accepted
    function void job_done(ion_job_expect x, logic [31:0] status);
      for (int b = 0; b < 10; b++) begin
        if (status[b]) begin
          status_bit = b;
          ion_cg_status.sample();
        end
      end
      if (x == null || !x.admitted_bags) return;
      mode = x.desc.mode;
      fmt = x.desc.fmt;
      ion_cg_job.sample();
      page_crossings(x);
      dim = x.version.dim;

      // Sample Q8 jobs on their own, because their rows are not bfloat16 elements
      if (x.version.fmt == 1) begin
        q8_dim = dim;
        ion_cg_q8.sample();
        return;
      end
      for (int unsigned b = 0; b < x.written.size(); b++) begin
        if (!x.written[b] || x.poisoned[b]) continue;
        bag_rows = x.bag_rows[b];
        ion_cg_bag.sample();
        if (bag_rows != 0) classify_bag(x, b);
      end
    endfunction

    function void page_crossings(ion_job_expect x);
      ion_job_desc d;
      d = x.desc;
      if (spans_page(d.offsets_addr, 4 * (longint'(d.num_bags) + 1))) sample_page(1);
      if (spans_page(d.index_addr, 4 * longint'(d.num_indices))) sample_page(2);
      if (d.mode == 1 && spans_page(d.weight_addr, 2 * longint'(d.num_indices))) sample_page(3);
      foreach (x.bag_row_addr[b]) begin
        for (int i = 0; i < x.bag_row_addr[b].size(); i++) begin
          if (spans_page(x.bag_row_addr[b][i], x.version.read_bytes())) begin
            sample_page(0);
            return;
          end
        end
      end
    endfunction

    function bit spans_page(addr_t lo, longint unsigned bytes);
      if (bytes == 0) return 0;
      return (lo >> 12) != ((lo + bytes - 1) >> 12);
    endfunction

    function void sample_page(int unsigned kind);
      cross_kind = kind;
      ion_cg_page.sample();
    endfunction

    // Rows of one bag as bfloat16 elements
    function void bag_inputs(ion_job_expect x, int unsigned b, ref logic [15:0] rows[$][$],
                             ref logic [15:0] weights[$], output int max_exponent,
                             output bit any_special);
      rows.delete();
      weights.delete();
      max_exponent = -1000;
      any_special = 0;
      for (int unsigned i = 0; i < x.bag_rows[b]; i++) begin
        logic [15:0] row[$];
        logic [15:0] w;
        addr_t base;
        int w_exponent;
        base = x.version.base + addr_t'(x.bag_index[b][i]) * addr_t'(x.version.stride);
        w = x.bag_weight[b][i];
        w_exponent = (x.desc.mode == 1) ? int'(w[14:7]) - 127 : 0;
        if (x.desc.mode == 1 && w[14:7] == 8'hFF) any_special = 1;
        for (int k = 0; k < x.version.dim / 16; k++) begin
          beat_t beat;
          beat = mem.read_beat(base + addr_t'(k * 32));
          for (int e = 0; e < 16; e++) begin
            logic [15:0] v;
            v = beat[e*16+:16];
            row.push_back(v);
            if (v[14:7] == 8'hFF) any_special = 1;
            if (int'(v[14:7]) - 127 + w_exponent > max_exponent) begin
              max_exponent = int'(v[14:7]) - 127 + w_exponent;
            end
          end
        end
        rows.push_back(row);
        weights.push_back(w);
      end
    endfunction

    // Look for non-finite events and rounding ties in one bag
    function void classify_bag(ion_job_expect x, int unsigned b);
      logic [15:0] rows[$][$];
      logic [15:0] weights[$];
      int max_exponent;
      bit any_special;
      bit hit[5];
      int unsigned n;
      n = x.bag_rows[b];
      bag_inputs(x, b, rows, weights, max_exponent, any_special);

      // Only large or non-finite products can make a non-finite event, and 4,096 products
      // below 2^116 cannot overflow
      if (any_special || max_exponent >= 115) begin
        if (x.desc.mode == 2) max_events(rows);
        else begin
          sum_events(x.desc.mode, rows, weights, hit);
          mode = x.desc.mode;
          for (int k = 0; k < 5; k++) begin
            if (hit[k]) begin
              special = k;
              ion_cg_special.sample();
            end
          end
        end
      end
      if (x.desc.fmt == 1 && n <= TieBagMax) ties(x.desc.mode, rows, weights);
    endfunction

    function void max_events(logic [15:0] rows[$][$]);
      bit nan_seen;
      bit inf_seen;
      nan_seen = 0;
      inf_seen = 0;
      foreach (rows[i]) begin
        for (int e = 0; e < rows[i].size(); e++) begin
          if (rows[i][e][14:7] == 8'hFF) begin
            if (rows[i][e][6:0] != 0) nan_seen = 1;
            else inf_seen = 1;
          end
        end
      end
      if (nan_seen) begin
        max_special = 0;
        ion_cg_max_special.sample();
      end
      if (inf_seen) begin
        max_special = 1;
        ion_cg_max_special.sample();
      end
    endfunction

    // Walk the partials and the tree of every element as the arithmetic section orders them
    function void sum_events(int unsigned bag_mode, logic [15:0] rows[$][$],
                             logic [15:0] weights[$], output bit hit[5]);
      foreach (hit[k]) hit[k] = 0;
      for (int e = 0; e < rows[0].size(); e++) begin
        int unsigned s[8];
        int unsigned c[8];
        bit present[8];
        bit pos_inf;
        bit neg_inf;
        bit nan_seen;
        pos_inf = 0;
        neg_inf = 0;
        nan_seen = 0;
        foreach (present[k]) present[k] = 0;
        foreach (rows[i]) begin
          int unsigned p;
          int part;
          part = i % 8;
          p = ion_fp_mul_bf16(rows[i][e], (bag_mode == 1) ? weights[i] : 16'h3F80);
          if (is_nan(p)) nan_seen = 1;
          else if (is_inf(p)) begin
            if (p[31]) neg_inf = 1;
            else pos_inf = 1;
          end
          if (!present[part]) begin
            s[part] = p;
            c[part] = 0;
            present[part] = 1;
          end else begin
            int unsigned s_next;
            int unsigned c_next;
            ion_fp_kahan(s[part], c[part], p, s_next, c_next);
            if (finite(s[part]) && finite(p) && is_inf(s_next)) hit[SpKahanOverflow] = 1;
            s[part] = s_next;
            c[part] = c_next;
          end
        end

        // Merge tree
        for (int width = 8; width > 1; width /= 2) begin
          for (int k = 0; k < width / 2; k++) begin
            int unsigned so;
            int unsigned co;
            if (present[2*k] && present[2*k+1]) begin
              ion_fp_node(s[2*k], c[2*k], s[2*k+1], c[2*k+1], so, co);
              if (finite(s[2*k]) && finite(s[2*k+1]) && is_inf(so)) hit[SpNodeOverflow] = 1;
            end else if (present[2*k]) begin
              so = s[2*k];
              co = c[2*k];
            end else begin
              so = s[2*k+1];
              co = c[2*k+1];
            end
            s[k] = so;
            c[k] = co;
            present[k] = present[2*k] || present[2*k+1];
          end
        end

        if (nan_seen) hit[SpNanInput] = 1;
        else if (pos_inf && neg_inf) hit[SpBothInf] = 1;
        else if (pos_inf || neg_inf) hit[SpLoneInf] = 1;
      end
    endfunction

    // Recompute the binary32 results and note elements that round from a tie
    function void ties(int unsigned bag_mode, logic [15:0] rows[$][$], logic [15:0] weights[$]);
      logic [31:0] result[$];
      model.pool_bag(bag_mode, rows[0].size(), rows, weights, result);
      foreach (result[e]) begin
        if (result[e][30:23] != 8'hFF && result[e][15:0] == 16'h8000) begin
          tie = result[e][16];
          ion_cg_tie.sample();
        end
      end
    endfunction

    function bit is_nan(int unsigned v);
      return v[30:23] == 8'hFF && v[22:0] != 0;
    endfunction

    function bit is_inf(int unsigned v);
      return v[30:23] == 8'hFF && v[22:0] == 0;
    endfunction

    function bit finite(int unsigned v);
      return v[30:23] != 8'hFF;
    endfunction
  endclass

endpackage
