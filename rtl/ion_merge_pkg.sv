// Merge and output types

package ion_merge_pkg;

  import ion_pkg::*;

  // Node lane latency: compare and swap, then four dependent adds
  localparam int unsigned NodeLatency = 1 + 4 * AddLatency;

  // Beat schedule: offsets from a beat's first read, in the tree's time
  localparam int unsigned StepSpan = 36;
  localparam int unsigned TopMax = 48;
  localparam int unsigned TopWaitWidth = $clog2(TopMax + 1);
  localparam int unsigned SizeWidth = $clog2(Partials + 1);
  localparam int unsigned HoldCount = 4;
  localparam int unsigned NodeCount = Partials - 1;

  // Results buffered between the final adder and the write data
  // Short beats keep up to 12 results in flight, so the buffer is a RAM.
  localparam int unsigned ResultDepth = 16;
  localparam int unsigned ResultPointerWidth = $clog2(ResultDepth);
  localparam int unsigned CreditWidth = $clog2(ResultDepth + 1);
  localparam int unsigned ResultWidth = Lanes * 32;

  // Queues
  localparam int unsigned ReadQueueDepth = 2;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned CplDepth = NumJobs;

  // Output bursts
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned BurstLenWidth = $clog2(MaxBurstBeats + 1);
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned PageBeatWidth = $clog2(PageBeats);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageShift = BeatShift + PageBeatWidth;
  localparam int unsigned AddrLowWidth = AddrWidth / 2;
  localparam int unsigned RowOutBeatWidth = BeatCountWidth + 1;
  localparam int unsigned CplRecordWidth = 128;

  // Hold registers of the tree
  typedef enum logic [1:0] {
    HoldLeaf      = 2'd0,
    HoldPair      = 2'd1,
    HoldRootLeft  = 2'd2,
    HoldRootRight = 2'd3
  } ion_hold_e;

  // Node operands and the destination of a node result
  typedef enum logic [1:0] {
    LeftLeaf = 2'd0,
    LeftPair = 2'd1,
    LeftRoot = 2'd2,
    LeftNode = 2'd3
  } ion_left_e;

  typedef enum logic [1:0] {
    RightRead = 2'd0,
    RightNode = 2'd1,
    RightRoot = 2'd2
  } ion_right_e;

  typedef enum logic [2:0] {
    DestNone      = 3'd0,
    DestPair      = 3'd1,
    DestRootLeft  = 3'd2,
    DestRootRight = 3'd3,
    DestTop       = 3'd4
  } ion_dest_e;

  // One planned node issue of a beat
  typedef struct packed {
    logic        valid;
    int unsigned offset;
    ion_left_e   left;
    int unsigned left_since;
    ion_right_e  right;
    int unsigned right_since;
    ion_dest_e   dest;
    logic        normalize;
  } ion_plan_node_t;

  // What the tree does with one read and one node issue in a cycle
  typedef struct packed {
    logic valid;
    logic to_leaf;
    logic to_top;
    logic normalize;
    logic max_mode;
  } ion_read_step_t;

  typedef struct packed {
    logic       valid;
    ion_left_e  left;
    ion_right_e right;
    ion_dest_e  dest;
    logic       normalize;
    logic       max_mode;
  } ion_issue_step_t;

  typedef struct packed {
    ion_read_step_t  read;
    ion_issue_step_t issue;
  } ion_step_t;

  // Bag waiting for its reads
  typedef struct packed {
    logic                 bank;
    logic [SizeWidth-1:0] size;
    logic                 max_mode;
    logic [4:0]           row_beats;
  } ion_read_bag_t;

  // Read offset of each partial of a beat, by the number of partials used
  // The odd partial of a beat of 3, 5 or 7 passes up the tree alone. It is
  // read late, in the cycle of the node that takes it, so it needs no lane
  // slot and no register while it waits. Partials 4 and 5 of a beat of 6 are
  // read late for the same reason.
  localparam int unsigned NoStep = 255;

  function automatic int unsigned read_offset(int unsigned size, int unsigned partial);
    int unsigned offsets[Partials];
    offsets = '{default: NoStep};
    case (size)
      1: offsets[0:0] = '{0};
      2: offsets[0:1] = '{0, 1};
      3: offsets[0:2] = '{0, 1, 14};
      4: offsets[0:3] = '{0, 1, 2, 3};
      5: offsets[0:4] = '{0, 1, 2, 4, 33};
      6: offsets[0:5] = '{0, 1, 2, 3, 16, 17};
      7: offsets[0:6] = '{0, 1, 2, 3, 4, 5, 20};
      8: offsets = '{0, 1, 2, 3, 4, 5, 6, 7};
      default: ;
    endcase
    for (int unsigned index = 0; index < Partials; index++) begin
      if (index == partial) begin
        return offsets[index];
      end
    end
    return NoStep;
  endfunction

  function automatic int unsigned last_read(int unsigned size);
    case (size)
      3: return 14;
      5: return 33;
      6: return 17;
      7: return 20;
      default: return size - 1;
    endcase
  endfunction

  function automatic int unsigned top_offset(int unsigned size);
    case (size)
      1: return 0;
      2: return 14;
      3: return 27;
      4: return 29;
      5: return 46;
      6: return 45;
      7: return 48;
      default: return 47;
    endcase
  endfunction

  function automatic ion_plan_node_t plan_node(
      int unsigned offset, ion_left_e left, int unsigned left_since, ion_right_e right,
      int unsigned right_since, ion_dest_e dest, logic normalize);
    ion_plan_node_t node;
    node.valid       = 1'b1;
    node.offset      = offset;
    node.left        = left;
    node.left_since  = left_since;
    node.right       = right;
    node.right_since = right_since;
    node.dest        = dest;
    node.normalize   = normalize;
    return node;
  endfunction

  // Node issues of a beat, leaves first
  // Each hold is written when its value appears and read by exactly one
  // issue. Every schedule of size k uses each read, issue and hold cycle
  // at most once modulo k, so beats of one size start every k cycles.
  function automatic ion_plan_node_t plan(int unsigned size, int unsigned node);
    ion_plan_node_t nodes[NodeCount];
    for (int unsigned index = 0; index < NodeCount; index++) begin
      nodes[index] = '0;
    end
    case (size)
      2: begin
        nodes[0] = plan_node(1, LeftLeaf, 0, RightRead, 1, DestTop, 1'b1);
      end
      3: begin
        nodes[0] = plan_node(1, LeftLeaf, 0, RightRead, 1, DestNone, 1'b0);
        nodes[1] = plan_node(14, LeftNode, 14, RightRead, 14, DestTop, 1'b1);
      end
      4: begin
        nodes[0] = plan_node(1, LeftLeaf, 0, RightRead, 1, DestPair, 1'b0);
        nodes[1] = plan_node(3, LeftLeaf, 2, RightRead, 3, DestNone, 1'b0);
        nodes[2] = plan_node(16, LeftPair, 14, RightNode, 16, DestTop, 1'b1);
      end
      5: begin
        nodes[0] = plan_node(1, LeftLeaf, 0, RightRead, 1, DestPair, 1'b0);
        nodes[1] = plan_node(4, LeftLeaf, 2, RightRead, 4, DestNone, 1'b0);
        nodes[2] = plan_node(17, LeftPair, 14, RightNode, 17, DestRootLeft, 1'b0);
        nodes[3] = plan_node(33, LeftRoot, 30, RightRead, 33, DestTop, 1'b0);
      end
      6: begin
        nodes[0] = plan_node(1, LeftLeaf, 0, RightRead, 1, DestPair, 1'b0);
        nodes[1] = plan_node(3, LeftLeaf, 2, RightRead, 3, DestNone, 1'b0);
        nodes[2] = plan_node(16, LeftPair, 14, RightNode, 16, DestRootLeft, 1'b0);
        nodes[3] = plan_node(17, LeftLeaf, 16, RightRead, 17, DestRootRight, 1'b1);
        nodes[4] = plan_node(32, LeftRoot, 29, RightRoot, 30, DestTop, 1'b0);
      end
      7: begin
        nodes[0] = plan_node(1, LeftLeaf, 0, RightRead, 1, DestPair, 1'b0);
        nodes[1] = plan_node(3, LeftLeaf, 2, RightRead, 3, DestNone, 1'b0);
        nodes[2] = plan_node(5, LeftLeaf, 4, RightRead, 5, DestPair, 1'b0);
        nodes[3] = plan_node(16, LeftPair, 14, RightNode, 16, DestRootLeft, 1'b0);
        nodes[4] = plan_node(20, LeftPair, 18, RightRead, 20, DestRootRight, 1'b0);
        nodes[5] = plan_node(35, LeftRoot, 29, RightRoot, 33, DestTop, 1'b0);
      end
      8: begin
        nodes[0] = plan_node(1, LeftLeaf, 0, RightRead, 1, DestPair, 1'b0);
        nodes[1] = plan_node(3, LeftLeaf, 2, RightRead, 3, DestNone, 1'b0);
        nodes[2] = plan_node(5, LeftLeaf, 4, RightRead, 5, DestPair, 1'b0);
        nodes[3] = plan_node(7, LeftLeaf, 6, RightRead, 7, DestNone, 1'b0);
        nodes[4] = plan_node(16, LeftPair, 14, RightNode, 16, DestRootLeft, 1'b0);
        nodes[5] = plan_node(20, LeftPair, 18, RightNode, 20, DestRootRight, 1'b0);
        nodes[6] = plan_node(34, LeftRoot, 29, RightRoot, 33, DestTop, 1'b0);
      end
      default: ;
    endcase
    for (int unsigned index = 0; index < NodeCount; index++) begin
      if (index == node) begin
        return nodes[index];
      end
    end
    return '0;
  endfunction

  // Record of every bag and job end, in order, for the output side
  typedef enum logic [2:0] {
    RecMerged  = 3'd0,
    RecZero    = 3'd1,
    RecNan     = 3'd2,
    RecDiscard = 3'd3,
    RecJobEnd  = 3'd4
  } ion_rec_kind_e;

  typedef struct packed {
    ion_rec_kind_e       kind;
    logic [JobWidth-1:0] job;
    logic [31:0]         bag;
    logic [4:0]          row_beats;
    ion_status_t         status;
  } ion_rec_t;

  // Source of a write burst's data
  typedef enum logic [1:0] {
    SrcMerged = 2'd0,
    SrcZero   = 2'd1,
    SrcNan    = 2'd2,
    SrcCpl    = 2'd3
  } ion_src_e;

  typedef struct packed {
    logic [BurstLenWidth-1:0]  len;
    logic                      row_first;
    ion_src_e                  src;
    ion_fmt_e                  fmt;
    logic [CplRecordWidth-1:0] record;
  } ion_burst_t;

  // Completion waiting for its job's write responses
  typedef struct packed {
    logic [JobWidth-1:0] job;
    ion_status_t         status;
    logic [31:0]         first_bad_bag;
  } ion_cpl_t;

  // Status bits that poison a bag
  localparam ion_status_t PoisonMask = '{
      index_range: 1'b1,
      bag_too_long: 1'b1,
      row_read_err: 1'b1,
      default: '0
  };

endpackage
