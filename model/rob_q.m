-- Reorder buffer cycles with Q8 rows

const
  TAG_COUNT: 4;
  ID_COUNT: 2;
  BUFFER_BEATS: 6;
  READ_SHORTEST: 2;
  READ_BEATS: 2;
  ROW_BEATS: 3;
  ORDER_DEPTH: 4;

  -- Rule switches, each 1 in the checked model and 0 for the faulty variant
  SECOND_PART_ISSUED: 1;
  OWN_PART_ERROR: 1;
  BOTH_PARTS_ISSUED: 1;
  ROW_FREES_TOGETHER: 1;

  -- Streamer offers in one cycle
  -- READ_SHORTEST to READ_BEATS is a bf16 read of that many beats. OFFER_ROW
  -- + k is a Q8 row whose first read holds k beats, and k = 0 reads the row
  -- whole. OFFER_SECOND presents the second read of a split row.
  OFFER_TOKEN: READ_BEATS + 1;
  OFFER_ROW: READ_BEATS + 2;
  OFFER_SECOND: READ_BEATS + ROW_BEATS + 2;

type
  tag_t: 0..TAG_COUNT - 1;
  id_t: 0..ID_COUNT - 1;
  lane_t: 0..TAG_COUNT / ID_COUNT - 1;
  slot_t: 0..BUFFER_BEATS - 1;
  beat_t: 0..ROW_BEATS - 1;
  length_t: 1..ROW_BEATS;
  serial_t: 0..2 * TAG_COUNT - 1;
  fill_t: 0..BUFFER_BEATS;
  tag_count_t: 0..TAG_COUNT;
  order_count_t: 0..ORDER_DEPTH;
  offer_t: 0..OFFER_SECOND;

  kind_t: enum { RequestNone, RequestRead, RequestToken };

  -- Streamer request with the token fields that the tracker reads
  request_t: record
    kind: kind_t;
    q8: boolean;
    length: length_t;
    beat_base: beat_t;
  end;

  -- Release queue entry
  -- serial and length are the checker's copy of the request.
  entry_t: record
    is_read: boolean;
    q8: boolean;
    beat_base: beat_t;
    tag: tag_t;
    serial: serial_t;
    length: length_t;
  end;

  tag_state_t: record
    base: slot_t;
    length: length_t;
    complete: boolean;
    failed: boolean;
  end;

  -- What the checker knows of one buffer beat
  slot_state_t: record
    reserved: boolean;
    tag: tag_t;
    written: boolean;
    released: boolean;
    serial: serial_t;
    beat: beat_t;
    failed: boolean;
  end;

  burst_t: record
    serial: serial_t;
    length: length_t;
  end;

  -- Memory side of one AXI ID, bursts in request order
  port_t: record
    burst: array [lane_t] of burst_t;
    count: 0..TAG_COUNT / ID_COUNT;
    beat: beat_t;
  end;

var
  -- Streamer
  request: request_t;
  second_length: 0..ROW_BEATS - 1;

  -- Engine
  tags: array [tag_t] of tag_state_t;
  free_tags: tag_count_t;
  next_tag: tag_t;
  write_pointer: slot_t;
  free_beats: fill_t;
  head: array [id_t] of lane_t;
  beat_count: array [id_t] of beat_t;
  order: array [0..ORDER_DEPTH - 1] of entry_t;
  order_count: order_count_t;
  release_step: beat_t;

  -- Memory and checker
  memory: array [id_t] of port_t;
  live: array [tag_t] of boolean;
  slots: array [slot_t] of slot_state_t;
  issue_serial: serial_t;
  release_serial: serial_t;
  expect_step: beat_t;
  draining: boolean;

procedure clear_request();
begin
  request.kind := RequestNone;
  undefine request.q8;
  undefine request.length;
  undefine request.beat_base;
end;

