// Read tracker proof environment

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

  // Requests have a known kind and hold until taken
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
      if (wait_q) begin
        assume (req_valid_i && req_i == wait_req_q);
      end
    end
  end

  // Memory: reads queue per ID, return in order within an ID and in any order across IDs.
  // The including proof drives ar_read with the fields that its checks follow.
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
