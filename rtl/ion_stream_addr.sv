// Row address pipeline

module ion_stream_addr
  import ion_pkg::*;
  import ion_stream_pkg::*;
#(
    parameter bit Quant = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             item_valid_i,
    output logic             item_ready_o,
    input  ion_stream_item_t item_i,
    output logic             req_valid_o,
    input  logic             req_ready_i,
    output ion_row_req_t     req_o
);

  // The stride is split into four 5-bit digits. The sum stays in carry-save
  // form until stage 3 adds each block of the address for either carry in,
  // and stage 4 selects the blocks by the carries from below.
  localparam int unsigned DigitWidth = 5;
  localparam int unsigned Digits = 4;
  localparam int unsigned ProductWidth = 32 + DigitWidth;
  localparam int unsigned BlockWidth = 8;
  localparam int unsigned Blocks = AddrWidth / BlockWidth;
  localparam int unsigned QueueWidth = $clog2(OutQueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(OutQueueDepth + 1);

  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [BlockWidth:0] block_sum_t;
  typedef logic [QueueWidth-1:0] queue_ptr_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;
  typedef logic [PageBeatWidth:0] page_room_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;

  // Stage 1: captured item
  logic                   s1_valid;
  ion_stream_item_t       s1;
  logic                   s1_in_range;
  ion_tok_t               s1_tok;
  ion_status_t            bag_poison;
  ion_status_t            job_flags;

  // Stage 2: digit products in carry-save form
  logic                   s2_valid;
  ion_tok_t               s2_tok;
  logic                   s2_skip;
  product_t               s2_sum_bits     [       Digits];
  product_t               s2_carry_bits   [       Digits];
  addr_t                  s2_base;

  // Stage 3: address blocks for either carry in
  logic                   s3_valid;
  ion_tok_t               s3_tok;
  logic                   s3_skip;
  block_sum_t             s3_block_sum    [       Blocks];
  block_sum_t             s3_block_carried[       Blocks];

  // Stage 4: row address and page split
  logic                   s4_valid;
  ion_tok_t               s4_tok;
  logic                   s4_skip;
  addr_t                  s4_addr;
  beat_count_t            read_beats;
  page_room_t             page_room;
  logic                   split;
  ion_row_req_t           part_first;
  ion_row_req_t           part_second;

  // Request queue
  ion_row_req_t           queue           [OutQueueDepth];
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

  // Load the item whenever the stage may take one, valid or not
  // The stage's valid flag says whether it holds an item, and the load enable
  // then stays off the walk's late decision to send one.
  always_ff @(posedge clk) begin
    if (item_ready_o) begin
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
    s1_tok.q8        = Quant && s1.q8 && (s1.kind == TokRow);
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

  typedef struct packed {
    product_t sum_bits;
    product_t carry_bits;
  } product_pair_t;

  // Add three rows into a sum and a carry row
  // The partial products of a digit add up to less than 2^37, so the carry
  // row loses no bit at the product width.
  function automatic product_pair_t product_csa(product_t x, product_t y, product_t z);
    product_pair_t pair;
    pair.sum_bits   = x ^ y ^ z;
    pair.carry_bits = ((x & y) | (x & z) | (y & z)) << 1;
    return pair;
  endfunction

  // Reduce each digit's five rows to a carry-save pair
  product_t      digit_rows   [DigitWidth];
  product_pair_t digit_pair   [         2];
  product_pair_t digit_product[    Digits];

  always_comb begin
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      for (int unsigned row = 0; row < DigitWidth; row++) begin
        digit_rows[row] = s1.tbl_stride[digit*DigitWidth+row] ? (product_t'(s1.index) << row) : '0;
      end
      digit_pair[0] = product_csa(digit_rows[0], digit_rows[1], digit_rows[2]);
      digit_pair[1] = product_csa(digit_pair[0].sum_bits, digit_pair[0].carry_bits, digit_rows[3]);
      digit_product[digit] =
          product_csa(digit_pair[1].sum_bits, digit_pair[1].carry_bits, digit_rows[4]);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_tok  <= s1_tok;
      s2_skip <= (s1.kind == TokRow) && !s1_in_range;
      s2_base <= s1.tbl_base;
      for (int unsigned digit = 0; digit < Digits; digit++) begin
        s2_sum_bits[digit]   <= digit_product[digit].sum_bits;
        s2_carry_bits[digit] <= digit_product[digit].carry_bits;
      end
    end
  end

  typedef struct packed {
    addr_t sum_bits;
    addr_t carry_bits;
  } addr_pair_t;

  // Add three address rows, modulo 2^48
  function automatic addr_pair_t addr_csa(addr_t x, addr_t y, addr_t z);
    addr_pair_t pair;
    pair.sum_bits   = x ^ y ^ z;
    pair.carry_bits = ((x & y) | (x & z) | (y & z)) << 1;
    return pair;
  endfunction

  // Reduce the digit pairs and the base to one pair, modulo 2^48
  addr_t      offset_rows  [2*Digits];
  addr_pair_t first_level  [       3];
  addr_pair_t second_level [       2];
  addr_pair_t third_level;
  addr_pair_t address_pair;

  always_comb begin
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      offset_rows[2*digit]   = addr_t'(s2_sum_bits[digit]) << (digit * DigitWidth);
      offset_rows[2*digit+1] = addr_t'(s2_carry_bits[digit]) << (digit * DigitWidth);
    end
    first_level[0] = addr_csa(offset_rows[0], offset_rows[1], offset_rows[2]);
    first_level[1] = addr_csa(offset_rows[3], offset_rows[4], offset_rows[5]);
    first_level[2] = addr_csa(offset_rows[6], offset_rows[7], s2_base);
    second_level[0] =
        addr_csa(first_level[0].sum_bits, first_level[0].carry_bits, first_level[1].sum_bits);
    second_level[1] =
        addr_csa(first_level[1].carry_bits, first_level[2].sum_bits, first_level[2].carry_bits);
    third_level =
        addr_csa(second_level[0].sum_bits, second_level[0].carry_bits, second_level[1].sum_bits);
    address_pair =
        addr_csa(third_level.sum_bits, third_level.carry_bits, second_level[1].carry_bits);
  end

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
      for (int unsigned block = 0; block < Blocks; block++) begin
        s3_block_sum[block] <= block_sum_t'(address_pair.sum_bits[block*BlockWidth+:BlockWidth]) +
            block_sum_t'(address_pair.carry_bits[block*BlockWidth+:BlockWidth]);
        s3_block_carried[block] <=
            block_sum_t'(address_pair.sum_bits[block*BlockWidth+:BlockWidth]) +
            block_sum_t'(address_pair.carry_bits[block*BlockWidth+:BlockWidth]) + block_sum_t'(1);
      end
    end
  end

  // Select each block by the carry out of the blocks below it
  addr_t address_next;
  logic  block_carry;

  always_comb begin
    block_carry = 1'b0;
    for (int unsigned block = 0; block < Blocks; block++) begin
      address_next[block*BlockWidth+:BlockWidth] = block_carry ?
          block_t'(s3_block_carried[block]) : block_t'(s3_block_sum[block]);
      block_carry = block_carry ? s3_block_carried[block][BlockWidth] :
          s3_block_sum[block][BlockWidth];
    end
  end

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
      s4_addr <= address_next;
    end
  end

  // Count the beats of the row read
  // A Q8 row holds its codes, scale and bias in (G >> 1) + 1 beats, where G = row_beats. The
  // count is registered beside the address so that the page split starts from flops.
  if (Quant) begin : gen_q8_beats
    beat_count_t s4_read_beats;

    always_ff @(posedge clk) begin
      if (s3_valid) begin
        s4_read_beats <= s3_tok.q8 ? (beat_count_t'(s3_tok.row_beats >> 1) + beat_count_t'(1)) :
            beat_count_t'(s3_tok.row_beats);
      end
    end

    assign read_beats = s4_read_beats;
  end else begin : gen_bf16_beats
    assign read_beats = beat_count_t'(s4_tok.row_beats);
  end

  // Split a row at a 4 KB page
  // Both parts enter the queue in one cycle and an abort acts only ahead of this pipeline, so
  // the second read of a split row is never dropped.
  assign page_room = page_room_t'(PageBeats) - page_room_t'(s4_addr[11:BeatShift]);
  assign split = (s4_tok.kind == TokRow) && (page_room_t'(read_beats) > page_room);

  always_comb begin
    part_first      = '0;
    part_first.tok  = s4_tok;
    part_second     = '0;
    part_second.tok = s4_tok;
    if (s4_tok.kind == TokRow) begin
      part_first.addr  = s4_addr;
      part_first.beats = split ? beat_count_t'(page_room) : read_beats;
    end
    part_second.addr = {s4_addr[AddrWidth-1:12] + (AddrWidth - 12)'(1), 12'h000};
    part_second.beats = read_beats - beat_count_t'(page_room);
    part_second.tok.beat_base = RowBeatWidth'(page_room);
  end

  assign push_first  = s4_valid && !s4_skip;
  assign push_second = push_first && split;

  // Copy the next head entry into the output register
  // The read tracker's issue logic starts from req_o, so the queue's read
  // select is kept off that path. The copy takes the entry behind the head on
  // a pop, or the entry being written when the queue is about to be empty.
  ion_row_req_t head_entry;

  always_ff @(posedge clk) begin
    if (pop) begin
      head_entry <= (queue_count > queue_count_t'(1)) ? queue[queue_head+queue_ptr_t'(1)] :
          part_first;
    end else if (queue_count == '0) begin
      head_entry <= part_first;
    end
  end

  // Request queue, taking up to two entries per cycle
  assign pop         = req_valid_o && req_ready_i;
  assign req_valid_o = (queue_count != '0);
  assign req_o       = head_entry;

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

  ion_stream_addr_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_o |-> (head_entry === queue[queue_head]))
  else $error("ion_stream_addr: output register differs from the queue head");

  ion_stream_addr_part_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_first |-> (s4_tok.kind != TokRow) ||
        ((32'(s4_addr[11:BeatShift]) + 32'(part_first.beats)) <= PageBeats))
  else $error("ion_stream_addr: row part crosses a page");

`ifndef SYNTHESIS
  // Follow each first read of a split row to its second read
  function automatic beat_count_t row_read_beats(input logic q8, input logic [4:0] groups);
    return q8 ? (beat_count_t'(groups >> 1) + beat_count_t'(1)) : beat_count_t'(groups);
  endfunction

  beat_count_t  req_read_beats;
  logic         req_first_part;
  logic         second_owed_q;
  ion_row_req_t first_part_q;
  ion_row_req_t second_want;

  assign req_read_beats = row_read_beats(req_o.tok.q8, req_o.tok.row_beats);
  assign req_first_part = (req_o.tok.kind == TokRow) && (req_o.tok.beat_base == '0) &&
      (req_o.beats < req_read_beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_owed_q <= 1'b0;
      first_part_q  <= '0;
    end else if (pop) begin
      second_owed_q <= req_first_part;
      first_part_q  <= req_o;
    end
  end

  always_comb begin
    second_want = first_part_q;
    second_want.addr = {first_part_q.addr[AddrWidth-1:12] + (AddrWidth - 12)'(1), 12'h000};
    second_want.beats = row_read_beats(first_part_q.tok.q8, first_part_q.tok.row_beats) -
        first_part_q.beats;
    second_want.tok.beat_base = RowBeatWidth'(first_part_q.beats);
  end

  ion_stream_addr_split_second_queued :
  assert property (@(posedge clk) disable iff (!rst_n) second_owed_q |-> req_valid_o)
  else $error("ion_stream_addr: second read of a split row missing behind its first");

  ion_stream_addr_split_second_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    second_owed_q && pop |-> (req_o == second_want))
  else $error("ion_stream_addr: request after the first read of a split row is not its second");
`endif

endmodule
