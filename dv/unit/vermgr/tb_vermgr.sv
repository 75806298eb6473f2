// Version manager unit test

interface tb_vermgr_if (
    input logic clk
);
  import ion_pkg::*;

  logic                                     rst_n;
  logic                                     stage_valid;
  ion_stage_t                               stage;
  logic                                     stage_refused;
  logic                                     commit_valid;
  logic          [           NumTables-1:0] commit_mask;
  logic                                     commit_refused;
  logic                                     commit_pending;
  logic          [          TableWidth-1:0] tbl_sel;
  logic          [            GenWidth-1:0] tbl_gen;
  logic          [                     1:0] tbl_valid;
  logic                                     tbl_q8;
  logic                                     event_valid;
  ion_event_t                               event_head;
  logic          [$clog2(EventDepth+1)-1:0] event_count;
  logic                                     event_pop;
  logic                                     lookup_valid;
  logic                                     lookup_ready;
  logic          [          TableWidth-1:0] lookup_table;
  logic          [            JobWidth-1:0] lookup_slot;
  logic                                     lookup_hold;
  logic                                     lookup_rsp_valid;
  ion_tbl_desc_t                            lookup_desc;
  logic          [            GenWidth-1:0] lookup_gen;
  logic                                     drop_valid;
  logic          [            JobWidth-1:0] drop_slot;
  logic          [             NumJobs-1:0] slot_held;
endinterface

package tb_vermgr_pkg;
  import ion_pkg::*;

  localparam int Never = 32'h7fff_ffff;
  localparam int NoCycle = -1;
  localparam int MaxLookupLatency = 4;

  // Build under test: Q carries the table format, S shows bf16 everywhere
`ifdef ION_BUILD_Q
  localparam bit BuildQ = 1'b1;
  localparam ion_cfg_t TbCfg = IonCfgQ;
`else
  localparam bit BuildQ = 1'b0;
  localparam ion_cfg_t TbCfg = IonCfgS;