procedure reset_engine();
begin
  clear_request();
  second_length := 0;
  for t: tag_t do
    undefine tags[t].base;
    undefine tags[t].length;
    undefine tags[t].failed;
    -- The faulty variant keeps done flags after a tag is freed, as
    -- hardware flags that are cleared only at issue would.
    if SECOND_PART_ISSUED = 1 then
      undefine tags[t].complete;
    else
      tags[t].complete := false;
    end;
    live[t] := false;
  end;
  free_tags := TAG_COUNT;
  next_tag := 0;
  write_pointer := 0;
  free_beats := BUFFER_BEATS;
  for i: id_t do
    head[i] := 0;
    beat_count[i] := 0;
  end;
  undefine order;
  order_count := 0;
  release_step := 0;
  for s: slot_t do
    slots[s].reserved := false;
    undefine slots[s].tag;
    slots[s].written := false;
    undefine slots[s].released;
    undefine slots[s].serial;
    undefine slots[s].beat;
    undefine slots[s].failed;
  end;
  issue_serial := 0;
  release_serial := 0;
  expect_step := 0;
end;

procedure reset_memory();
begin
  for i: id_t do
    undefine memory[i].burst;
    memory[i].count := 0;
    memory[i].beat := 0;
  end;
end;

function empty(): boolean;
begin
  return order_count = 0 & request.kind = RequestNone & second_length = 0 &
    (forall t: tag_t do !live[t] endforall) &
    (forall i: id_t do memory[i].count = 0 endforall);
end;

-- Check one released beat against the request and memory
-- The engine sends the beat in slot, its row beat number, the error flag of
-- part_tag and whether the row ends.
procedure check_release(slot: slot_t; beat: beat_t; part_tag: tag_t;
                        last: boolean);
var
  entry: entry_t;
  split: boolean;
  expected: beat_t;
  serial: serial_t;
  read_beat: beat_t;
  read_failed: boolean;
  expected_last: boolean;
  failed: boolean;
begin
  entry := order[0];
  if entry.serial != release_serial then
    error "release order differs from issue order";
  end;
  split := entry.q8 & entry.length < ROW_BEATS;
  if split & order_count < 2 then
    error "Q8 row released before its second read was issued";
  end;
  if split then
    if !order[1].is_read | !order[1].q8 |
       order[1].beat_base != entry.length |
       order[1].serial != (entry.serial + 1) % (2 * TAG_COUNT) then
      error "Q8 row released with a second read of another row";
    end;
  end;

  -- Find the expected beat, last beat of a Q8 row first
  if entry.q8 then
    expected := (expect_step = 0) ? ROW_BEATS - 1 : expect_step - 1;
    expected_last := expect_step = ROW_BEATS - 1;
  else
    expected := expect_step;
    expected_last := expect_step = entry.length - 1;
  end;
  if beat != expected then
    error "released beat is out of order within its row";
  end;
  if last != expected_last then
    error "release ends a row at the wrong beat";
  end;
  if expected < entry.length then
    serial := entry.serial;
    read_beat := expected;
  else
    serial := order[1].serial;
    read_beat := expected - entry.length;
  end;

  -- Check that a Q8 row has every beat in the buffer
  if entry.q8 & expect_step = 0 then
    for s: slot_t do
      if slots[s].reserved then
        if slots[s].tag = entry.tag | (split & slots[s].tag = order[1].tag) then
          if !slots[s].written then
            error "Q8 row released before every beat arrived";
          end;
        end;
      end;
    end;
  end;

  -- Check the beat and its error flag
  if !live[part_tag] then
    error "release reads the error flag of a tag that is not outstanding";
  end;
  failed := tags[part_tag].failed;
  if !slots[slot].reserved | !slots[slot].written then
    error "released beat was never written";
  end;
  if slots[slot].released then
    error "beat released twice";
  end;
  if slots[slot].serial != serial | slots[slot].beat != read_beat then
    error "released beat is not the data returned for it";
  end;
  read_failed := false;
  for s: slot_t do
    if slots[s].reserved & slots[s].tag = slots[slot].tag then
      if slots[s].written then
        if slots[s].failed then
          read_failed := true;
        end;
      end;
    end;
  end;
  if failed != read_failed then
    error "released error flag is not that of its own read";
  end;
  slots[slot].released := true;

  if expected_last then
    expect_step := 0;
    release_serial := (release_serial + (split ? 2 : 1)) % (2 * TAG_COUNT);
  else
    expect_step := expect_step + 1;
  end;
end;

