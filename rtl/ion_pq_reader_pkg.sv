// PQ reader types

package ion_pq_reader_pkg;

  import ion_pq_pkg::*;

  // Data reads in flight and the release queue
  localparam int unsigned Tags = 128;
  localparam int unsigned TagWidth = idx_width(Tags);
  localparam int unsigned TagCountWidth = idx_width(Tags + 1);
  localparam int unsigned DataIdWidth = idx_width(DataIds);
  localparam int unsigned LaneWidth = idx_width(Tags / DataIds);
  localparam int unsigned Entries = 128;
  localparam int unsigned EntryAddrWidth = idx_width(Entries);
  localparam int unsigned EntryCountWidth = idx_width(Entries + 1);
  localparam int unsigned BeatCountWidth = idx_width(BufBeats + 1);

  // Segment buffer and its bursts in flight
  localparam int unsigned SegBufEntries = 32;
  localparam int unsigned SegBufCountWidth = idx_width(SegBufEntries + 1);
  localparam int unsigned SegBursts = 8;

  // Bursts and pages, counted in beats
  localparam int unsigned LenWidth = idx_width(MaxBurstBeats);
  localparam int unsigned BurstWidth = idx_width(MaxBurstBeats + 1);
  localparam int unsigned BeatShift = idx_width(BeatBytes);
  localparam int unsigned LineWidth = AddrWidth - BeatShift;
  localparam int unsigned PageBeats = PageBytes / BeatBytes;
  localparam int unsigned PageBeatWidth = idx_width(PageBeats);

  // Beats of one run (a query, a codebook or a segment's codes)
  localparam int unsigned RunWidth = PosWidth;

  // Items in a segment's last code beat, 1 to 4
  localparam int unsigned TailWidth = 3;

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [RunWidth-1:0] run_t;
  typedef logic [BurstWidth-1:0] burst_t;

  // Release queue entry, a burst or an end token, in issue order
  typedef struct packed {
    pq_kind_e             kind;
    logic [SlotWidth-1:0] slot;
    logic                 first;
    logic                 last;
    logic [SegWidth-1:0]  seg;
    run_t                 beat;
    logic [LenWidth-1:0]  len;
    logic                 seg_end;
    logic [TailWidth-1:0] tail;
  } rd_entry_t;

  // Beats of the query and of the codebook
  function automatic run_t query_beats(input pq_dim_e dim);
    case (dim)
      Dim64:   return run_t'(4);
      Dim128:  return run_t'(8);
      default: return run_t'(16);
    endcase
  endfunction

  function automatic run_t codebook_beats(input pq_dim_e dim);
    case (dim)
      Dim64:   return run_t'(1024);
      Dim128:  return run_t'(2048);
      default: return run_t'(4096);
    endcase
  endfunction

  // Code beats of a segment, ceil(count M / 32)
  function automatic run_t code_beats(input logic [PosWidth-1:0] count, input pq_sub_e sub);
    logic [PosWidth:0] rounded;
    case (sub)
      Sub8: begin
        rounded = {1'b0, count} + (PosWidth + 1)'(3);
        return run_t'(rounded >> 2);
      end
      Sub16: begin
        rounded = {1'b0, count} + (PosWidth + 1)'(1);
        return run_t'(rounded >> 1);
      end
      default: return run_t'(count);
    endcase
  endfunction

  // Items of a segment's last code beat
  function automatic logic [TailWidth-1:0] tail_items(input logic [1:0] count_low,
                                                      input pq_sub_e sub);
    case (sub)
      Sub8:    return (count_low == 2'd0) ? TailWidth'(4) : TailWidth'(count_low);
      Sub16:   return count_low[0] ? TailWidth'(1) : TailWidth'(2);
      default: return TailWidth'(1);
    endcase
  endfunction

  // Items of a full code beat
  function automatic logic [ItemsWidth-1:0] beat_items(input pq_sub_e sub);
    case (sub)
      Sub8:    return ItemsWidth'(4);
      Sub16:   return ItemsWidth'(2);
      default: return ItemsWidth'(1);
    endcase
  endfunction

  // Candidate queues that a code beat of this shape fills
  function automatic logic [ItemSlots-1:0] live_slots(input pq_sub_e sub);
    case (sub)
      Sub8:    return ItemSlots'(4'b1111);
      Sub16:   return ItemSlots'(4'b0011);
      default: return ItemSlots'(4'b0001);
    endcase
  endfunction

  // Item index of a code beat's first item
  function automatic logic [PosWidth-1:0] beat_pos(input run_t beat, input pq_sub_e sub);
    case (sub)
      Sub8:    return PosWidth'(beat << 2);
      Sub16:   return PosWidth'(beat << 1);
      default: return PosWidth'(beat);
    endcase
  endfunction

  // Next burst of a run: at most 16 beats, the beats left, and the rest of the page
  function automatic burst_t next_burst(input logic [PageBeatWidth-1:0] page_beat,
                                        input run_t remain);
    logic   [PageBeatWidth:0] page_left;
    burst_t                   capped;
    page_left = (PageBeatWidth + 1)'(PageBeats) - {1'b0, page_beat};
    capped = (remain < run_t'(MaxBurstBeats)) ? burst_t'(remain) : burst_t'(MaxBurstBeats);
    return ((PageBeatWidth + 1)'(capped) > page_left) ? burst_t'(page_left) : capped;
  endfunction

endpackage
