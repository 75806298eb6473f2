// PQ top-k list proof

module ion_pq_topk_list_fv
  import ion_pq_pkg::*;
#(
    parameter int unsigned Cells      = 4,
    parameter int unsigned OrderWidth = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  shift,
    input logic                  in_valid,
    input logic [OrderWidth-1:0] in_order,
    input logic                  in_payload,
    input logic [    KWidth-1:0] k,
    input logic [OrderWidth-1:0] watch_pick
);

  // Counts saturate at twice the cells, above anything the list can hold
  localparam int unsigned CountWidth = $clog2(2 * Cells + 1);

  typedef logic [OrderWidth-1:0] order_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam count_t AllCells = count_t'(Cells);
  localparam count_t CountLimit = count_t'(2 * Cells);

  logic   head_valid;
  order_t head_order;
  logic   head_payload;
  logic   worst_valid;
  order_t worst_order;

  ion_pq_topk_list #(
      .Cells     (Cells),
      .OrderWidth(OrderWidth),
      .payload_t (logic)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .shift       (shift),
      .in_valid    (in_valid),
      .in_order    (in_order),
      .in_payload  (in_payload),
      .k           (k),
      .head_valid  (head_valid),
      .head_order  (head_order),
      .head_payload(head_payload),
      .worst_valid (worst_valid),
      .worst_order (worst_order)
  );

  // Start from reset
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
    assume (rst_n != first_q);
  end

  // Pick the watched order during reset and hold it
  order_t watch_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= watch_pick;
    end
  end

  // Count what the job inserted and drained since the last clear
  count_t            inserted_q;
  count_t            better_q;
  count_t            drained_q;
  count_t            quiet_q;
  logic              watch_in_q;
  logic              watch_payload_q;
  logic              watch_out_q;
  logic        [1:0] steady_q;
  logic [KWidth-1:0] k_q;
  logic              clear_q;
  count_t            job_count;
  count_t            k_count;
  logic              watch_insert;

  assign watch_insert = in_valid && (in_order == watch_q);
  assign k_count      = (32'(k) > Cells) ? AllCells : count_t'(k);
  assign job_count    = (inserted_q < k_count) ? inserted_q : k_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inserted_q      <= '0;
      better_q        <= '0;
      drained_q       <= '0;
      quiet_q         <= AllCells;
      watch_in_q      <= 1'b0;
      watch_payload_q <= 1'b0;
      watch_out_q     <= 1'b0;
      steady_q        <= '0;
      k_q             <= '0;
      clear_q         <= 1'b0;
    end else begin
      k_q     <= k;
      clear_q <= clear;
      if (in_valid) begin
        quiet_q <= count_t'(1);
      end else if (quiet_q != AllCells) begin
        quiet_q <= quiet_q + count_t'(1);
      end
      if (clear) begin
        steady_q <= '0;
      end else if (steady_q != 2'd2) begin
        steady_q <= steady_q + 2'd1;
      end
      if (clear) begin
        inserted_q  <= '0;
        better_q    <= '0;
        drained_q   <= '0;
        watch_in_q  <= 1'b0;
        watch_out_q <= 1'b0;
      end else begin
        if (in_valid && inserted_q != CountLimit) begin
          inserted_q <= inserted_q + count_t'(1);
        end
        if (in_valid && in_order < watch_q && better_q != CountLimit) begin
          better_q <= better_q + count_t'(1);
        end
        if (watch_insert) begin
          watch_in_q      <= 1'b1;
          watch_payload_q <= in_payload;
        end
        if (shift) begin
          drained_q <= drained_q + count_t'(1);
          if (watch_in_q && better_q == drained_q) begin
            watch_out_q <= 1'b1;
          end
        end
      end
    end
  end

  // Drive the list as the top-k unit does
  // A job's order keys are distinct, k holds from its first insertion to its
  // clear, a drain starts once no insertion came in the last k cycles, takes
  // at most min(k, inserted) entries, and nothing is inserted until the
  // clear that follows it.
  always @(posedge clk) begin
    if (rst_n) begin
      assume (k != '0 && 32'(k) <= Cells);
      assume (!(clear && shift));
      if (inserted_q != '0 || drained_q != '0) begin
        assume (k == k_q);
      end
      if (watch_insert) begin
        assume (!watch_in_q);
      end
      if (in_valid) begin
        assume (drained_q == '0);
      end
      if (shift) begin
        assume (!in_valid && quiet_q >= k_count && drained_q < job_count);
      end
    end
  end

  // Count the entries held and in flight
  // The last cell's pass register holds an entry on its way out, so it is
  // not counted.
  count_t present;
  count_t present_better;
  count_t present_watch;
  logic   all_better;
  logic   watch_payload_ok;

  always_comb begin
    present          = '0;
    present_better   = '0;
    present_watch    = '0;
    all_better       = 1'b1;
    watch_payload_ok = 1'b1;
    for (int unsigned index = 0; index < Cells; index++) begin
      if (u_dut.entry_valid[index]) begin
        present = present + count_t'(1);
        if (u_dut.entry_order[index] < watch_q) begin
          present_better = present_better + count_t'(1);
        end
        if (u_dut.entry_order[index] == watch_q) begin
          present_watch = present_watch + count_t'(1);
          if (u_dut.entry_payload[index] != watch_payload_q) begin
            watch_payload_ok = 1'b0;
          end
        end
      end
      if (!u_dut.entry_valid[index] || u_dut.entry_order[index] >= watch_q) begin
        all_better = 1'b0;
      end
      if (index + 1 < Cells && u_dut.pass_valid[index]) begin
        present = present + count_t'(1);
        if (u_dut.pass_order[index] < watch_q) begin
          present_better = present_better + count_t'(1);
        end
        if (u_dut.pass_order[index] == watch_q) begin
          present_watch = present_watch + count_t'(1);
          if (u_dut.pass_payload[index] != watch_payload_q) begin
            watch_payload_ok = 1'b0;
          end
        end
      end
    end
  end

  // Follow the k-th entry into the threshold registers
  logic   worst_ref_valid_q;
  order_t worst_ref_order_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_ref_valid_q <= 1'b0;
      worst_ref_order_q <= '0;
    end else begin
      worst_ref_valid_q <= 1'b0;
      worst_ref_order_q <= '0;
      for (int unsigned index = 0; index < Cells; index++) begin
        if (32'(k_q) == index + 1) begin
          worst_ref_valid_q <= u_dut.entry_valid[index];
          worst_ref_order_q <= u_dut.entry_order[index];
        end
      end
    end
  end

  // Checks
  always @(posedge clk) begin
    if (rst_n) begin
      // The entries form a sorted prefix of the chain, and what a cell
      // passes on ranks after what it keeps
      for (int unsigned index = 0; index + 1 < Cells; index++) begin
        if (u_dut.entry_valid[index+1]) begin
          assert (u_dut.entry_valid[index]);
          assert (u_dut.entry_order[index] <= u_dut.entry_order[index+1]);
        end
      end
      for (int unsigned index = 0; index < Cells; index++) begin
        if (u_dut.pass_valid[index]) begin
          assert (u_dut.entry_valid[index]);
          assert (u_dut.entry_order[index] <= u_dut.pass_order[index]);
        end
      end

      // A clear empties every cell and every wave
      if (clear_q) begin
        assert (u_dut.entry_valid == '0 && u_dut.pass_valid == '0);
      end

`ifdef ION_FV_INVARIANTS
      // Counter ranges
      assert (quiet_q != '0 && quiet_q <= AllCells);
      assert (inserted_q <= CountLimit && better_q <= inserted_q);
      assert (steady_q != 2'd3);
      assert (present_watch <= count_t'(1));
      assert (present_watch == '0 || (watch_in_q && !watch_out_q));

      // A wave in cell i's pass register left cell 0 i + 1 cycles ago
      for (int unsigned index = 0; index < Cells; index++) begin
        if (u_dut.pass_valid[index]) begin
          assert (32'(quiet_q) <= index + 1);
        end
      end

      // Filling: what is held is what was inserted, less what fell off the
      // end once every cell held a better entry
      if (drained_q == '0) begin
        assert (present <= inserted_q);
        assert (present_better <= better_q);
        assert ((&u_dut.entry_valid) || present == inserted_q);
        assert (all_better || present_better == better_q);
        assert (present_watch <= count_t'(1));
        assert (present_watch == '0 || watch_in_q);
        assert (!watch_in_q || present_watch == count_t'(1) || all_better);
        assert (watch_payload_ok);
        assert (!watch_out_q);
      end

      // Draining: no wave is left, and the entries still to leave are the
      // next best of the job
      if (drained_q != '0) begin
        assert (u_dut.pass_valid == '0);
        assert (drained_q <= job_count);
        for (int unsigned index = 0; index < Cells; index++) begin
          if (index + 32'(drained_q) < 32'(job_count)) begin
            assert (u_dut.entry_valid[index]);
            if (watch_in_q && better_q >= k_count) begin
              assert (u_dut.entry_order[index] < watch_q);
            end
          end
          if (u_dut.entry_valid[index] && u_dut.entry_order[index] == watch_q) begin
            assert (watch_in_q && !watch_out_q);
            assert (u_dut.entry_payload[index] == watch_payload_q);
          end
        end
        if (watch_in_q && !watch_out_q && better_q < k_count) begin
          assert (better_q >= drained_q);
          assert (u_dut.entry_valid[better_q-drained_q]);
          assert (u_dut.entry_order[better_q-drained_q] == watch_q);
        end
      end

      // Threshold registers
      assert (worst_valid == worst_ref_valid_q);
      if (worst_valid) begin
        assert (worst_order == worst_ref_order_q);
      end
      for (int unsigned index = 0; index < Cells; index++) begin
        assert (u_dut.worst_select_q[index] == (32'(k_q) == index + 1));
      end
      if (inserted_q == '0) begin
        assert (u_dut.entry_valid == '0);
      end
`endif

      // Once the first k cells are settled they hold the best min(k, inserted)
      // entries of the job in order, the watched one at its rank
      if (quiet_q >= k_count && drained_q == '0) begin
        for (int unsigned index = 0; index < Cells; index++) begin
          if (index < k_count) begin
            assert (u_dut.entry_valid[index] == (index < inserted_q));
            if (u_dut.entry_valid[index] && u_dut.entry_order[index] == watch_q) begin
              assert (watch_in_q && better_q == count_t'(index));
              assert (u_dut.entry_payload[index] == watch_payload_q);
            end
          end
        end
        if (watch_in_q && better_q < k_count) begin
          assert (u_dut.entry_valid[better_q] && u_dut.entry_order[better_q] == watch_q);
        end
      end

      // Every drain step takes the best entry left, the watched one exactly
      // at its rank and with its own payload
      if (shift) begin
        assert (head_valid);
        if (watch_in_q && !watch_out_q && better_q == drained_q) begin
          assert (head_order == watch_q && head_payload == watch_payload_q);
        end else begin
          assert (head_order != watch_q);
          if (watch_in_q && !watch_out_q) begin
            assert (head_order < watch_q);
          end
        end
      end
      if (watch_out_q) begin
        assert (watch_in_q && better_q < drained_q);
      end

      // The threshold is the k-th entry, so k entries of the job rank ahead
      // of anything that it filters out
      if (worst_valid && steady_q == 2'd2 && drained_q == '0) begin
        if (worst_order < watch_q) begin
          assert (better_q >= k_count);
        end
        if (worst_order == watch_q) begin
          assert (watch_in_q && better_q + count_t'(1) >= k_count);
        end
      end
    end
  end

`ifdef ION_FV_REACH
  // Show that the checks meet full lists, drops, drains and the threshold
  always @(posedge clk) begin
    if (rst_n) begin
      cover (shift && head_order == watch_q && better_q == count_t'(2) && inserted_q > AllCells);
      cover (shift && drained_q == AllCells - count_t'(1) && k_count == AllCells);
      cover (worst_valid && steady_q == 2'd2 && drained_q == '0 && worst_order < watch_q
             && k_count == count_t'(2));
      cover (quiet_q >= k_count && drained_q == '0 && k_count == AllCells && watch_in_q
             && better_q == AllCells - count_t'(1) && inserted_q == CountLimit);
    end
  end
`endif

endmodule
