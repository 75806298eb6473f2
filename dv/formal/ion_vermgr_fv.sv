// Version manager proof

module ion_vermgr_fv
  import ion_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        stage_valid_i,
    input ion_stage_t                  stage_i,
    input logic                        commit_valid_i,
    input logic       [           3:0] commit_mask_i,
    input logic       [TableWidth-1:0] tbl_sel_i,
    input logic                        event_pop_i,
    input logic                        lookup_valid_i,
    input logic       [TableWidth-1:0] lookup_table_i,
    input logic       [  JobWidth-1:0] lookup_slot_i,
    input logic                        lookup_hold_i,
    input logic                        drop_valid_i,
    input logic       [  JobWidth-1:0] drop_slot_i,
    input logic       [TableWidth-1:0] watch_pick,
    input logic                        choose
);

  // Reduced build S sizes
  function automatic ion_cfg_t reduced();
    ion_cfg_t cfg;
    cfg             = IonCfgS;
    cfg.num_tables  = 4;
    cfg.num_jobs    = 4;
    cfg.event_depth = 4;
    return cfg;
  endfunction

  localparam ion_cfg_t Cfg = reduced();
  localparam int unsigned Tables = Cfg.num_tables;
  localparam int unsigned Jobs = Cfg.num_jobs;
  localparam int unsigned Depth = Cfg.event_depth;

  typedef logic [GenWidth-1:0] gen_t;

  logic                                stage_refused_o;
  logic                                commit_refused_o;
  logic                                commit_pending_o;
  logic          [       GenWidth-1:0] tbl_gen_o;
  logic          [                1:0] tbl_valid_o;
  logic                                event_valid_o;
  ion_event_t                          event_o;
  logic          [$clog2(Depth+1)-1:0] event_count_o;
  logic                                lookup_ready_o;
  logic                                lookup_rsp_valid_o;
  ion_tbl_desc_t                       lookup_desc_o;
  logic          [       GenWidth-1:0] lookup_gen_o;
  logic          [           Jobs-1:0] slot_held_o;

  ion_vermgr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_valid_i     (stage_valid_i),
      .stage_i           (stage_i),
      .stage_refused_o   (stage_refused_o),
      .commit_valid_i    (commit_valid_i),
      .commit_mask_i     (commit_mask_i),
      .commit_refused_o  (commit_refused_o),
      .commit_pending_o  (commit_pending_o),
      .tbl_sel_i         (tbl_sel_i),
      .tbl_gen_o         (tbl_gen_o),
      .tbl_valid_o       (tbl_valid_o),
      .event_valid_o     (event_valid_o),
      .event_o           (event_o),
      .event_count_o     (event_count_o),
      .event_pop_i       (event_pop_i),
      .lookup_valid_i    (lookup_valid_i),
      .lookup_ready_o    (lookup_ready_o),
      .lookup_table_i    (lookup_table_i),
      .lookup_slot_i     (lookup_slot_i),
      .lookup_hold_i     (lookup_hold_i),
      .lookup_rsp_valid_o(lookup_rsp_valid_o),
      .lookup_desc_o     (lookup_desc_o),
      .lookup_gen_o      (lookup_gen_o),
      .drop_valid_i      (drop_valid_i),
      .drop_slot_i       (drop_slot_i),
      .slot_held_o       (slot_held_o)
  );

  // Start from reset
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
    assume (rst_n != first_q);
  end

  // Admission looks up free slots, holds a lookup until it is taken, and drops a slot once
  logic                  lookup_wait_q;
  logic [TableWidth-1:0] lookup_table_q;
  logic [  JobWidth-1:0] lookup_slot_q;
  logic                  lookup_hold_q;
  logic                  lookup_fire;
  logic                  commit_take;
  logic                  event_push;

  assign lookup_fire = lookup_valid_i && lookup_ready_o;
  assign commit_take = commit_valid_i && !commit_pending_o;
  assign event_push  = u_dut.event_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_wait_q  <= 1'b0;
      lookup_table_q <= '0;
      lookup_slot_q  <= '0;
      lookup_hold_q  <= 1'b0;
    end else begin
      lookup_wait_q  <= lookup_valid_i && !lookup_ready_o;
      lookup_table_q <= lookup_table_i;
      lookup_slot_q  <= lookup_slot_i;
      lookup_hold_q  <= lookup_hold_i;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (32'(tbl_sel_i) < Tables);
      assume (32'(lookup_table_i) < Tables);
      assume (32'(lookup_slot_i) < Jobs);
      assume (32'(drop_slot_i) < Jobs);
      assume (32'(stage_i.table_id) < Tables);
      if (lookup_valid_i && lookup_hold_i) begin
        assume (!slot_held_o[lookup_slot_i]);
      end
      if (lookup_wait_q) begin
        assume (lookup_valid_i && lookup_table_i == lookup_table_q && lookup_slot_i == lookup_slot_q
                && lookup_hold_i == lookup_hold_q);
      end
      // The host never commits a table onto the generation of a version still held
      if (commit_take) begin
        for (int s = 0; s < Jobs; s++) begin
          if (u_dut.held_q[s] && commit_mask_i[u_dut.slot_table_q[s][1:0]]) begin
            assume (u_dut.slot_gen_q[s] != u_dut.gen_q[u_dut.slot_table_q[s]] + gen_t'(1));
          end
        end
      end
      if (drop_valid_i) begin
        assume (!u_dut.drop_pending_q[drop_slot_i]);
        assume (!(lookup_valid_i && lookup_slot_i == drop_slot_i));
      end
    end
  end

  // Mask of the pending commit as the host wrote it
  logic [Tables-1:0] host_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_mask_q <= '0;
    end else if (commit_take) begin
      host_mask_q <= commit_mask_i;
    end
  end

  // Directory state of the last cycle
  logic [    Tables-1:0] active_q;
  gen_t                  gen_q        [Tables];
  logic [    Tables-1:0] slot0_q;
  logic [    Tables-1:0] slot1_q;
  logic                  apply_q;
  logic [    Tables-1:0] apply_mask_q;
  logic [      Jobs-1:0] held_q;
  logic [TableWidth-1:0] slot_table_q [  Jobs];
  gen_t                  slot_gen_q   [  Jobs];
  logic                  rsp_due_q;
  logic [  JobWidth-1:0] rsp_slot_q;
  logic                  rsp_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= '0;
      slot0_q      <= '0;
      slot1_q      <= '0;
      apply_q      <= 1'b0;
      apply_mask_q <= '0;
      held_q       <= '0;
      rsp_due_q    <= 1'b0;
      rsp_slot_q   <= '0;
      rsp_hold_q   <= 1'b0;
      for (int t = 0; t < Tables; t++) begin
        gen_q[t] <= '0;
      end
      for (int s = 0; s < Jobs; s++) begin
        slot_table_q[s] <= '0;
        slot_gen_q[s]   <= '0;
      end
    end else begin
      active_q     <= u_dut.active_q;
      slot0_q      <= u_dut.slot0_valid_q;
      slot1_q      <= u_dut.slot1_valid_q;
      apply_q      <= u_dut.commit_apply;
      apply_mask_q <= u_dut.mask_q;
      held_q       <= u_dut.held_q;
      rsp_due_q    <= lookup_fire && lookup_hold_i;
      rsp_slot_q   <= lookup_slot_i;
      rsp_hold_q   <= lookup_hold_i;
      for (int t = 0; t < Tables; t++) begin
        gen_q[t] <= u_dut.gen_q[t];
      end
      for (int s = 0; s < Jobs; s++) begin
        slot_table_q[s] <= u_dut.slot_table_q[s];
        slot_gen_q[s]   <= u_dut.slot_gen_q[s];
      end
    end
  end

  // Watch one table, chosen by the solver in the first cycle
  logic [TableWidth-1:0] watch_q;
  logic [TableWidth-1:0] watch_table;

  assign watch_table = first_q ? watch_pick : watch_q;

  always @(posedge clk) begin
    watch_q <= watch_table;
  end

  // Follow one replaced version of the watched table, chosen by the solver at its commit
  logic            trk_q;
  gen_t            trk_gen_q;
  logic            trk_pushed_q;
  logic            trk_start;
  logic            trk_event;
  logic [Jobs-1:0] trk_holders;
  logic            trk_pending;

  assign trk_start = u_dut.commit_apply && u_dut.mask_q[watch_table] && u_dut.active_valid[watch_table]
      && choose && !trk_q;
  assign trk_event = event_push && (u_dut.event_in.table_id == watch_table)
      && (u_dut.event_in.gen == trk_gen_q);

  for (genvar s = 0; s < Jobs; s++) begin : gen_trk_holders
    assign trk_holders[s] = u_dut.held_q[s] && u_dut.old_q[s]
        && (u_dut.slot_table_q[s] == watch_table) && (u_dut.slot_gen_q[s] == trk_gen_q);
  end

  assign trk_pending = u_dut.retire_pending_q[watch_table]
      && (u_dut.gen_q[watch_table] - gen_t'(1) == trk_gen_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_q        <= 1'b0;
      trk_gen_q    <= '0;
      trk_pushed_q <= 1'b0;
    end else if (trk_start) begin
      trk_q        <= 1'b1;
      trk_gen_q    <= u_dut.gen_q[watch_table];
      trk_pushed_q <= 1'b0;
    end else begin
      if (trk_event) begin
        trk_pushed_q <= 1'b1;
      end

      // Stop once the generation count comes round to the followed version's number again
      if (u_dut.commit_apply && u_dut.mask_q[watch_table]
          && u_dut.gen_q[watch_table] + gen_t'(1) == trk_gen_q) begin
        trk_q <= 1'b0;
      end
    end
  end

`ifdef ION_FV_EVENTS
  // Invariants that carry the event proof
  localparam logic [2:0] StateSnap = 3'd4;
  localparam logic [2:0] StateTotal = 3'd5;
  localparam logic [2:0] StateApply = 3'd6;
  localparam logic [2:0] StateDrain = 3'd7;

  logic [Tables-1:0] pending_low;
  logic [Tables-1:0] snapshot;
  logic [       2:0] holding     [Tables];

  assign pending_low = u_dut.retire_pending_q & (~u_dut.retire_pending_q + Tables'(1));
  assign snapshot    = u_dut.mask_q & u_dut.active_valid & u_dut.unheld;

  always_comb begin
    for (int t = 0; t < Tables; t++) begin
      holding[t] = '0;
      for (int s = 0; s < Jobs; s++) begin
        if (u_dut.held_q[s] && !u_dut.old_q[s] && u_dut.slot_table_q[s] == TableWidth'(t)) begin
          holding[t] = holding[t] + 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (!first_q);
      assert (u_dut.u_events.fill <= 3'(Depth));
      assert (u_dut.u_events.write_pointer
              == u_dut.u_events.read_pointer + 2'(u_dut.u_events.fill));
      assert (32'(u_dut.event_count) + 32'(u_dut.reserved_q) <= Depth);
      assert (32'(u_dut.reserved_q) == $countones(u_dut.retire_pending_q));
      assert (u_dut.drain_onehot_q == pending_low);
      assert (32'(u_dut.drain_table) < Tables);
      assert (u_dut.drain_onehot_q == '0 || u_dut.drain_onehot_q[u_dut.drain_table]);
      assert ((u_dut.commit_state_q == StateDrain) == (u_dut.retire_pending_q != '0));
      if (u_dut.commit_state_q == StateTotal || u_dut.commit_state_q == StateApply) begin
        assert (u_dut.at_once_q == snapshot);
      end
      if (u_dut.commit_state_q == 3'd2) begin
        assert (32'(u_dut.group_count_q[0]) == $countones(u_dut.mask_q & u_dut.active_valid));
      end
      if (u_dut.commit_state_q >= 3'd3 && u_dut.commit_state_q <= StateTotal) begin
        assert (32'(u_dut.total_q) == $countones(u_dut.mask_q & u_dut.active_valid));
      end
      if (u_dut.commit_state_q == StateTotal) begin
        assert (32'(u_dut.group_count_q[0]) == $countones(u_dut.at_once_q));
        assert (u_dut.total_q >= 3'(u_dut.group_count_q[0]));
      end
      if (u_dut.commit_state_q >= StateSnap && u_dut.commit_state_q <= StateApply) begin
        assert (u_dut.free_room >= 4'(u_dut.total_q));
      end
      if (u_dut.commit_state_q == StateApply) begin
        assert (32'(u_dut.total_q) == $countones(u_dut.at_once_q));
        assert (u_dut.free_room >= 4'(u_dut.total_q));
      end
      assert ((u_dut.pick_onehot_q & (u_dut.pick_onehot_q - Jobs'(1))) == '0);
      if (u_dut.pick_valid_q) begin
        assert (u_dut.pick_onehot_q != '0);
      end
      for (int t = 0; t < Tables; t++) begin
        assert (u_dut.holders_q[t] == holding[t]);
      end
      for (int s = 0; s < Jobs; s++) begin
        if (u_dut.pick_valid_q && u_dut.pick_onehot_q[s]) begin
          assert (u_dut.pick_table_q == u_dut.slot_table_q[s]);
          assert (u_dut.pick_gen_q == u_dut.slot_gen_q[s]);
        end
        if (u_dut.drop_pending_q[s] || u_dut.old_q[s]) begin
          assert (u_dut.held_q[s]);
        end
        if (u_dut.held_q[s]) begin
          assert (32'(u_dut.slot_table_q[s]) < Tables);
          assert ((u_dut.slot_gen_q[s] == u_dut.gen_q[u_dut.slot_table_q[s]]) == !u_dut.old_q[s]);
          if (u_dut.commit_pending_o && u_dut.commit_state_q != StateDrain && u_dut.old_q[s]
              && u_dut.mask_q[u_dut.slot_table_q[s]]) begin
            assert (u_dut.slot_gen_q[s] != u_dut.gen_q[u_dut.slot_table_q[s]] + gen_t'(1));
          end
          if (u_dut.retire_pending_q[u_dut.slot_table_q[s]]) begin
            assert (u_dut.slot_gen_q[s] != u_dut.gen_q[u_dut.slot_table_q[s]] - gen_t'(1));
          end
        end
        if (trk_q && u_dut.held_q[s] && u_dut.slot_table_q[s] == watch_table
            && u_dut.slot_gen_q[s] == trk_gen_q) begin
          assert (u_dut.old_q[s]);
        end
      end
      if (trk_q) begin
        assert (trk_gen_q != u_dut.gen_q[watch_table]);
        assert (!(trk_pending && trk_holders != '0));
        if (trk_pushed_q) begin
          assert (!trk_pending && trk_holders == '0);
        end
      end
    end
  end
`endif

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      assume (32'(watch_table) < Tables);

`ifdef ION_FV_HOLD
      // Held slots keep their version until the hold is dropped
      for (int s = 0; s < Jobs; s++) begin
        if (held_q[s] && u_dut.held_q[s]) begin
          assert (u_dut.slot_table_q[s] == slot_table_q[s]);
          assert (u_dut.slot_gen_q[s] == slot_gen_q[s]);
        end
      end
      if (rsp_due_q && u_dut.held_q[rsp_slot_q]) begin
        assert (lookup_gen_o == u_dut.slot_gen_q[rsp_slot_q]);
        assert (lookup_desc_o.valid);
      end
`endif

`ifdef ION_FV_EVENTS
      // Events only for replaced versions that no job holds
      if (event_push) begin
        assert (u_dut.event_in.gen != u_dut.gen_q[u_dut.event_in.table_id]);
        for (int s = 0; s < Jobs; s++) begin
          if (!(u_dut.drop_done && u_dut.pick_onehot_q[s])) begin
            assert (!(u_dut.held_q[s] && u_dut.slot_table_q[s] == u_dut.event_in.table_id
                      && u_dut.slot_gen_q[s] == u_dut.event_in.gen));
          end
        end
      end

      // Each replaced version is pushed once, and until then it is pending or held
      if (trk_q) begin
        if (trk_event) begin
          assert (!trk_pushed_q);
        end
        if (!trk_pushed_q) begin
          assert (trk_pending || trk_holders != '0);
        end
      end
`endif

`ifdef ION_FV_COMMIT
      // A commit flips every table of its mask in one cycle and nothing else
      for (int t = 0; t < Tables; t++) begin
        if (apply_q && apply_mask_q[t]) begin
          assert (u_dut.active_q[t] != active_q[t]);
          assert (u_dut.gen_q[t] == gen_q[t] + gen_t'(1));
        end else begin
          assert (u_dut.active_q[t] == active_q[t]);
          assert (u_dut.gen_q[t] == gen_q[t]);
        end
      end
      if (commit_pending_o) begin
        assert (u_dut.mask_q == host_mask_q);
      end

      // Staging into a pending commit's tables is refused and changes nothing
      if (stage_valid_i) begin
        assert (stage_refused_o == (commit_pending_o && host_mask_q[stage_i.table_id]));
      end
`endif
`ifdef ION_FV_QUEUE
      // The event queue never overflows
      if (event_push) begin
        assert (u_dut.event_in_ready);
      end
      assert (32'(event_count_o) <= Depth);
`endif
    end
  end

  // Refused stages leave the directory as it was
  logic                  refused_q;
  logic [TableWidth-1:0] refused_table_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q       <= 1'b0;
      refused_table_q <= '0;
    end else begin
      refused_q       <= stage_valid_i && stage_refused_o;
      refused_table_q <= stage_i.table_id;
    end
  end

  always @(posedge clk) begin
`ifdef ION_FV_COMMIT
    if (rst_n && refused_q && !apply_q) begin
      assert (u_dut.slot0_valid_q[refused_table_q] == slot0_q[refused_table_q]);
      assert (u_dut.slot1_valid_q[refused_table_q] == slot1_q[refused_table_q]);
    end
`endif
  end

endmodule
