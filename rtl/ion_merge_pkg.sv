// Merge and output types

package ion_merge_pkg;

  import ion_pkg::*;

  // Schedule period, one read slot per partial
  localparam int unsigned SlotCount = Partials;
  localparam int unsigned SlotWidth = $clog2(SlotCount);

  // Node lane latency: compare and swap, then four dependent adds
  localparam int unsigned NodeLatency = 1 + 4 * AddLatency;

  // Bank read to read data register
  localparam int unsigned ReadLatency = 1 + RamReadLatency;

  // Read of a unit's first slot to the cycle its top value reaches the final adder
  localparam int unsigned TopLatency1 = ReadLatency;
  localparam int unsigned TopLatency2 = ReadLatency + 1 + NodeLatency;
  localparam int unsigned TopLatency4 = ReadLatency + 3 + 2 * NodeLatency;
  localparam int unsigned TopLatency8 = ReadLatency + 8 + 3 * NodeLatency;
  localparam int unsigned TopWaitWidth = $clog2(TopLatency8 + 1);

  // Results buffered between the final adder and the write data
  localparam int unsigned ResultDepth = 8;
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

  // Partial slots per beat: a unit of a bag's schedule holds one beat
  typedef enum logic [1:0] {
    Unit1 = 2'd0,
    Unit2 = 2'd1,
    Unit4 = 2'd2,
    Unit8 = 2'd3
  } ion_unit_e;

  // Tree levels
  typedef enum logic [1:0] {
    LevelLeaf = 2'd0,
    LevelPair = 2'd1,
    LevelRoot = 2'd2
  } ion_level_e;

  // One read slot, as it travels with the read data
  typedef struct packed {
    logic                 valid;
    logic                 present;
    logic [SlotWidth-1:0] slot;
    ion_unit_e            unit;
    logic                 max_mode;
  } ion_slot_t;

  // Bag waiting for its reads
  typedef struct packed {
    logic                bank;
    logic [Partials-1:0] used;
    ion_unit_e           unit;
    logic                max_mode;
    logic [4:0]          row_beats;
  } ion_read_bag_t;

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
