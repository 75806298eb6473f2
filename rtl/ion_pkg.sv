// Ionia-EMB shared definitions

package ion_pkg;

  // Sizes shared by every build
  localparam int unsigned NumRings = 8;
  localparam int unsigned NumTables = 64;
  localparam int unsigned NumJobs = 16;
  localparam int unsigned NumTags = 128;
  localparam int unsigned NumRowIds = 16;
  localparam int unsigned BufBeats = 512;
  localparam int unsigned Lanes = 16;
  localparam int unsigned Partials = 8;
  localparam int unsigned MaxBagRows = 4096;
  localparam int unsigned EventDepth = 64;
  localparam int unsigned DescQueueDepth = 4;
  localparam int unsigned ReleaseDepth = 256;
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned DataWidth = 256;
  localparam int unsigned IdWidth = 5;

  // Build configuration
  typedef struct packed {
    bit          quant;
    int unsigned num_rings;
    int unsigned num_tables;
    int unsigned num_jobs;
    int unsigned num_tags;
    int unsigned num_row_ids;
    int unsigned buf_beats;
    int unsigned lanes;
    int unsigned partials;
    int unsigned max_bag_rows;
    int unsigned event_depth;
    int unsigned desc_queue_depth;
    int unsigned release_depth;
    int unsigned addr_width;
    int unsigned data_width;
    int unsigned id_width;
  } ion_cfg_t;

  localparam ion_cfg_t IonCfgS = '{
      quant: 1'b0,
      num_rings: NumRings,
      num_tables: NumTables,
      num_jobs: NumJobs,
      num_tags: NumTags,
      num_row_ids: NumRowIds,
      buf_beats: BufBeats,
      lanes: Lanes,
      partials: Partials,
      max_bag_rows: MaxBagRows,
      event_depth: EventDepth,
      desc_queue_depth: DescQueueDepth,
      release_depth: ReleaseDepth,
      addr_width: AddrWidth,
      data_width: DataWidth,
      id_width: IdWidth
  };

  localparam ion_cfg_t IonCfgQ = '{
      quant: 1'b1,
      num_rings: NumRings,
      num_tables: NumTables,
      num_jobs: NumJobs,
      num_tags: NumTags,
      num_row_ids: NumRowIds,
      buf_beats: BufBeats,
      lanes: Lanes,
      partials: Partials,
      max_bag_rows: MaxBagRows,
      event_depth: EventDepth,
      desc_queue_depth: DescQueueDepth,
      release_depth: ReleaseDepth,
      addr_width: AddrWidth,
      data_width: DataWidth,
      id_width: IdWidth
  };

  // Derived widths
  function automatic int unsigned idx_width(int unsigned n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  localparam int unsigned RingWidth = idx_width(NumRings);
  localparam int unsigned TableWidth = idx_width(NumTables);
  localparam int unsigned JobWidth = idx_width(NumJobs);
  localparam int unsigned TagWidth = idx_width(NumTags);
  localparam int unsigned BufAddrWidth = idx_width(BufBeats);
  localparam int unsigned PartialWidth = idx_width(Partials);
  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned MaxRowBeats = 16;
  localparam int unsigned RowBeatWidth = idx_width(MaxRowBeats);
  localparam int unsigned BeatCountWidth = RowBeatWidth + 1;
  localparam int unsigned GenWidth = 16;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned BankAddrWidth = PartialWidth + RowBeatWidth;
  localparam int unsigned LaneWordWidth = 2 * 32;
  localparam int unsigned BankWordWidth = Lanes * LaneWordWidth;
  localparam int unsigned GroupWidth = Lanes * 32;

  // Q8 rows: codes, then the binary32 scale and bias
  localparam int unsigned Q8MetaBytes = 8;

  // Fixed latencies of the shared leaves
  localparam int unsigned AddLatency = 3;
  localparam int unsigned MulLatency = 2;
  localparam int unsigned WideMulLatency = 4;
  localparam int unsigned RamReadLatency = 1;

  // AXI identifiers
  localparam logic [IdWidth-1:0] DescId = IdWidth'(16);
  localparam logic [IdWidth-1:0] MetaId = IdWidth'(17);
  localparam logic [IdWidth-1:0] WriteId = '0;

  // AXI response codes
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // Floating-point constants
  localparam logic [31:0] Fp32CanonNan = 32'h7FC0_0000;
  localparam logic [15:0] Bf16CanonNan = 16'h7FC0;
  localparam logic [15:0] Bf16One = 16'h3F80;

  // Pooling mode and output format
  typedef enum logic [1:0] {
    ModeSum      = 2'd0,
    ModeWeighted = 2'd1,
    ModeMax      = 2'd2
  } ion_mode_e;

  typedef enum logic {
    FmtFp32 = 1'b0,
    FmtBf16 = 1'b1
  } ion_fmt_e;

  // Completion status, one bit per condition
  typedef struct packed {
    logic [5:0] reserved;
    logic       invalid_desc;
    logic       invalid_table;
    logic       aborted;
    logic       out_write_err;
    logic       desc_read_err;
    logic       meta_read_err;
    logic       row_read_err;
    logic       bad_offsets;
    logic       bag_too_long;
    logic       index_range;
  } ion_status_t;

  // Table descriptor, one directory word
  typedef struct packed {
    logic [21:0]          reserved;
    logic                 q8;
    logic                 valid;
    logic [8:0]           dim;
    logic [19:0]          stride;
    logic [31:0]          rows;
    logic [AddrWidth-1:0] base;
  } ion_tbl_desc_t;

  // Job table entry, filled at admission
  typedef struct packed {
    logic [RingWidth-1:0]  ring;
    logic [SeqWidth-1:0]   seq;
    logic [31:0]           cookie;
    logic [TableWidth-1:0] table_id;
    logic [GenWidth-1:0]   gen;
    logic                  held;
    ion_status_t           status;
    ion_mode_e             mode;
    ion_fmt_e              fmt;
    logic [31:0]           num_bags;
    logic [31:0]           num_indices;
    logic [AddrWidth-1:0]  offsets_addr;
    logic [AddrWidth-1:0]  index_addr;
    logic [AddrWidth-1:0]  weight_addr;
    logic [AddrWidth-1:0]  out_addr;
    logic [31:0]           out_stride;
    logic [AddrWidth-1:0]  cpl_addr;
    logic [AddrWidth-1:0]  tbl_base;
    logic [31:0]           tbl_rows;
    logic [19:0]           tbl_stride;
    logic                  tbl_q8;
    logic [4:0]            row_beats;
  } ion_job_t;

  // Admitted job handed to the index streamer
  typedef struct packed {
    logic [JobWidth-1:0] slot;
    ion_job_t            job;
  } ion_admit_t;

  // Token kinds of the in-order request and release streams
  typedef enum logic [1:0] {
    TokRow    = 2'd0,
    TokBagEnd = 2'd1,
    TokJobEnd = 2'd2
  } ion_tok_kind_e;

  // Release-side fields of a request, kept in issue order
  typedef struct packed {
    ion_tok_kind_e          kind;
    logic [JobWidth-1:0]    job;
    ion_mode_e              mode;
    logic                   q8;
    logic [4:0]             row_beats;
    logic [PartialWidth-1:0] partial;
    logic                   first;
    logic [RowBeatWidth-1:0] beat_base;
    logic [15:0]            weight;
    logic [31:0]            bag;
    logic                   discard;
    ion_status_t            status;
  } ion_tok_t;

  // Streamer to read tracker: one read of one row part, or a token
  typedef struct packed {
    logic [AddrWidth-1:0]      addr;
    logic [BeatCountWidth-1:0] beats;
    ion_tok_t                  tok;
  } ion_row_req_t;

  // Read tracker to accumulator: one released beat, or a token
  typedef struct packed {
    logic [DataWidth-1:0]    data;
    logic [RowBeatWidth-1:0] beat;
    logic                    err;
    ion_tok_t                tok;
  } ion_rel_t;

  // Dequantizer to accumulator: 16 binary32 values of one row, or a token
  typedef struct packed {
    logic [GroupWidth-1:0]   data;
    logic [RowBeatWidth-1:0] group;
    logic                    err;
    ion_tok_t                tok;
  } ion_grp_t;

  // Accumulator to merge: a filled bank, or a job end
  typedef struct packed {
    logic                    job_end;
    logic [JobWidth-1:0]     job;
    logic                    bank;
    logic [Partials-1:0]     used;
    logic [31:0]             bag;
    logic                    discard;
    ion_status_t             status;
    ion_mode_e               mode;
    logic [4:0]              row_beats;
  } ion_bag_t;

  // Read request of one requester to the memory port
  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
  } ion_rd_req_t;

  // Read data routed back to one requester
  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } ion_rd_rsp_t;

  // Write burst of the merge unit
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [JobWidth-1:0]  job;
    logic                 cpl;
  } ion_wr_req_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic                 last;
  } ion_wr_beat_t;

  // Retire event
  typedef struct packed {
    logic [TableWidth-1:0] table_id;
    logic [GenWidth-1:0]   gen;
  } ion_event_t;

  // Host staging and commit commands from the register file
  typedef struct packed {
    logic [TableWidth-1:0] table_id;
    ion_tbl_desc_t         desc;
  } ion_stage_t;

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
  } ion_axi_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0]   data;
    logic [DataWidth/8-1:0] strb;
    logic                   last;
  } ion_axi_w_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0]         resp;
  } ion_axi_b_t;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } ion_axi_r_t;

  typedef struct packed {
    ion_axi_ax_t aw;
    logic        aw_valid;
    ion_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    ion_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } ion_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       ar_ready;
    logic       w_ready;
    logic       b_valid;
    ion_axi_b_t b;
    logic       r_valid;
    ion_axi_r_t r;
  } ion_axi_rsp_t;

  // Default AXI4-Lite subordinate types of the register port
  typedef struct packed {
    logic [15:0] addr;
    logic [2:0]  prot;
  } ion_lite_ax_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  strb;
  } ion_lite_w_t;

  typedef struct packed {
    logic [31:0] data;
    logic [1:0]  resp;
  } ion_lite_r_t;

  typedef struct packed {
    ion_lite_ax_t aw;
    logic         aw_valid;
    ion_lite_w_t  w;
    logic         w_valid;
    logic         b_ready;
    ion_lite_ax_t ar;
    logic         ar_valid;
    logic         r_ready;
  } ion_lite_req_t;

  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    logic [1:0]  b_resp;
    logic        b_valid;
    logic        ar_ready;
    ion_lite_r_t r;
    logic        r_valid;
  } ion_lite_rsp_t;

  // Register map, byte addresses
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCaps = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegError = 16'h000C;
  localparam logic [15:0] RegIrqCause = 16'h0010;
  localparam logic [15:0] RegIrqEnable = 16'h0014;
  localparam logic [15:0] RegCommitMaskLo = 16'h0020;
  localparam logic [15:0] RegCommitMaskHi = 16'h0024;
  localparam logic [15:0] RegCommit = 16'h0028;
  localparam logic [15:0] RegCommitStatus = 16'h002C;
  localparam logic [15:0] RegStageTable = 16'h0040;
  localparam logic [15:0] RegStageBaseLo = 16'h0044;
  localparam logic [15:0] RegStageBaseHi = 16'h0048;
  localparam logic [15:0] RegStageRows = 16'h004C;
  localparam logic [15:0] RegStageStride = 16'h0050;
  localparam logic [15:0] RegStageDim = 16'h0054;
  localparam logic [15:0] RegStageWrite = 16'h0058;
  localparam logic [15:0] RegTableSelect = 16'h0060;
  localparam logic [15:0] RegTableState = 16'h0064;
  localparam logic [15:0] RegEventCount = 16'h0080;
  localparam logic [15:0] RegEventHead = 16'h0084;
  localparam logic [15:0] RegEventPop = 16'h0088;
  localparam logic [15:0] RegRingBase = 16'h0100;
  localparam logic [15:0] RegRingStride = 16'h0040;

  // Ring register offsets
  localparam logic [5:0] RingDescLo = 6'h00;
  localparam logic [5:0] RingDescHi = 6'h04;
  localparam logic [5:0] RingSize = 6'h08;
  localparam logic [5:0] RingCplLo = 6'h0C;
  localparam logic [5:0] RingCplHi = 6'h10;
  localparam logic [5:0] RingProd = 6'h14;
  localparam logic [5:0] RingCons = 6'h18;
  localparam logic [5:0] RingCplIdx = 6'h1C;
  localparam logic [5:0] RingWeight = 6'h20;
  localparam logic [5:0] RingCtrl = 6'h24;
  localparam logic [5:0] RingStatus = 6'h28;

  localparam logic [31:0] IdValue = 32'h494F_4E01;

endpackage
