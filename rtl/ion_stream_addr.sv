// Row address pipeline

module ion_stream_addr
  import ion_pkg::*;
  import ion_stream_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             item_valid_i,
    output logic             item_ready_o,
    input  ion_stream_item_t item_i,
    output logic             req_valid_o,
    input  logic             req_ready_i,
    output ion_row_req_t     req_o
);

  // The stride is split into four 5-bit digits, so each product stage is a
  // 32 x 5 multiply and each later stage one adder.
  localparam int unsigned DigitWidth = 5;
  localparam int unsigned Digits = 4;
  localparam int unsigned ProductWidth = 32 + DigitWidth;
  localparam int unsigned HalfWidth = ProductWidth + DigitWidth;
  localparam int unsigned QueueWidth = $clog2(OutQueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(OutQueueDepth + 1);

  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [QueueWidth-1:0] queue_ptr_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;
  typedef logic [PageBeatWidth:0] page_room_t;

  // Stage 1: captured item
  logic                   s1_valid;
  ion_stream_item_t       s1;
  logic                   s1_in_range;
  ion_tok_t               s1_tok;
  ion_status_t            bag_poison;
  ion_status_t            job_flags;

  // Stage 2: digit products
  logic                   s2_valid;
  ion_tok_t               s2_tok;
  logic                   s2_skip;
  product_t               s2_product   [       Digits];
  addr_t                  s2_base;

  // Stage 3: two halves
  logic                   s3_valid;
  ion_tok_t               s3_tok;
  logic                   s3_skip;
  half_t                  s3_low;
  half_t                  s3_high;
  addr_t                  s3_base;

  // Stage 4: row address and page split
  logic                   s4_valid;
  ion_tok_t               s4_tok;
  logic                   s4_skip;
  addr_t                  s4_addr;
  addr_t                  sum_bits;
  addr_t                  carry_bits;
  addr_t                  high_shifted;
  page_room_t             page_room;
  logic                   split;
  ion_row_req_t           part_first;
  ion_row_req_t           part_second;

  // Request queue
  ion_row_req_t           queue        [OutQueueDepth];
  queue_ptr_t             queue_head;
  queue_ptr_t             queue_tail;
  queue_count_t           queue_count;
  logic                   push_first;
  logic                   push_second;
  logic                   pop;
  logic             [2:0] stages_busy;

  // Reserve two queue entries for every item in the pipeline
  assign stages_busy  = 3'(s1_valid) + 3'(s2_valid) + 3'(s3_valid) + 3'(s4_valid);
  assign item_ready_o = (32'(queue_count) + 2 * 32'(stages_busy) + 2) <= OutQueueDepth;

  // Capture an item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= item_valid_i && item_ready_o;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_i && item_ready_o) begin
      s1 <= item_i;
    end
  end

  // Check the index and gather the bag and job status
  assign s1_in_range = (s1.index < s1.tbl_rows);

  always_comb begin
    s1_tok           = '0;
    s1_tok.kind      = s1.kind;
    s1_tok.job       = s1.job;
    s1_tok.mode      = s1.mode;
    s1_tok.row_beats = s1.row_beats;
    s1_tok.partial   = s1.partial;
    s1_tok.first     = s1.first;
    s1_tok.weight    = s1.weight;
    s1_tok.bag       = s1.bag;
    s1_tok.discard   = s1.discard;
    s1_tok.status    = s1.status;
    if (s1.kind == TokBagEnd) begin
      s1_tok.status = s1.discard ? '0 : (s1.status | bag_poison);
    end else if (s1.kind == TokJobEnd) begin
      s1_tok.status = s1.status | job_flags;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_poison <= '0;
      job_flags  <= '0;
    end else if (s1_valid) begin
      unique case (s1.kind)
        TokRow: begin
          if (!s1_in_range) begin
            bag_poison.index_range <= 1'b1;
          end
        end
        TokBagEnd: begin
          bag_poison <= '0;
          job_flags  <= job_flags | s1_tok.status;
        end
        default: begin
          bag_poison <= '0;
          job_flags  <= '0;
        end
      endcase
    end
  end

  // Multiply the index by each stride digit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_tok  <= s1_tok;
      s2_skip <= (s1.kind == TokRow) && !s1_in_range;
      s2_base <= s1.tbl_base;
      for (int unsigned digit = 0; digit < Digits; digit++) begin
        s2_product[digit] <= ProductWidth'(s1.index) *
            ProductWidth'(s1.tbl_stride[digit*DigitWidth+:DigitWidth]);
      end
    end
  end

  // Add digit pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_tok  <= s2_tok;
      s3_skip <= s2_skip;
      s3_base <= s2_base;
      s3_low  <= HalfWidth'(s2_product[0]) + (HalfWidth'(s2_product[1]) << DigitWidth);
      s3_high <= HalfWidth'(s2_product[2]) + (HalfWidth'(s2_product[3]) << DigitWidth);
    end
  end

  // Add the base through one carry-save level, modulo 2^48
  assign high_shifted = addr_t'(s3_high) << (2 * DigitWidth);
  assign sum_bits = s3_base ^ addr_t'(s3_low) ^ high_shifted;
  assign carry_bits = ((s3_base & addr_t'(s3_low)) | (s3_base & high_shifted) |
      (addr_t'(s3_low) & high_shifted)) << 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_tok  <= s3_tok;
      s4_skip <= s3_skip;
      s4_addr <= sum_bits + carry_bits;
    end
  end

  // Split a row at a 4 KB page
  assign page_room = page_room_t'(PageBeats) - page_room_t'(s4_addr[11:BeatShift]);
  assign split = (s4_tok.kind == TokRow) && (page_room_t'(s4_tok.row_beats) > page_room);

  always_comb begin
    part_first      = '0;
    part_first.tok  = s4_tok;
    part_second     = '0;
    part_second.tok = s4_tok;
    if (s4_tok.kind == TokRow) begin
      part_first.addr  = s4_addr;
      part_first.beats = split ? BeatCountWidth'(page_room) : BeatCountWidth'(s4_tok.row_beats);
    end
    part_second.addr = {s4_addr[AddrWidth-1:12] + (AddrWidth - 12)'(1), 12'h000};
    part_second.beats = BeatCountWidth'(s4_tok.row_beats) - BeatCountWidth'(page_room);
    part_second.tok.beat_base = RowBeatWidth'(page_room);
  end

  assign push_first  = s4_valid && !s4_skip;
  assign push_second = push_first && split;

  // Request queue, taking up to two entries per cycle
  assign pop         = req_valid_o && req_ready_i;
  assign req_valid_o = (queue_count != '0);
  assign req_o       = queue[queue_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (pop) begin
        queue_head <= queue_head + queue_ptr_t'(1);
      end
      queue_tail <= queue_tail + queue_ptr_t'(push_first) + queue_ptr_t'(push_second);
      queue_count <= queue_count + queue_count_t'(push_first) + queue_count_t'(push_second) -
          queue_count_t'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_first) begin
      queue[queue_tail] <= part_first;
    end
    if (push_second) begin
      queue[queue_tail+queue_ptr_t'(1)] <= part_second;
    end
  end

  // Assertions
  ion_stream_addr_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(queue_count) + 2 * 32'(stages_busy)) <= OutQueueDepth)
  else $error("ion_stream_addr: request queue reservation exceeded");

  ion_stream_addr_tokens_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    s4_valid && (s4_tok.kind != TokRow) |-> push_first && !push_second)
  else $error("ion_stream_addr: token lost");

  ion_stream_addr_part_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_first |-> (s4_tok.kind != TokRow) ||
        ((32'(s4_addr[11:BeatShift]) + 32'(part_first.beats)) <= PageBeats))
  else $error("ion_stream_addr: row part crosses a page");

endmodule
