// Descriptor fetch proof

module ion_ctrl_fetch_fv
  import ion_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [AddrWidth-1:0] base_pick      [NumRings],
    input logic [          3:0] size_pick      [NumRings],
    input logic [ SeqWidth-1:0] ring_prod_i    [NumRings],
    input logic [          3:0] ring_weight_i  [NumRings],
    input logic [ NumRings-1:0] ring_fetch_en_i,
    input logic                 desc_ar_ready_i,
    input logic                 r_offer,
    input logic [          1:0] r_resp,
    input logic [DataWidth-1:0] r_data,
    input logic                 head_ready_i,
    input logic [RingWidth-1:0] watch_pick
);

  localparam ion_cfg_t Cfg = IonCfgS;
  localparam int unsigned Rings = Cfg.num_rings;
  localparam int unsigned QueueDepth = Cfg.desc_queue_depth;

  logic        [AddrWidth-1:0] ring_desc_base_i[Rings];
  logic        [          3:0] ring_size_i     [Rings];
  logic        [AddrWidth-1:0] ring_cpl_base_i [Rings];
  logic        [ SeqWidth-1:0] ring_cons_o     [Rings];
  logic        [    Rings-1:0] ring_busy_o;
  logic        [    Rings-1:0] desc_err_o;
  logic                        desc_ar_valid_o;
  ion_rd_req_t                 desc_ar_o;
  logic                        desc_r_valid_i;
  ion_rd_rsp_t                 desc_r_i;
  logic                        head_valid_o;
  ion_job_t                    head_o;

  ion_ctrl_fetch #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_desc_base_i(ring_desc_base_i),
      .ring_size_i     (ring_size_i),
      .ring_cpl_base_i (ring_cpl_base_i),
      .ring_prod_i     (ring_prod_i),
      .ring_weight_i   (ring_weight_i),
      .ring_fetch_en_i (ring_fetch_en_i),
      .ring_reset_i    ('0),
      .ring_cons_o     (ring_cons_o),
      .ring_busy_o     (ring_busy_o),
      .desc_err_o      (desc_err_o),
      .desc_ar_valid_o (desc_ar_valid_o),
      .desc_ar_ready_i (desc_ar_ready_i),
      .desc_ar_o       (desc_ar_o),
      .desc_r_valid_i  (desc_r_valid_i),
      .desc_r_i        (desc_r_i),
      .head_valid_o    (head_valid_o),
      .head_ready_i    (head_ready_i),
      .head_o          (head_o)
  );

  // Start from reset
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
    assume (rst_n != first_q);
  end

  // Ring bases and sizes hold while the proof runs
  logic [AddrWidth-1:0] base_q[Rings];
  logic [          3:0] size_q[Rings];

  for (genvar ring = 0; ring < Rings; ring++) begin : gen_ring_setup
    assign ring_desc_base_i[ring] = first_q ? base_pick[ring] : base_q[ring];
    assign ring_size_i[ring]      = first_q ? size_pick[ring] : size_q[ring];
    assign ring_cpl_base_i[ring]  = '0;

    always @(posedge clk) begin
      base_q[ring] <= ring_desc_base_i[ring];
      size_q[ring] <= ring_size_i[ring];
    end
  end

  // Memory answers each descriptor read in order, two beats a descriptor
  logic [2:0] reads_q;
  logic [3:0] beats_q [QueueDepth];
  logic [3:0] beat_q;
  logic       ar_fire;
  logic       r_last;

  assign ar_fire = desc_ar_valid_o && desc_ar_ready_i;
  assign desc_r_valid_i = r_offer && (reads_q != '0);
  assign r_last = (beat_q == beats_q[0]);

  always_comb begin
    desc_r_i      = '0;
    desc_r_i.id   = DescId;
    desc_r_i.data = r_data;
    desc_r_i.resp = r_resp;
    desc_r_i.last = r_last;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
      beat_q  <= '0;
      for (int index = 0; index < QueueDepth; index++) begin
        beats_q[index] <= '0;
      end
    end else begin
      if (desc_r_valid_i) begin
        beat_q <= r_last ? '0 : beat_q + 4'd1;
      end
      if (desc_r_valid_i && r_last) begin
        for (int index = 0; index < QueueDepth - 1; index++) begin
          beats_q[index] <= beats_q[index+1];
        end
      end
      if (ar_fire) begin
        beats_q[3'(reads_q)-3'(desc_r_valid_i&&r_last)] <= desc_ar_o.len[3:0];
      end
      reads_q <= reads_q + 3'(ar_fire) - 3'(desc_r_valid_i && r_last);
    end
  end

  // Watch one ring, chosen by the solver in the first cycle
  logic [RingWidth-1:0] watch_q;
  logic [RingWidth-1:0] watch;

  assign watch = first_q ? watch_pick : watch_q;

  always @(posedge clk) begin
    watch_q <= watch;
  end

  // Turns of other rings while the watched ring waits, and reads due two cycles after a turn starts
  logic [RingWidth:0] turns_q;
  logic               pick_taken;
  logic               turn_start;
  logic [        1:0] read_due_q;

  assign pick_taken = (u_dut.state_q == 2'd0) && u_dut.pick_found && (u_dut.free_entries != '0);
  assign turn_start = (u_dut.state_q == 2'd1) && u_dut.turn_ok && (u_dut.free_entries != '0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turns_q    <= '0;
      read_due_q <= '0;
    end else begin
      if (!u_dut.eligible[watch] || (pick_taken && u_dut.pick_ring == watch)) begin
        turns_q <= '0;
      end else if (pick_taken) begin
        turns_q <= turns_q + (RingWidth + 1)'(1);
      end
      read_due_q <= {read_due_q[0], turn_start && (u_dut.ring_q == watch)};
    end
  end

  // Descriptors reach the queue once each, in ring order
  logic [SeqWidth-1:0] expect_q[Rings];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < Rings; ring++) begin
        expect_q[ring] <= '0;
      end
    end else if (u_dut.desc_done) begin
      expect_q[u_dut.info.ring] <= u_dut.entry.seq + SeqWidth'(1);
    end
  end

`ifdef ION_FV_ONCE
  // Invariants that carry the order proof
  typedef logic [SeqWidth-1:0] seq_t;

  seq_t reads_end [Rings];
  seq_t head_next;

  assign head_next = u_dut.info.seq + seq_t'(u_dut.desc_num_q);

  // Descriptors read but not yet queued
  logic [5:0] outstanding;

  always_comb begin
    outstanding = '0;
    for (int index = 0; index < QueueDepth; index++) begin
      if (3'(index) < 3'(u_dut.u_info.fill)) begin
        outstanding = outstanding
            + 6'(u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].count);
      end
    end
    outstanding = outstanding - ((u_dut.u_info.fill != '0) ? 6'(u_dut.desc_num_q) : 6'd0);
  end

  // Each read after the head starts where the previous read of its ring ends
  logic [QueueDepth-1:0] chained;

  always_comb begin
    seq_t running[Rings];
    for (int ring = 0; ring < Rings; ring++) begin
      running[ring] = expect_q[ring];
    end
    chained = '0;
    for (int index = 0; index < QueueDepth; index++) begin
      chained[index] = (index == 0)
          || (u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].seq
              == running[u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].ring]);
      running[u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].ring] =
          u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].seq
          + seq_t'(u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].count);
    end
  end

  always_comb begin
    for (int ring = 0; ring < Rings; ring++) begin
      reads_end[ring] = expect_q[ring];
      for (int index = 0; index < QueueDepth; index++) begin
        if (3'(index) < 3'(u_dut.u_info.fill)
            && u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].ring
               == RingWidth'(ring)) begin
          reads_end[ring] = u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].seq
              + seq_t'(u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].count);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (!first_q);
      assert (u_dut.u_info.fill <= 3'd4);
      assert (u_dut.u_info.write_pointer == u_dut.u_info.read_pointer + 2'(u_dut.u_info.fill));
      assert (reads_q == 3'(u_dut.u_info.fill));
      assert (u_dut.u_queue.fill <= 3'd4 && u_dut.reserved_q <= 3'd4);
      assert (32'(u_dut.reserved_q) == 32'(u_dut.u_queue.fill) + 32'(outstanding));
      if (u_dut.state_q == 2'd2) begin
        assert (u_dut.turn_cap_q <= u_dut.free_entries);
      end
      if (u_dut.state_q == 2'd3) begin
        assert (u_dut.count_q <= u_dut.free_entries);
      end
      assert (beat_q == {u_dut.desc_num_q[2:0], u_dut.beat_high_q});
      for (int index = 0; index < QueueDepth; index++) begin
        if (3'(index) < 3'(u_dut.u_info.fill)) begin
          assert (u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].count != '0);
          assert (u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].count <= 3'd4);
          assert (beats_q[index]
                  == {u_dut.u_info.storage[2'(u_dut.u_info.read_pointer)+2'(index)].count, 1'b0}
                     - 4'd1);
        end
      end
      if (u_dut.u_info.fill != '0) begin
        assert (u_dut.desc_num_q < u_dut.info.count);
        assert (expect_q[u_dut.info.ring] == head_next);
        if (u_dut.desc_num_q != '0) begin
          assert (u_dut.seq_run_q == head_next);
        end
      end else begin
        assert (u_dut.desc_num_q == '0 && !u_dut.beat_high_q);
      end
      for (int index = 1; index < QueueDepth; index++) begin
        if (3'(index) < 3'(u_dut.u_info.fill)) begin
          assert (chained[index]);
        end
      end
      for (int ring = 0; ring < Rings; ring++) begin
        assert (u_dut.cons_q[ring] == reads_end[ring]);
        assert (u_dut.cons_next_q[ring] == u_dut.cons_q[ring][15:2] + 14'd1);
      end
      if (u_dut.state_q == 2'd2 || u_dut.state_q == 2'd3) begin
        assert (u_dut.seq_q == u_dut.cons_q[u_dut.ring_q]);
      end
      if (u_dut.state_q == 2'd2) begin
        assert (u_dut.ring_cap_q != '0 && u_dut.ring_cap_q <= 3'd4);
        assert (u_dut.turn_cap_q != '0 && u_dut.turn_cap_q <= 3'd4);
      end
      if (u_dut.state_q == 2'd3) begin
        assert (u_dut.count_q != '0 && u_dut.count_q <= 3'd4);
      end
    end
  end
`endif

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef ION_FV_PROGRESS
      // An eligible ring is picked before another ring takes Rings turns, and reads at once
      assert (32'(turns_q) < Rings);
      if (u_dut.state_q == 2'd0 && u_dut.eligible[watch] && u_dut.free_entries != '0) begin
        assert (pick_taken);
      end
      if (read_due_q[1]) begin
        assert (desc_ar_valid_o && u_dut.ring_q == watch);
      end
`endif
`ifdef ION_FV_ONCE
      if (u_dut.desc_done) begin
        assert (u_dut.entry.seq == expect_q[u_dut.info.ring]);
      end
`endif
    end
  end

endmodule