-- Free one tag and its buffer beats
procedure free_tag(t: tag_t);
begin
  if !live[t] then
    error "tag freed while not outstanding";
  end;
  for s: slot_t do
    if slots[s].reserved then
      if slots[s].tag = t then
        if !slots[s].written then
          error "buffer beat freed before it was written";
        end;
        if !slots[s].released then
          error "buffer beat freed before it was released";
        end;
        slots[s].reserved := false;
        undefine slots[s].tag;
        slots[s].written := false;
        undefine slots[s].released;
        undefine slots[s].serial;
        undefine slots[s].beat;
        undefine slots[s].failed;
      end;
    end;
  end;
  live[t] := false;

  free_tags := free_tags + 1;
  free_beats := free_beats + tags[t].length;
  undefine tags[t].base;
  undefine tags[t].length;
  undefine tags[t].failed;
  if SECOND_PART_ISSUED = 1 then
    undefine tags[t].complete;
  end;
end;

procedure pop_entry();
begin
  for e: 0..ORDER_DEPTH - 2 do
    order[e] := order[e + 1];
  end;
  undefine order[ORDER_DEPTH - 1];
  order_count := order_count - 1;
end;

startstate "reset"
  reset_engine();
  reset_memory();
  draining := false;
end;

-- Run one clock cycle
-- offer: the streamer's new request, see OFFER_TOKEN, OFFER_ROW and
-- OFFER_SECOND. source: the ID whose next beat returns, or ID_COUNT for none.
-- fail: that beat, the last of its read, carries SLVERR or DECERR. ready: the
-- consumer of release takes a beat.
ruleset offer: offer_t; source: 0..ID_COUNT; fail: boolean; ready: boolean do
  rule "cycle"
    (request.kind = RequestNone | offer = 0) &
    (offer = 0 | offer >= READ_SHORTEST) &
    (second_length = 0 ? offer != OFFER_SECOND :
     (offer = 0 | offer = OFFER_SECOND)) &
    (!draining | offer = 0 | offer = OFFER_SECOND) &
    (source = ID_COUNT | memory[source].count > 0) &
    (!fail | source < ID_COUNT &
     memory[source].beat = memory[source].burst[0].length - 1)
  ==>
  var
    current: request_t;
    entry: entry_t;
    do_release: boolean;
    release_last: boolean;
    arrived: boolean;
    split: boolean;
    first_tag: tag_t;
    second_tag: tag_t;
    part_tag: tag_t;
    row_beat: beat_t;
    first_length: length_t;
    free_first: boolean;
    free_second: boolean;
    do_issue: boolean;
    id: id_t;
    tag: tag_t;
    slot: slot_t;
    burst: burst_t;
    memory_last: boolean;
    engine_last: boolean;
  begin
    -- Take the held request or a new one
    current := request;
    if current.kind = RequestNone & offer > 0 then
      if offer = OFFER_SECOND then
        current.kind := RequestRead;
        current.q8 := true;
        current.beat_base := ROW_BEATS - second_length;
        current.length := second_length;
        second_length := 0;
      elsif offer = OFFER_TOKEN then
        current.kind := RequestToken;
      else
        current.kind := RequestRead;
        current.beat_base := 0;
        if offer < OFFER_TOKEN then
          current.q8 := false;
          current.length := offer;
        elsif offer = OFFER_ROW then
          current.q8 := true;
          current.length := ROW_BEATS;
        else
          current.q8 := true;
          current.length := offer - OFFER_ROW;
        end;
      end;
    end;

    -- Decide release on the state at the start of the cycle
    -- A bf16 read leaves once it is complete. A Q8 row leaves once both of
    -- its reads are complete, its last beat first.
    do_release := false;
    release_last := false;
    split := false;
    if ready & order_count > 0 then
      entry := order[0];
      if !entry.is_read then
        do_release := true;
        release_last := true;
      elsif !entry.q8 then
        first_tag := entry.tag;
        if tags[first_tag].complete then
          do_release := true;
          release_last := release_step = tags[first_tag].length - 1;
          row_beat := release_step;
          part_tag := first_tag;
        end;
      else
        if entry.beat_base != 0 then
          error "second read of a Q8 row at the head of release";
        end;
        first_tag := entry.tag;
        second_tag := (first_tag + 1) % TAG_COUNT;
        split := tags[first_tag].length < ROW_BEATS;
        if release_step > 0 then
          arrived := true;
        elsif !split then
          arrived := tags[first_tag].complete;
        elsif SECOND_PART_ISSUED = 1 then
          arrived := tags[first_tag].complete & order_count >= 2 &
            tags[second_tag].complete;
        else
          arrived := tags[first_tag].complete & tags[second_tag].complete;
        end;
        if arrived then
          do_release := true;
          release_last := release_step = ROW_BEATS - 1;
          row_beat := (release_step = 0) ? ROW_BEATS - 1 : release_step - 1;
          if row_beat < tags[first_tag].length | OWN_PART_ERROR = 0 then
            part_tag := first_tag;
          else
            part_tag := second_tag;
          end;
        end;
      end;
    end;

    -- Decide issue on the state at the start of the cycle
    do_issue := false;
    if current.kind = RequestRead then
      do_issue := free_tags > 0 & free_beats >= current.length &
        order_count < ORDER_DEPTH;
    elsif current.kind = RequestToken then
      do_issue := order_count < ORDER_DEPTH;
    end;

    -- Write the returning beat
    if source < ID_COUNT then
      id := source;
      burst := memory[id].burst[0];
      memory_last := memory[id].beat = burst.length - 1;
      tag := head[id] * ID_COUNT + id;
      if !live[tag] then
        error "R beat for a tag that is not outstanding";
      end;
      if tags[tag].complete then
        error "R beat for a tag that is already complete";
      end;
      slot := (tags[tag].base + beat_count[id]) % BUFFER_BEATS;
      if !slots[slot].reserved | slots[slot].tag != tag then
        error "R beat lands in a slot that is not reserved for it";
      end;
      if slots[slot].written then
        error "R beat overwrites a beat that is not yet released";
      end;
      slots[slot].written := true;
      slots[slot].released := false;
      slots[slot].serial := burst.serial;
      slots[slot].beat := memory[id].beat;
      slots[slot].failed := fail;
      if fail then
        tags[tag].failed := true;
      end;

      engine_last := beat_count[id] = tags[tag].length - 1;
      if engine_last != memory_last then
        error "RLAST disagrees with the tracked length";
      end;
      if engine_last then
        tags[tag].complete := true;
        head[id] := (head[id] + 1) % (TAG_COUNT / ID_COUNT);
        beat_count[id] := 0;
      else
        beat_count[id] := beat_count[id] + 1;
      end;

      -- Advance memory
      if memory_last then
        for l: 0..TAG_COUNT / ID_COUNT - 2 do
          memory[id].burst[l] := memory[id].burst[l + 1];
        end;
        undefine memory[id].burst[TAG_COUNT / ID_COUNT - 1];
        memory[id].count := memory[id].count - 1;
        memory[id].beat := 0;
      else
        memory[id].beat := memory[id].beat + 1;
      end;
    end;

    -- Release one beat or one token
    if do_release then
      if entry.is_read then
        slot := (tags[first_tag].base + row_beat) % BUFFER_BEATS;
        check_release(slot, row_beat, part_tag, release_last);

        -- Free the reads of a row once its last beat is taken
        -- The faulty variant frees each read of a split row once its own
        -- beats are taken, so a second read of one beat goes first.
        first_length := tags[first_tag].length;
        free_first := release_last;
        free_second := release_last & split;
        if split & ROW_FREES_TOGETHER = 0 then
          free_first := release_step = first_length;
          free_second := (first_length = ROW_BEATS - 1) ?
            release_step = 0 : release_last;
        end;
        if free_first then
          free_tag(first_tag);
        end;
        if free_second then
          free_tag(second_tag);
        end;
        if release_last then
          pop_entry();
          if split then
            pop_entry();
          end;
          release_step := 0;
        else
          release_step := release_step + 1;
        end;
      else
        if expect_step != 0 then
          error "token released inside a row";
        end;
        pop_entry();
      end;
    end;

    -- Issue the request
    if do_issue then
      if current.kind = RequestRead then
        tag := next_tag;
        if live[tag] then
          error "tag issued while outstanding";
        end;
        live[tag] := true;
        tags[tag].base := write_pointer;
        tags[tag].length := current.length;
        tags[tag].complete := false;
        tags[tag].failed := false;
        for b: 0..ROW_BEATS - 1 do
          if b < current.length then
            slot := (write_pointer + b) % BUFFER_BEATS;
            if slots[slot].reserved then
              error "buffer slot reserved twice";
            end;
            slots[slot].reserved := true;
            slots[slot].tag := tag;
          end;
        end;
        write_pointer := (write_pointer + current.length) % BUFFER_BEATS;
        free_beats := free_beats - current.length;
        free_tags := free_tags - 1;
        next_tag := (next_tag + 1) % TAG_COUNT;

        -- Send AR
        id := tag % ID_COUNT;
        assert memory[id].count < TAG_COUNT / ID_COUNT
          "too many reads on one ID";
        memory[id].burst[memory[id].count].serial := issue_serial;
        memory[id].burst[memory[id].count].length := current.length;
        memory[id].count := memory[id].count + 1;

        order[order_count].is_read := true;
        order[order_count].q8 := current.q8;
        order[order_count].beat_base := current.beat_base;
        order[order_count].tag := tag;
        order[order_count].serial := issue_serial;
        order[order_count].length := current.length;
        issue_serial := (issue_serial + 1) % (2 * TAG_COUNT);
      else
        order[order_count].is_read := false;
      end;
      order_count := order_count + 1;

      -- Hold the second read of a split Q8 row
      -- The streamer presents it in any later cycle and sends nothing else
      -- before it.
      if current.kind = RequestRead & current.q8 & current.beat_base = 0 &
         current.length < ROW_BEATS then
        second_length := ROW_BEATS - current.length;
      end;
      clear_request();
    else
      request := current;
    end;
  end;
