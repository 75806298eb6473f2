// Job admission and completion

module ion_ctrl_admit
  import ion_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       head_valid_i,
    output logic                                       head_ready_o,
    input  ion_job_t                                   head_i,
    input  logic          [         Cfg.num_rings-1:0] ring_abort_i,
    input  logic          [         Cfg.num_rings-1:0] ring_reset_i,
    output logic                                       lookup_valid_o,
    input  logic                                       lookup_ready_i,
    output logic          [            TableWidth-1:0] lookup_table_o,
    output logic          [              JobWidth-1:0] lookup_slot_o,
    output logic                                       lookup_hold_o,
    input  logic                                       lookup_rsp_valid_i,
    input  ion_tbl_desc_t                              lookup_desc_i,
    input  logic          [              GenWidth-1:0] lookup_gen_i,
    input  logic          [          Cfg.num_jobs-1:0] slot_held_i,
    output logic                                       admit_valid_o,
    input  logic                                       admit_ready_i,
    output ion_admit_t                                 admit_o,
    output ion_job_t                                   job_table_o       [ Cfg.num_jobs],
    input  logic                                       cpl_valid_i,
    input  logic          [              JobWidth-1:0] cpl_job_i,
    input  logic                                       cpl_err_i,
    output logic          [              SeqWidth-1:0] ring_cpl_idx_o    [Cfg.num_rings],
    output logic          [         Cfg.num_rings-1:0] ring_busy_o,
    output logic          [         Cfg.num_rings-1:0] cpl_done_o,
    output logic          [         Cfg.num_rings-1:0] cpl_err_o,
    output logic          [$clog2(Cfg.num_jobs+1)-1:0] jobs_in_flight_o
);

  localparam int unsigned Rings = Cfg.num_rings;
  localparam int unsigned Jobs = Cfg.num_jobs;
  localparam int unsigned JobCountWidth = $clog2(Jobs + 1);
  localparam int unsigned PendDepth = 4;
  localparam int unsigned PendCountWidth = $clog2(PendDepth + 1);
  localparam int unsigned RowBeatLow = 4;

  typedef logic [JobWidth-1:0] slot_t;
  typedef logic [JobCountWidth-1:0] job_count_t;

  typedef struct packed {
    slot_t slot;
    logic  hold;
  } pend_t;

  // Job slots
  ion_job_t                        jobs_q        [ Jobs];
  logic       [          Jobs-1:0] busy_q;
  logic       [          Jobs-1:0] free_slots;
  logic                            free_found;
  slot_t                           free_slot;
  job_count_t                      in_flight_q;

  // Lookup request
  logic                            load;
  logic                            head_failed;
  logic                            head_aborted;
  ion_job_t                        head_job;
  logic                            req_valid_q;
  slot_t                           req_slot_q;
  logic       [    TableWidth-1:0] req_table_q;
  logic                            req_hold_q;
  logic                            lookup_fire;

  // Lookup response
  pend_t                           pend_in;
  logic                            pend_ready;
  logic                            pend_valid;
  pend_t                           pend;
  logic       [PendCountWidth-1:0] pend_count;
  logic                            table_bad;

  // Hand-off in admission order
  logic                            order_ready;
  logic                            order_valid;
  slot_t                           order_slot;
  logic                            order_pop;
  logic       [$clog2(Jobs+1)-1:0] order_count;
  logic                            admit_valid_q;
  ion_admit_t                      admit_q;

  // Completion
  logic                            cpl_valid_q;
  slot_t                           cpl_job_q;
  logic                            cpl_err_q;
  logic       [     RingWidth-1:0] cpl_ring;
  logic       [      SeqWidth-1:0] cpl_idx_q     [Rings];
  job_count_t                      ring_jobs_q   [Rings];

  // Pick the lowest free slot
  assign free_slots = ~busy_q & ~slot_held_i;

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int unsigned slot = 0; slot < Jobs; slot++) begin
      if (!free_found && free_slots[slot]) begin
        free_found = 1'b1;
        free_slot  = slot_t'(slot);
      end
    end
  end

  // Check the queue head
  assign head_failed  = head_i.status.desc_read_err || head_i.status.invalid_desc;
  assign head_aborted = ring_abort_i[head_i.ring];

  always_comb begin
    head_job                = head_i;
    head_job.status.aborted = head_aborted;
    if (head_aborted) begin
      head_job.num_bags    = '0;
      head_job.num_indices = '0;
    end
  end

  // Take the head into a slot
  // The lookup waits in a register so that its slot and hold stay stable until taken, and a new
  // head is taken only while the response list has room for it.
  assign lookup_fire = req_valid_q && lookup_ready_i;
  assign load         = head_valid_i && free_found && (!req_valid_q || lookup_ready_i) &&
      (32'(pend_count) + 32'(req_valid_q) < PendDepth);
  assign head_ready_o = load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_slot_q  <= '0;
      req_table_q <= '0;
      req_hold_q  <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
      req_slot_q  <= free_slot;
      req_table_q <= head_i.table_id;
      req_hold_q  <= !head_failed && !head_aborted;
    end else if (lookup_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  assign lookup_valid_o = req_valid_q;
  assign lookup_table_o = req_table_q;
  assign lookup_slot_o  = req_slot_q;
  assign lookup_hold_o  = req_hold_q;

  // Lookups awaiting their response
  assign pend_in.slot   = req_slot_q;
  assign pend_in.hold   = req_hold_q;

  ion_fifo #(
      .data_t(pend_t),
      .Depth (PendDepth)
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_fire),
      .in_ready (pend_ready),
      .in_data  (pend_in),
      .out_valid(pend_valid),
      .out_ready(lookup_rsp_valid_i),
      .out_data (pend),
      .count    (pend_count)
  );

  assign table_bad = pend.hold && !lookup_desc_i.valid;

  // Take the table format only where the build has Q8 tables
  logic lookup_q8;

  if (Cfg.quant) begin : gen_q8_format
    assign lookup_q8 = lookup_desc_i.q8;
  end else begin : gen_bf16_format
    assign lookup_q8 = 1'b0;
  end

  // Reserved descriptor bits and the low dimension bits carry nothing here
  logic unused_desc_bits;
  assign unused_desc_bits = ^{lookup_desc_i.reserved, lookup_desc_i.dim[RowBeatLow-1:0],
      lookup_desc_i.q8};

  // Job table
  for (genvar slot = 0; slot < Jobs; slot++) begin : gen_slot
    logic take_here;
    logic fill_here;
    logic done_here;

    assign take_here = load && (free_slot == slot_t'(slot));
    assign fill_here = lookup_rsp_valid_i && (pend.slot == slot_t'(slot));
    assign done_here = cpl_valid_q && (cpl_job_q == slot_t'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        jobs_q[slot] <= '0;
        busy_q[slot] <= 1'b0;
      end else begin
        if (take_here) begin
          jobs_q[slot] <= head_job;
          busy_q[slot] <= 1'b1;
        end else if (done_here) begin
          busy_q[slot] <= 1'b0;
        end

        // Latch the table version
        if (fill_here) begin
          jobs_q[slot].gen        <= lookup_gen_i;
          jobs_q[slot].held       <= pend.hold && lookup_desc_i.valid;
          jobs_q[slot].tbl_base   <= lookup_desc_i.base;
          jobs_q[slot].tbl_rows   <= lookup_desc_i.rows;
          jobs_q[slot].tbl_stride <= lookup_desc_i.stride;
          jobs_q[slot].tbl_q8     <= lookup_q8;
          jobs_q[slot].row_beats  <= lookup_desc_i.dim[RowBeatLow+:5];
          if (table_bad) begin
            jobs_q[slot].status.invalid_table <= 1'b1;
            jobs_q[slot].num_bags             <= '0;
            jobs_q[slot].num_indices          <= '0;
          end
        end
      end
    end

    assign job_table_o[slot] = jobs_q[slot];
  end

  // Admission order
  ion_fifo #(
      .data_t(slot_t),
      .Depth (Jobs)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_rsp_valid_i),
      .in_ready (order_ready),
      .in_data  (pend.slot),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_slot),
      .count    (order_count)
  );

  // Hand jobs to the streamer
  assign order_pop = order_valid && (!admit_valid_q || admit_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_valid_q <= 1'b0;
      admit_q       <= '0;
    end else if (order_pop) begin
      admit_valid_q <= 1'b1;
      admit_q.slot  <= order_slot;
      admit_q.job   <= jobs_q[order_slot];
    end else if (admit_ready_i) begin
      admit_valid_q <= 1'b0;
    end
  end

  assign admit_valid_o = admit_valid_q;
  assign admit_o       = admit_q;

  // Complete one cycle after the report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
      cpl_job_q   <= '0;
      cpl_err_q   <= 1'b0;
    end else begin
      cpl_valid_q <= cpl_valid_i;
      cpl_job_q   <= cpl_job_i;
      cpl_err_q   <= cpl_err_i;
    end
  end

  assign cpl_ring = jobs_q[cpl_job_q].ring;

  // Ring completion indices and job counts
  for (genvar ring = 0; ring < Rings; ring++) begin : gen_ring
    logic take_here;
    logic done_here;

    assign take_here = load && (head_i.ring == RingWidth'(ring));
    assign done_here = cpl_valid_q && (cpl_ring == RingWidth'(ring));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cpl_idx_q[ring]   <= '0;
        ring_jobs_q[ring] <= '0;
      end else begin
        if (ring_reset_i[ring]) begin
          cpl_idx_q[ring] <= '0;
        end else if (done_here) begin
          cpl_idx_q[ring] <= cpl_idx_q[ring] + SeqWidth'(1);
        end
        ring_jobs_q[ring] <= ring_jobs_q[ring] + job_count_t'(take_here) - job_count_t'(done_here);
      end
    end

    assign ring_cpl_idx_o[ring] = cpl_idx_q[ring];
    assign ring_busy_o[ring]    = (ring_jobs_q[ring] != '0);
    assign cpl_done_o[ring]     = done_here;
    assign cpl_err_o[ring]      = done_here && cpl_err_q;
  end

  // Jobs in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + job_count_t'(load) - job_count_t'(cpl_valid_q);
    end
  end

  assign jobs_in_flight_o = in_flight_q;

  // Assertions
`ifndef SYNTHESIS
  ion_ctrl_admit_cpl_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid_i |-> busy_q[cpl_job_i] && !(cpl_valid_q && cpl_job_q == cpl_job_i))
  else $error("ion_ctrl_admit: completion for a slot that holds no job");

  ion_ctrl_admit_lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid_o && !lookup_ready_i |=> lookup_valid_o &&
        $stable(
      {lookup_table_o, lookup_slot_o, lookup_hold_o}
  ))
  else $error("ion_ctrl_admit: lookup changed before it was taken");

  ion_ctrl_admit_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_fire |-> pend_ready)
  else $error("ion_ctrl_admit: lookup list overflow");

  ion_ctrl_admit_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid_i |-> pend_valid)
  else $error("ion_ctrl_admit: lookup response without a lookup");

  ion_ctrl_admit_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid_i |-> order_ready)
  else $error("ion_ctrl_admit: admission order list overflow");

  ion_ctrl_admit_admit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    admit_valid_o && !admit_ready_i |=> admit_valid_o && $stable(
      admit_o
  ))
  else $error("ion_ctrl_admit: admitted job changed before it was taken");

  ion_ctrl_admit_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    load |-> !busy_q[free_slot] && !slot_held_i[free_slot])
  else $error("ion_ctrl_admit: job taken into a busy slot");

  ion_ctrl_admit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(in_flight_q) <= Jobs && 32'(order_count) <= 32'(in_flight_q))
  else $error("ion_ctrl_admit: more jobs in flight than slots");

  // Completions on each ring follow its descriptor order
  ion_ctrl_admit_cpl_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid_q |-> jobs_q[cpl_job_q].seq == cpl_idx_q[cpl_ring])
  else
    $error(
        "ion_ctrl_admit: ring %0d completes descriptor %0d, expected %0d",
        cpl_ring,
        jobs_q[cpl_job_q].seq,
        cpl_idx_q[cpl_ring]
    );

  // Jobs taken, in order, for checks only
  slot_t taken_order[$];
  logic order_wrong_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_order.delete();
      order_wrong_q <= 1'b0;
    end else begin
      order_wrong_q <= 1'b0;
      if (admit_valid_o && admit_ready_i) begin
        if (taken_order.size() == 0 || taken_order[0] != admit_o.slot) begin
          order_wrong_q <= 1'b1;
        end
        if (taken_order.size() != 0) begin
          void'(taken_order.pop_front());
        end
      end
      if (load) begin
        taken_order.push_back(free_slot);
      end
    end
  end

  // Every job taken is handed on once, in the order taken
  ion_ctrl_admit_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_wrong_q)
  else $error("ion_ctrl_admit: job handed on out of admission order");

  ion_ctrl_admit_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ring_reset_i & ~ring_busy_o) == ring_reset_i)
  else $error("ion_ctrl_admit: ring reset while the ring has jobs");
`endif

endmodule
