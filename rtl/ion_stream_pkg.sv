// Index streamer types

package ion_stream_pkg;

  import ion_pkg::*;

  // Metadata arrays and their prefetch buffers
  localparam int unsigned NumArrays = 3;
  localparam int unsigned ArrayOffsets = 0;
  localparam int unsigned ArrayIndex = 1;
  localparam int unsigned ArrayWeight = 2;
  localparam int unsigned ArraySelWidth = 2;

  localparam int unsigned OffsetsDepth = 8;
  localparam int unsigned IndexDepth = 16;
  localparam int unsigned WeightDepth = 12;
  localparam int unsigned MaxBufferDepth = 16;
  localparam int unsigned BufferCountWidth = $clog2(MaxBufferDepth + 1);

  // Metadata reads
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrWidth = AddrWidth - BeatShift;
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned PageBeatWidth = $clog2(PageBeats);
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned MinBurstBeats = 4;
  localparam int unsigned BurstWidth = $clog2(MaxBurstBeats + 1);
  localparam int unsigned BurstsInFlight = 16;

  // Beats of one array, at most 2^29 + 1
  localparam int unsigned ArrayBeatWidth = 30;

  // Running beat counts, compared modulo 2^MarkWidth
  localparam int unsigned MarkWidth = 8;

  // Entries per beat
  localparam int unsigned WordsPerBeat = DataWidth / 32;
  localparam int unsigned WeightsPerBeat = DataWidth / 16;
  localparam int unsigned WordSlotWidth = $clog2(WordsPerBeat);
  localparam int unsigned WeightSlotWidth = $clog2(WeightsPerBeat);

  // Job queue and row pipeline
  localparam int unsigned JobQueueDepth = 8;
  localparam int unsigned JobQueueWidth = $clog2(JobQueueDepth);
  localparam int unsigned JobCountWidth = $clog2(JobQueueDepth + 1);
  localparam int unsigned BagQueueDepth = 4;
  localparam int unsigned OutQueueDepth = 16;
  localparam int unsigned RowCountWidth = $clog2(MaxBagRows + 1);

  typedef logic [NumArrays-1:0][ArrayBeatWidth-1:0] array_beats_t;
  typedef logic [NumArrays-1:0][MarkWidth-1:0] array_marks_t;
  typedef logic [NumArrays-1:0][BufferCountWidth-1:0] array_counts_t;

  // Admitted job as the streamer keeps it
  typedef struct packed {
    logic [JobWidth-1:0]  slot;
    logic [RingWidth-1:0] ring;
    ion_status_t          status;
    logic                 no_read;
    ion_mode_e            mode;
    logic [31:0]          num_bags;
    logic [31:0]          num_indices;
    logic [AddrWidth-1:0] offsets_addr;
    logic [AddrWidth-1:0] index_addr;
    logic [AddrWidth-1:0] weight_addr;
    array_beats_t         beats;
    logic [AddrWidth-1:0] tbl_base;
    logic [31:0]          tbl_rows;
    logic [19:0]          tbl_stride;
    logic                 tbl_q8;
    logic [4:0]           row_beats;
  } ion_stream_job_t;

  // One buffered metadata beat
  typedef struct packed {
    logic                 err;
    logic [DataWidth-1:0] data;
  } ion_meta_beat_t;

  // Bag found by the offsets check
  typedef enum logic [1:0] {
    BagNormal  = 2'd0,
    BagTooLong = 2'd1,
    BagBad     = 2'd2,
    BagReadErr = 2'd3
  } ion_bag_kind_e;

  typedef struct packed {
    ion_bag_kind_e kind;
    logic          empty;
    logic [31:0]   rows;
  } ion_bag_desc_t;

  // Row or token on its way to the address pipeline
  typedef struct packed {
    ion_tok_kind_e           kind;
    logic [JobWidth-1:0]     job;
    ion_mode_e               mode;
    logic                    q8;
    logic [4:0]              row_beats;
    logic [PartialWidth-1:0] partial;
    logic                    first;
    logic [15:0]             weight;
    logic [31:0]             bag;
    logic                    discard;
    ion_status_t             status;
    logic [31:0]             index;
    logic [31:0]             tbl_rows;
    logic [19:0]             tbl_stride;
    logic [AddrWidth-1:0]    tbl_base;
  } ion_stream_item_t;

endpackage
