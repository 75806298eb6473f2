// Metadata fetch

module ion_stream_fetch
  import ion_pkg::*;
  import ion_stream_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            job_valid_i,
    // The fetcher reads only the addresses and beat counts of a job
    /* verilator lint_off UNUSEDSIGNAL */
    input  ion_stream_job_t                 job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            abandon_i,
    output logic                            job_next_o,
    output array_marks_t                    issued_o,
    input  array_counts_t                   buffer_count_i,
    output logic                            meta_ar_valid_o,
    input  logic                            meta_ar_ready_i,
    output ion_rd_req_t                     meta_ar_o,
    input  logic                            meta_r_valid_i,
    input  ion_rd_rsp_t                     meta_r_i,
    output logic            [NumArrays-1:0] push_o,
    output ion_meta_beat_t                  push_beat_o
);

  typedef logic [BeatAddrWidth-1:0] beat_addr_t;
  typedef logic [ArrayBeatWidth-1:0] beat_count_t;
  typedef logic [BurstWidth-1:0] burst_t;
  typedef logic [BufferCountWidth-1:0] buffer_count_t;
  typedef logic [ArraySelWidth-1:0] array_sel_t;
  typedef logic [PageBeatWidth:0] page_room_t;

  // Burst in flight, in issue order
  typedef struct packed {
    array_sel_t array;
    burst_t     beats;
  } burst_info_t;

  localparam buffer_count_t Depths[NumArrays] = '{
      buffer_count_t'(OffsetsDepth),
      buffer_count_t'(IndexDepth),
      buffer_count_t'(WeightDepth)
  };

  // Array walk of the current job
  logic                                         loaded;
  beat_addr_t                                   next_addr     [NumArrays];
  beat_count_t                                  beats_left    [NumArrays];
  burst_t                                       chunk         [NumArrays];
  logic          [               NumArrays-1:0] busy;
  logic          [               NumArrays-1:0] array_done;

  // Buffer space
  buffer_count_t                                in_flight     [NumArrays];
  buffer_count_t                                room          [NumArrays];
  burst_t                                       burst         [NumArrays];
  beat_count_t                                  left_after    [NumArrays];
  beat_addr_t                                   addr_after    [NumArrays];
  logic          [               NumArrays-1:0] eligible;

  // Issue
  logic          [               NumArrays-1:0] grant;
  logic          [               NumArrays-1:0] last_grant;
  logic          [               NumArrays-1:0] after_last;
  logic          [               NumArrays-1:0] candidates;
  beat_addr_t                                   issue_addr;
  buffer_count_t                                issue_room;
  array_sel_t                                   grant_array;
  logic                                         ar_free;
  logic                                         issue;
  burst_t                                       issue_beats;
  logic                                         info_in_ready;
  logic                                         info_valid;
  logic          [$clog2(BurstsInFlight+1)-1:0] info_count;
  burst_info_t                                  info_head;
  burst_info_t                                  issue_info;
  burst_t                                       beat_in_burst;
  logic                                         burst_last;

  // Current job state
  for (genvar array = 0; array < NumArrays; array++) begin : gen_array_state
    localparam int unsigned AddrHighWidth = BeatAddrWidth - BurstWidth;
    localparam int unsigned LeftHighWidth = ArrayBeatWidth - BurstWidth;

    page_room_t                     page_room;
    burst_t                         limit;
    logic       [AddrHighWidth-1:0] addr_high;
    logic       [AddrHighWidth-1:0] addr_high_up;
    logic       [     BurstWidth:0] addr_low;
    logic       [LeftHighWidth-1:0] left_high;
    logic       [LeftHighWidth-1:0] left_high_down;
    logic       [     BurstWidth:0] left_low;

    assign array_done[array] = (beats_left[array] == '0);

    // Bound a burst by the page and the burst limit
    assign page_room = page_room_t'(PageBeats) - page_room_t'(next_addr[array][PageBeatWidth-1:0]);
    assign limit = (page_room < page_room_t'(MaxBurstBeats)) ? burst_t'(page_room) :
        burst_t'(MaxBurstBeats);

    // Keep the bound one cycle old, and skip the array for the cycle after it changes
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chunk[array] <= '0;
      end else if (beats_left[array] < beat_count_t'(limit)) begin
        chunk[array] <= burst_t'(beats_left[array]);
      end else begin
        chunk[array] <= limit;
      end
    end

    // Take a burst only while its beats have room
    assign room[array] = Depths[array] - buffer_count_i[array] - in_flight[array];
    assign burst[array] = (room[array] < buffer_count_t'(chunk[array])) ? burst_t'(room[array]) :
        chunk[array];
    assign eligible[array] = loaded && !abandon_i && !array_done[array] && !busy[array] &&
        (chunk[array] != '0) && (room[array] >= buffer_count_t'(
        (chunk[array] < burst_t'(MinBurstBeats)) ? chunk[array] : burst_t'(MinBurstBeats)));

    // Advance the address and the count by the burst
    // The burst depends on the buffer fill late in the cycle, so it meets only the low bits of
    // each sum, and their carry or borrow picks the high bits, stepped ahead from the flops.
    assign addr_high = next_addr[array][BeatAddrWidth-1:BurstWidth];
    assign addr_high_up = addr_high + AddrHighWidth'(1);
    assign addr_low = {1'b0, next_addr[array][BurstWidth-1:0]} + {1'b0, burst[array]};
    assign addr_after[array] = {
      addr_low[BurstWidth] ? addr_high_up : addr_high, addr_low[BurstWidth-1:0]
    };

    assign left_high = beats_left[array][ArrayBeatWidth-1:BurstWidth];
    assign left_high_down = left_high - LeftHighWidth'(1);
    assign left_low = {1'b0, beats_left[array][BurstWidth-1:0]} - {1'b0, burst[array]};
    assign left_after[array] = {
      left_low[BurstWidth] ? left_high_down : left_high, left_low[BurstWidth-1:0]
    };
  end

  // Pick the next array after the last one served
  assign after_last = ~(last_grant | (last_grant - NumArrays'(1)));
  assign candidates = ((eligible & after_last) != '0) ? (eligible & after_last) : eligible;
  assign grant = candidates & (~candidates + NumArrays'(1));

  // Select the granted array
  always_comb begin
    grant_array = '0;
    issue_beats = '0;
    issue_addr  = '0;
    issue_room  = '0;
    for (int unsigned array = 0; array < NumArrays; array++) begin
      if (grant[array]) begin
        grant_array = array_sel_t'(array);
        issue_beats = burst[array];
        issue_addr  = next_addr[array];
        issue_room  = room[array];
      end
    end
  end

  assign ar_free    = !meta_ar_valid_o || meta_ar_ready_i;
  assign issue      = (grant != '0) && ar_free && info_in_ready;
  assign job_next_o = loaded && (&array_done) && !abandon_i;

  // Load, advance and drop the current job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded     <= 1'b0;
      busy       <= '0;
      last_grant <= NumArrays'(1);
      for (int unsigned array = 0; array < NumArrays; array++) begin
        next_addr[array]  <= '0;
        beats_left[array] <= '0;
      end
    end else begin
      busy <= '0;
      if (abandon_i || job_next_o) begin
        loaded <= 1'b0;
      end else if (!loaded && job_valid_i) begin
        loaded <= 1'b1;
        busy <= '1;
        next_addr[ArrayOffsets] <= job_i.offsets_addr[AddrWidth-1:BeatShift];
        next_addr[ArrayIndex] <= job_i.index_addr[AddrWidth-1:BeatShift];
        next_addr[ArrayWeight] <= job_i.weight_addr[AddrWidth-1:BeatShift];
        for (int unsigned array = 0; array < NumArrays; array++) begin
          beats_left[array] <= job_i.beats[array];
        end
      end else if (issue) begin
        busy       <= grant;
        last_grant <= grant;
        for (int unsigned array = 0; array < NumArrays; array++) begin
          if (grant[array]) begin
            next_addr[array]  <= addr_after[array];
            beats_left[array] <= left_after[array];
          end
        end
      end
    end
  end

  // Hold the read until the port takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_ar_valid_o <= 1'b0;
      meta_ar_o       <= '0;
    end else if (issue) begin
      meta_ar_valid_o <= 1'b1;
      meta_ar_o.id    <= MetaId;
      meta_ar_o.addr  <= {issue_addr, BeatShift'(0)};
      meta_ar_o.len   <= 8'(issue_beats - burst_t'(1));
    end else if (meta_ar_ready_i) begin
      meta_ar_valid_o <= 1'b0;
    end
  end

  // Record each burst in issue order
  assign issue_info = '{array: grant_array, beats: issue_beats};

  ion_fifo #(
      .data_t(burst_info_t),
      .Depth (BurstsInFlight)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (info_in_ready),
      .in_data  (issue_info),
      .out_valid(info_valid),
      .out_ready(meta_r_valid_i && meta_r_i.last),
      .out_data (info_head),
      .count    (info_count)
  );

  // Route read data to the buffer of its array
  assign push_beat_o.err  = meta_r_i.resp[1];
  assign push_beat_o.data = meta_r_i.data;
  assign burst_last       = (beat_in_burst + burst_t'(1)) == info_head.beats;

  for (genvar array = 0; array < NumArrays; array++) begin : gen_push
    assign push_o[array] = meta_r_valid_i && (info_head.array == array_sel_t'(array));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_in_burst <= '0;
    end else if (meta_r_valid_i) begin
      beat_in_burst <= meta_r_i.last ? '0 : beat_in_burst + burst_t'(1);
    end
  end

  // Count reserved beats and issued beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_o <= '0;
      for (int unsigned array = 0; array < NumArrays; array++) begin
        in_flight[array] <= '0;
      end
    end else begin
      for (int unsigned array = 0; array < NumArrays; array++) begin
        logic [BufferCountWidth-1:0] reserve;
        reserve = (issue && grant[array]) ? buffer_count_t'(burst[array]) : '0;
        in_flight[array] <= in_flight[array] + reserve - buffer_count_t'(push_o[array]);
        issued_o[array]  <= issued_o[array] + MarkWidth'(reserve);
      end
    end
  end

  // Assertions
  ion_stream_fetch_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) meta_r_valid_i |-> info_valid)
  else $error("ion_stream_fetch: read data with no burst outstanding");

  ion_stream_fetch_bursts_bound :
  assert property (@(posedge clk) disable iff (!rst_n) info_count <= ($clog2(
      BurstsInFlight + 1
  ))'(BurstsInFlight))
  else $error("ion_stream_fetch: burst record overflow");

  ion_stream_fetch_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("ion_stream_fetch: more than one array granted");

  ion_stream_fetch_r_id :
  assert property (@(posedge clk) disable iff (!rst_n) meta_r_valid_i |-> meta_r_i.id == MetaId)
  else $error("ion_stream_fetch: read data with a foreign ID");

  ion_stream_fetch_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_r_valid_i |-> meta_r_i.last == burst_last)
  else $error("ion_stream_fetch: burst length and RLAST disagree");

  ion_stream_fetch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue |-> (issue_beats != '0) && (issue_beats <= burst_t'(MaxBurstBeats)) &&
        (buffer_count_t'(issue_beats) <= issue_room))
  else $error("ion_stream_fetch: burst without reserved room");

  for (genvar array = 0; array < NumArrays; array++) begin : gen_array_checks
    ion_stream_fetch_reserve_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (32'(buffer_count_i[array]) + 32'(in_flight[array])) <= 32'(Depths[array]))
    else $error("ion_stream_fetch: array %0d holds more beats than its buffer", array);

    ion_stream_fetch_in_page :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue && grant[array] |-> (32'(next_addr[array][PageBeatWidth-1:0]) + 32'(issue_beats))
          <= 32'(PageBeats))
    else $error("ion_stream_fetch: array %0d burst crosses a page", array);

    ion_stream_fetch_not_past_end :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue && grant[array] |-> beat_count_t'(issue_beats) <= beats_left[array])
    else $error("ion_stream_fetch: array %0d read past its last beat", array);
  end

endmodule
