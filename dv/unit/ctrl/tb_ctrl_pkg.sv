// Control unit testbench classes

package tb_ctrl_pkg;
  import ion_pkg::*;

  // Specification tables and the register header, read in C
  import "DPI-C" function int doc_load(input string path);
  import "DPI-C" function int doc_reg(
    input string name,
    output int address,
    output int access,
    output int reset
  );
  import "DPI-C" function int doc_field(
    input string name,
    input int cells,
    output int value
  );
  import "DPI-C" function int doc_ring_layout(
    input string path,
    output int base,
    output int stride
  );
  import "DPI-C" function int doc_reset_tagged(
    input string name,
    input string build,
    output int reset
  );
  import "DPI-C" function longint header_value(input string name);

  // Build under test
`ifdef ION_BUILD_Q
  localparam bit BuildQ = 1'b1;
  localparam ion_cfg_t TbCfg = IonCfgQ;
`else
  localparam bit BuildQ = 1'b0;
  localparam ion_cfg_t TbCfg = IonCfgS;
`endif

  // Format fields of the build Q contract
  localparam int unsigned StageDimQ8Bit = 20;
  localparam int unsigned TableStateQ8Bit = 18;
  localparam int unsigned CapsQuantBit = 31;
  localparam int unsigned ScaleBiasBytes = 8;

  typedef enum int {
    AccNone = 0,
    AccRw = 1,
    AccRo = 2,
    AccW1c = 3,
    AccWo = 4,
    AccCmd = 5,
    AccRoW1c = 6
  } access_e;

  // Last cycle, counted from the last one in which a ring may fetch, in which a read that it
  // began can be presented. The model applies a write at its handshake, the write takes effect
  // with its response two cycles later, and a read begun by then is presented a cycle after that.
  localparam int unsigned ReadStartLag = 4;

  // Job descriptor as the host writes it
  typedef struct {
    bit [5:0]  table_id;
    bit [1:0]  mode;
    bit        fmt;
    bit [31:0] num_bags;
    bit [47:0] offsets_addr;
    bit [47:0] index_addr;
    bit [47:0] weight_addr;
    bit [47:0] out_addr;
    bit [31:0] out_stride;
    bit [31:0] num_indices;
    bit [31:0] cookie;
  } desc_s;

  // Shared run state
  class tb_log;
    static int unsigned cycle;
    static int unsigned errors;

    static function void fail(string what);
      errors++;
      if (errors <= 40) $error("[tb_ctrl] cycle %0d: %s", cycle, what);
    endfunction
  endclass

  // One register access
  class lite_op;
    bit        write;
    bit [15:0] addr;
    bit [31:0] data;
    bit [ 3:0] strb;
    int        order;
    int        aw_wait;
    int        w_wait;
    bit        aw_done;
    bit        w_done;
    bit        applied;
    bit        done;
    bit [ 1:0] resp;
    bit [31:0] rdata;
  endclass

  typedef class ctrl_model;

  // Host side of the register port
  class lite_agent;
    virtual tb_ctrl_if vif;
    ctrl_model         model;
    lite_op            writes        [$];
    lite_op            reads         [$];
    int                ready_rate         = 70;
    int                max_wait           = 3;
    int unsigned       b_before_both;

    function new(virtual tb_ctrl_if vif);
      this.vif = vif;
    endfunction

    function void flush();
      writes.delete();
      reads.delete();
    endfunction

    // Present the oldest write and read
    function void drive();
      lite_op op;
      vif.reg_req = '0;
      vif.reg_req.b_ready = ($urandom_range(99) < ready_rate);
      vif.reg_req.r_ready = ($urandom_range(99) < ready_rate);
      if (writes.size() != 0) begin
        op = writes[0];
        if (!op.aw_done && (op.order != 1 || op.w_done)) begin
          if (op.aw_wait > 0) op.aw_wait--;
          else begin
            vif.reg_req.aw_valid = 1'b1;
            vif.reg_req.aw.addr  = op.addr;
            vif.reg_req.aw.prot  = 3'($urandom);
          end
        end
        if (!op.w_done && (op.order != 0 || op.aw_done)) begin
          if (op.w_wait > 0) op.w_wait--;
          else begin
            vif.reg_req.w_valid = 1'b1;
            vif.reg_req.w.data  = op.data;
            vif.reg_req.w.strb  = op.strb;
          end
        end
      end
      if (reads.size() != 0) begin
        op = reads[0];
        if (!op.aw_done) begin
          if (op.aw_wait > 0) op.aw_wait--;
          else begin
            vif.reg_req.ar_valid = 1'b1;
            vif.reg_req.ar.addr  = op.addr;
          end
        end
      end
    endfunction

    // Watch the handshakes of the coming edge
    function void sample ();
      lite_op op;
      if (vif.reg_rsp.b_valid) begin
        if (writes.size() == 0 || !writes[0].aw_done || !writes[0].w_done) begin
          b_before_both++;
          tb_log::fail("B answered before both AW and W were taken");
        end else if (vif.reg_req.b_ready) begin
          op = writes.pop_front();
          op.resp = vif.reg_rsp.b_resp;
          op.done = 1'b1;
        end
      end
      if (writes.size() != 0) begin
        op = writes[0];
        if (vif.reg_req.aw_valid && vif.reg_rsp.aw_ready) op.aw_done = 1'b1;
        if (vif.reg_req.w_valid && vif.reg_rsp.w_ready) op.w_done = 1'b1;
        if (op.aw_done && op.w_done && !op.applied) begin
          op.applied = 1'b1;
          model.on_write(op.addr, op.data, op.strb);
        end
      end
      if (vif.reg_rsp.r_valid) begin
        if (reads.size() == 0 || !reads[0].aw_done) begin
          tb_log::fail("R answered without a read");
        end else if (vif.reg_req.r_ready) begin
          op = reads.pop_front();
          op.resp = vif.reg_rsp.r.resp;
          op.rdata = vif.reg_rsp.r.data;
          op.done = 1'b1;
        end
      end
      if (reads.size() != 0 && vif.reg_req.ar_valid && vif.reg_rsp.ar_ready) begin
        reads[0].aw_done = 1'b1;
      end
    endfunction

    function lite_op make(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      lite_op op = new();
      op.write   = write;
      op.addr    = addr;
      op.data    = data;
      op.strb    = strb;
      op.order   = $urandom_range(3);
      op.aw_wait = $urandom_range(max_wait);
      op.w_wait  = (op.order == 2) ? op.aw_wait : $urandom_range(max_wait);
      return op;
    endfunction

    task automatic write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF,
                         output bit [1:0] resp);
      lite_op op = make(1'b1, addr, data, strb);
      writes.push_back(op);
      while (!op.done) @(posedge vif.clk);
      resp = op.resp;
    endtask

    task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
      lite_op op = make(1'b0, addr, '0, '0);
      reads.push_back(op);
      while (!op.done) @(posedge vif.clk);
      data = op.rdata;
      resp = op.resp;
    endtask
  endclass

  // Memory behind descriptor reads
  class mem_read;
    bit          [47:0] addr;
    int                 beats;
    int                 beat;
    int                 ring;
    int                 first;
    int unsigned        due;
  endclass

  class mem_agent;
    virtual tb_ctrl_if         vif;
    ctrl_model                 model;
    bit                [255:0] beats[bit         [42:0]];
    bit                [  1:0] errors[bit        [42:0]];
    mem_read                   reads        [$];
    bit                        ar_presented;
    int                        ar_ready_rate              = 80;
    int                        r_rate                     = 85;
    int                        latency_min                = 4;
    int                        latency_max                = 60;

    function new(virtual tb_ctrl_if vif);
      this.vif = vif;
    endfunction

    function void flush();
      reads.delete();
      ar_presented = 1'b0;
    endfunction

    function void drive();
      mem_read read;
      bit [42:0] beat_addr;
      vif.desc_ar_ready = ($urandom_range(99) < ar_ready_rate);
      vif.desc_r_valid  = 1'b0;
      vif.desc_r        = '0;
      if (reads.size() != 0 && reads[0].due <= tb_log::cycle && $urandom_range(99) < r_rate) begin
        read             = reads[0];
        beat_addr        = read.addr[47:5] + 43'(read.beat);
        vif.desc_r_valid = 1'b1;
        vif.desc_r.id    = DescId;
        vif.desc_r.data  = beats.exists(beat_addr) ? beats[beat_addr] : '0;
        vif.desc_r.resp  = errors.exists(beat_addr) ? errors[beat_addr] : RespOkay;
        vif.desc_r.last  = (read.beat == read.beats - 1);
      end
    endfunction

    function void sample ();
      mem_read read;
      if (vif.desc_ar_valid && !ar_presented) model.on_ar_start(vif.desc_ar.addr);
      ar_presented = vif.desc_ar_valid && !vif.desc_ar_ready;
      if (vif.desc_ar_valid && vif.desc_ar_ready) begin
        read = new();
        read.addr = vif.desc_ar.addr;
        read.beats = int'(vif.desc_ar.len) + 1;
        read.due = tb_log::cycle + $urandom_range(latency_max, latency_min);
        if (vif.desc_ar.id != DescId) tb_log::fail("descriptor read not on ID 16");
        model.on_ar(vif.desc_ar.addr, int'(vif.desc_ar.len), read.ring, read.first);
        reads.push_back(read);
      end
      if (vif.desc_r_valid) begin
        read = reads[0];
        if (read.beat % 2 == 1) begin
          model.on_desc_done(read.ring, read.first + read.beat / 2);
        end
        read.beat++;
        if (read.beat == read.beats) void'(reads.pop_front());
      end
    endfunction

    // Tell whether a descriptor carries an error beat
    function bit desc_error(bit [47:0] addr);
      return errors.exists(addr[47:5]) || errors.exists(addr[47:5] + 43'd1);
    endfunction
  endclass

  // Version manager
  typedef struct {
    int            slot;
    bit            hold;
    int unsigned   due;
    ion_tbl_desc_t desc;
    bit [15:0]     gen;
  } lookup_s;

  class vm_agent;
    virtual tb_ctrl_if               vif;
    ctrl_model                       model;
    ion_tbl_desc_t                   active          [NumTables];
    bit                [       15:0] gen             [NumTables];
    bit                              staged_valid    [NumTables];
    lookup_s                         lookups         [        $];
    bit                [NumJobs-1:0] held;
    int                              release_at      [  NumJobs];
    int                              ready_rate                   = 70;
    int                              latency_min                  = 1;
    int                              latency_max                  = 6;
    bit                              refuse_stage;
    bit                              refuse_commit;
    bit                              commit_pending;
    ion_event_t                      events          [        $];
    int                              pushes_wanted;
    int unsigned                     pushes;
    int unsigned                     pops;
    ion_stage_t                      stages          [        $];
    bit                              stage_refusals  [        $];
    bit                [       63:0] commits         [        $];
    bit                              was_presented;
    int unsigned                     presented_cycle;

    function new(virtual tb_ctrl_if vif);
      this.vif = vif;
      foreach (active[table_id]) active[table_id] = '0;
      flush();
    endfunction

    function void flush();
      lookups.delete();
      events.delete();
      held = '0;
      foreach (release_at[slot]) release_at[slot] = -1;
    endfunction

    function void drive();
      vif.lookup_ready     = ($urandom_range(99) < ready_rate);
      vif.lookup_rsp_valid = 1'b0;
      vif.lookup_desc      = '0;
      vif.lookup_gen       = '0;
      if (lookups.size() != 0 && lookups[0].due <= tb_log::cycle) begin
        vif.lookup_rsp_valid = 1'b1;
        vif.lookup_desc      = lookups[0].desc;
        vif.lookup_gen       = lookups[0].gen;
      end
      vif.slot_held      = held;
      vif.stage_refused  = vif.stage_valid && refuse_stage;
      vif.commit_refused = vif.commit_valid && refuse_commit;
      vif.commit_pending = commit_pending;
      vif.tbl_gen        = gen[vif.tbl_sel];
      vif.tbl_valid      = {staged_valid[vif.tbl_sel], active[vif.tbl_sel].valid};
      vif.tbl_q8         = active[vif.tbl_sel].q8;
      vif.event_valid    = (events.size() != 0);
      vif.event_head     = (events.size() != 0) ? events[0] : '0;
      vif.event_count    = 7'(events.size());
    endfunction

    function void sample ();
      lookup_s lookup;
      if (vif.lookup_valid && !was_presented) presented_cycle = tb_log::cycle;
      was_presented = vif.lookup_valid && !vif.lookup_ready;
      if (vif.lookup_valid && vif.lookup_ready) begin
        lookup.slot = int'(vif.lookup_slot);
        lookup.hold = vif.lookup_hold;
        lookup.due  = tb_log::cycle + $urandom_range(latency_max, latency_min);
        lookup.desc = active[vif.lookup_table];
        lookup.gen  = gen[vif.lookup_table];
        if (held[vif.lookup_slot])
          tb_log::fail($sformatf("slot %0d taken while held", lookup.slot));
        model.on_lookup(int'(vif.lookup_table), lookup.slot, lookup.hold, presented_cycle);
        if (lookup.hold && lookup.desc.valid) held[vif.lookup_slot] = 1'b1;
        lookups.push_back(lookup);
      end
      if (vif.lookup_rsp_valid) begin
        lookup = lookups.pop_front();
        model.on_lookup_rsp(lookup.slot, lookup.hold, lookup.desc, lookup.gen);
      end
      if (vif.stage_valid) begin
        stages.push_back(vif.stage);
        stage_refusals.push_back(refuse_stage);
        if (!refuse_stage) staged_valid[vif.stage.table_id] = vif.stage.desc.valid;
      end
      if (vif.commit_valid) commits.push_back(64'(vif.commit_mask));
      if (vif.event_pop && events.size() != 0) begin
        void'(events.pop_front());
        pops++;
      end
      if (pushes_wanted > 0 && events.size() < EventDepth && $urandom_range(3) == 0) begin
        events.push_back('{table_id: 6'($urandom), gen: 16'($urandom)});
        pushes_wanted--;
        pushes++;
      end
      foreach (release_at[slot]) begin
        if (release_at[slot] >= 0 && tb_log::cycle >= release_at[slot]) begin
          held[slot]       = 1'b0;
          release_at[slot] = -1;
        end
      end
    endfunction
  endclass

  // Streamer and merge unit
  typedef struct {
    int          slot;
    int unsigned due;
    bit          err;
  } running_s;

  class job_agent;
    virtual tb_ctrl_if vif;
    ctrl_model         model;
    vm_agent           vm;
    running_s          running          [$];
    int                ready_rate            = 70;
    int                latency_min           = 2;
    int                latency_max           = 40;
    int                err_rate              = 0;
    bit                hold_completions;

    function new(virtual tb_ctrl_if vif);
      this.vif = vif;
    endfunction

    function void flush();
      running.delete();
    endfunction

    function void drive();
      vif.admit_ready = ($urandom_range(99) < ready_rate);
      vif.cpl_valid   = 1'b0;
      vif.cpl_job     = '0;
      vif.cpl_err     = 1'b0;
      if (!hold_completions && running.size() != 0 && running[0].due <= tb_log::cycle &&
          $urandom_range(
              99
          ) < 70) begin
        vif.cpl_valid = 1'b1;
        vif.cpl_job   = JobWidth'(running[0].slot);
        vif.cpl_err   = running[0].err;
      end
    endfunction

    function void sample ();
      running_s job;
      if (vif.admit_valid && vif.admit_ready) begin
        job.slot = int'(vif.admit.slot);
        job.due  = tb_log::cycle + $urandom_range(latency_max, latency_min);
        job.err  = ($urandom_range(99) < err_rate);
        if (running.size() != 0 && running[$].due > job.due) job.due = running[$].due;
        model.on_admit(job.slot, vif.admit.job);
        running.push_back(job);
      end
      if (vif.cpl_valid) begin
        job = running.pop_front();
        model.on_cpl(job.slot, job.err);
        if (vm.held[job.slot]) vm.release_at[job.slot] = int'(tb_log::cycle) + $urandom_range(12);
      end
    endfunction
  endclass

  // Specification model of the ring unit
  typedef struct {
    int ring;
    int seq;
    bit err;
  } fetch_s;

  class ctrl_model;
    virtual tb_ctrl_if                vif;
    vm_agent                          vm;
    mem_agent                         mem;

    // Ring registers
    bit                [        47:0] desc_base     [NumRings];
    bit                [        47:0] cpl_base      [NumRings];
    int                               size_log      [NumRings];
    int                               prod          [NumRings];
    int                               cons          [NumRings];
    int                               cpl_idx       [NumRings];
    int                               weight        [NumRings];
    bit                [         3:0] ctrl          [NumRings];
    bit                               halted        [NumRings];
    bit                               desc_err      [NumRings];
    bit                               cpl_err       [NumRings];
    bit                               refused       [NumRings];
    int                               fetched       [NumRings];
    int                               completed     [NumRings];
    bit                               done_level    [NumRings];
    bit                               done_waiting  [NumRings];
    int unsigned                      done_deadline [NumRings];
    bit                               ar_waiting    [NumRings];
    int                               ar_ring;
    int unsigned                      allowed_cycle [NumRings];
    int unsigned                      abort_changed [NumRings];
    int unsigned                      ctrl_changed  [NumRings];
    bit                [NumRings-1:0] abort_history [    4096];
    bit                               abort_seen    [NumRings];
    bit                [        25:0] cause;
    bit                [         3:0] error;

    // Descriptors written by the host, by ring and index
    desc_s                            descs         [NumRings][int];
    fetch_s                           fetch_order   [       $];
    int                               fetch_rings   [       $];
    int                               lookup_order  [       $];
    ion_job_t                         expected      [ NumJobs];
    bit                               aborted_either[ NumJobs];
    bit                               busy          [ NumJobs];
    int unsigned                      admitted;
    int unsigned                      checked_jobs;
    int unsigned                      q8_jobs;

    function new(virtual tb_ctrl_if vif);
      this.vif = vif;
      reset();
    endfunction

    function void reset();
      foreach (desc_base[ring]) begin
        desc_base[ring]    = '0;
        cpl_base[ring]     = '0;
        size_log[ring]     = 0;
        prod[ring]         = 0;
        cons[ring]         = 0;
        cpl_idx[ring]      = 0;
        weight[ring]       = 1;
        ctrl[ring]         = '0;
        halted[ring]       = 0;
        desc_err[ring]     = 0;
        cpl_err[ring]      = 0;
        refused[ring]      = 0;
        fetched[ring]      = 0;
        completed[ring]    = 0;
        done_level[ring]   = 0;
        done_waiting[ring] = 0;
        ar_waiting[ring]   = 0;
        abort_seen[ring]   = 0;
        descs[ring].delete();
      end
      cause   = '0;
      error   = '0;
      ar_ring = -1;
      fetch_order.delete();
      fetch_rings.delete();
      lookup_order.delete();
      foreach (busy[slot]) busy[slot] = 0;
    endfunction

    function bit idle(int ring);
      return fetched[ring] == completed[ring];
    endfunction

    function bit may_fetch(int ring);
      return ctrl[ring] == 4'b0001 && !halted[ring];
    endfunction

    // Tell whether a read that the ring began before its fetch stopped can still be presented
    function bit read_may_start(int ring);
      return prod[ring] != cons[ring] && tb_log::cycle - allowed_cycle[ring] <= ReadStartLag;
    endfunction

    // Set the drain cause when a draining or aborting ring goes idle
    // A read that the ring began before the drain took effect shows only on the address channel,
    // so the cause waits until such a read can no longer appear.
    function void update_done(int ring);
      bit level = (ctrl[ring][2] || ctrl[ring][3]) && idle(ring) && !ar_waiting[ring];
      if (level && !done_level[ring]) begin
        if (read_may_start(ring)) begin
          done_waiting[ring]  = 1'b1;
          done_deadline[ring] = allowed_cycle[ring] + ReadStartLag;
        end else begin
          cause[8+ring] = 1'b1;
        end
      end
      done_level[ring] = level;
    endfunction

    // Settle a waiting drain cause once no read of the ring can start
    function void settle_done(int ring);
      if (done_waiting[ring] && tb_log::cycle > done_deadline[ring]) begin
        done_waiting[ring] = 1'b0;
        cause[8+ring]      = 1'b1;
      end
    endfunction

    function void every_cycle();
      abort_history[tb_log::cycle%4096] = vif.ring_abort;
      foreach (ctrl[ring]) begin
        if (may_fetch(ring)) allowed_cycle[ring] = tb_log::cycle;
        settle_done(ring);
        if (vif.ring_abort[ring] != abort_seen[ring]) begin
          abort_seen[ring]    = vif.ring_abort[ring];
          abort_changed[ring] = tb_log::cycle;
        end
        if (vif.ring_abort[ring] !== ctrl[ring][3] && tb_log::cycle > abort_changed[ring] + 3 &&
            tb_log::cycle > ctrl_changed[ring] + 3) begin
          tb_log::fail($sformatf(
                       "ring_abort_o[%0d] is %b, RING_CTRL[3] is %b",
                       ring,
                       vif.ring_abort[ring],
                       ctrl[ring][3]
                       ));
          abort_changed[ring] = tb_log::cycle;
        end
      end
    endfunction

    // Apply a host write as the specification says
    function void on_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] mask;
      int ring;
      int offset;
      for (int index = 0; index < 4; index++) mask[8*index+:8] = {8{strb[index]}};
      if (addr == RegError) begin
        error &= ~4'(data & mask);
      end else if (addr == RegIrqCause) begin
        cause &= ~26'(data & mask);
      end else if (addr >= 16'h0100 && addr < 16'h0300) begin
        ring   = (addr - 16'h0100) / 16'h0040;
        offset = addr % 16'h0040;
        if (offset inside {'h00, 'h04, 'h08, 'h0C, 'h10}) begin
          if (ctrl[ring][0] || !idle(ring)) begin
            refused[ring] = 1'b1;
            error[3]      = 1'b1;
            cause[25]     = 1'b1;
            return;
          end
          prod[ring]      = 0;
          cons[ring]      = 0;
          cpl_idx[ring]   = 0;
          fetched[ring]   = 0;
          completed[ring] = 0;
          descs[ring].delete();
          case (offset)
            'h00:
            desc_base[ring][31:0] = ((desc_base[ring][31:0] & ~mask) | (data & mask)) & ~32'h3F;
            'h04: desc_base[ring][47:32] = 16'((desc_base[ring][47:32] & ~mask) | (data & mask));
            'h08: size_log[ring] = int'(4'((size_log[ring] & ~mask) | (data & mask)));
            'h0C: cpl_base[ring][31:0] = ((cpl_base[ring][31:0] & ~mask) | (data & mask)) & ~32'h1F;
            'h10: cpl_base[ring][47:32] = 16'((cpl_base[ring][47:32] & ~mask) | (data & mask));
            default: ;
          endcase
        end else if (offset == 'h14) begin
          prod[ring] = int'(16'((prod[ring] & ~mask) | (data & mask)));
        end else if (offset == 'h20) begin
          weight[ring] = int'(4'((weight[ring] & ~mask) | (data & mask)));
        end else if (offset == 'h24) begin
          ctrl[ring] = 4'((ctrl[ring] & ~mask) | (data & mask));
          ctrl_changed[ring] = tb_log::cycle;
          update_done(ring);
        end else if (offset == 'h28 && strb[0]) begin
          if (data[2]) halted[ring] = 1'b0;
          if (data[3]) desc_err[ring] = 1'b0;
          if (data[4]) cpl_err[ring] = 1'b0;
          if (data[5]) refused[ring] = 1'b0;
        end
      end
    endfunction

    // Find the ring of a descriptor read when it is first presented
    // The read is outstanding from then on, so a draining ring is not idle.
    function void on_ar_start(bit [47:0] addr);
      int slots;
      ar_ring = -1;
      foreach (desc_base[candidate]) begin
        slots = 1 << size_log[candidate];
        if (addr >= desc_base[candidate] && addr < desc_base[candidate] + 48'(slots) * 64 &&
            may_fetch_recent(
                candidate
            )) begin
          ar_ring = candidate;
        end
      end
      if (ar_ring < 0) begin
        tb_log::fail($sformatf("descriptor read at 0x%h belongs to no ring that may fetch", addr));
        return;
      end
      ar_waiting[ar_ring]   = 1'b1;
      done_waiting[ar_ring] = 1'b0;
      update_done(ar_ring);
    endfunction

    // Check a descriptor read against the ring state
    function void on_ar(bit [47:0] addr, int len, output int ring, output int first);
      int count = (len + 1) / 2;
      int slots;
      int slot;
      ring = ar_ring;
      first = 0;
      ar_ring = -1;
      if (ring < 0) return;
      ar_waiting[ring] = 1'b0;
      slots = 1 << size_log[ring];
      slot = cons[ring] % slots;
      first = cons[ring];
      if (len % 2 != 1 || count > 4) tb_log::fail($sformatf("descriptor read length %0d", len));
      if (addr != desc_base[ring] + 48'(slot) * 64) begin
        tb_log::fail($sformatf(
                     "ring %0d read at 0x%h, consumer index %0d expects 0x%h",
                     ring,
                     addr,
                     cons[ring],
                     desc_base[ring] + 48'(slot) * 64
                     ));
      end
      if (slot + count > slots)
        tb_log::fail($sformatf("ring %0d read passes the ring's end", ring));
      if (int'(addr[11:0]) + count * 64 > 4096) tb_log::fail("descriptor read crosses a 4 KB page");
      if (count > int'(16'(prod[ring] - cons[ring]))) begin
        tb_log::fail(
            $sformatf(
            "ring %0d read of %0d with %0d posted", ring, count, 16'(prod[ring] - cons[ring])));
      end
      for (int index = 0; index < count; index++) begin
        fetch_order.push_back('{ring: ring, seq: cons[ring] + index,
                              err: mem.desc_error(addr + 48'(index * 64))});
        fetch_rings.push_back(ring);
      end
      cons[ring] = int'(16'(cons[ring] + count));
      fetched[ring] += count;
      update_done(ring);
    endfunction

    function bit may_fetch_recent(int ring);
      return may_fetch(ring) || (tb_log::cycle - allowed_cycle[ring] <= 8);
    endfunction

    function void on_desc_done(int ring, int seq);
      bit [47:0] addr = desc_base[ring] + 48'((seq % (1 << size_log[ring])) * 64);
      if (mem.desc_error(addr)) begin
        halted[ring]   = 1'b1;
        desc_err[ring] = 1'b1;
        cause[16+ring] = 1'b1;
      end
    endfunction

    function bit desc_invalid(desc_s desc);
      return desc.mode == 2'd3 || desc.offsets_addr[1:0] != 0 || desc.index_addr[1:0] != 0 ||
          (desc.mode == 2'd1 && desc.weight_addr[0]) || desc.out_addr[4:0] != 0 ||
          desc.out_stride[4:0] != 0;
    endfunction

    // Build the expected job at its lookup
    // A job is admitted when its lookup is presented
    function void on_lookup(int table_id, int slot, bit hold, int unsigned presented);
      fetch_s   fetch;
      desc_s    desc;
      ion_job_t job;
      bit       failed;
      bit       abort_known;
      bit       abort_now;
      if (fetch_order.size() == 0) begin
        tb_log::fail("lookup with no descriptor fetched");
        return;
      end
      if (busy[slot]) tb_log::fail($sformatf("slot %0d taken while its job runs", slot));
      fetch = fetch_order.pop_front();
      desc  = descs[fetch.ring].exists(fetch.seq) ? descs[fetch.ring][fetch.seq] : '{default: 0};
      if (!descs[fetch.ring].exists(fetch.seq)) begin
        tb_log::fail($sformatf(
                     "ring %0d entry %0d fetched before it was posted", fetch.ring, fetch.seq));
      end
      failed      = fetch.err || desc_invalid(desc);
      abort_known = 1'b1;
      abort_now   = abort_history[(presented-1)%4096][fetch.ring];
      for (int unsigned back = 0; back < 5; back++) begin
        if (abort_history[(presented-back)%4096][fetch.ring] != abort_now) abort_known = 1'b0;
      end

      job = '0;
      job.ring = RingWidth'(fetch.ring);
      job.seq = SeqWidth'(fetch.seq);
      job.cpl_addr = cpl_base[fetch.ring] + 48'((fetch.seq % (1 << size_log[fetch.ring])) * 32);
      job.status.desc_read_err = fetch.err;
      job.mode = ModeSum;
      if (!fetch.err) begin
        job.status.invalid_desc = desc_invalid(desc);
        job.table_id            = desc.table_id;
        job.fmt                 = ion_fmt_e'(desc.fmt);
        job.offsets_addr        = desc.offsets_addr;
        job.index_addr          = desc.index_addr;
        job.weight_addr         = desc.weight_addr;
        job.out_addr            = desc.out_addr;
        job.out_stride          = desc.out_stride;
        job.cookie              = desc.cookie;
        if (!job.status.invalid_desc) begin
          job.mode        = ion_mode_e'(desc.mode);
          job.num_bags    = desc.num_bags;
          job.num_indices = desc.num_indices;
        end
      end
      if (table_id != int'(job.table_id)) begin
        tb_log::fail($sformatf(
                     "lookup of table %0d for ring %0d entry %0d, expected %0d",
                     table_id,
                     fetch.ring,
                     fetch.seq,
                     job.table_id
                     ));
      end

      // Abort applies to what is admitted while the bit is set
      if (abort_known) begin
        job.status.aborted = abort_now;
        if (hold != (!failed && !abort_now)) begin
          tb_log::fail($sformatf(
                       "ring %0d entry %0d lookup hold %b, failed %b, abort %b",
                       fetch.ring,
                       fetch.seq,
                       hold,
                       failed,
                       abort_now
                       ));
        end
        aborted_either[slot] = 1'b0;
      end else begin
        job.status.aborted   = !hold && !failed;
        aborted_either[slot] = 1'b1;
        if (failed && hold) tb_log::fail("failed job looked up with a hold");
      end
      if (job.status.aborted) begin
        job.num_bags    = '0;
        job.num_indices = '0;
      end
      expected[slot] = job;
      busy[slot]     = 1'b1;
      lookup_order.push_back(slot);
    endfunction

    function void on_lookup_rsp(int slot, bit hold, ion_tbl_desc_t desc, bit [15:0] gen);
      expected[slot].gen        = gen;
      expected[slot].held       = hold && desc.valid;
      expected[slot].tbl_base   = desc.base;
      expected[slot].tbl_rows   = desc.rows;
      expected[slot].tbl_stride = desc.stride;
      expected[slot].tbl_q8     = BuildQ && desc.q8;
      expected[slot].row_beats  = desc.dim[8:4];
      if (hold && !desc.valid) begin
        expected[slot].status.invalid_table = 1'b1;
        expected[slot].num_bags    = '0;
        expected[slot].num_indices = '0;
      end
    endfunction

    // Compare a job handed to the streamer
    function void on_admit(int slot, ion_job_t job);
      ion_job_t want;
      int       order_slot;
      if (lookup_order.size() == 0) begin
        tb_log::fail("job handed on without a lookup");
        return;
      end
      order_slot = lookup_order.pop_front();
      if (order_slot != slot) begin
        tb_log::fail($sformatf(
                     "slot %0d handed on out of admission order, expected %0d", slot, order_slot));
      end
      want = expected[slot];
      if (aborted_either[slot] && job.status.aborted) begin
        want.status.aborted = 1'b1;
        want.num_bags       = '0;
        want.num_indices    = '0;
      end
      if (job !== want) begin
        tb_log::fail($sformatf("slot %0d job differs:\n  got  %p\n  want %p", slot, job, want));
      end
      if (vif.job_table[slot] !== job) begin
        tb_log::fail($sformatf("job_table_o[%0d] differs from the job handed on", slot));
      end
      expected[slot] = job;
      admitted++;
      if (job.tbl_q8) q8_jobs++;
    endfunction

    function void on_cpl(int slot, bit err);
      int ring;
      if (!busy[slot]) begin
        tb_log::fail($sformatf("completion of idle slot %0d", slot));
        return;
      end
      if (vif.job_table[slot] !== expected[slot]) begin
        tb_log::fail($sformatf("job_table_o[%0d] changed while the job ran", slot));
      end
      ring          = int'(expected[slot].ring);
      busy[slot]    = 1'b0;
      cpl_idx[ring] = int'(16'(cpl_idx[ring] + 1));
      completed[ring]++;
      cause[ring] = 1'b1;
      if (err) begin
        halted[ring]   = 1'b1;
        cpl_err[ring]  = 1'b1;
        cause[16+ring] = 1'b1;
      end
      checked_jobs++;
      update_done(ring);
    endfunction

    function bit [31:0] ring_status(int ring);
      return {
        26'b0,
        refused[ring],
        cpl_err[ring],
        desc_err[ring],
        halted[ring],
        (ctrl[ring][2] || ctrl[ring][3]) && idle(ring),
        idle(ring)
      };
    endfunction
  endclass

endpackage
