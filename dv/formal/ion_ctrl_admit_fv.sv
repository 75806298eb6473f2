// Job admission proof

module ion_ctrl_admit_fv
  import ion_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         head_valid_i,
    input ion_job_t                     head_i,
    input logic          [         1:0] ring_abort_i,
    input logic                         lookup_ready_i,
    input ion_tbl_desc_t                lookup_desc_i,
    input logic          [GenWidth-1:0] lookup_gen_i,
    input logic          [         3:0] slot_held_i,
    input logic                         admit_ready_i,
    input logic                         cpl_offer,
    input logic                         cpl_err_i
);

  // Reduced build S sizes
  function automatic ion_cfg_t reduced();
    ion_cfg_t cfg;
    cfg           = IonCfgS;
    cfg.num_rings = 2;
    cfg.num_jobs  = 4;
    return cfg;
  endfunction

  localparam ion_cfg_t Cfg = reduced();
  localparam int unsigned Rings = Cfg.num_rings;
  localparam int unsigned Jobs = Cfg.num_jobs;

  typedef logic [JobWidth-1:0] slot_t;
  typedef logic [2:0] count_t;

  typedef struct packed {
    slot_t                slot;
    logic [RingWidth-1:0] ring;
    logic [SeqWidth-1:0]  seq;
  } job_t;

  logic                            head_ready_o;
  logic                            lookup_valid_o;
  logic       [    TableWidth-1:0] lookup_table_o;
  slot_t                           lookup_slot_o;
  logic                            lookup_hold_o;
  logic                            lookup_rsp_valid_i;
  logic                            admit_valid_o;
  ion_admit_t                      admit_o;
  ion_job_t                        job_table_o        [ Jobs];
  logic                            cpl_valid_i;
  slot_t                           cpl_job_i;
  logic       [      SeqWidth-1:0] ring_cpl_idx_o     [Rings];
  logic       [         Rings-1:0] ring_busy_o;
  logic       [         Rings-1:0] cpl_done_o;
  logic       [         Rings-1:0] cpl_err_o;
  logic       [$clog2(Jobs+1)-1:0] jobs_in_flight_o;

  ion_ctrl_admit #(
      .Cfg(Cfg)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_valid_i      (head_valid_i),
      .head_ready_o      (head_ready_o),
      .head_i            (head_i),
      .ring_abort_i      (ring_abort_i),
      .ring_reset_i      ('0),
      .lookup_valid_o    (lookup_valid_o),
      .lookup_ready_i    (lookup_ready_i),
      .lookup_table_o    (lookup_table_o),
      .lookup_slot_o     (lookup_slot_o),
      .lookup_hold_o     (lookup_hold_o),
      .lookup_rsp_valid_i(lookup_rsp_valid_i),
      .lookup_desc_i     (lookup_desc_i),
      .lookup_gen_i      (lookup_gen_i),
      .slot_held_i       (slot_held_i),
      .admit_valid_o     (admit_valid_o),
      .admit_ready_i     (admit_ready_i),
      .admit_o           (admit_o),
      .job_table_o       (job_table_o),
      .cpl_valid_i       (cpl_valid_i),
      .cpl_job_i         (cpl_job_i),
      .cpl_err_i         (cpl_err_i),
      .ring_cpl_idx_o    (ring_cpl_idx_o),
      .ring_busy_o       (ring_busy_o),
      .cpl_done_o        (cpl_done_o),
      .cpl_err_o         (cpl_err_o),
      .jobs_in_flight_o  (jobs_in_flight_o)
  );

  // Start from reset
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
    assume (rst_n != first_q);
  end

  // Handshakes
  logic load;
  logic admit_fire;

  assign load       = head_valid_i && head_ready_o;
  assign admit_fire = admit_valid_o && admit_ready_i;

  // The version manager answers a lookup in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_rsp_valid_i <= 1'b0;
    end else begin
      lookup_rsp_valid_i <= lookup_valid_o && lookup_ready_i;
    end
  end

  // The queue head holds until taken and numbers each ring's descriptors in order
  logic                    head_wait_q;
  ion_job_t                head_q;
  logic     [SeqWidth-1:0] next_seq_q  [Rings];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= 1'b0;
      head_q      <= '0;
      for (int ring = 0; ring < Rings; ring++) begin
        next_seq_q[ring] <= '0;
      end
    end else begin
      head_wait_q <= head_valid_i && !head_ready_o;
      head_q      <= head_i;
      if (load) begin
        next_seq_q[head_i.ring[0]] <= head_i.seq + SeqWidth'(1);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (head_wait_q) begin
        assume (head_valid_i && head_i == head_q);
      end
      if (head_valid_i) begin
        assume (32'(head_i.ring) < Rings);
        assume (head_i.seq == next_seq_q[head_i.ring[0]]);
      end
    end
  end

  // Jobs taken but not yet handed on, and handed on but not yet complete
  job_t loaded_q[Jobs];
  count_t loaded_count_q;
  job_t running_q[Jobs];
  job_t completing_q;
  count_t running_count_q;
  job_t load_entry;

  assign load_entry.slot = u_dut.free_slot;
  assign load_entry.ring = head_i.ring;
  assign load_entry.seq = head_i.seq;

  // The merge unit completes jobs in the order that they were handed on
  assign cpl_valid_i = cpl_offer && (running_count_q != '0);
  assign cpl_job_i = running_q[0].slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_count_q  <= '0;
      running_count_q <= '0;
      for (int index = 0; index < Jobs; index++) begin
        loaded_q[index]  <= '0;
        running_q[index] <= '0;
      end
      completing_q <= '0;
    end else begin
      if (admit_fire) begin
        for (int index = 0; index < Jobs - 1; index++) begin
          loaded_q[index] <= loaded_q[index+1];
        end
      end
      if (load) begin
        loaded_q[2'(loaded_count_q-count_t'(admit_fire))] <= load_entry;
      end
      loaded_count_q <= loaded_count_q + count_t'(load) - count_t'(admit_fire);

      if (cpl_valid_i) begin
        completing_q <= running_q[0];
        for (int index = 0; index < Jobs - 1; index++) begin
          running_q[index] <= running_q[index+1];
        end
      end
      if (admit_fire) begin
        running_q[2'(running_count_q-count_t'(cpl_valid_i))] <= loaded_q[0];
      end
      running_count_q <= running_count_q + count_t'(admit_fire) - count_t'(cpl_valid_i);
    end
  end

  // Jobs in flight, oldest first: the completing one, the running ones, then those not handed on
  localparam int unsigned ListLength = 2 * Jobs + 1;

  job_t   list       [ListLength];
  logic   listed     [ListLength];
  count_t order_base;
  count_t pend_base;
  count_t req_base;

  assign order_base = count_t'(u_dut.admit_valid_q);
  assign pend_base  = order_base + count_t'(u_dut.u_order.fill);
  assign req_base   = pend_base + count_t'(u_dut.u_pend.fill);

  always_comb begin
    for (int index = 0; index < ListLength; index++) begin
      list[index]   = '0;
      listed[index] = 1'b0;
    end
    list[0]   = completing_q;
    listed[0] = u_dut.cpl_valid_q;
    for (int index = 0; index < Jobs; index++) begin
      list[1+index]        = running_q[index];
      listed[1+index]      = count_t'(index) < running_count_q;
      list[1+Jobs+index]   = loaded_q[index];
      listed[1+Jobs+index] = count_t'(index) < loaded_count_q;
    end
  end

  // Position of each list entry within its own ring
  logic [SeqWidth-1:0] ring_rank[ListLength];
  logic [SeqWidth-1:0] ring_total[Rings];

  always_comb begin
    for (int ring = 0; ring < Rings; ring++) begin
      ring_total[ring] = '0;
    end
    for (int index = 0; index < ListLength; index++) begin
      ring_rank[index] = ring_total[list[index].ring[0]];
      if (listed[index]) begin
        ring_total[list[index].ring[0]] = ring_total[list[index].ring[0]] + SeqWidth'(1);
      end
    end
  end

  // Invariants that carry the proof
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!first_q);
      assert (u_dut.u_pend.fill <= 3'd4 && u_dut.u_order.fill <= 3'd4);
      assert (u_dut.u_pend.write_pointer == u_dut.u_pend.read_pointer + 2'(u_dut.u_pend.fill));
      assert (u_dut.u_order.write_pointer == u_dut.u_order.read_pointer + 2'(u_dut.u_order.fill));
      assert (32'(u_dut.u_pend.fill) == 32'(lookup_rsp_valid_i));
      assert (loaded_count_q == req_base + count_t'(u_dut.req_valid_q));
      assert (32'(u_dut.in_flight_q) == 32'(loaded_count_q) + 32'(running_count_q)
              + 32'(u_dut.cpl_valid_q));
      assert ($countones(u_dut.busy_q) == 32'(u_dut.in_flight_q));
      if (u_dut.cpl_valid_q) begin
        assert (u_dut.cpl_job_q == completing_q.slot);
      end
      if (u_dut.admit_valid_q) begin
        assert (u_dut.admit_q.slot == loaded_q[0].slot);
        assert (u_dut.admit_q.job.seq == loaded_q[0].seq);
        assert (u_dut.admit_q.job.ring == loaded_q[0].ring);
      end
      for (int index = 0; index < Jobs; index++) begin
        if (count_t'(index) < count_t'(u_dut.u_order.fill)) begin
          assert (u_dut.u_order.storage[2'(u_dut.u_order.read_pointer) + 2'(index)]
                  == loaded_q[2'(order_base) + 2'(index)].slot);
        end
        if (count_t'(index) < count_t'(u_dut.u_pend.fill)) begin
          assert (u_dut.u_pend.storage[2'(u_dut.u_pend.read_pointer) + 2'(index)].slot
                  == loaded_q[2'(pend_base) + 2'(index)].slot);
        end
      end
      if (u_dut.req_valid_q) begin
        assert (u_dut.req_slot_q == loaded_q[2'(req_base)].slot);
      end
      for (int index = 0; index < ListLength; index++) begin
        if (listed[index]) begin
          assert (32'(list[index].slot) < Jobs);
          assert (u_dut.busy_q[list[index].slot]);
          assert (u_dut.jobs_q[list[index].slot].seq == list[index].seq);
          assert (u_dut.jobs_q[list[index].slot].ring == list[index].ring);
          assert (32'(list[index].ring) < Rings);
          assert (list[index].seq == u_dut.cpl_idx_q[list[index].ring[0]] + ring_rank[index]);
          for (int other = 0; other < index; other++) begin
            if (listed[other]) begin
              assert (list[other].slot != list[index].slot);
            end
          end
        end
      end
      for (int ring = 0; ring < Rings; ring++) begin
        assert (next_seq_q[ring] == u_dut.cpl_idx_q[ring] + ring_total[ring]);
      end
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // Every job taken is handed on once, in the order taken
      if (load) begin
        assert (loaded_count_q + running_count_q < count_t'(Jobs) + count_t'(cpl_valid_i));
      end
      if (admit_fire) begin
        assert (loaded_count_q != '0);
        assert (admit_o.slot == loaded_q[0].slot);
        assert (admit_o.job.ring == loaded_q[0].ring);
        assert (admit_o.job.seq == loaded_q[0].seq);
      end

      // Each ring completes its descriptors in order
      for (int ring = 0; ring < Rings; ring++) begin
        if (cpl_done_o[ring]) begin
          assert (u_dut.jobs_q[u_dut.cpl_job_q].seq == ring_cpl_idx_o[ring]);
        end
      end
    end
  end

endmodule
