// Table directory and version manager

module ion_vermgr
  import ion_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          stage_valid_i,
    input  ion_stage_t                                    stage_i,
    output logic                                          stage_refused_o,
    input  logic                                          commit_valid_i,
    input  logic          [           Cfg.num_tables-1:0] commit_mask_i,
    output logic                                          commit_refused_o,
    output logic                                          commit_pending_o,
    input  logic          [               TableWidth-1:0] tbl_sel_i,
    output logic          [                 GenWidth-1:0] tbl_gen_o,
    output logic          [                          1:0] tbl_valid_o,
    output logic                                          tbl_q8_o,
    output logic                                          event_valid_o,
    output ion_event_t                                    event_o,
    output logic          [$clog2(Cfg.event_depth+1)-1:0] event_count_o,
    input  logic                                          event_pop_i,
    input  logic                                          lookup_valid_i,
    output logic                                          lookup_ready_o,
    input  logic          [               TableWidth-1:0] lookup_table_i,
    input  logic          [                 JobWidth-1:0] lookup_slot_i,
    input  logic                                          lookup_hold_i,
    output logic                                          lookup_rsp_valid_o,
    output ion_tbl_desc_t                                 lookup_desc_o,
    output logic          [                 GenWidth-1:0] lookup_gen_o,
    input  logic                                          drop_valid_i,
    input  logic          [                 JobWidth-1:0] drop_slot_i,
    output logic          [             Cfg.num_jobs-1:0] slot_held_o
);

  localparam int unsigned Tables = Cfg.num_tables;
  localparam int unsigned Jobs = Cfg.num_jobs;
  localparam int unsigned Depth = Cfg.event_depth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned RoomWidth = CountWidth + 1;
  localparam int unsigned HolderWidth = $clog2(Jobs + 1);
  localparam int unsigned DirDepth = 2 * Tables;
  localparam int unsigned DescWidth = $bits(ion_tbl_desc_t);
  localparam int unsigned GroupSize = (Tables < 8) ? Tables : 8;
  localparam int unsigned Groups = Tables / GroupSize;
  localparam int unsigned GroupCountWidth = $clog2(GroupSize + 1);
  localparam int unsigned TotalWidth = $clog2(Tables + 1);

  typedef logic [TableWidth-1:0] table_t;
  typedef logic [JobWidth-1:0] slot_t;
  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [RoomWidth-1:0] room_t;
  typedef logic [HolderWidth-1:0] holders_t;
  typedef logic [GroupCountWidth-1:0] group_count_t;
  typedef logic [TotalWidth-1:0] total_t;

  // Commit sequence
  // Count and Sum find the events that the commit may need, Wait holds until the queue has room
  // for them, and Snap to Apply keep lookups and drops out so that the at-once set, its count and
  // the apply all see the same holds.
  typedef enum logic [2:0] {
    CommitIdle  = 3'd0,
    CommitCount = 3'd1,
    CommitSum   = 3'd2,
    CommitWait  = 3'd3,
    CommitSnap  = 3'd4,
    CommitTotal = 3'd5,
    CommitApply = 3'd6,
    CommitDrain = 3'd7
  } commit_state_e;

  // Directory state per table
  logic          [  Tables-1:0] active_q;
  logic          [  Tables-1:0] slot0_valid_q;
  logic          [  Tables-1:0] slot1_valid_q;
  gen_t                         gen_q               [Tables];
  holders_t                     holders_q           [Tables];
  logic          [  Tables-1:0] active_valid;
  logic          [  Tables-1:0] unheld;

  // Holds per job slot
  logic          [    Jobs-1:0] held_q;
  logic          [    Jobs-1:0] old_q;
  table_t                       slot_table_q        [  Jobs];
  gen_t                         slot_gen_q          [  Jobs];
  logic          [    Jobs-1:0] drop_pending_q;

  // Commit
  commit_state_e                commit_state_q;
  logic          [  Tables-1:0] mask_q;
  logic          [  Tables-1:0] count_source;
  group_count_t                 group_count_q       [Groups];
  total_t                       total_q;
  total_t                       group_sum;
  logic          [  Tables-1:0] at_once_q;
  logic          [  Tables-1:0] retire_pending_q;
  count_t                       reserved_q;
  room_t                        free_room;
  logic                         room_ok;
  logic                         commit_go;
  logic                         commit_apply;
  logic                         frozen;

  // Staging and lookup
  logic                         stage_take;
  logic                         stage_slot;
  logic                         write_valid_q;
  logic          [TableWidth:0] write_address_q;
  ion_tbl_desc_t                write_data_q;
  logic                         lookup_fire;
  logic                         lookup_active;
  logic                         lookup_valid_bit;
  logic                         rsp_valid_q;
  logic                         rsp_desc_valid_q;
  gen_t                         rsp_gen_q;
  ion_tbl_desc_t                dir_read_data;

  // Drop pick and action
  logic          [    Jobs-1:0] drop_candidates;
  logic          [    Jobs-1:0] upper_candidates;
  logic                         upper_found;
  logic          [    Jobs-1:0] upper_above;
  logic          [    Jobs-1:0] wrap_above;
  logic          [    Jobs-1:0] upper_pick;
  logic          [    Jobs-1:0] wrap_pick;
  logic          [    Jobs-1:0] pick_above;
  table_t                       upper_table;
  table_t                       wrap_table;
  gen_t                         upper_gen;
  gen_t                         wrap_gen;
  logic          [    Jobs-1:0] pick;
  logic                         pick_found;
  table_t                       pick_table;
  gen_t                         pick_gen;
  logic                         pick_valid_q;
  logic          [    Jobs-1:0] pick_onehot_q;
  table_t                       pick_table_q;
  gen_t                         pick_gen_q;
  logic          [    Jobs-1:0] upper_mask_q;
  logic          [    Jobs-1:0] same_version;
  logic                         drop_try;
  logic                         drop_old;
  logic                         drop_needs_event;
  logic                         drop_done;
  logic                         drop_push;
  logic                         drop_release_active;

  // Event queue
  logic                         drain_push;
  logic          [  Tables-1:0] pending_next;
  logic          [  Tables-1:0] apply_onehot;
  logic          [  Tables-1:0] after_onehot;
  logic          [  Tables-1:0] next_onehot;
  logic          [  Tables-1:0] drain_onehot_q;
  table_t                       drain_table;
  gen_t                         drain_gen;
  logic                         event_push;
  ion_event_t                   event_in;
  logic                         event_in_ready;
  count_t                       event_count;

  // Read the active slot of every table
  for (genvar t = 0; t < Tables; t++) begin : gen_active_valid
    assign active_valid[t] = active_q[t] ? slot1_valid_q[t] : slot0_valid_q[t];
    assign unheld[t]       = (holders_q[t] == '0);
  end

  // Show the selected table
  always_comb begin
    tbl_gen_o = gen_q[tbl_sel_i];
    if (active_q[tbl_sel_i]) begin
      tbl_valid_o = {slot0_valid_q[tbl_sel_i], slot1_valid_q[tbl_sel_i]};
    end else begin
      tbl_valid_o = {slot1_valid_q[tbl_sel_i], slot0_valid_q[tbl_sel_i]};
    end
  end

  // Refuse requests that meet a pending commit
  assign commit_pending_o = (commit_state_q != CommitIdle);
  assign commit_refused_o = commit_valid_i && commit_pending_o;
  assign stage_refused_o  = stage_valid_i && commit_pending_o && mask_q[stage_i.table_id];
  assign stage_take       = stage_valid_i && !stage_refused_o;
  assign stage_slot       = !active_q[stage_i.table_id];

  // Write the directory a cycle later
  // The staged slot is never the one that a lookup reads, and a commit cannot activate it in the
  // next cycle because its table was not in a pending mask, so the late write is never seen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q   <= 1'b0;
      write_address_q <= '0;
      write_data_q    <= '0;
    end else begin
      write_valid_q <= stage_take;
      if (stage_take) begin
        write_address_q <= {stage_i.table_id, stage_slot};
        write_data_q    <= stage_i.desc;
      end
    end
  end

  // Compare the free room with the events that the commit needs
  assign free_room = room_t'(Depth) - room_t'(event_count) - room_t'(reserved_q);
  assign room_ok = (free_room >= room_t'(total_q));
  assign commit_go = (commit_state_q == CommitWait) && room_ok;
  assign commit_apply = (commit_state_q == CommitApply);
  assign frozen = (commit_state_q == CommitSnap) || (commit_state_q == CommitTotal) || commit_apply;

  // Count the tables that the commit may retire, eight per group
  assign count_source = (commit_state_q == CommitSnap) ? (mask_q & active_valid & unheld) :
      (mask_q & active_valid);

  always_comb begin
    group_sum = '0;
    for (int unsigned group = 0; group < Groups; group++) begin
      group_sum = group_sum + total_t'(group_count_q[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        group_count_q[group] <= '0;
      end
    end else if ((commit_state_q == CommitCount) || (commit_state_q == CommitSnap)) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        group_count_q[group] <=
            group_count_t'($countones(count_source[group*GroupSize+:GroupSize]));
      end
    end
  end

  // Step the commit sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state_q <= CommitIdle;
      mask_q         <= '0;
      total_q        <= '0;
      at_once_q      <= '0;
    end else begin
      unique case (commit_state_q)
        CommitIdle: begin
          if (commit_valid_i) begin
            mask_q         <= commit_mask_i;
            commit_state_q <= CommitCount;
          end
        end
        CommitCount: commit_state_q <= CommitSum;
        CommitSum: begin
          total_q        <= group_sum;
          commit_state_q <= CommitWait;
        end
        CommitWait: begin
          if (room_ok) begin
            commit_state_q <= CommitSnap;
          end
        end
        CommitSnap: begin
          at_once_q      <= count_source;
          commit_state_q <= CommitTotal;
        end
        CommitTotal: begin
          total_q        <= group_sum;
          commit_state_q <= CommitApply;
        end
        CommitApply: begin
          commit_state_q <= (total_q == '0) ? CommitIdle : CommitDrain;
        end
        CommitDrain: begin
          if (drain_push && (reserved_q == count_t'(1))) begin
            commit_state_q <= CommitIdle;
          end
        end
      endcase
    end
  end

  // Reserve the at-once events and drain them, lowest table first
  // The lowest pending table is found a cycle ahead as a one-hot register, so the event write
  // starts at that register rather than behind a 64-bit priority search. A drain always takes the
  // lowest pending table, so the one after it is the lowest of the others. Its index is encoded
  // from the register in the push cycle, which keeps the encoder off the priority search.
  // Find the lowest set bit through a prefix OR in a tree, which keeps the search to log2(Tables)
  // levels where an increment came out as a carry chain.
  function automatic logic [Tables-1:0] lowest_one(input logic [Tables-1:0] bits);
    logic [Tables-1:0] below;
    below = bits << 1;
    for (int unsigned span = 1; span < Tables; span = 2 * span) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  function automatic table_t encode(input logic [Tables-1:0] onehot);
    table_t index;
    index = '0;
    for (int unsigned t = 0; t < Tables; t++) begin
      index = index | (onehot[t] ? table_t'(t) : '0);
    end
    return index;
  endfunction

  assign apply_onehot = lowest_one(at_once_q);
  assign after_onehot = lowest_one(retire_pending_q & ~drain_onehot_q);

  always_comb begin
    pending_next = retire_pending_q;
    next_onehot  = drain_onehot_q;
    if (commit_apply) begin
      pending_next = at_once_q;
      next_onehot  = apply_onehot;
    end else if (drain_push) begin
      pending_next = retire_pending_q & ~drain_onehot_q;
      next_onehot  = after_onehot;
    end
  end

  assign drain_push = (commit_state_q == CommitDrain) && (drain_onehot_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_pending_q <= '0;
      drain_onehot_q   <= '0;
    end else begin
      retire_pending_q <= pending_next;
      drain_onehot_q   <= next_onehot;
    end
  end

  // Read the drained table's generation through its one-hot pick
  always_comb begin
    drain_table = encode(drain_onehot_q);
    drain_gen   = '0;
    for (int unsigned t = 0; t < Tables; t++) begin
      drain_gen = drain_gen | (drain_onehot_q[t] ? gen_q[t] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (commit_apply) begin
      reserved_q <= count_t'(total_q);
    end else if (drain_push) begin
      reserved_q <= reserved_q - count_t'(1);
    end
  end

  // Look up the active slot
  // A lookup is never taken while the commit sequence is frozen, so it reads the directory and
  // records its hold atomically with respect to the apply.
  assign lookup_ready_o = !frozen;
  assign lookup_fire = lookup_valid_i && lookup_ready_o;
  assign lookup_active = active_q[lookup_table_i];
  assign lookup_valid_bit = lookup_active ? slot1_valid_q[lookup_table_i] :
      slot0_valid_q[lookup_table_i];

  ion_ram_1r1w #(
      .Depth(DirDepth),
      .Width(DescWidth)
  ) u_directory (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write_valid_q),
      .wr_addr(write_address_q),
      .wr_data(write_data_q),
      .rd_en  (lookup_fire),
      .rd_addr({lookup_table_i, lookup_active}),
      .rd_data(dir_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q      <= 1'b0;
      rsp_desc_valid_q <= 1'b0;
      rsp_gen_q        <= '0;
    end else begin
      rsp_valid_q <= lookup_fire;
      if (lookup_fire) begin
        rsp_desc_valid_q <= lookup_valid_bit;
        rsp_gen_q        <= gen_q[lookup_table_i];
      end
    end
  end

  // Answer with the valid bit of the flops, since a freed slot keeps its old word
  always_comb begin
    lookup_desc_o       = dir_read_data;
    lookup_desc_o.valid = rsp_desc_valid_q;
    lookup_desc_o.q8    = Cfg.quant && dir_read_data.q8;
  end

  assign lookup_rsp_valid_o = rsp_valid_q;
  assign lookup_gen_o       = rsp_gen_q;

  // Keep each slot's format in flops for the table state
  // The directory's one read port serves lookups, so the host's view of the active format
  // comes from a copy written with the staged slot. An invalid active descriptor shows bf16.
  if (Cfg.quant) begin : gen_q8_state
    logic [Tables-1:0] slot0_q8_q;
    logic [Tables-1:0] slot1_q8_q;

    for (genvar t = 0; t < Tables; t++) begin : gen_table_q8
      logic stage_q8_here;

      assign stage_q8_here = stage_take && (stage_i.table_id == table_t'(t));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot0_q8_q[t] <= 1'b0;
          slot1_q8_q[t] <= 1'b0;
        end else if (stage_q8_here) begin
          if (active_q[t]) begin
            slot0_q8_q[t] <= stage_i.desc.q8;
          end else begin
            slot1_q8_q[t] <= stage_i.desc.q8;
          end
        end
      end
    end

    assign tbl_q8_o = active_valid[tbl_sel_i] &&
        (active_q[tbl_sel_i] ? slot1_q8_q[tbl_sel_i] : slot0_q8_q[tbl_sel_i]);
  end else begin : gen_bf16_state
    assign tbl_q8_o = 1'b0;
  end

  // Update the directory flops
  for (genvar t = 0; t < Tables; t++) begin : gen_table
    logic stage_here;
    logic flip_here;
    logic hold_here;
    logic release_here;

    assign stage_here   = stage_valid_i && (stage_i.table_id == table_t'(t)) &&
        !(commit_pending_o && mask_q[t]);
    assign flip_here = commit_apply && mask_q[t];
    assign hold_here    = lookup_fire && lookup_hold_i && active_valid[t] &&
        (lookup_table_i == table_t'(t));
    assign release_here = drop_release_active && (pick_table_q == table_t'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[t]      <= 1'b0;
        slot0_valid_q[t] <= 1'b0;
        slot1_valid_q[t] <= 1'b0;
        gen_q[t]         <= '0;
        holders_q[t]     <= '0;
      end else begin
        // Write the staged slot
        if (stage_here && !active_q[t]) begin
          slot1_valid_q[t] <= stage_i.desc.valid;
        end
        if (stage_here && active_q[t]) begin
          slot0_valid_q[t] <= stage_i.desc.valid;
        end

        // Flip and free the old active slot
        // Freeing it keeps a second commit without a new staging write from activating a
        // descriptor whose memory may already be reused.
        if (flip_here) begin
          active_q[t] <= !active_q[t];
          gen_q[t]    <= gen_q[t] + gen_t'(1);
          if (active_q[t]) begin
            slot1_valid_q[t] <= 1'b0;
          end else begin
            slot0_valid_q[t] <= 1'b0;
          end
        end

        // Count holders of the active version
        if (flip_here) begin
          holders_q[t] <= '0;
        end else if (hold_here && !release_here) begin
          holders_q[t] <= holders_q[t] + holders_t'(1);
        end else if (release_here && !hold_here) begin
          holders_q[t] <= holders_q[t] - holders_t'(1);
        end
      end
    end
  end

  // Pick the next pending drop, round robin from the slot after the last pick
  // The pick is one-hot and the search order a thermometer mask, so the selection is a short
  // AND-OR rather than a rotate and encode. The slots above the last pick and the wrapped search
  // each find their lowest slot and its version side by side, and only the choice between the two
  // waits for the upper search. The mask holds no bit at or below the last pick, so the upper
  // search leaves out the last pick without looking at it. The slots above a search's lowest
  // candidate are the slots above all its candidates, so the next mask comes from the same
  // prefix as the pick.
  function automatic logic [Jobs-1:0] slots_above(input logic [Jobs-1:0] bits);
    logic [Jobs-1:0] above;
    above = bits << 1;
    for (int unsigned span = 1; span < Jobs; span = 2 * span) begin
      above = above | (above << span);
    end
    return above;
  endfunction

  assign drop_candidates  = drop_pending_q & ~(pick_valid_q ? pick_onehot_q : '0);
  assign upper_candidates = drop_pending_q & upper_mask_q;
  assign upper_found      = (upper_candidates != '0);
  assign upper_above      = slots_above(upper_candidates);
  assign wrap_above       = slots_above(drop_candidates);
  assign upper_pick       = upper_candidates & ~upper_above;
  assign wrap_pick        = drop_candidates & ~wrap_above;
  assign pick             = upper_found ? upper_pick : wrap_pick;
  assign pick_above       = upper_found ? upper_above : wrap_above;
  assign pick_found       = (drop_candidates != '0);

  always_comb begin
    upper_table = '0;
    upper_gen   = '0;
    wrap_table  = '0;
    wrap_gen    = '0;
    for (int unsigned s = 0; s < Jobs; s++) begin
      upper_table = upper_table | (slot_table_q[s] & {TableWidth{upper_pick[s]}});
      upper_gen   = upper_gen | (slot_gen_q[s] & {GenWidth{upper_pick[s]}});
      wrap_table  = wrap_table | (slot_table_q[s] & {TableWidth{wrap_pick[s]}});
      wrap_gen    = wrap_gen | (slot_gen_q[s] & {GenWidth{wrap_pick[s]}});
    end
    pick_table = upper_found ? upper_table : wrap_table;
    pick_gen   = upper_found ? upper_gen : wrap_gen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_onehot_q <= '0;
      pick_table_q <= '0;
      pick_gen_q <= '0;
      upper_mask_q <= '1;
    end else begin
      pick_valid_q <= pick_found;
      if (pick_found) begin
        pick_onehot_q <= pick;
        pick_table_q <= pick_table;
        pick_gen_q <= pick_gen;
        upper_mask_q <= pick_above;
      end
    end
  end

  // Act on the picked drop
  // Drops wait while the commit sequence is frozen and in the cycle that starts it, so a drop
  // neither takes room that the commit counted on nor changes a hold that its snapshot saw.
  for (genvar s = 0; s < Jobs; s++) begin : gen_match
    assign same_version[s] = held_q[s] && !pick_onehot_q[s] && (slot_table_q[s] == pick_table_q) &&
        (slot_gen_q[s] == pick_gen_q);
  end

  assign drop_try = pick_valid_q && ((drop_pending_q & pick_onehot_q) != '0) && !frozen && !commit_go;
  assign drop_old = ((old_q & pick_onehot_q) != '0);
  assign drop_needs_event = drop_old && (same_version == '0);
  assign drop_push = drop_try && drop_needs_event && !drain_push && (free_room != '0);
  assign drop_done = drop_try && (!drop_needs_event || drop_push);
  assign drop_release_active = drop_done && !drop_old;

  // Record holds and drops per slot
  for (genvar s = 0; s < Jobs; s++) begin : gen_slot
    logic record_here;
    logic drop_here;
    logic done_here;

    assign record_here = lookup_fire && lookup_hold_i && (lookup_slot_i == slot_t'(s));
    assign drop_here   = drop_valid_i && (drop_slot_i == slot_t'(s)) && held_q[s];
    assign done_here   = drop_done && pick_onehot_q[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[s]         <= 1'b0;
        old_q[s]          <= 1'b0;
        drop_pending_q[s] <= 1'b0;
        slot_table_q[s]   <= '0;
        slot_gen_q[s]     <= '0;
      end else begin
        // Record a hold only on a valid version
        // The slot is free when it is looked up, so the valid bit is written as the hold and kept
        // out of the enable, which is the longest path from the lookup port.
        if (record_here) begin
          held_q[s]       <= lookup_valid_bit;
          old_q[s]        <= 1'b0;
          slot_table_q[s] <= lookup_table_i;
          slot_gen_q[s]   <= gen_q[lookup_table_i];
        end else if (done_here) begin
          held_q[s] <= 1'b0;
          old_q[s]  <= 1'b0;
        end else if (commit_apply && held_q[s] && mask_q[slot_table_q[s]]) begin
          old_q[s] <= 1'b1;
        end

        if (drop_here) begin
          drop_pending_q[s] <= 1'b1;
        end else if (done_here) begin
          drop_pending_q[s] <= 1'b0;
        end
      end
    end
  end

  assign slot_held_o = held_q | drop_pending_q;

  // Event queue, drained events first
  assign event_push  = drain_push || drop_push;

  always_comb begin
    if (drain_push) begin
      event_in.table_id = drain_table;
      event_in.gen      = drain_gen - gen_t'(1);
    end else begin
      event_in.table_id = pick_table_q;
      event_in.gen      = pick_gen_q;
    end
  end

  ion_fifo #(
      .data_t(ion_event_t),
      .Depth (Depth)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_push),
      .in_ready (event_in_ready),
      .in_data  (event_in),
      .out_valid(event_valid_o),
      .out_ready(event_pop_i),
      .out_data (event_o),
      .count    (event_count)
  );

  assign event_count_o = event_count;

  // Assertions
  if (Tables % GroupSize != 0) begin : gen_group_check
    $error("ion_vermgr: the table count must be a multiple of %0d", GroupSize);
  end

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_vermgr_event_fits :
  assert property (event_push |-> event_in_ready)
  else $error("ion_vermgr: event pushed into a full queue");

  ion_vermgr_reserved_fits :
  assert property (32'(event_count) + 32'(reserved_q) <= Depth)
  else $error("ion_vermgr: reserved events exceed the free room");

  ion_vermgr_drain_pick :
  assert property (drain_onehot_q == lowest_one(retire_pending_q))
  else $error("ion_vermgr: registered drain pick is not the lowest pending table");

  ion_vermgr_drain_index :
  assert property ((drain_onehot_q == '0) || drain_onehot_q[drain_table])
  else $error("ion_vermgr: registered drain index differs from its one-hot pick");

  ion_vermgr_upper_mask :
  assert property (upper_mask_q == ((pick_onehot_q == '0) ? '1 : slots_above(pick_onehot_q)))
  else $error("ion_vermgr: drop search mask does not start above the last pick");

  ion_vermgr_reserved_matches :
  assert property (32'(reserved_q) == $countones(retire_pending_q))
  else $error("ion_vermgr: reserved count differs from the pending retirements");

  ion_vermgr_commit_not_in_lookup :
  assert property (commit_apply |-> !lookup_fire)
  else $error("ion_vermgr: commit applied in a lookup cycle");

  ion_vermgr_commit_not_in_drop :
  assert property (commit_apply |-> !drop_done)
  else $error("ion_vermgr: commit applied in a drop cycle");

  ion_vermgr_commit_room :
  assert property (commit_apply |-> free_room >= room_t'(total_q))
  else $error("ion_vermgr: commit applied without room for its events");

  ion_vermgr_event_inactive :
  assert property (event_push |-> event_in.gen != gen_q[event_in.table_id])
  else $error("ion_vermgr: event for an active version");

  ion_vermgr_late_write_unseen :
  assert property (write_valid_q && lookup_fire |->
                   write_address_q != {lookup_table_i, lookup_active})
  else $error("ion_vermgr: lookup reads a directory word in the cycle of its late write");

  ion_vermgr_lookup_answer :
  assert property (lookup_fire |=> lookup_rsp_valid_o)
  else $error("ion_vermgr: lookup not answered");

  ion_vermgr_lookup_stable :
  assert property (lookup_valid_i && !lookup_ready_o |=> lookup_valid_i && $stable(
      {lookup_table_i, lookup_slot_i, lookup_hold_i}
  ))
  else $error("ion_vermgr: lookup withdrawn or changed while waiting");

  ion_vermgr_lookup_slot_free :
  assert property (lookup_fire && lookup_hold_i |-> !slot_held_o[lookup_slot_i])
  else $error("ion_vermgr: lookup records a hold in a held slot");

  ion_vermgr_drop_once :
  assert property (drop_valid_i |-> !drop_pending_q[drop_slot_i])
  else $error("ion_vermgr: second drop for a slot");

  ion_vermgr_drop_apart_from_lookup :
  assert property (drop_valid_i && lookup_fire |-> drop_slot_i != lookup_slot_i)
  else $error("ion_vermgr: drop and lookup of one slot in one cycle");

  ion_vermgr_held_known :
  assert property (!$isunknown({slot_held_o, commit_pending_o, lookup_ready_o, event_valid_o}))
  else $error("ion_vermgr: unknown control output");

  ion_vermgr_stage_refused :
  assert property (stage_valid_i |-> stage_refused_o == (commit_pending_o && mask_q[stage_i.table_id]))
  else $error("ion_vermgr: staging write to table %0d refused wrongly", stage_i.table_id);

  // Check each table's flip and each held slot's version
  // The previous values are kept in plain registers rather than taken with
  // $past or $stable, because Verilator 5.052 samples those wrongly here.
  // They can hold values from before a reset, so the checks start one edge
  // after reset ends, once they have been loaded from the reset state.
  logic history_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= 1'b0;
    end else begin
      history_valid_q <= 1'b1;
    end
  end

  for (genvar t = 0; t < Tables; t++) begin : gen_flip_check
    logic flip_q;
    logic active_prev;
    gen_t gen_prev;

    always_ff @(posedge clk) begin
      flip_q      <= commit_apply && mask_q[t];
      active_prev <= active_q[t];
      gen_prev    <= gen_q[t];
    end

    ion_vermgr_commit_flip :
    assert property (history_valid_q && flip_q |->
                     (active_q[t] != active_prev) && (gen_q[t] == gen_prev + gen_t'(1)))
    else $error("ion_vermgr: table %0d not flipped by its commit", t);

    ion_vermgr_flip_only_at_commit :
    assert property (history_valid_q && !flip_q |->
                     (active_q[t] == active_prev) && (gen_q[t] == gen_prev))
    else $error("ion_vermgr: table %0d flipped outside a commit", t);
  end

  for (genvar s = 0; s < Jobs; s++) begin : gen_hold_check
    logic   held_prev;
    table_t table_prev;
    gen_t   gen_prev;

    always_ff @(posedge clk) begin
      held_prev  <= held_q[s];
      table_prev <= slot_table_q[s];
      gen_prev   <= slot_gen_q[s];
    end

    ion_vermgr_hold_stable :
    assert property (history_valid_q && held_prev && held_q[s] |->
                     (slot_table_q[s] == table_prev) && (slot_gen_q[s] == gen_prev))
    else $error("ion_vermgr: slot %0d changed its held version", s);

    ion_vermgr_event_unheld :
    assert property (event_push && !(drop_done && pick_onehot_q[s]) |->
                     !(held_q[s] && slot_table_q[s] == event_in.table_id
                       && slot_gen_q[s] == event_in.gen))
    else $error("ion_vermgr: event for a version that slot %0d still holds", s);
  end

  // Check holder counts against the slots
  for (genvar t = 0; t < Tables; t++) begin : gen_holders_check
    logic [HolderWidth-1:0] slots_holding;

    always_comb begin
      slots_holding = '0;
      for (int unsigned s = 0; s < Jobs; s++) begin
        if (held_q[s] && !old_q[s] && (slot_table_q[s] == table_t'(t))) begin
          slots_holding = slots_holding + holders_t'(1);
        end
      end
    end

    ion_vermgr_holders_match :
    assert property (holders_q[t] == slots_holding)
    else
      $error(
          "ion_vermgr: table %0d counts %0d holders, slots show %0d", t, holders_q[t], slots_holding
      );
  end

  // Check every event against the versions that existed, in simulation only
  // The version maps take blocking assignments, because an entry can be written and read in one
  // cycle. The flags that the assertions read are registered.
  /* verilator lint_off BLKSEQ */
  bit scoreboard_existed[int unsigned];
  bit scoreboard_retired[int unsigned];
  logic scoreboard_unknown_q;
  logic scoreboard_twice_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scoreboard_existed.delete();
      scoreboard_retired.delete();
      scoreboard_unknown_q <= 1'b0;
      scoreboard_twice_q   <= 1'b0;
    end else begin
      int unsigned key;
      scoreboard_unknown_q <= 1'b0;
      scoreboard_twice_q   <= 1'b0;
      if (event_push) begin
        key = {16'(event_in.table_id), event_in.gen};
        if (!scoreboard_existed.exists(key)) begin
          scoreboard_unknown_q <= 1'b1;
        end
        if (scoreboard_retired.exists(key)) begin
          scoreboard_twice_q <= 1'b1;
        end
        scoreboard_retired[key] = 1'b1;
      end
      if (commit_apply) begin
        for (int unsigned t = 0; t < Tables; t++) begin
          if (mask_q[t]) begin
            key = {16'(t), gen_q[t] + gen_t'(1)};
            scoreboard_retired.delete(key);
            if (active_q[t] ? slot0_valid_q[t] : slot1_valid_q[t]) begin
              scoreboard_existed[key] = 1'b1;
            end else begin
              scoreboard_existed.delete(key);
            end
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  ion_vermgr_event_existed :
  assert property (!scoreboard_unknown_q)
  else $error("ion_vermgr: event for a version that never existed");

  ion_vermgr_event_once :
  assert property (!scoreboard_twice_q)
  else $error("ion_vermgr: second event for one version");
`endif

endmodule