`endif

  // One table version as the specification defines it
  class tb_version;
    int table_id;
    int gen;
    bit existed;
    ion_tbl_desc_t desc;
    int retired_by;  // commit that makes it old, -1 while active
    bit [NumJobs-1:0] holders;
    bit [NumJobs-1:0] slots_high;
    int unheld_cycle;  // first cycle with no holder shown, NoCycle if never held
    int last_drop;
    int events;
    int push_seen;

    function new(int table_value, int gen_value, bit existed_value, ion_tbl_desc_t desc_value);
      this.table_id     = table_value;
      this.gen          = gen_value;
      this.existed      = existed_value;
      this.desc         = desc_value;
      this.retired_by   = -1;
      this.holders      = '0;
      this.slots_high   = '0;
      this.unheld_cycle = NoCycle;
      this.last_drop    = NoCycle;
      this.events       = 0;
      this.push_seen    = NoCycle;
    endfunction
  endclass

  // One accepted commit and what it changes
  class tb_commit;
    int                        id;
    int                        request;
    bit        [NumTables-1:0] mask;
    int                        need;
    int                        old_max;  // the commit applies at or after this cycle
    int                        new_min;  // and before this one
    int                        fall;
    tb_version                 old_version                                           [NumTables];
    tb_version                 new_version                                           [NumTables];
    bit                        pre_staged_valid                                      [NumTables];
    bit                        post_staged_valid                                     [NumTables];
    bit                        checked_pin;

    function new(int id_value, int request_value, bit [NumTables-1:0] mask_value);
      this.id          = id_value;
      this.request     = request_value;
      this.mask        = mask_value;
      this.need        = 0;
      this.old_max     = request;
      this.new_min     = Never;
      this.fall        = Never;
      this.checked_pin = 1'b0;
    endfunction

    function bit pinned();
      return new_min == old_max + 1;
    endfunction
  endclass

  // Lookup awaiting its response
  typedef struct {
    int fire;
    int table_id;
    int slot;
    bit hold;
  } tb_lookup_t;

  typedef enum {
    SlotIdle,
    SlotLooking,
    SlotRunning,
    SlotDropping
  } tb_slot_state_e;

  // Rates of the random stream, in percent per cycle
  class tb_knobs;
    int stage_rate = 10;
    int commit_rate = 2;
    int lookup_rate = 60;
    int hold_rate = 90;
    int drop_rate = 5;
    int idle_drop_rate = 2;
    int pop_rate = 50;
    int valid_rate = 85;
    int refused_commit_rate = 20;
    int tables = NumTables;
    int mask_bits = 3;
  endclass

  // Specification model, stimulus and checks
  class tb_env;
    virtual tb_vermgr_if vif;
    tb_knobs knobs;

    int cycle;
    int errors;
    int checks;
    int events_popped;
    int stage_refusals;
    int commit_refusals;
    int drops_waited;
    int q8_lookups;
    int q8_states;

    // Directory as the host set it, in post-commit form
    ion_tbl_desc_t slot_desc[NumTables][2];
    bit slot_valid[NumTables][2];
    bit active[NumTables];
    int gen[NumTables];
    tb_version versions[longint];
    tb_commit table_commits[NumTables][$];
    tb_commit commits[$];
    tb_commit current;
    int commit_count;

    // Job slots as the admission side sees them
    tb_slot_state_e slot_state[NumJobs];
    tb_version slot_version[NumJobs];
    int slot_since[NumJobs];
    tb_lookup_t lookups[$];
    int lookup_latency;
    int last_response_gen;
    bit last_response_valid;
    bit last_response_q8;
    bit lookup_pending;
    tb_lookup_t lookup_request;

    // Event queue as seen at the ports
    int push_cycles[$];
    int last_count;
    bit last_pop;
    ion_event_t last_head;
    bit last_valid;
    int count_at[int];
    bit pending_at[int];
    bit last_pending;

    // Directed stimulus for the coming cycle
    bit force_stage;
    ion_stage_t forced_stage;
    bit force_commit;
    bit [NumTables-1:0] forced_mask;
    bit quiet;
    bit no_pop;
    bit no_lookup;
    bit no_drop;
    bit force_drop;
    int forced_drop_slot;
    int forced_sel;
    bit skip_negedge;
    int lookup_wait;
    bit expect_stage_refused;
    bit stage_taken;
    bit commit_taken;

    function new(virtual tb_vermgr_if vif_value);
      this.vif    = vif_value;
      this.knobs  = new();
      this.errors = 0;
      this.checks = 0;
      this.cycle  = 0;
      reset_model();
    endfunction

    function void fail(string what);
      errors++;
      if (errors <= 40) begin
        $error("[tb_vermgr] cycle %0d: %s", cycle, what);
      end
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) fail(what);
    endfunction

    static function longint key(int table_id, int generation);
      return longint'(table_id) * 65536 + longint'(generation);
    endfunction

    function tb_version version_of(int table_id, int generation);
      if (!versions.exists(key(table_id, generation))) return null;
      return versions[key(table_id, generation)];
    endfunction

    // Reset the model to the state that reset gives the design
    function void reset_model();
      ion_tbl_desc_t none;
      none = '0;
      versions.delete();
      commits.delete();
      current = null;
      commit_count = 0;
      for (int t = 0; t < NumTables; t++) begin
        slot_desc[t][0] = none;
        slot_desc[t][1] = none;
        slot_valid[t][0] = 1'b0;
        slot_valid[t][1] = 1'b0;
        active[t] = 1'b0;
        gen[t] = 0;
        table_commits[t].delete();
        versions[key(t, 0)] = new(t, 0, 1'b0, none);
      end
      for (int s = 0; s < NumJobs; s++) begin
        slot_state[s]   = SlotIdle;
        slot_version[s] = null;
        slot_since[s]   = 0;
      end
      lookups.delete();
      lookup_pending = 1'b0;
      lookup_latency = -1;
      push_cycles.delete();
      count_at.delete();
      pending_at.delete();
      last_count = 0;
      last_pop = 1'b0;
      last_valid = 1'b0;
      last_head = '0;
      last_pending = 1'b0;
      force_stage = 1'b0;
      force_commit = 1'b0;
      force_drop = 1'b0;
      forced_sel = -1;
      lookup_wait = 0;
      quiet = 1'b0;
      no_pop = 1'b0;
      no_lookup = 1'b0;
      no_drop = 1'b0;
    endfunction

    // Evidence on when a commit applied
    function void evidence(tb_commit c, bit is_new, int at, string what);
      if (is_new) begin
        if (at < c.new_min) c.new_min = at;
      end else begin
        if (at > c.old_max) c.old_max = at;
      end
      if (c.old_max >= c.new_min) begin
        fail($sformatf(
             "commit %0d seen both unapplied at cycle %0d and applied before cycle %0d (%s)",
             c.id,
             c.old_max,
             c.new_min,
             what
             ));
        c.old_max = c.new_min - 1;
      end
      if (c.pinned() && !c.checked_pin) begin
        c.checked_pin = 1'b1;
        check_pinned(c);
      end
    endfunction

    // Checks that need the exact apply cycle
    function void check_pinned(tb_commit c);
      int applied;
      applied = c.old_max;
      for (int n = c.request + 1; n <= applied; n++) begin
        if (pending_at.exists(n)) begin
          check(pending_at[n], $sformatf(
                "commit %0d not reported pending in cycle %0d before it applied in cycle %0d",
                c.id,
                n,
                applied
                ));
        end
      end
      if (count_at.exists(applied)) begin
        check(EventDepth - count_at[applied] >= c.need, $sformatf(
              "commit %0d applied in cycle %0d with %0d queued events and %0d needed",
              c.id,
              applied,
              count_at[applied],
              c.need
              ));
      end
    endfunction

    // Latest commit of a table requested at or before a cycle
    function tb_commit commit_before(int table_id, int at);
      for (int i = table_commits[table_id].size() - 1; i >= 0; i--) begin
        if (table_commits[table_id][i].request <= at) return table_commits[table_id][i];
      end
      return null;
    endfunction

    function tb_version active_version(int table_id);
      return version_of(table_id, gen[table_id]);
    endfunction

    // Version that a read at a cycle may see, before and after an unresolved commit
    function void candidates(int table_id, int at, output tb_version earlier_version,
                             output tb_version later_version, output tb_commit c);
      c = commit_before(table_id, at);
      earlier_version = null;
      later_version = null;
      if (c == null) begin
        earlier_version = version_of(table_id, 0);
        return;
      end
      later_version = c.new_version[table_id];
      if (c.new_min <= at) begin
        c = null;
        return;
      end
      earlier_version = c.old_version[table_id];
    endfunction

    function bit desc_matches(tb_version v, ion_tbl_desc_t got);
      ion_tbl_desc_t expected;
      if (!v.existed) return got.valid == 1'b0;
      expected = v.desc;
      expected.valid = 1'b1;
      expected.q8 = BuildQ && v.desc.q8;
      return got == expected;
    endfunction

    // Lookup response
    function void take_response(tb_lookup_t l, logic [GenWidth-1:0] got_gen,
                                ion_tbl_desc_t got_desc);
      tb_version earlier_version, later_version, v;
      tb_commit c;
      int latency;
      latency = cycle - l.fire;
      last_response_gen = int'(got_gen);
      last_response_valid = got_desc.valid;
      last_response_q8 = got_desc.q8;
      if (got_desc.q8 === 1'b1) q8_lookups++;
      if (lookup_latency < 0) begin
        lookup_latency = latency;
        check(latency >= 1 && latency <= MaxLookupLatency, $sformatf(
              "lookup latency %0d cycles", latency));
      end else begin
        check(latency == lookup_latency, $sformatf(
              "lookup latency %0d cycles, earlier %0d", latency, lookup_latency));
      end
      candidates(l.table_id, l.fire, earlier_version, later_version, c);
      v = null;
      if (c == null) begin
        v = (later_version != null) ? later_version : earlier_version;
        check(int'(got_gen) == v.gen && desc_matches(v, got_desc), $sformatf(
              "lookup of table %0d in cycle %0d gave generation %0d valid %0d, expected %0d valid %0d",
              l.table_id,
              l.fire,
              got_gen,
              got_desc.valid,
              v.gen,
              v.existed
              ));
      end else if (int'(got_gen) == earlier_version.gen) begin
        v = earlier_version;
        check(desc_matches(v, got_desc), $sformatf(
              "lookup of table %0d generation %0d gave a descriptor of neither version",
              l.table_id,
              got_gen
              ));
        evidence(c, 1'b0, l.fire, "lookup");
      end else if (int'(got_gen) == later_version.gen) begin
        v = later_version;
        check(desc_matches(v, got_desc), $sformatf(
              "lookup of table %0d generation %0d gave a descriptor of neither version",
              l.table_id,
              got_gen
              ));
        evidence(c, 1'b1, l.fire, "lookup");
      end else begin
        fail($sformatf(
             "lookup of table %0d gave generation %0d, expected %0d or %0d",
             l.table_id,
             got_gen,
             earlier_version.gen,
             later_version.gen
             ));
        v = earlier_version;
      end
      checks++;

      // Record the hold
      slot_state[l.slot] = SlotRunning;
      slot_since[l.slot] = cycle;
      if (l.hold && v.existed) begin
        slot_version[l.slot] = v;
        v.holders[l.slot] = 1'b1;
        v.slots_high[l.slot] = 1'b1;
        v.unheld_cycle = Never;
        if (v.retired_by >= 0 && commits[v.retired_by].new_min <= l.fire) begin
          fail($sformatf(
               "lookup in cycle %0d holds table %0d generation %0d after it was retired",
               l.fire,
               l.table_id,
               v.gen
               ));
        end
      end else begin
        slot_version[l.slot] = null;
      end
    endfunction

    // Format shown for a table version: Q8 only for a valid Q8 descriptor in build Q
    function bit shown_q8(tb_version v);
      return BuildQ && v != null && v.existed && v.desc.q8;
    endfunction

    // Table state outputs
    function void observe_table(int table_id, logic [GenWidth-1:0] got_gen, logic [1:0] got_valid,
                                logic got_q8);
      tb_version earlier_version, later_version;
      tb_commit c;
      candidates(table_id, cycle, earlier_version, later_version, c);
      if (c == null) begin
        tb_version v;
        v = active_version(table_id);
        check(got_q8 === shown_q8(v), $sformatf(
              "table %0d state format %b, expected %b", table_id, got_q8, shown_q8(v)));
        if (got_q8 === 1'b1) q8_states++;
        check(
            int'(got_gen) == gen[table_id] &&
              got_valid == {slot_valid[table_id][!active[table_id]], slot_valid[table_id][active[table_id]]},
            $sformatf(
            "table %0d state generation %0d valid %b, expected %0d valid %b",
            table_id,
            got_gen,
            got_valid,
            gen[table_id],
            {
              slot_valid[table_id][!active[table_id]], slot_valid[table_id][active[table_id]]
            }
            ));
        if (v == null) fail("model has no active version");
      end else if (int'(got_gen) == earlier_version.gen) begin
        check(got_q8 === shown_q8(earlier_version), $sformatf(
              "table %0d state format %b before its commit, expected %b",
              table_id,
              got_q8,
              shown_q8(
                  earlier_version
              )
              ));
        check(got_valid == {c.pre_staged_valid[table_id], earlier_version.existed}, $sformatf(
              "table %0d state valid %b before its commit, expected %b",
              table_id,
              got_valid,
              {
                c.pre_staged_valid[table_id], earlier_version.existed
              }
              ));
        evidence(c, 1'b0, cycle, "table state");
      end else if (int'(got_gen) == later_version.gen) begin
        check(got_q8 === shown_q8(later_version), $sformatf(
              "table %0d state format %b after its commit, expected %b",
              table_id,
              got_q8,
              shown_q8(
                  later_version
              )
              ));
        check(got_valid == {c.post_staged_valid[table_id], later_version.existed}, $sformatf(
              "table %0d state valid %b after its commit, expected %b",
              table_id,
              got_valid,
              {
                c.post_staged_valid[table_id], later_version.existed
              }
              ));
        evidence(c, 1'b1, cycle, "table state");
      end else begin
        fail($sformatf(
             "table %0d state generation %0d, expected %0d or %0d",
             table_id,
             got_gen,
             earlier_version.gen,
             later_version.gen
             ));
      end
    endfunction

    // Cycle by which the event of an old version must have entered the queue
    function int event_bound(tb_version v);
      tb_commit c;
      int unheld;
      c = commits[v.retired_by];
      unheld = v.unheld_cycle;
      if (unheld == Never) return Never;
      if (unheld == NoCycle || unheld <= c.old_max) return c.fall;
      if (unheld >= c.new_min) return unheld;
      return (c.fall > unheld) ? c.fall : unheld;
    endfunction

    // Event leaving the queue
    function void take_event(ion_event_t head);
      tb_version v;
      int pushed;
      tb_commit c;
      if (push_cycles.size() == 0) begin
        fail("event popped with no push seen");
        pushed = cycle;
      end else begin
        pushed = push_cycles.pop_front();
      end
      v = version_of(int'(head.table_id), int'(head.gen));
      if (v == null) begin
        fail($sformatf(
             "event for table %0d generation %0d, a version that was never created",
             head.table_id,
             head.gen
             ));
        return;
      end
      checks++;
      if (!v.existed) begin
        fail($sformatf(
             "event for table %0d generation %0d, a version that never existed",
             head.table_id,
             head.gen
             ));
      end
      v.events++;
      events_popped++;
      v.push_seen = pushed;
      if (v.events > 1) begin
        fail($sformatf("second event for table %0d generation %0d", head.table_id, head.gen));
      end
      if (v.retired_by < 0) begin
        fail($sformatf(
             "event for table %0d generation %0d, which is still active", head.table_id, head.gen));
        return;
      end
      c = commits[v.retired_by];
      evidence(c, 1'b1, pushed, "event");
      if (v.holders != '0) begin
        fail($sformatf(
             "event for table %0d generation %0d while slots %b hold it",
             head.table_id,
             head.gen,
             v.holders
             ));
      end
      if (v.last_drop != NoCycle && pushed <= v.last_drop) begin
        fail($sformatf(
             "event for table %0d generation %0d entered in cycle %0d, before its last drop in cycle %0d",
             head.table_id,
             head.gen,
             pushed - 1,
             v.last_drop
             ));
      end
      if (pushed > event_bound(v)) begin
        fail($sformatf(
             "event for table %0d generation %0d entered the queue in cycle %0d, later than cycle %0d",
             head.table_id,
             head.gen,
             pushed,
             event_bound(
                 v
             )
             ));
      end
    endfunction

    // Sample the outputs that hold from the last clock edge
    task automatic observe();
      int count;
      int pushes;
      count = int'(vif.event_count);
      count_at[cycle] = count;
      pending_at[cycle] = vif.commit_pending;

      // Queue level and pushes
      check(count <= EventDepth, $sformatf("event count %0d", count));
      check(vif.event_valid == (count != 0), "event valid disagrees with the count");
      pushes = count - last_count + ((last_pop && last_valid) ? 1 : 0);
      if (pushes == 1) begin
        push_cycles.push_back(cycle);
      end else if (pushes != 0) begin
        fail($sformatf("event count went from %0d to %0d", last_count, count));
      end
      if (last_valid && !last_pop && vif.event_valid) begin
        check(vif.event_head == last_head, "event head changed with no pop");
      end
      last_count = count;

      // Pending commit
      if (current != null && current.fall == Never && last_pending && !vif.commit_pending) begin
        current.fall = cycle;
        evidence(current, 1'b1, cycle, "pending fall");
      end
      if (current != null && current.fall == Never && cycle > current.request) begin
        if (!vif.commit_pending) begin
          fail($sformatf("commit %0d not pending in cycle %0d after its request", current.id, cycle
               ));
          current.fall = cycle;
        end
      end
      if (vif.commit_pending && (current == null || current.fall != Never)) begin
        fail("commit pending with none requested");
      end
      last_pending = vif.commit_pending;

      // Lookup responses
      if (vif.lookup_rsp_valid) begin
        if (lookups.size() == 0) begin
          fail("lookup response with no lookup");
        end else begin
          take_response(lookups.pop_front(), vif.lookup_gen, vif.lookup_desc);
        end
      end
      if (lookups.size() > 0 && cycle - lookups[0].fire > MaxLookupLatency) begin
        fail("lookup response missing");
        void'(lookups.pop_front());
      end

      // Table state
      observe_table(int'(vif.tbl_sel), vif.tbl_gen, vif.tbl_valid, vif.tbl_q8);

      // Slots
      for (int s = 0; s < NumJobs; s++) begin
        case (slot_state[s])
          SlotIdle: check(!vif.slot_held[s], $sformatf("slot %0d held while idle", s));
          SlotRunning:
          check(vif.slot_held[s] == (slot_version[s] != null), $sformatf(
                "slot %0d held %0d, expected %0d", s, vif.slot_held[s], slot_version[s] != null));
          SlotDropping: begin
            if (vif.slot_held[s] && slot_version[s] != null &&
                cycle - slot_version[s].last_drop == 8) begin
              drops_waited++;
            end
            if (!vif.slot_held[s]) begin
              tb_version v;
              v = slot_version[s];
              if (v != null) begin
                v.slots_high[s] = 1'b0;
                if (v.slots_high == '0 && v.holders == '0) v.unheld_cycle = cycle;
              end
              slot_version[s] = null;
              slot_state[s]   = SlotIdle;
            end
          end
          default: ;
        endcase
      end
    endtask

    // Random descriptor
    function ion_tbl_desc_t random_desc();
      ion_tbl_desc_t d;
      d.reserved = 22'($urandom);
      d.q8 = 1'($urandom);
      d.valid = ($urandom_range(99) < knobs.valid_rate);
      d.dim = 9'($urandom);
      d.stride = 20'($urandom);
      d.rows = $urandom;
      d.base = {16'($urandom), 32'($urandom)};
      return d;
    endfunction

    function int random_table();
      return $urandom_range(knobs.tables - 1);
    endfunction

    // Drive the inputs of this cycle
    task automatic drive();
      int free[$];
      vif.stage_valid  <= 1'b0;
      vif.commit_valid <= 1'b0;
      vif.event_pop    <= 1'b0;
      vif.drop_valid   <= 1'b0;

      // Staging write
      if (force_stage || (!quiet && $urandom_range(99) < knobs.stage_rate)) begin
        ion_stage_t st;
        if (force_stage) begin
          st = forced_stage;
        end else begin
          st.table_id = TableWidth'(random_table());
          st.desc = random_desc();
        end
        vif.stage_valid <= 1'b1;
        vif.stage <= st;
        force_stage = 1'b0;
      end

      // Commit request
      if (force_commit || (!quiet && $urandom_range(
              99
          ) < knobs.commit_rate && (!vif.commit_pending || $urandom_range(
              99
          ) < knobs.refused_commit_rate))) begin
        bit [NumTables-1:0] mask;
        if (force_commit) begin
          mask = forced_mask;
        end else begin
          mask = '0;
          for (int i = 0; i < knobs.mask_bits; i++) mask[random_table()] = 1'b1;
        end
        vif.commit_valid <= 1'b1;
        vif.commit_mask  <= mask;
        force_commit = 1'b0;
      end

      // Event pop
      if (!no_pop && $urandom_range(99) < knobs.pop_rate) vif.event_pop <= 1'b1;

      // Admission lookup, held until taken
      if (!lookup_pending && !no_lookup && $urandom_range(99) < knobs.lookup_rate) begin
        for (int s = 0; s < NumJobs; s++) begin
          if (slot_state[s] == SlotIdle && !vif.slot_held[s]) free.push_back(s);
        end
        if (free.size() > 0) begin
          lookup_request.slot = free[$urandom_range(free.size()-1)];
          lookup_request.table_id = pick_lookup_table();
          lookup_request.hold = ($urandom_range(99) < knobs.hold_rate);
          lookup_pending = 1'b1;
          slot_state[lookup_request.slot] = SlotLooking;
        end
      end
      vif.lookup_valid <= lookup_pending;
      vif.lookup_table <= TableWidth'(lookup_request.table_id);
      vif.lookup_slot  <= JobWidth'(lookup_request.slot);
      vif.lookup_hold  <= lookup_request.hold;

      // Drop of a finished job, or of an idle slot
      if (force_drop) begin
        drop(forced_drop_slot);
        force_drop = 1'b0;
      end else if (!no_drop) begin
        int running[$];
        for (int s = 0; s < NumJobs; s++) begin
          if (slot_state[s] == SlotRunning) running.push_back(s);
        end
        if (running.size() > 0 && $urandom_range(99) < knobs.drop_rate) begin
          drop(running[$urandom_range(running.size()-1)]);
        end else if ($urandom_range(99) < knobs.idle_drop_rate) begin
          int idle[$];
          for (int s = 0; s < NumJobs; s++) begin
            if (slot_state[s] == SlotIdle && !vif.slot_held[s] &&
                !(lookup_pending && lookup_request.slot == s)) begin
              idle.push_back(s);
            end
          end
          if (idle.size() > 0) vif.drop_slot <= JobWidth'(idle[$urandom_range(idle.size()-1)]);
          if (idle.size() > 0) vif.drop_valid <= 1'b1;
        end
      end

      // Table state select, watching a table of an unresolved commit
      if (forced_sel >= 0) begin
        vif.tbl_sel <= TableWidth'(forced_sel);
      end else if (current != null && current.new_min == Never && current.mask != '0) begin
        int watched[$];
        for (int t = 0; t < NumTables; t++) if (current.mask[t]) watched.push_back(t);
        vif.tbl_sel <= TableWidth'(watched[$urandom_range(watched.size()-1)]);
      end else begin
        vif.tbl_sel <= TableWidth'(random_table());
      end
    endtask

    function int pick_lookup_table();
      if (current != null && current.new_min == Never && current.mask != '0 && $urandom_range(
              1
          ) == 1) begin
        int watched[$];
        for (int t = 0; t < NumTables; t++) if (current.mask[t]) watched.push_back(t);
        return watched[$urandom_range(watched.size()-1)];
      end
      return random_table();
    endfunction

    // Drop the hold of a running job this cycle
    task automatic drop(int s);
      vif.drop_valid <= 1'b1;
      vif.drop_slot  <= JobWidth'(s);
      slot_state[s] = SlotDropping;
      if (slot_version[s] != null) begin
        slot_version[s].holders[s] = 1'b0;
        slot_version[s].last_drop  = cycle;
      end
    endtask

    // Apply the transfers of this cycle to the model
    task automatic settle();
      expect_stage_refused = 1'b0;
      stage_taken = 1'b0;
      commit_taken = 1'b0;

      // Staging write, before a commit of the same cycle
      if (vif.stage_valid) begin
        int t;
        bit expect_refused;
        t = int'(vif.stage.table_id);
        expect_refused = vif.commit_pending && current != null && current.fall == Never &&
            current.mask[t];
        check(vif.stage_refused == expect_refused, $sformatf(
              "staging write to table %0d refused %0d, expected %0d",
              t,
              vif.stage_refused,
              expect_refused
              ));
        expect_stage_refused = expect_refused;
        if (expect_refused) stage_refusals++;
        if (!expect_refused) begin
          slot_desc[t][!active[t]] = vif.stage.desc;
          slot_valid[t][!active[t]] = vif.stage.desc.valid;
          stage_taken = 1'b1;
        end
      end else begin
        check(!vif.stage_refused, "staging refusal with no staging write");
      end

      // Commit request
      if (vif.commit_valid) begin
        check(vif.commit_refused == vif.commit_pending, $sformatf(
              "commit refused %0d with pending %0d", vif.commit_refused, vif.commit_pending));
        if (!vif.commit_pending) begin
          apply_request(vif.commit_mask);
          commit_taken = 1'b1;
        end else begin
          commit_refusals++;
        end
      end else begin
        check(!vif.commit_refused, "commit refusal with no commit");
      end

      // Lookup handshake
      if (vif.lookup_valid && vif.lookup_ready) begin
        tb_lookup_t l;
        l = lookup_request;
        l.fire = cycle;
        lookups.push_back(l);
        lookup_pending = 1'b0;
        lookup_wait = 0;
      end else if (vif.lookup_valid) begin
        lookup_wait++;
        if (lookup_wait == 64) fail("lookup not taken for 64 cycles");
      end

      // Event pop
      last_pop   = vif.event_pop;
      last_valid = vif.event_valid;
      last_head  = vif.event_head;
      if (vif.event_pop && vif.event_valid) take_event(vif.event_head);
    endtask

    // Accepted commit request: the model moves to the post-commit state at once and keeps the
    // pre-commit state in the record until evidence shows the apply cycle
    function void apply_request(bit [NumTables-1:0] mask);
      tb_commit c;
      c = new(commits.size(), cycle, mask);
      for (int t = 0; t < NumTables; t++) begin
        if (mask[t]) begin
          tb_version old_version, new_version;
          int staged;
          staged = int'(!active[t]);
          old_version = active_version(t);
          new_version = new(t, (gen[t] + 1) % 65536, slot_valid[t][staged], slot_desc[t][staged]);
          versions[key(t, new_version.gen)] = new_version;
          old_version.retired_by = c.id;
          if (old_version.existed) c.need++;
          c.old_version[t] = old_version;
          c.new_version[t] = new_version;
          c.pre_staged_valid[t] = slot_valid[t][staged];
          // A commit frees the old active slot
          c.post_staged_valid[t] = 1'b0;
          slot_valid[t][active[t]] = 1'b0;
          active[t] = !active[t];
          gen[t] = new_version.gen;
          table_commits[t].push_back(c);
        end
      end
      commits.push_back(c);
      current = c;
    endfunction

    // One clock cycle
    task automatic step();
      if (!skip_negedge) @(negedge vif.clk);
      skip_negedge = 1'b0;
      observe();
      drive();
      #1;
      settle();
      @(posedge vif.clk);
      cycle++;
    endtask

    task automatic run(int cycles);
      for (int i = 0; i < cycles; i++) step();
    endtask

    // Stage and commit from directed tests
    task automatic stage(int table_id, ion_tbl_desc_t desc);
      forced_stage.table_id = TableWidth'(table_id);
      forced_stage.desc = desc;
      force_stage = 1'b1;
      step();
    endtask

    task automatic commit(bit [NumTables-1:0] mask);
      forced_mask  = mask;
      force_commit = 1'b1;
      step();
    endtask

    task automatic wait_commit_done(int limit);
      int waited;
      waited = 0;
      while ((vif.commit_pending || (current != null && current.fall == Never)) && waited < limit) begin
        step();
        waited++;
      end
      if (waited >= limit) fail("commit still pending");
    endtask

    // Release everything and check that every old version raised exactly one event
    task automatic drain_and_check(int limit);
      int waited;
      bit busy;
      quiet = 1'b1;
      no_lookup = 1'b1;
      no_drop = 1'b1;
      no_pop = 1'b1;
      for (int i = 0; i < 8; i++) step();
      for (int s = 0; s < NumJobs; s++) begin
        if (slot_state[s] == SlotRunning) begin
          forced_drop_slot = s;
          force_drop = 1'b1;
          step();
        end
      end
      no_pop = 1'b0;
      knobs.pop_rate = 100;
      waited = 0;
      do begin
        step();
        waited++;
        busy = vif.event_valid || vif.commit_pending || (vif.slot_held != '0) || lookups.size() > 0;
        for (int s = 0; s < NumJobs; s++) if (slot_state[s] != SlotIdle) busy = 1'b1;
      end while (busy && waited < limit);
      if (busy) fail("the design did not settle");
      for (int i = 0; i < 4; i++) step();
      foreach (versions[k]) begin
        tb_version v;
        v = versions[k];
        if (v.existed && v.retired_by >= 0 && commits[v.retired_by].fall != Never) begin
          check(v.events == 1, $sformatf(
                "table %0d generation %0d retired with %0d events", v.table_id, v.gen, v.events));
        end else begin
          check(v.events == 0, $sformatf(
                "table %0d generation %0d (existed %0d, active %0d) raised %0d events",
                v.table_id,
                v.gen,
                v.existed,
                v.retired_by < 0,
                v.events
                ));
        end
      end
      quiet = 1'b0;
      no_lookup = 1'b0;
      no_drop = 1'b0;
    endtask
  endclass
endpackage

module tb_vermgr;
  import ion_pkg::*;
  import tb_vermgr_pkg::*;

  logic clk;
  int   passed;
  int   failed;

  tb_vermgr_if vif (.clk(clk));

  ion_vermgr #(
      .Cfg(TbCfg)
  ) u_dut (
      .clk               (clk),
      .rst_n             (vif.rst_n),
      .stage_valid_i     (vif.stage_valid),
      .stage_i           (vif.stage),
      .stage_refused_o   (vif.stage_refused),
      .commit_valid_i    (vif.commit_valid),
      .commit_mask_i     (vif.commit_mask),
      .commit_refused_o  (vif.commit_refused),
      .commit_pending_o  (vif.commit_pending),
      .tbl_sel_i         (vif.tbl_sel),
      .tbl_gen_o         (vif.tbl_gen),
      .tbl_valid_o       (vif.tbl_valid),
      .tbl_q8_o          (vif.tbl_q8),
      .event_valid_o     (vif.event_valid),
      .event_o           (vif.event_head),
      .event_count_o     (vif.event_count),
      .event_pop_i       (vif.event_pop),
      .lookup_valid_i    (vif.lookup_valid),
      .lookup_ready_o    (vif.lookup_ready),
      .lookup_table_i    (vif.lookup_table),
      .lookup_slot_i     (vif.lookup_slot),
      .lookup_hold_i     (vif.lookup_hold),
      .lookup_rsp_valid_o(vif.lookup_rsp_valid),
      .lookup_desc_o     (vif.lookup_desc),
      .lookup_gen_o      (vif.lookup_gen),
      .drop_valid_i      (vif.drop_valid),
      .drop_slot_i       (vif.drop_slot),
      .slot_held_o       (vif.slot_held)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_env env;

  // Reset the design and the model
  task automatic do_reset(int cycles);
    @(negedge clk);
    vif.rst_n = 1'b0;
    vif.stage_valid = 1'b0;
    vif.commit_valid = 1'b0;
    vif.event_pop = 1'b0;
    vif.lookup_valid = 1'b0;
    vif.drop_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    env.reset_model();
    vif.rst_n = 1'b1;
    env.skip_negedge = 1'b1;
  endtask

  // Run one named test and count it
  task automatic finish_test(string name, int errors_before);
    $display("[tb_vermgr] %s: %0d events, %0d staging and %0d commit refusals, %0d drops waited",
             name, env.events_popped, env.stage_refusals, env.commit_refusals, env.drops_waited);
    env.events_popped = 0;
    env.stage_refusals = 0;
    env.commit_refusals = 0;
    env.drops_waited = 0;
    if (env.errors == errors_before) begin
      passed++;
      $display("[tb_vermgr] %s: passed (%0d checks so far)", name, env.checks);
    end else begin
      failed++;
      $display("[tb_vermgr] %s: FAILED, %0d errors", name, env.errors - errors_before);
    end
  endtask

  function automatic ion_tbl_desc_t valid_desc();
    ion_tbl_desc_t d;
    d = env.random_desc();
    d.valid = 1'b1;
    return d;
  endfunction

  // Set every masked table to a valid staged descriptor and commit it
  task automatic load_tables(bit [NumTables-1:0] mask);
    for (int t = 0; t < NumTables; t++) if (mask[t]) env.stage(t, valid_desc());
    env.commit(mask);
    env.wait_commit_done(2000);
  endtask

  // Hold table versions in slots through lookups, one per cycle
  task automatic hold_table(int table_id, int slot);
    env.lookup_request.slot = slot;
    env.lookup_request.table_id = table_id;
    env.lookup_request.hold = 1'b1;
    env.lookup_pending = 1'b1;
    env.slot_state[slot] = SlotLooking;
    for (int waited = 0; env.lookup_pending || env.slot_state[slot] == SlotLooking; waited++) begin
      if (waited == 100) begin
        env.fail($sformatf("lookup of table %0d into slot %0d not answered", table_id, slot));
        break;
      end
      env.step();
    end
  endtask

  task automatic directed_mode();
    env.quiet = 1'b1;
    env.no_lookup = 1'b1;
    env.no_drop = 1'b1;
    env.knobs.pop_rate = 0;
  endtask

  // First commit after reset for one table
  task automatic test_first_commit_one();
    int errors_before;
    errors_before = env.errors;
    do_reset(3);
    directed_mode();
    env.commit('0);
    env.wait_commit_done(100);
    env.stage(5, valid_desc());
    env.commit(64'd1 << 5);
    env.wait_commit_done(100);
    env.run(50);
    env.check(int'(vif.event_count) == 0, "event after the first commit of table 5");
    hold_table(5, 0);
    env.check(env.slot_version[0] != null && env.slot_version[0].gen == 1,
              "job on table 5 does not hold generation 1");
    env.drain_and_check(2000);
    finish_test("first commit of one table", errors_before);
  endtask

  // First commit after reset for all 64 tables at once
  task automatic test_first_commit_all();
    int errors_before;
    errors_before = env.errors;
    do_reset(3);
    directed_mode();
    load_tables('1);
    env.run(80);
    env.check(int'(vif.event_count) == 0, "event after the first commit of every table");
    for (int t = 0; t < NumTables; t += 9) hold_table(t, t % NumJobs);
    env.drain_and_check(2000);
    finish_test("first commit of all tables", errors_before);
  endtask

  // Commit and lookup in the same cycle, at every offset
  task automatic test_commit_meets_lookup();
    int errors_before;
    errors_before = env.errors;
    do_reset(3);
    directed_mode();
    load_tables(64'hF);
    env.knobs.tables = 4;
    env.knobs.lookup_rate = 100;
    env.knobs.hold_rate = 100;
    env.knobs.drop_rate = 30;
    env.knobs.pop_rate = 100;
    env.no_lookup = 1'b0;
    env.no_drop = 1'b0;
    for (int round = 0; round < 40; round++) begin
      for (int t = 0; t < 4; t++) begin
        ion_tbl_desc_t d;
        d = valid_desc();
        if (round % 5 == 4 && t == 1) d.valid = 1'b0;
        env.stage(t, d);
      end
      env.run(round % 7);
      env.commit(64'hF);
      env.wait_commit_done(500);
      env.run(5);
    end
    env.knobs = new();
    env.drain_and_check(4000);
    finish_test("commit and lookup in the same cycle", errors_before);
  endtask

  // Fill the event queue: commits wait, the last drop keeps its slot, nothing is lost
  task automatic test_queue_full();
    int errors_before;
    int held_cycles;
    errors_before = env.errors;
    do_reset(3);
    directed_mode();
    load_tables('1);
    hold_table(0, 0);
    hold_table(1, 1);
    for (int t = 0; t < NumTables; t++) env.stage(t, valid_desc());
    env.commit('1);
    env.wait_commit_done(2000);
    env.run(10);
    env.check(int'(vif.event_count) == 62, $sformatf(
              "%0d events after retiring 62 unheld tables", vif.event_count));
    env.stage(2, valid_desc());
    env.stage(3, valid_desc());
    env.commit(64'hC);
    env.wait_commit_done(200);
    env.run(10);
    env.check(int'(vif.event_count) == EventDepth, "event queue not full");

    // A commit that needs room waits
    env.stage(4, valid_desc());
    env.commit(64'h10);
    env.run(100);
    env.check(vif.commit_pending, "commit applied with the event queue full");

    // Staging is refused for the pending table and taken for another
    env.forced_stage.table_id = 4;
    env.forced_stage.desc = valid_desc();
    env.force_stage = 1'b1;
    env.step();
    env.check(env.expect_stage_refused && !env.stage_taken, "staging write to table 4 not refused");
    env.stage(5, valid_desc());
    env.check(env.stage_taken, "staging write to table 5 not taken");

    // The last holder of an old version keeps its slot
    env.forced_drop_slot = 0;
    env.force_drop = 1'b1;
    env.step();
    held_cycles = 0;
    for (int i = 0; i < 200; i++) begin
      env.step();
      if (vif.slot_held[0]) held_cycles++;
    end
    env.check(held_cycles == 200, "slot 0 released with the event queue full");
    env.check(vif.commit_pending, "commit applied with the event queue full");

    // Room appears one entry at a time
    for (int i = 0; i < 3; i++) begin
      env.no_pop = 1'b0;
      env.knobs.pop_rate = 100;
      env.step();
      env.knobs.pop_rate = 0;
      env.run(20);
    end
    env.check(!vif.commit_pending && !vif.slot_held[0],
              "commit or drop still waiting after room appeared");
    env.drain_and_check(4000);
    finish_test("event queue full", errors_before);
  endtask

  // Staging write while its table's commit is pending
  task automatic test_stage_refused();
    int errors_before;
    ion_tbl_desc_t first;
    errors_before = env.errors;
    do_reset(3);
    directed_mode();
    load_tables(64'h3);
    first = valid_desc();
    env.stage(0, first);
    env.commit(64'h1);
    for (int i = 0; i < 6; i++) begin
      env.forced_stage.table_id = 0;
      env.forced_stage.desc = valid_desc();
      env.force_stage = 1'b1;
      env.step();
      if (vif.commit_pending)
        env.check(env.expect_stage_refused, "staging write taken while pending");
    end
    env.wait_commit_done(100);
    hold_table(0, 2);
    env.check(env.slot_version[2] != null && env.slot_version[2].desc == first,
              "commit did not activate the descriptor staged before it");
    env.drain_and_check(2000);
    finish_test("staging refused while pending", errors_before);
  endtask

  // Counterexample of the freed old slot: a third commit without staging must not bring back a
  // retired descriptor
  task automatic test_free_on_commit();
    int errors_before;
    before_test(errors_before);
    env.knobs.pop_rate = 100;
    env.no_pop = 1'b0;
    env.stage(1, valid_desc());
    env.commit(64'h2);
    env.wait_commit_done(100);
    env.commit(64'h2);
    env.wait_commit_done(100);
    env.commit(64'h2);
    env.wait_commit_done(100);
    env.run(4);
    hold_table(1, 0);
    env.check(env.last_response_gen == 3 && !env.last_response_valid && !vif.slot_held[0],
              $sformatf(
              "lookup of removed table 1 gave generation %0d valid %0d, slot held %0d",
              env.last_response_gen,
              env.last_response_valid,
              vif.slot_held[0]
              ));
    env.drain_and_check(2000);
    env.check(env.version_of(1, 1).events == 1, "generation 1 of table 1 did not retire once");
    finish_test("counterexample: old slot freed on commit", errors_before);
  endtask

  // Counterexample of reserved room: a hold released while a commit's events are reserved must not
  // take their entries
  task automatic test_reserved_room();
    for (int offset = 0; offset <= 10; offset++) begin
      int errors_before;
      before_test(errors_before);
      load_tables('1);
      hold_table(0, 0);
      hold_table(1, 1);
      for (int t = 0; t < NumTables; t++) env.stage(t, valid_desc());
      env.commit('1);
      env.wait_commit_done(2000);
      env.run(4);
      env.stage(2, valid_desc());
      env.stage(3, valid_desc());
      if (offset == 0) begin
        env.forced_drop_slot = 1;
        env.force_drop = 1'b1;
      end
      env.commit(64'hC);
      if (offset > 0) begin
        env.run(offset - 1);
        env.forced_drop_slot = 1;
        env.force_drop = 1'b1;
        env.step();
      end
      // Either the drop took the room first and the commit waits, or the commit reserved it
      env.run(60);
      env.check(
          (int'(vif.event_count) == EventDepth && vif.slot_held[1]) ||
                (int'(vif.event_count) == EventDepth - 1 && !vif.slot_held[1] && vif.commit_pending),
          $sformatf(
          "drop at offset %0d: %0d events, slot 1 held %0d, commit pending %0d",
          offset,
          vif.event_count,
          vif.slot_held[1],
          vif.commit_pending
          ));
      env.drain_and_check(4000);
      finish_test($sformatf("counterexample: reserved room, drop %0d cycles after commit", offset),
                  errors_before);
    end
  endtask

  // Counterexample of a commit and a drop in one cycle: the old version must still retire
  task automatic test_commit_apart_from_drop();
    int errors_before;
    before_test(errors_before);
    load_tables(64'h2);
    env.knobs.pop_rate = 100;
    env.no_pop = 1'b0;
    for (int offset = 0; offset <= 12; offset++) begin
      hold_table(1, 0);
      env.stage(1, valid_desc());
      if (offset == 0) begin
        env.forced_drop_slot = 0;
        env.force_drop = 1'b1;
      end
      env.commit(64'h2);
      if (offset > 0) begin
        env.run(offset - 1);
        env.forced_drop_slot = 0;
        env.force_drop = 1'b1;
        env.step();
      end
      env.wait_commit_done(200);
      env.run(20);
      env.check(env.version_of(1, offset + 1).events == 1, $sformatf(
                "generation %0d of table 1, dropped %0d cycles after its commit, raised %0d events",
                offset + 1,
                offset,
                env.version_of(
                    1, offset + 1
                ).events
                ));
    end
    env.drain_and_check(2000);
    finish_test("counterexample: commit apart from drop", errors_before);
  endtask

  // Counterexample of generation reuse: the host skips a generation that is still outstanding, and
  // the 16-bit generation wraps
  task automatic test_generation_wrap();
    int errors_before;
    before_test(errors_before);
    env.knobs.pop_rate = 100;
    env.no_pop = 1'b0;
    load_tables(64'h2);
    hold_table(1, 0);
    for (int n = 2; n <= 65536; n++) begin
      if (n % 2 == 0) env.stage(1, valid_desc());
      env.commit(64'h2);
      env.wait_commit_done(100);
      if (n % 16384 == 0) begin
        $display("[tb_vermgr] generation wrap: table 1 at generation %0d, %0d events", env.gen[1],
                 env.events_popped);
      end
    end
    env.check(env.gen[1] == 0 && vif.slot_held[0], "generation did not wrap with the hold kept");
    env.forced_drop_slot = 0;
    env.force_drop = 1'b1;
    env.step();
    env.run(20);
    env.check(env.version_of(1, 1).events == 1, "held generation 1 did not retire after the wrap");
    env.stage(1, valid_desc());
    env.commit(64'h2);
    env.wait_commit_done(100);
    env.stage(1, valid_desc());
    env.commit(64'h2);
    env.wait_commit_done(100);
    env.run(20);
    env.check(env.version_of(1, 1).events == 1, "second generation 1 of table 1 did not retire");
    env.drain_and_check(2000);
    finish_test("counterexample: generation wrap", errors_before);
  endtask

  // Table format through staging, commit and lookup, and a held version across a format change
  task automatic test_format();
    ion_tbl_desc_t q8_desc;
    ion_tbl_desc_t bf16_desc;
    ion_tbl_desc_t gone_desc;
    int errors_before;
    before_test(errors_before);
    env.knobs.pop_rate = 100;
    env.no_pop = 1'b0;
    q8_desc = valid_desc();
    q8_desc.q8 = 1'b1;
    bf16_desc = valid_desc();
    bf16_desc.q8 = 1'b0;
    gone_desc = valid_desc();
    gone_desc.q8 = 1'b1;
    gone_desc.valid = 1'b0;

    // A Q8 version, looked up and held
    env.stage(7, q8_desc);
    env.commit(64'h80);
    env.wait_commit_done(100);
    env.forced_sel = 7;
    env.run(2);
    env.check(vif.tbl_q8 === BuildQ, $sformatf(
              "table 7 shows format %b after a Q8 commit", vif.tbl_q8));
    hold_table(7, 3);
    env.check(env.last_response_valid && env.last_response_q8 === BuildQ, $sformatf(
              "lookup of Q8 table 7 gave valid %b format %b",
              env.last_response_valid,
              env.last_response_q8
              ));

    // The staged slot changes nothing that is active
    env.stage(7, bf16_desc);
    env.run(2);
    env.check(vif.tbl_q8 === BuildQ, "staging a bf16 descriptor changed the active format");

    // Back to bf16 while slot 3 still holds the Q8 version
    env.commit(64'h80);
    env.wait_commit_done(100);
    env.run(2);
    env.check(vif.tbl_q8 === 1'b0, "table 7 still shows Q8 after a bf16 commit");
    hold_table(7, 4);
    env.check(env.last_response_valid && env.last_response_q8 === 1'b0,
              "lookup after the bf16 commit gave Q8");
    env.check(
        env.slot_version[3] != null && env.slot_version[3].desc.q8 &&
                  env.slot_version[4] != null && !env.slot_version[4].desc.q8,
        "slots 3 and 4 do not hold the Q8 and bf16 versions");

    // An invalid descriptor with the format bit set shows bf16
    env.stage(7, gone_desc);
    env.commit(64'h80);
    env.wait_commit_done(100);
    env.run(2);
    env.check(vif.tbl_q8 === 1'b0 && vif.tbl_valid[0] === 1'b0,
              "removed table 7 shows Q8 or a valid descriptor");
    hold_table(7, 5);
    env.check(!env.last_response_valid, "lookup of removed table 7 gave a valid descriptor");

    // Q8 again from the slot that the removal freed
    env.stage(7, q8_desc);
    env.commit(64'h80);
    env.wait_commit_done(100);
    env.run(2);
    env.check(vif.tbl_q8 === BuildQ, "table 7 does not show Q8 after its second Q8 commit");
    env.drain_and_check(2000);
    finish_test("table format through staging, commit and lookup", errors_before);
  endtask

  task automatic before_test(output int errors_before);
    errors_before = env.errors;
    do_reset(3);
    directed_mode();
  endtask

  // Random streams against the model
  task automatic test_random(string name, int cycles, int tables, int pop_rate, int commit_rate,
                             int mask_bits, int resets);
    int errors_before;
    errors_before = env.errors;
    do_reset(3);
    env.quiet = 1'b0;
    env.no_lookup = 1'b0;
    env.no_drop = 1'b0;
    env.no_pop = 1'b0;
    env.knobs = new();
    env.knobs.tables = tables;
    env.knobs.pop_rate = pop_rate;
    env.knobs.commit_rate = commit_rate;
    env.knobs.mask_bits = mask_bits;
    for (int part = 0; part <= resets; part++) begin
      if (part > 0) begin
        // Reset in mid traffic, then traffic from the first cycle after it
        do_reset(2);
        env.knobs.lookup_rate = 100;
        env.knobs.stage_rate  = 100;
        env.step();
        env.knobs.lookup_rate = 60;
        env.knobs.stage_rate  = 10;
      end
      for (int i = 0; i < cycles / (resets + 1); i += 1000) begin
        env.run(1000);
        $display("[tb_vermgr] %s: cycle %0d, %0d commits, %0d events, %0d checks, %0d errors",
                 name, env.cycle, env.commits.size(), env.events_popped, env.checks,
                 env.errors - errors_before);
      end
    end
    env.drain_and_check(8000);
    env.knobs = new();
    finish_test(name, errors_before);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    vif.rst_n = 1'b0;
    vif.tbl_sel = '0;
    vif.commit_mask = '0;
    vif.stage = '0;
    vif.lookup_table = '0;
    vif.lookup_slot = '0;
    vif.lookup_hold = 1'b0;
    vif.drop_slot = '0;
    env = new(vif);

    test_first_commit_one();
    test_first_commit_all();
    test_commit_meets_lookup();
    test_queue_full();
    test_stage_refused();
    test_free_on_commit();
    test_reserved_room();
    test_commit_apart_from_drop();
    test_generation_wrap();
    test_format();
    test_random("random, 4 tables", 20000, 4, 50, 3, 2, 0);
    test_random("random, 64 tables", 20000, 64, 60, 2, 12, 0);
    test_random("random, slow pops", 20000, 8, 3, 5, 4, 0);
    test_random("random, resets in traffic", 12000, 6, 40, 4, 3, 3);

    $display("[tb_vermgr] build %s: %0d Q8 lookups and %0d Q8 table states seen",
             BuildQ ? "Q" : "S", env.q8_lookups, env.q8_states);
    if (BuildQ && (env.q8_lookups == 0 || env.q8_states == 0)) begin
      env.fail("no Q8 lookup or Q8 table state seen in build Q");
      failed++;
    end
    if (!BuildQ && (env.q8_lookups != 0 || env.q8_states != 0)) begin
      env.fail("Q8 format seen in build S");
      failed++;
    end
    $display("[tb_vermgr] %0d checks, %0d errors", env.checks, env.errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("[tb_vermgr] %0d tests failed", failed);
    $finish;
  end

  // Stop a run once its errors pass a small count
  localparam int ErrorLimit = 20;

  always @(posedge clk) begin
    if (env != null && env.errors > ErrorLimit) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "[tb_vermgr] stopping after %0d errors", env.errors);
    end
  end

  initial begin
    repeat (3000000) @(posedge clk);
    $error("[tb_vermgr] time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
