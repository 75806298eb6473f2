// Ionia-EMB reference model

package ion_ref_pkg;

  import ion_fp_dpi_pkg::*;

  typedef logic [255:0] beat_t;
  typedef logic [47:0] addr_t;

  localparam logic [31:0] CanonNan = 32'h7FC0_0000;
  localparam int unsigned MaxBag = 4096;
  localparam int unsigned BeatBytes = 32;

  // Table formats
  localparam int unsigned TblBf16 = 0;
  localparam int unsigned TblQ8 = 1;

  // Completion status bits
  localparam int unsigned StIndexRange = 0;
  localparam int unsigned StBagTooLong = 1;
  localparam int unsigned StBadOffsets = 2;
  localparam int unsigned StRowReadErr = 3;
  localparam int unsigned StMetaReadErr = 4;
  localparam int unsigned StDescReadErr = 5;
  localparam int unsigned StOutWriteErr = 6;
  localparam int unsigned StAborted = 7;
  localparam int unsigned StInvalidTable = 8;
  localparam int unsigned StInvalidDesc = 9;

  // Kinds of memory access that can be given an error
  typedef enum int {
    KindRow,
    KindDesc,
    KindMeta,
    KindWrite
  } ion_kind_e;

  // Mix a 64-bit key into a pseudo-random word
  function automatic longint unsigned mix64(longint unsigned key);
    longint unsigned z;
    z = key + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Sparse memory of 32-byte beats
  class ion_mem;

    // Written beats, keyed by beat number (address / 32)
    beat_t beats[longint unsigned];

    // Regions whose unwritten beats hold generated bfloat16 values
    addr_t gen_lo[$];
    addr_t gen_hi[$];
    int unsigned gen_seed[$];
    int unsigned gen_exp_lo[$];
    int unsigned gen_exp_hi[$];

    // Add a region of generated values, exponents from exp_lo to exp_hi
    function void add_generated(addr_t lo, addr_t hi, int unsigned seed, int unsigned exp_lo,
                                int unsigned exp_hi);
      gen_lo.push_back(lo);
      gen_hi.push_back(hi);
      gen_seed.push_back(seed);
      gen_exp_lo.push_back(exp_lo);
      gen_exp_hi.push_back(exp_hi);
    endfunction

    // Make one generated element; a zero now and then
    static function logic [15:0] gen_element(int unsigned seed, longint unsigned beat,
                                             int unsigned k, int unsigned exp_lo,
                                             int unsigned exp_hi);
      longint unsigned h;
      logic [7:0] exponent;
      h = mix64({seed, 32'h0} ^ (beat * 16 + k));
      if (h[63:58] == 0) return 16'h0000;
      exponent = 8'(exp_lo + (h[31:16] % (exp_hi - exp_lo + 1)));
      return {h[40], exponent, h[6:0]};
    endfunction

    function beat_t read_beat(addr_t addr);
      longint unsigned key;
      beat_t value;
      key = longint'(addr) >> 5;
      if (beats.exists(key)) return beats[key];
      value = '0;
      for (int r = gen_lo.size() - 1; r >= 0; r--) begin
        if (addr >= gen_lo[r] && addr < gen_hi[r]) begin
          for (int k = 0; k < 16; k++) begin
            value[k*16+:16] = gen_element(gen_seed[r], key, k, gen_exp_lo[r], gen_exp_hi[r]);
          end
          break;
        end
      end
      return value;
    endfunction

    function void write_beat(addr_t addr, beat_t data);
      beats[longint'(addr) >> 5] = data;
    endfunction

    function logic [7:0] read8(addr_t addr);
      beat_t value;
      value = read_beat(addr);
      return value[addr[4:0]*8+:8];
    endfunction

    function void write8(addr_t addr, logic [7:0] data);
      beat_t value;
      value = read_beat(addr);
      value[addr[4:0]*8+:8] = data;
      write_beat(addr, value);
    endfunction

    function logic [15:0] read16(addr_t addr);
      return {read8(addr + 1), read8(addr)};
    endfunction

    function logic [31:0] read32(addr_t addr);
      return {read16(addr + 2), read16(addr)};
    endfunction

    function void write16(addr_t addr, logic [15:0] data);
      write8(addr, data[7:0]);
      write8(addr + 1, data[15:8]);
    endfunction

    function void write32(addr_t addr, logic [31:0] data);
      write16(addr, data[15:0]);
      write16(addr + 2, data[31:16]);
    endfunction

    function void write48(addr_t addr, addr_t data);
      write32(addr, data[31:0]);
      write16(addr + 4, data[47:32]);
    endfunction

    // Forget every written beat
    function void clear();
      beats.delete();
    endfunction

  endclass

  // Address ranges that answer with an error, per kind of access
  class ion_err_map;
    ion_kind_e kind[$];
    addr_t lo[$];
    addr_t hi[$];
    logic [1:0] resp[$];

    function void add(ion_kind_e k, addr_t first, addr_t last_plus_one, logic [1:0] code);
      kind.push_back(k);
      lo.push_back(first);
      hi.push_back(last_plus_one);
      resp.push_back(code);
    endfunction

    // Response of the beat at addr, 0 for OKAY
    function logic [1:0] lookup(ion_kind_e k, addr_t addr);
      addr_t beat_lo;
      beat_lo = {addr[47:5], 5'b0};
      for (int i = 0; i < kind.size(); i++) begin
        if (kind[i] == k && beat_lo < hi[i] && beat_lo + BeatBytes > lo[i]) return resp[i];
      end
      return 2'b00;
    endfunction

    function void remove(ion_kind_e k, addr_t first);
      for (int i = kind.size() - 1; i >= 0; i--) begin
        if (kind[i] == k && lo[i] == first) begin
          kind.delete(i);
          lo.delete(i);
          hi.delete(i);
          resp.delete(i);
        end
      end
    endfunction

    function void clear();
      kind.delete();
      lo.delete();
      hi.delete();
      resp.delete();
    endfunction
  endclass

  // One table version
  class ion_version;
    int table_id;
    int gen;
    bit valid;
    addr_t base;
    int unsigned rows;
    int unsigned stride;
    int unsigned dim;

    // 0 bf16, 1 Q8
    int unsigned fmt;

    // Beats of one row read
    function int unsigned read_beats();
      return (fmt == TblQ8) ? dim / 32 + 1 : dim / 16;
    endfunction

    // Bytes of one row that a read covers
    function int unsigned read_bytes();
      return read_beats() * BeatBytes;
    endfunction

    // Smallest stride the format allows
    function int unsigned min_stride();
      return (fmt == TblQ8) ? dim + 8 : 2 * dim;
    endfunction

    function string describe();
      return $sformatf(
          "table %0d gen %0d valid %0d base 0x%012h rows %0d stride %0d dim %0d fmt %s", table_id,
          gen, valid, base, rows, stride, dim, (fmt == TblQ8) ? "q8" : "bf16");
    endfunction
  endclass

  // Job descriptor fields
  class ion_job_desc;
    int unsigned table_id;
    int unsigned mode;
    int unsigned fmt;
    int unsigned num_bags;
    addr_t offsets_addr;
    addr_t index_addr;
    addr_t weight_addr;
    addr_t out_addr;
    int unsigned out_stride;
    int unsigned num_indices;
    int unsigned cookie;

    function void load(ion_mem mem, addr_t addr);
      logic [31:0] word0;
      word0 = mem.read32(addr);
      table_id = word0[5:0];
      mode = word0[9:8];
      fmt = word0[12];
      num_bags = mem.read32(addr + 'h04);
      offsets_addr = {mem.read16(addr + 'h0C), mem.read32(addr + 'h08)};
      index_addr = {mem.read16(addr + 'h14), mem.read32(addr + 'h10)};
      weight_addr = {mem.read16(addr + 'h1C), mem.read32(addr + 'h18)};
      out_addr = {mem.read16(addr + 'h24), mem.read32(addr + 'h20)};
      out_stride = mem.read32(addr + 'h28);
      num_indices = mem.read32(addr + 'h2C);
      cookie = mem.read32(addr + 'h30);
    endfunction

    function void store(ion_mem mem, addr_t addr, logic [31:0] reserved_fill);
      for (int i = 0; i < 64; i += 4) mem.write32(addr + i, reserved_fill);
      mem.write32(addr, {reserved_fill[31:13], 1'(fmt), reserved_fill[11:10], 2'(mode),
                         reserved_fill[7:6], 6'(table_id)});
      mem.write32(addr + 'h04, num_bags);
      mem.write48(addr + 'h08, offsets_addr);
      mem.write48(addr + 'h10, index_addr);
      mem.write48(addr + 'h18, weight_addr);
      mem.write48(addr + 'h20, out_addr);
      mem.write32(addr + 'h28, out_stride);
      mem.write32(addr + 'h2C, num_indices);
      mem.write32(addr + 'h30, cookie);
    endfunction

    function bit invalid();
      if (mode == 3) return 1;
      if (offsets_addr[1:0] != 0 || index_addr[1:0] != 0) return 1;
      if (mode == 1 && weight_addr[0] != 0) return 1;
      if (out_addr[4:0] != 0 || out_stride[4:0] != 0) return 1;
      return 0;
    endfunction
  endclass

  // Expected outcome of one job under one table version
  class ion_job_expect;
    int ring;
    int unsigned index;
    addr_t desc_addr;
    addr_t cpl_addr;
    ion_version version;
    ion_job_desc desc;
    bit desc_read;
    bit admitted_bags;

    // Completion record
    logic [31:0] status;
    logic [31:0] status_optional;
    logic [31:0] first_bad_bag;
    logic [31:0] cookie;

    // Per bag: 0 not written, 1 written; values already formatted
    bit written[];
    bit poisoned[];
    logic [31:0] bag_cond[];
    int unsigned bag_rows[];
    logic [31:0] data[][];
    int unsigned row_bytes;

    // Stimulus kept for the dump
    int unsigned bag_index[][];
    logic [15:0] bag_weight[][];

    // Row reads per bag and whether each must be issued
    addr_t bag_row_addr[][$];
    bit bag_row_req[][$];

    // Completion write answered with an error
    bit cpl_error;

    function addr_t bag_addr(int unsigned b);
      return desc.out_addr + addr_t'(b) * addr_t'(desc.out_stride);
    endfunction

    function void add_read(int unsigned b, addr_t row_addr, bit required);
      bag_row_addr[b].push_back(row_addr);
      bag_row_req[b].push_back(required);
    endfunction

    function string describe();
      return $sformatf("ring %0d index %0d", ring, index);
    endfunction
  endclass

  // Host view of one ring: control bits, indices, drained status and drain cause
  // Idle counts only fetched work, so the producer index never enters the drained status.
  class ion_ring_ref;
    logic [3:0] ctrl;
    bit halted;
    logic [15:0] prod;
    logic [15:0] cons;
    logic [15:0] cpl_idx;
    bit drained;
    bit drain_cause;

    function new();
      ctrl = 0;
      halted = 0;
      prod = 0;
      cons = 0;
      cpl_idx = 0;
      drained = 0;
      drain_cause = 0;
    endfunction

    function bit may_fetch();
      return ctrl[0] && !ctrl[1] && !ctrl[2] && !ctrl[3] && !halted;
    endfunction

    // Recompute the drained status and set the cause on its rise
    function void settle();
      bit now;
      now = (ctrl[2] || ctrl[3]) && (cons == cpl_idx);
      if (now && !drained) drain_cause = 1;
      drained = now;
    endfunction

    function void write_ctrl(logic [3:0] value);
      ctrl = value;
      settle();
    endfunction

    function void doorbell(logic [15:0] index);
      prod = index;
      settle();
    endfunction

    // Everything posted has been fetched, which happens only while the ring may fetch
    function void fetched_all();
      if (may_fetch()) cons = prod;
      settle();
    endfunction

    function void completed(logic [15:0] index);
      cpl_idx = index;
      settle();
    endfunction

    function void clear_cause();
      drain_cause = 0;
    endfunction

    // RING_STATUS bits 1 (drained) and 0 (idle) once fetch has settled
    function logic [1:0] status();
      return {drained, cons == cpl_idx};
    endfunction
  endclass

  class ion_ref_model;

    // Pool one bag of bf16 rows into binary32 results
    function void pool_bag(input int mode, input int dim, input logic [15:0] rows[$][$],
                           input logic [15:0] weights[$], output logic [31:0] result[$]);
      int unsigned s[8][];
      int unsigned c[8][];
      bit present[8];

      if (rows.size() == 0) begin
        empty_result(dim, result);
        return;
      end
      for (int k = 0; k < 8; k++) begin
        s[k] = new[dim];
        c[k] = new[dim];
        present[k] = 0;
      end

      // Accumulate rows into partial i mod 8
      for (int i = 0; i < rows.size(); i++) begin
        int part;
        logic [15:0] w;
        part = i % 8;
        w = (mode == 1) ? weights[i] : 16'h3F80;
        for (int e = 0; e < dim; e++) begin
          int unsigned p;
          int unsigned s_next;
          int unsigned c_next;
          p = ion_fp_mul_bf16(rows[i][e], w);
          if (!present[part]) begin
            s[part][e] = p;
            c[part][e] = 0;
          end else if (mode == 2) begin
            s[part][e] = ion_fp_max(s[part][e], p);
          end else begin
            ion_fp_kahan(s[part][e], c[part][e], p, s_next, c_next);
            s[part][e] = s_next;
            c[part][e] = c_next;
          end
        end
        present[part] = 1;
      end

      merge_tree(mode, dim, s, c, present, result);
    endfunction

    // Pool one bag of dequantized Q8 rows (binary32 x values) into binary32 results
    function void pool_bag_q8(input int mode, input int dim, input logic [31:0] rows[$][$],
                              input logic [15:0] weights[$], output logic [31:0] result[$]);
      int unsigned s[8][];
      int unsigned c[8][];
      bit present[8];

      if (rows.size() == 0) begin
        empty_result(dim, result);
        return;
      end
      for (int k = 0; k < 8; k++) begin
        s[k] = new[dim];
        c[k] = new[dim];
        present[k] = 0;
      end

      // Accumulate rows into partial i mod 8
      for (int i = 0; i < rows.size(); i++) begin
        int part;
        part = i % 8;
        for (int e = 0; e < dim; e++) begin
          int unsigned p_hi;
          int unsigned p_lo;
          int unsigned s_next;
          int unsigned c_next;

          // Only weighted rows carry a low part and take the fifth addition
          if (mode == 1) begin
            ion_fp_mul_split(rows[i][e], weights[i], p_hi, p_lo);
          end else begin
            p_hi = ion_fp_canon(rows[i][e]);
            p_lo = 0;
          end
          if (!present[part]) begin
            s[part][e] = p_hi;
            c[part][e] = p_lo;
          end else if (mode == 2) begin
            s[part][e] = ion_fp_max(s[part][e], p_hi);
          end else if (mode == 1) begin
            ion_fp_kahan_lo(s[part][e], c[part][e], p_hi, p_lo, s_next, c_next);
            s[part][e] = s_next;
            c[part][e] = c_next;
          end else begin
            ion_fp_kahan(s[part][e], c[part][e], p_hi, s_next, c_next);
            s[part][e] = s_next;
            c[part][e] = c_next;
          end
        end
        present[part] = 1;
      end

      merge_tree(mode, dim, s, c, present, result);
    endfunction

    // Dequantize the codes of one Q8 row
    function void dequant_row(input logic [7:0] codes[$], input logic [31:0] scale,
                              input logic [31:0] bias, output logic [31:0] x[$]);
      x.delete();
      foreach (codes[e]) x.push_back(ion_fp_dequant(32'(codes[e]), scale, bias));
    endfunction

    // Read the codes, scale and bias of a Q8 row, one memory access per beat
    function void read_q8_row(input ion_mem mem, input addr_t row_addr, input int unsigned dim,
                              output logic [7:0] codes[$], output logic [31:0] scale,
                              output logic [31:0] bias);
      beat_t beats[$];
      codes.delete();
      for (int k = 0; k <= dim / 32; k++) beats.push_back(mem.read_beat(row_addr + k * BeatBytes));
      for (int e = 0; e < dim; e++) codes.push_back(beats[e/32][(e%32)*8+:8]);
      scale = beats[dim/32][(dim%32)*8+:32];
      bias = beats[dim/32][(dim%32)*8+32+:32];
    endfunction

    // An empty bag is +0 in every element
    function void empty_result(input int dim, output logic [31:0] result[$]);
      result.delete();
      for (int e = 0; e < dim; e++) result.push_back(32'h0);
    endfunction

    // Merge the eight partials through the fixed tree and add the root's pair
    function void merge_tree(input int mode, input int dim, input int unsigned s[8][],
                             input int unsigned c[8][], input bit present[8],
                             output logic [31:0] result[$]);
      int unsigned ns[4][];
      int unsigned nc[4][];
      bit npresent[4];
      int width;

      result.delete();
      width = 8;
      while (width > 1) begin
        for (int n = 0; n < width / 2; n++) begin
          ns[n] = new[dim];
          nc[n] = new[dim];
          npresent[n] = present[2*n] || present[2*n+1];
          for (int e = 0; e < dim; e++) begin
            int unsigned so;
            int unsigned co;
            if (present[2*n] && present[2*n+1]) begin
              if (mode == 2) begin
                so = ion_fp_max(s[2*n][e], s[2*n+1][e]);
                co = 0;
              end else begin
                ion_fp_node(s[2*n][e], c[2*n][e], s[2*n+1][e], c[2*n+1][e], so, co);
              end
            end else if (present[2*n] || present[2*n+1]) begin
              int k;
              k = present[2*n] ? 2 * n : 2 * n + 1;
              if (mode == 2) begin
                so = s[k][e];
                co = 0;
              end else begin
                ion_fp_pass(s[k][e], c[k][e], so, co);
              end
            end else begin
              so = 0;
              co = 0;
            end
            ns[n][e] = so;
            nc[n][e] = co;
          end
        end
        for (int n = 0; n < width / 2; n++) begin
          s[n] = ns[n];
          c[n] = nc[n];
          present[n] = npresent[n];
        end
        width = width / 2;
      end

      for (int e = 0; e < dim; e++) begin
        result.push_back((mode == 2) ? s[0][e] : ion_fp_final(s[0][e], c[0][e]));
      end
    endfunction

    // Output formatting
    function logic [31:0] format(input int fmt, input logic [31:0] v);
      return (fmt == 0) ? v : 32'(ion_fp_to_bf16(v));
    endfunction

    // Compute what one job must produce from memory, errors and its table version
    function ion_job_expect eval_job(ion_mem mem, ion_err_map errs, int ring, int unsigned index,
                                     addr_t desc_addr, addr_t cpl_addr, ion_version active);
      ion_job_expect x;
      ion_job_desc d;
      logic [31:0] off0;
      bit stopped;

      x = new();
      d = new();
      x.ring = ring;
      x.index = index;
      x.desc_addr = desc_addr;
      x.cpl_addr = cpl_addr;
      x.desc = d;
      x.version = active;
      x.status = 0;
      x.status_optional = 0;
      x.first_bad_bag = 32'hFFFF_FFFF;
      x.cpl_error = errs.lookup(KindWrite, cpl_addr) != 0;
      d.load(mem, desc_addr);

      // Check admission
      if (errs.lookup(KindDesc, desc_addr) != 0 || errs.lookup(KindDesc, desc_addr + 32) != 0) begin
        x.status[StDescReadErr] = 1;
        x.cookie = 0;
        x.desc_read = 0;
        x.version = null;
        x.written = new[0];
        return x;
      end
      x.desc_read = 1;
      x.cookie = d.cookie;
      if (d.invalid()) x.status[StInvalidDesc] = 1;
      if (!x.status[StInvalidDesc] && (active == null || !active.valid)) begin
        x.status[StInvalidTable] = 1;
      end
      if (x.status != 0) begin
        x.version = null;
        x.written = new[0];
        return x;
      end
      x.admitted_bags = 1;
      x.row_bytes = (d.fmt == 0) ? 4 * active.dim : 2 * active.dim;
      x.written = new[d.num_bags];
      x.poisoned = new[d.num_bags];
      x.bag_cond = new[d.num_bags];
      x.bag_rows = new[d.num_bags];
      x.data = new[d.num_bags];
      x.bag_index = new[d.num_bags];
      x.bag_weight = new[d.num_bags];
      x.bag_row_addr = new[d.num_bags];
      x.bag_row_req = new[d.num_bags];
      if (d.num_bags == 0) return x;

      // Walk the bags in order as the streamer does
      stopped = 0;
      if (errs.lookup(KindMeta, d.offsets_addr) != 0) begin
        x.status[StMetaReadErr] = 1;
        stopped = 1;
      end
      off0 = mem.read32(d.offsets_addr);
      for (int unsigned b = 0; b < d.num_bags && !stopped; b++) begin
        logic [31:0] lo_off;
        logic [31:0] hi_off;
        int unsigned lo;
        int unsigned n;
        bit too_long;
        bit range_bad;
        bit row_err;
        bit discard;
        int unsigned first_err;
        logic [15:0] rows[$][$];
        logic [31:0] q8_rows[$][$];
        logic [15:0] weights[$];
        logic [31:0] result[$];
        addr_t row_addrs[$];

        // Read the bounds of the bag
        if (errs.lookup(KindMeta, d.offsets_addr + 4 * (b + 1)) != 0) begin
          x.status[StMetaReadErr] = 1;
          break;
        end
        lo_off = mem.read32(d.offsets_addr + 4 * b);
        hi_off = mem.read32(d.offsets_addr + 4 * (b + 1));
        if (hi_off < lo_off || hi_off - off0 > d.num_indices) begin
          x.status[StBadOffsets] = 1;
          break;
        end
        lo = lo_off - off0;
        n = hi_off - lo_off;
        x.bag_rows[b] = n;
        x.bag_cond[b] = 0;
        too_long = n > MaxBag;
        range_bad = 0;
        row_err = 0;
        discard = 0;

        if (too_long) begin
          x.bag_cond[b][StBagTooLong] = 1;
          x.bag_index[b] = new[0];
          x.bag_weight[b] = new[0];

          // Fetch the entries of the long bag, one lookup per beat, but read no rows
          for (int unsigned i = 0; i < n && !discard; i++) begin
            addr_t index_at;
            addr_t weight_at;
            index_at = d.index_addr + 4 * (lo + i);
            weight_at = d.weight_addr + 2 * (lo + i);
            if ((i == 0 || index_at[4:0] == 0) && errs.lookup(KindMeta, index_at) != 0) discard = 1;
            if (d.mode == 1 && (i == 0 || weight_at[4:0] == 0) &&
                errs.lookup(KindMeta, weight_at) != 0) begin
              discard = 1;
            end
          end
        end else begin
          x.bag_index[b] = new[n];
          x.bag_weight[b] = new[n];

          // Fetch entries and check bounds
          for (int unsigned i = 0; i < n; i++) begin
            int unsigned entry;
            logic [31:0] row;
            logic [15:0] w;
            entry = lo + i;
            if (errs.lookup(KindMeta, d.index_addr + 4 * entry) != 0 ||
                (d.mode == 1 && errs.lookup(KindMeta, d.weight_addr + 2 * entry) != 0)) begin
              discard = 1;
              break;
            end
            row = mem.read32(d.index_addr + 4 * entry);
            w = (d.mode == 1) ? mem.read16(d.weight_addr + 2 * entry) : 16'h3F80;
            x.bag_index[b][i] = row;
            x.bag_weight[b][i] = w;
            if (row >= active.rows) begin
              range_bad = 1;
              row_addrs.push_back('1);
            end else begin
              row_addrs.push_back(active.base + addr_t'(row) * addr_t'(active.stride));
            end
            weights.push_back(w);
          end

          // Read rows and note errors
          if (!discard) begin
            for (int unsigned i = 0; i < n; i++) begin
              logic [15:0] row_data[$];
              if (row_addrs[i] == '1) continue;
              for (int k = 0; k < active.read_beats(); k++) begin
                addr_t a;
                a = row_addrs[i] + addr_t'(k * BeatBytes);
                if (errs.lookup(KindRow, a) != 0) begin
                  if (range_bad) begin
                    x.status_optional[StRowReadErr] = 1;
                  end else if (!row_err) begin
                    row_err = 1;
                    first_err = i;
                  end
                end
              end

              // Gather bf16 elements, or dequantize Q8 codes
              if (active.fmt == TblQ8) begin
                logic [7:0] codes[$];
                logic [31:0] scale;
                logic [31:0] bias;
                logic [31:0] x_values[$];
                read_q8_row(mem, row_addrs[i], active.dim, codes, scale, bias);
                dequant_row(codes, scale, bias, x_values);
                q8_rows.push_back(x_values);
              end else begin
                for (int k = 0; k < active.dim / 16; k++) begin
                  beat_t beat;
                  beat = mem.read_beat(row_addrs[i] + addr_t'(k * BeatBytes));
                  for (int e = 0; e < 16; e++) row_data.push_back(beat[e*16+:16]);
                end
                rows.push_back(row_data);
              end
            end
          end
        end

        // Discard the bag in progress on a metadata error
        if (discard) begin
          x.status[StMetaReadErr] = 1;
          for (int unsigned i = 0; i < row_addrs.size(); i++) begin
            if (row_addrs[i] != '1) x.add_read(b, row_addrs[i], 0);
          end
          break;
        end

        // Count reads of the bag; after a failing row the rest may be skipped
        for (int unsigned i = 0; i < row_addrs.size(); i++) begin
          if (row_addrs[i] != '1) begin
            x.add_read(b, row_addrs[i], !range_bad && (!row_err || i <= first_err));
          end
        end
        if (range_bad) x.bag_cond[b][StIndexRange] = 1;
        if (row_err) x.bag_cond[b][StRowReadErr] = 1;

        // Form the output row
        x.written[b] = 1;
        x.poisoned[b] = too_long || range_bad || row_err;
        x.data[b] = new[active.dim];
        if (x.poisoned[b]) begin
          for (int e = 0; e < active.dim; e++) x.data[b][e] = format(d.fmt, CanonNan);
          if (x.first_bad_bag == 32'hFFFF_FFFF) x.first_bad_bag = b;
        end else begin
          if (active.fmt == TblQ8) pool_bag_q8(d.mode, active.dim, q8_rows, weights, result);
          else pool_bag(d.mode, active.dim, rows, weights, result);
          for (int e = 0; e < active.dim; e++) x.data[b][e] = format(d.fmt, result[e]);
        end

        // Check the output write
        for (int unsigned k = 0; k < x.row_bytes / BeatBytes; k++) begin
          if (errs.lookup(KindWrite, x.bag_addr(b) + addr_t'(k * BeatBytes)) != 0) begin
            x.bag_cond[b][StOutWriteErr] = 1;
          end
        end
        x.status |= x.bag_cond[b];
      end
      return x;
    endfunction

  endclass

endpackage