end;

-- Reset the engine, the streamer and memory in mid-traffic
rule "reset"
  !draining
==>
begin
  reset_engine();
  reset_memory();
end;

-- Check draining
-- The streamer may stop sending new rows at any time, as an abort does, but
-- it always sends the second read of a split row. A drain that cannot empty
-- the engine then stops in a state where every cycle leaves the state as it
-- is, which the checker reports as a deadlock.
rule "drain start"
  !draining
==>
begin
  draining := true;
  if BOTH_PARTS_ISSUED = 0 then
    second_length := 0;
  end;
end;

rule "drain done"
  draining & empty()
==>
begin
  draining := false;
end;

function reserved_beats(): fill_t;
var
  count: fill_t;
begin
  count := 0;
  for s: slot_t do
    if slots[s].reserved then
      count := count + 1;
    end;
  end;
  return count;
end;

function live_tags(): tag_count_t;
var
  count: tag_count_t;
begin
  count := 0;
  for t: tag_t do
    if live[t] then
      count := count + 1;
    end;
  end;
  return count;
end;

function entries_of(t: tag_t): order_count_t;
var
  count: order_count_t;
begin
  count := 0;
  for e: 0..ORDER_DEPTH - 1 do
    if e < order_count then
      if order[e].is_read & order[e].tag = t then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

