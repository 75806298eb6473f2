// Ionia-EMB PQ retrieval engine shared definitions

package ion_pq_pkg;

  // Sizes of the block
  localparam int unsigned Slots = 4;
  localparam int unsigned BufBeats = 512;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned Lanes = 16;
  localparam int unsigned LutBanks = 32;
  localparam int unsigned LutEntries = 256;
  localparam int unsigned ListCells = 256;
  localparam int unsigned ItemSlots = 4;
  localparam int unsigned QueueDepth = 32;
  localparam int unsigned MaxSegments = 64;
  localparam int unsigned DescBufDescs = 8;
  localparam int unsigned JobQueueDepth = 4;
  localparam int unsigned IdReads = 32;
  localparam int unsigned ResultEntries = 256;
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned DataWidth = 256;
  localparam int unsigned IdWidth = 4;

  // Build configuration
  typedef struct packed {
    int unsigned slots;
    int unsigned buf_beats;
    int unsigned max_burst_beats;
    int unsigned lanes;
    int unsigned lut_banks;
    int unsigned lut_entries;
    int unsigned list_cells;
    int unsigned item_slots;
    int unsigned queue_depth;
    int unsigned max_segments;
    int unsigned desc_buf_descs;
    int unsigned job_queue_depth;
    int unsigned id_reads;
    int unsigned result_entries;
    int unsigned addr_width;
    int unsigned data_width;
    int unsigned id_width;
  } ion_pq_cfg_t;

  localparam ion_pq_cfg_t IonPqCfg = '{
      slots: Slots,
      buf_beats: BufBeats,
      max_burst_beats: MaxBurstBeats,
      lanes: Lanes,
      lut_banks: LutBanks,
      lut_entries: LutEntries,
      list_cells: ListCells,
      item_slots: ItemSlots,
      queue_depth: QueueDepth,
      max_segments: MaxSegments,
      desc_buf_descs: DescBufDescs,
      job_queue_depth: JobQueueDepth,
      id_reads: IdReads,
      result_entries: ResultEntries,
      addr_width: AddrWidth,
      data_width: DataWidth,
      id_width: IdWidth
  };

  // Derived widths
  function automatic int unsigned idx_width(int unsigned n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  localparam int unsigned SlotWidth = idx_width(Slots);
  localparam int unsigned BufAddrWidth = idx_width(BufBeats);
  localparam int unsigned BankWidth = idx_width(LutBanks);
  localparam int unsigned LutAddrWidth = idx_width(LutEntries);
  localparam int unsigned CellWidth = idx_width(ListCells);
  localparam int unsigned KWidth = idx_width(ListCells) + 1;
  localparam int unsigned ItemSlotWidth = idx_width(ItemSlots);
  localparam int unsigned QueueCountWidth = idx_width(QueueDepth + 1);
  localparam int unsigned SegWidth = idx_width(MaxSegments);
  localparam int unsigned SegCountWidth = idx_width(MaxSegments) + 1;
  localparam int unsigned PosWidth = 24;
  localparam int unsigned KeyWidth = SegWidth + PosWidth;
  localparam int unsigned OrderWidth = 32 + KeyWidth;
  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned BeatIdxWidth = 12;
  localparam int unsigned ItemsWidth = idx_width(BeatBytes) + 1;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned SegEntryBytes = 32;
  localparam int unsigned CplBytes = 32;
  localparam int unsigned ResultBytes = 8;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned SizeLogWidth = 5;

  // Fixed latencies of the shared leaves
  localparam int unsigned AddLatency = 3;
  localparam int unsigned MulLatency = 2;
  localparam int unsigned RamReadLatency = 1;

  // AXI identifiers
  localparam int unsigned DataIds = 8;
  localparam logic [IdWidth-1:0] DescId = IdWidth'(8);
  localparam logic [IdWidth-1:0] SegId = IdWidth'(9);
  localparam logic [IdWidth-1:0] IdReadFirst = IdWidth'(10);
  localparam int unsigned IdReadIds = 6;
  localparam logic [IdWidth-1:0] WriteId = '0;

  // AXI response codes
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // Floating-point constants
  localparam logic [31:0] Fp32CanonNan = 32'h7FC0_0000;
  localparam logic [31:0] IdReadFailed = 32'hFFFF_FFFF;

  // Metric and shape
  typedef enum logic {
    MetricIp = 1'b0,
    MetricL2 = 1'b1
  } pq_metric_e;

  // D of 64, 128 or 256
  typedef enum logic [1:0] {
    Dim64  = 2'd0,
    Dim128 = 2'd1,
    Dim256 = 2'd2
  } pq_dim_e;

  // M of 8, 16 or 32 subspaces
  typedef enum logic [1:0] {
    Sub8  = 2'd0,
    Sub16 = 2'd1,
    Sub32 = 2'd2
  } pq_sub_e;

  typedef struct packed {
    pq_metric_e        metric;
    pq_dim_e           dim;
    pq_sub_e           sub;
    logic [KWidth-1:0] k;
  } pq_shape_t;

  // Completion status, one bit per condition
  typedef struct packed {
    logic [6:0] reserved;
    logic       aborted;
    logic       cpl_write_err;
    logic       out_write_err;
    logic       id_read_err;
    logic       code_read_err;
    logic       codebook_read_err;
    logic       query_read_err;
    logic       seg_read_err;
    logic       desc_read_err;
    logic       invalid_desc;
  } pq_status_t;

  // Job in ring order, from the control unit
  typedef struct packed {
    logic [31:0]             seq;
    logic [31:0]             cookie;
    pq_shape_t               shape;
    logic [SegCountWidth-1:0] num_segs;
    logic [AddrWidth-1:0]    query_addr;
    logic [AddrWidth-1:0]    codebook_addr;
    logic [AddrWidth-1:0]    seg_addr;
    logic [AddrWidth-1:0]    result_addr;
    logic [AddrWidth-1:0]    cpl_addr;
    pq_status_t              status;
  } pq_job_t;

  // Segment table entry, as the reader keeps it
  typedef struct packed {
    logic [AddrWidth-1:0] code_addr;
    logic [PosWidth-1:0]  count;
  } pq_seg_t;

  // Identifier rule of one segment, as the output unit keeps it
  typedef struct packed {
    logic                 id_array;
    logic [AddrWidth-1:0] id_addr;
    logic [31:0]          id_base;
  } pq_id_rule_t;

  // Reader to output unit: a job took a slot, and each segment's rule
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    pq_job_t              job;
  } pq_slot_open_t;

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [SegWidth-1:0]  seg;
    pq_id_rule_t          rule;
  } pq_seg_rule_t;

  // Kinds of the in-order release stream
  typedef enum logic [1:0] {
    KindQuery    = 2'd0,
    KindCodebook = 2'd1,
    KindCodes    = 2'd2,
    KindEnd      = 2'd3
  } pq_kind_e;

  // Tag of a released beat or end token
  typedef struct packed {
    pq_kind_e                kind;
    logic [SlotWidth-1:0]    slot;
    pq_shape_t               shape;
    logic                    first;
    logic                    last;
    logic [BeatIdxWidth-1:0] beat;
    logic [SegWidth-1:0]     seg;
    logic [PosWidth-1:0]     pos;
    logic [ItemsWidth-1:0]   items;
    pq_status_t              status;
  } pq_tag_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    pq_tag_t              tag;
  } pq_beat_t;

  // LUT builder to scanner: one entry write of one bank
  typedef struct packed {
    logic [LutAddrWidth-1:0] addr;
    logic [31:0]             data;
  } pq_lut_wr_t;

  // Scanner to top-k: one scored item
  typedef struct packed {
    logic [31:0]         score;
    logic [SegWidth-1:0] seg;
    logic [PosWidth-1:0] pos;
  } pq_cand_t;

  // Scanner to top-k: the end token behind a job's last candidates
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    pq_shape_t            shape;
    pq_status_t           status;
  } pq_end_t;

  // Scanner to top-k: the scored items of one code beat
  // Live item slots are those that the reader reserved queue credits for,
  // valid ones hold an item of the segment.
  typedef struct packed {
    logic [ItemSlots-1:0]           live;
    logic [ItemSlots-1:0]           valid;
    pq_cand_t [ItemSlots-1:0]       cand;
    logic [SlotWidth-1:0]           slot;
    pq_shape_t                      shape;
  } pq_scored_t;

  // Top-k to output unit: one result in rank order
  typedef struct packed {
    logic [SlotWidth-1:0]    slot;
    logic [CellWidth-1:0]    rank;
    logic [31:0]             score;
    logic [SegWidth-1:0]     seg;
    logic [PosWidth-1:0]     pos;
  } pq_result_t;

  // Top-k to output unit: a job's list is drained or discarded
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [KWidth-1:0]    count;
    pq_status_t           status;
  } pq_done_t;

  // Output unit to control unit: a completion record was written
  typedef struct packed {
    logic [31:0] seq;
    pq_status_t  status;
  } pq_cpl_t;

  // Read request of one requester to the memory port
  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
  } pq_rd_req_t;

  // Read data routed back to one requester
  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } pq_rd_rsp_t;

  // Write burst of the output unit
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [SlotWidth-1:0] slot;
    logic                 cpl;
  } pq_wr_req_t;

  typedef struct packed {
    logic [DataWidth-1:0]   data;
    logic [DataWidth/8-1:0] strb;
    logic                   last;
  } pq_wr_beat_t;

  // Write response of one burst
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic                 cpl;
    logic                 err;
  } pq_wr_rsp_t;

  // Default AXI4 manager types of the memory port
  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } pq_axi_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0]   data;
    logic [DataWidth/8-1:0] strb;
    logic                   last;
  } pq_axi_w_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0]         resp;
  } pq_axi_b_t;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } pq_axi_r_t;

  typedef struct packed {
    pq_axi_ax_t aw;
    logic       aw_valid;
    pq_axi_w_t  w;
    logic       w_valid;
    logic       b_ready;
    pq_axi_ax_t ar;
    logic       ar_valid;
    logic       r_ready;
  } pq_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       ar_ready;
    logic       w_ready;
    logic       b_valid;
    pq_axi_b_t  b;
    logic       r_valid;
    pq_axi_r_t  r;
  } pq_axi_rsp_t;

  // Default AXI4-Lite subordinate types of the register port
  typedef struct packed {
    logic [11:0] addr;
    logic [2:0]  prot;
  } pq_lite_ax_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  strb;
  } pq_lite_w_t;

  typedef struct packed {
    logic [31:0] data;
    logic [1:0]  resp;
  } pq_lite_r_t;

  typedef struct packed {
    pq_lite_ax_t aw;
    logic        aw_valid;
    pq_lite_w_t  w;
    logic        w_valid;
    logic        b_ready;
    pq_lite_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } pq_lite_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic [1:0] b_resp;
    logic       b_valid;
    logic       ar_ready;
    pq_lite_r_t r;
    logic       r_valid;
  } pq_lite_rsp_t;

  // Register map, byte addresses
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCaps = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h00C;
  localparam logic [11:0] RegIrqCause = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegError = 12'h018;
  localparam logic [11:0] RegRingBaseLo = 12'h020;
  localparam logic [11:0] RegRingBaseHi = 12'h024;
  localparam logic [11:0] RegRingSize = 12'h028;
  localparam logic [11:0] RegCplBaseLo = 12'h02C;
  localparam logic [11:0] RegCplBaseHi = 12'h030;
  localparam logic [11:0] RegProd = 12'h034;
  localparam logic [11:0] RegCons = 12'h038;
  localparam logic [11:0] RegCplIdx = 12'h03C;
  localparam logic [11:0] RegJobs = 12'h040;
  localparam logic [11:0] RegItemsLo = 12'h048;
  localparam logic [11:0] RegItemsHi = 12'h04C;
  localparam logic [11:0] RegInsertedLo = 12'h050;
  localparam logic [11:0] RegInsertedHi = 12'h054;
  localparam logic [11:0] RegBusyLo = 12'h058;
  localparam logic [11:0] RegBusyHi = 12'h05C;

  localparam logic [31:0] IdValue = 32'h494F_5101;

endpackage
