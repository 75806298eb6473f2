// Reorder buffer proof, build Q

module ion_rob_q_fv
  import ion_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               req_valid_i,
    input ion_row_req_t       req_i,
    input logic               row_ar_ready_i,
    input logic               r_offer,
    input logic               r_pick,
    input logic         [1:0] r_resp,
    input logic               rel_ready_i,
    input logic               choose
);

  // Reduced build Q sizes
  function automatic ion_cfg_t reduced();
    ion_cfg_t cfg;
    cfg               = IonCfgQ;
    cfg.num_tags      = 4;
    cfg.num_row_ids   = 2;
    cfg.buf_beats     = 16;
    cfg.release_depth = 4;
    return cfg;
  endfunction

  localparam ion_cfg_t Cfg = reduced();
  localparam int unsigned Tags = Cfg.num_tags;
  localparam int unsigned Ids = Cfg.num_row_ids;
  localparam int unsigned Beats = Cfg.buf_beats;
  localparam int unsigned ReadsPerId = Tags / Ids;

  // Q8 rows of 4 to 7 groups (D of 64 to 112), read as 3 or 4 beats
  localparam int unsigned GroupsMin = 4;
  localparam int unsigned GroupsMax = 7;

  // A complete head request waits less than this while the consumer is ready
  localparam int unsigned ReleaseBound = 4;

  typedef logic [$clog2(Tags)-1:0] tag_t;
  typedef logic [$clog2(Beats)-1:0] slot_t;
  typedef logic [RowBeatWidth-1:0] beat_t;
  typedef logic [BeatCountWidth-1:0] count_t;
  typedef logic [7:0] units_t;
  typedef logic [3:0] address_t;

  typedef struct packed {
    address_t address;
    beat_t    last;
    logic     tracked;
    logic     second;
  } read_t;

  logic                       req_ready_o;
  logic                       row_ar_valid_o;
  ion_rd_req_t                row_ar_o;
  logic                       row_r_valid_i;
  ion_rd_rsp_t                row_r_i;
  logic                       rel_valid_o;
  ion_rel_t                   rel_o;
  logic                       drop_valid_o;
  logic        [JobWidth-1:0] drop_slot_o;

  ion_rob #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready_o),
      .req_i         (req_i),
      .row_ar_valid_o(row_ar_valid_o),
      .row_ar_ready_i(row_ar_ready_i),
      .row_ar_o      (row_ar_o),
      .row_r_valid_i (row_r_valid_i),
      .row_r_i       (row_r_i),
      .rel_valid_o   (rel_valid_o),
      .rel_ready_i   (rel_ready_i),
      .rel_o         (rel_o),
      .drop_valid_o  (drop_valid_o),
      .drop_slot_o   (drop_slot_o)
  );

  // Start from reset
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
    assume (rst_n != first_q);
  end

  // Handshakes
  logic   take;
  logic   take_read;
  logic   ar_fire;
  logic   rel_fire;
  units_t take_units;

  assign take       = req_valid_i && req_ready_o;
  assign take_read  = take && (req_i.tok.kind == TokRow);
  assign ar_fire    = row_ar_valid_o && row_ar_ready_i;
  assign rel_fire   = rel_valid_o && rel_ready_i;
  assign take_units = take_read ? units_t'(req_i.beats) : units_t'(take);

  // Row shape of a request
  logic   req_q8;
  beat_t  req_row_last;
  count_t req_row_beats;

  assign req_q8        = (req_i.tok.kind == TokRow) && req_i.tok.q8;
  assign req_row_last  = beat_t'(req_i.tok.row_beats >> 1);
  assign req_row_beats = count_t'(req_row_last) + count_t'(1);

  // Open split row: the second part is the next request
  logic     pair_open_q;
  ion_tok_t pair_tok_q;
  count_t   pair_rest_q;
  logic     take_second;

  assign take_second = take && pair_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open_q <= 1'b0;
      pair_tok_q  <= '0;
      pair_rest_q <= '0;
    end else if (take && req_q8) begin
      pair_open_q          <= !pair_open_q && (req_i.beats != req_row_beats);
      pair_tok_q           <= req_i.tok;
      pair_tok_q.beat_base <= beat_t'(req_i.beats);
      pair_rest_q          <= req_row_beats - req_i.beats;
    end
  end

  // Requests are legal and hold until taken
  logic         wait_q;
  ion_row_req_t wait_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q     <= 1'b0;
      wait_req_q <= '0;
    end else begin
      wait_q     <= req_valid_i && !req_ready_o;
      wait_req_q <= req_i;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (req_i.tok.kind != ion_tok_kind_e'(2'd3));
      if (req_i.tok.kind != TokRow) begin
        assume (!req_i.tok.q8);
      end
      if (req_i.tok.kind == TokRow && !req_i.tok.q8) begin
        assume (req_i.beats != '0 && req_i.beats <= count_t'(MaxRowBeats));
      end
      if (req_q8 && !pair_open_q) begin
        assume (req_i.tok.row_beats >= 5'(GroupsMin) && req_i.tok.row_beats <= 5'(GroupsMax));
        assume (req_i.tok.beat_base == '0);
        assume (req_i.beats != '0 && req_i.beats <= req_row_beats);
      end
      if (pair_open_q) begin
        assume (req_i.tok == pair_tok_q && req_i.beats == pair_rest_q);
      end
      if (wait_q) begin
        assume (req_valid_i && req_i == wait_req_q);
      end
    end
  end

  // Memory: reads queue per ID, return in order within an ID and in any order across IDs
  read_t           mem_q      [Ids] [ReadsPerId];
  logic  [    1:0] mem_count_q[Ids];
  beat_t           mem_beat_q [Ids];
  read_t           ar_read;
  read_t           r_read;
  logic            ar_id;
  logic  [Ids-1:0] mem_push;
  logic  [Ids-1:0] mem_pop;

  assign ar_id = row_ar_o.id[0];

  for (genvar id = 0; id < Ids; id++) begin : gen_memory
    assign mem_push[id] = ar_fire && (ar_id == 1'(id));
    assign mem_pop[id]  = row_r_valid_i && (r_pick == 1'(id)) && row_r_i.last;
  end
  assign r_read = mem_q[r_pick][0];
  assign row_r_valid_i = r_offer && (mem_count_q[r_pick] != '0);

  always_comb begin
    row_r_i      = '0;
    row_r_i.id   = IdWidth'(r_pick);
    row_r_i.data = DataWidth'({r_read.address, mem_beat_q[r_pick]});
    row_r_i.resp = r_resp;
    row_r_i.last = (mem_beat_q[r_pick] == r_read.last);
  end

  // Tracked request: a token, a bf16 read or a whole Q8 row, chosen at its first part
  logic                       trk_q;
  units_t                     trk_ahead_q;
  ion_tok_t                   trk_tok_q;
  logic                       trk_read_q;
  logic                       trk_q8_q;
  logic                       trk_open_q;
  beat_t                      trk_last_unit_q;
  beat_t                      trk_split_q;
  address_t [            1:0] trk_address_q;
  beat_t                      trk_sent_q;
  count_t                     trk_returned_q;
  logic     [            1:0] trk_err_q;
  logic     [            1:0] trk_ar_left_q;
  logic     [            2:0] trk_ar_ahead_q;
  logic                       trk_ar_part_q;
  logic     [MaxRowBeats-1:0] trk_released_q;
  logic                       start;
  logic                       trk_head;
  logic                       trk_unit;
  logic                       trk_end;
  logic                       trk_ar;
  logic                       trk_beat;
  logic                       trk_more;
  logic                       trk_complete;

  assign start = take && choose && !trk_q && !pair_open_q;
  assign trk_more = take_second && trk_q && trk_open_q;
  assign trk_head = trk_q && (trk_ahead_q == '0);
  assign trk_unit = rel_fire && trk_head;
  assign trk_end = trk_unit && (trk_sent_q == trk_last_unit_q);
  assign trk_ar = ar_fire && (trk_ar_left_q != '0) && (trk_ar_ahead_q == '0);
  assign trk_beat = row_r_valid_i && r_read.tracked;
  assign trk_complete = !trk_read_q || (!trk_open_q
                        && trk_returned_q == count_t'(trk_last_unit_q) + count_t'(1));

  always_comb begin
    ar_read         = '0;
    ar_read.address = row_ar_o.addr[3:0];
    ar_read.last    = beat_t'(row_ar_o.len);
    ar_read.tracked = trk_ar;
    ar_read.second  = trk_ar_part_q;
  end

  // Expected unit of the tracked request: a Q8 row leads with its last beat
  beat_t trk_beat_index;
  logic trk_part;
  beat_t trk_read_beat;
  beat_t trk_index;
  logic [2*MaxRowBeats-1:0] trk_all;

  assign trk_beat_index = !trk_q8_q ? trk_sent_q
                        : (trk_sent_q == '0) ? trk_last_unit_q : trk_sent_q - beat_t'(1);
  assign trk_part = trk_q8_q && (trk_beat_index >= trk_split_q);
  assign trk_read_beat = trk_part ? trk_beat_index - trk_split_q : trk_beat_index;
  assign trk_index = trk_q8_q ? rel_o.beat : rel_o.beat - trk_tok_q.beat_base;
  assign trk_all = (2 * MaxRowBeats)'((1 << (32'(trk_last_unit_q) + 1)) - 1);

  // Outstanding units and reads waiting for AR
  units_t       units_q;
  logic   [2:0] reads_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      units_q <= '0;
      reads_q <= '0;
      for (int id = 0; id < Ids; id++) begin
        mem_count_q[id] <= '0;
        mem_beat_q[id]  <= '0;
        for (int entry = 0; entry < ReadsPerId; entry++) begin
          mem_q[id][entry] <= '0;
        end
      end
    end else begin
      units_q <= units_q + take_units - units_t'(rel_fire);
      reads_q <= reads_q + 3'(take_read) - 3'(ar_fire);

      for (int id = 0; id < Ids; id++) begin
        if (row_r_valid_i && (r_pick == 1'(id))) begin
          mem_beat_q[id] <= row_r_i.last ? '0 : mem_beat_q[id] + beat_t'(1);
        end
        if (mem_pop[id]) begin
          mem_q[id][0] <= mem_q[id][1];
        end
        if (mem_push[id]) begin
          mem_q[id][mem_pop[id]?2'(mem_count_q[id])-2'd1 : 2'(mem_count_q[id])] <= ar_read;
        end
        mem_count_q[id] <= mem_count_q[id] + 2'(mem_push[id]) - 2'(mem_pop[id]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_q           <= 1'b0;
      trk_ahead_q     <= '0;
      trk_tok_q       <= '0;
      trk_read_q      <= 1'b0;
      trk_q8_q        <= 1'b0;
      trk_open_q      <= 1'b0;
      trk_last_unit_q <= '0;
      trk_split_q     <= '0;
      trk_address_q   <= '0;
      trk_sent_q      <= '0;
      trk_returned_q  <= '0;
      trk_err_q       <= '0;
      trk_ar_left_q   <= '0;
      trk_ar_ahead_q  <= '0;
      trk_ar_part_q   <= 1'b0;
      trk_released_q  <= '0;
    end else begin
      if (start) begin
        trk_q <= 1'b1;
        trk_ahead_q <= units_q - units_t'(rel_fire);
        trk_tok_q <= req_i.tok;
        trk_read_q <= take_read;
        trk_q8_q <= req_q8;
        trk_open_q <= req_q8 && (req_i.beats != req_row_beats);
        trk_last_unit_q  <= !take_read ? '0 : req_q8 ? req_row_last
                                                      : beat_t'(req_i.beats - count_t'(1));
        trk_split_q <= beat_t'(req_i.beats);
        trk_address_q[0] <= req_i.addr[3:0];
        trk_sent_q <= '0;
        trk_returned_q <= '0;
        trk_err_q <= '0;
        trk_ar_left_q <= 2'(take_read);
        trk_ar_ahead_q <= reads_q - 3'(ar_fire);
        trk_ar_part_q <= 1'b0;
        trk_released_q <= '0;
      end else begin
        if (trk_end) begin
          trk_q <= 1'b0;
        end else if (trk_unit) begin
          trk_sent_q <= trk_sent_q + beat_t'(1);
        end else if (trk_q && rel_fire) begin
          trk_ahead_q <= trk_ahead_q - units_t'(1);
        end
        if (trk_unit) begin
          trk_released_q[trk_index] <= 1'b1;
        end

        if (trk_more) begin
          trk_open_q       <= 1'b0;
          trk_address_q[1] <= req_i.addr[3:0];
        end
        trk_ar_left_q <= trk_ar_left_q - 2'(trk_ar) + 2'(trk_more);
        if (trk_ar) begin
          trk_ar_part_q <= 1'b1;
        end
        if (ar_fire && trk_ar_ahead_q != '0) begin
          trk_ar_ahead_q <= trk_ar_ahead_q - 3'd1;
        end

        if (trk_beat) begin
          trk_returned_q <= trk_returned_q + count_t'(1);
          if (r_resp[1]) begin
            trk_err_q[r_read.second] <= 1'b1;
          end
        end
      end
    end
  end

  // Shadow state of the RTL's Q8 checks
  slot_t             row_slot_q      [Tags];
  logic  [Beats-1:0] slot_written_q;
  logic  [ Tags-1:0] tag_live_q;
  logic              row_open_q;
  beat_t             row_next_q;
  beat_t             row_open_last_q;
  beat_t             head_row_last;
  slot_t             head_row_slot;
  beat_t             rel_row_last;
  logic              rel_q8;

  assign head_row_last = beat_t'(u_dut.head.tok.row_beats >> 1);
  assign head_row_slot = row_slot_q[u_dut.head.tag];
  assign rel_row_last  = beat_t'(rel_o.tok.row_beats >> 1);
  assign rel_q8        = (rel_o.tok.kind == TokRow) && rel_o.tok.q8;

  function automatic logic row_arrived(input logic [Beats-1:0] written, input slot_t first,
                                       input beat_t last);
    for (int unsigned beat = 0; beat < MaxRowBeats; beat++) begin
      if (beat_t'(beat) <= last && !written[first+slot_t'(beat)]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (u_dut.issue) begin
      row_slot_q[u_dut.next_tag_q] <= u_dut.write_slot_q - slot_t'(req_i.tok.beat_base);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_written_q  <= '0;
      tag_live_q      <= '0;
      row_open_q      <= 1'b0;
      row_next_q      <= '0;
      row_open_last_q <= '0;
    end else begin
      if (u_dut.write_valid_q) begin
        slot_written_q[u_dut.write_addr_q] <= 1'b1;
      end
      if (u_dut.release_read) begin
        slot_written_q[u_dut.release_addr] <= 1'b0;
      end
      if (u_dut.issue) begin
        tag_live_q[u_dut.next_tag_q] <= 1'b1;
      end
      if (u_dut.tag_freed) begin
        tag_live_q[u_dut.out_tag_q] <= 1'b0;
      end
      if (u_dut.tag_freed && u_dut.out_joined) begin
        tag_live_q[u_dut.out_tag_q+tag_t'(1)] <= 1'b0;
      end
      if (rel_fire && rel_q8) begin
        if (!row_open_q) begin
          row_open_q      <= 1'b1;
          row_next_q      <= '0;
          row_open_last_q <= rel_row_last;
        end else if (row_next_q + beat_t'(1) == row_open_last_q) begin
          row_open_q <= 1'b0;
        end else begin
          row_next_q <= row_next_q + beat_t'(1);
        end
      end
    end
  end

  // Wait of the tracked request at the head while the consumer is ready
  logic [4:0] head_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= '0;
    end else if (trk_head && trk_complete && rel_ready_i && !trk_unit) begin
      head_wait_q <= head_wait_q + 5'd1;
    end else begin
      head_wait_q <= '0;
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef ION_FV_ORDER
      // Nothing leaves that was not requested
      ion_rob_q_requested : assert (!rel_fire || units_q != '0);

      // The tracked request leaves whole, in order, each beat once, with its own data and error
      if (trk_unit) begin
        ion_rob_q_fields :
        assert (rel_o.tok.kind == trk_tok_q.kind && rel_o.tok.job == trk_tok_q.job
                && rel_o.tok.bag == trk_tok_q.bag && rel_o.tok.q8 == trk_tok_q.q8
                && rel_o.tok.row_beats == trk_tok_q.row_beats);
        if (trk_read_q) begin
          ion_rob_q_complete : assert (trk_complete);
          ion_rob_q_beat_order :
          assert (rel_o.beat == (trk_q8_q ? trk_beat_index : trk_tok_q.beat_base + trk_beat_index));
          ion_rob_q_beat_once : assert (!trk_released_q[trk_index]);
          if (trk_end) begin
            ion_rob_q_all_beats :
            assert ((2 * MaxRowBeats)'(trk_released_q) + ((2 * MaxRowBeats)'(1) << trk_index)
                    == trk_all);
          end
        end
      end

      // The RTL's Q8 checks
      ion_rob_q8_lead_slot :
      assert (!(u_dut.release_read && u_dut.gen_q8.lead_pending)
              || u_dut.release_addr == head_row_slot + slot_t'(head_row_last));
      ion_rob_q8_row_arrived :
      assert (!(u_dut.release_read && u_dut.gen_q8.lead_pending) || row_arrived(
          slot_written_q, head_row_slot, head_row_last
      ));
      ion_rob_q8_last_first :
      assert (!(rel_valid_o && rel_q8 && !row_open_q) || rel_o.beat == rel_row_last);
      ion_rob_q8_beat_order :
      assert (!(rel_valid_o && row_open_q)
              || (rel_q8 && rel_row_last == row_open_last_q && rel_o.beat == row_next_q));
      ion_rob_q8_beats_idle : assert (u_dut.free_tags_q != Tags || u_dut.free_beats_q == Beats);
      ion_rob_q8_joined_live :
      assert (!(u_dut.tag_freed && u_dut.out_joined) || tag_live_q[u_dut.out_tag_q+tag_t'(1)]);
`endif

`ifdef ION_FV_DATA
      // The tracked request's beats carry their own data and their own read's error
      if (trk_unit) begin
        if (trk_read_q) begin
          ion_rob_q_beat_data :
          assert (rel_o.data[7:0] == {trk_address_q[trk_part], trk_read_beat});
          ion_rob_q_beat_err : assert (rel_o.err == trk_err_q[trk_part]);
        end else begin
          ion_rob_q_token_err : assert (!rel_o.err);
        end
      end
`endif

`ifdef ION_FV_COVER
      // Reach whole Q8 rows of each shape within the depth of the bounded tasks
      cover (trk_end && trk_q8_q && trk_split_q == trk_last_unit_q + beat_t'(1));
      cover (trk_end && trk_q8_q && trk_split_q < trk_last_unit_q && trk_err_q == 2'b10);
      cover (trk_end && trk_q8_q && trk_split_q == trk_last_unit_q && trk_err_q == 2'b01);
      cover (trk_end && trk_q8_q && trk_last_unit_q == beat_t'(3));
      cover (u_dut.release_read && u_dut.gen_q8.lead_pending && u_dut.free_beats_q == '0);
      cover (head_wait_q == 5'(ReleaseBound - 1));
`endif

`ifdef ION_FV_PROGRESS
      // A complete head request leaves a unit within the bound
      ion_rob_q_progress : assert (head_wait_q < 5'(ReleaseBound));
`endif
    end
  end

endmodule