-- Check that no Q8 row has its last beat
function q8_rows_waiting(): boolean;
begin
  return forall e: 0..ORDER_DEPTH - 1 do
    e >= order_count |
    (order[e].is_read & order[e].q8 & live[order[e].tag] &
     (order[e].beat_base + order[e].length < ROW_BEATS |
      !tags[order[e].tag].complete))
  endforall;
end;

invariant "free tag count matches outstanding tags"
  free_tags + live_tags() = TAG_COUNT;

invariant "free beat count matches reserved slots"
  free_beats + reserved_beats() = BUFFER_BEATS;

invariant "every outstanding tag has one release entry"
  forall t: tag_t do
    entries_of(t) <= 1 & (!live[t] | entries_of(t) = 1)
  endforall;

-- Show that the colliding cases are reached
cover "buffer full of Q8 rows waiting for their last beats"
  free_beats = 0 & order_count > 0 & q8_rows_waiting();

cover "second read of a split row complete before the first"
  order_count >= 2 & order[0].is_read & order[0].q8 &
  order[0].length < ROW_BEATS & live[order[0].tag] & live[order[1].tag] &
  !tags[order[0].tag].complete & tags[order[1].tag].complete;

cover "split row with an error on the second read alone"
  order_count >= 2 & order[0].is_read & order[0].q8 &
  order[0].length < ROW_BEATS & release_step = 1 &
  live[order[0].tag] & live[order[1].tag] &
  !tags[order[0].tag].failed & tags[order[1].tag].failed;
