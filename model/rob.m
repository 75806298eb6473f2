-- Read tracker and reorder buffer cycles

const
  TAG_COUNT: 4;
  ID_COUNT: 2;
  BUFFER_BEATS: 8;
  MAX_BEATS: 3;
  ORDER_DEPTH: 4;

  -- Rule switch, 1 in the checked model and 0 for the faulty variant
  MEMORY_RESET: 1;

type
  tag_t: 0..TAG_COUNT - 1;
  id_t: 0..ID_COUNT - 1;
  lane_t: 0..TAG_COUNT / ID_COUNT - 1;
  slot_t: 0..BUFFER_BEATS - 1;
  beat_t: 0..MAX_BEATS - 1;
  length_t: 1..MAX_BEATS;
  serial_t: 0..2 * TAG_COUNT - 1;
  fill_t: 0..BUFFER_BEATS;
  order_count_t: 0..ORDER_DEPTH;

  kind_t: enum { RequestNone, RequestRead, RequestToken };

  request_t: record
    kind: kind_t;
    length: length_t;
  end;

  -- Release queue entry, a read with its tag or a token
  entry_t: record
    is_read: boolean;
    tag: tag_t;
    serial: serial_t;
  end;

  tag_state_t: record
    busy: boolean;
    length: length_t;
    base: slot_t;
    complete: boolean;
  end;

  -- What the checker knows of one buffer beat
  slot_state_t: record
    reserved: boolean;
    tag: tag_t;
    written: boolean;
    serial: serial_t;
    beat: beat_t;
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
  -- Engine state
  request: request_t;
  tags: array [tag_t] of tag_state_t;
  next_tag: tag_t;
  write_pointer: slot_t;
  free_beats: fill_t;
  head: array [id_t] of lane_t;
  beat_count: array [id_t] of beat_t;
  order: array [0..ORDER_DEPTH - 1] of entry_t;
  order_count: order_count_t;
  release_beat: beat_t;

  -- Memory and checker state
  memory: array [id_t] of port_t;
  slots: array [slot_t] of slot_state_t;
  issue_serial: serial_t;
  release_serial: serial_t;
  draining: boolean;

procedure reset_engine();
begin
  request.kind := RequestNone;
  undefine request.length;
  for t: tag_t do
    tags[t].busy := false;
    undefine tags[t].length;
    undefine tags[t].base;
    undefine tags[t].complete;
  end;
  next_tag := 0;
  write_pointer := 0;
  free_beats := BUFFER_BEATS;
  for i: id_t do
    head[i] := 0;
    beat_count[i] := 0;
  end;
  undefine order;
  order_count := 0;
  release_beat := 0;
  for s: slot_t do
    slots[s].reserved := false;
    undefine slots[s].tag;
    slots[s].written := false;
    undefine slots[s].serial;
    undefine slots[s].beat;
  end;
  issue_serial := 0;
  release_serial := 0;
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
  return order_count = 0 & request.kind = RequestNone &
    (forall t: tag_t do !tags[t].busy endforall) &
    (forall i: id_t do memory[i].count = 0 endforall);
end;

startstate "reset"
  reset_engine();
  reset_memory();
  draining := false;
end;

-- Run one clock cycle
-- offer: 0 for no new request, 1 to MAX_BEATS for a read of that many
-- beats, MAX_BEATS + 1 for a token. source: the ID whose next beat returns,
-- or ID_COUNT for none. ready: the consumer of release takes a beat.
ruleset offer: 0..MAX_BEATS + 1; source: 0..ID_COUNT; ready: boolean do
  rule "cycle"
    (request.kind = RequestNone | offer = 0) &
    (!draining | offer = 0) &
    (source = ID_COUNT | memory[source].count > 0)
  ==>
  var
    current: request_t;
    entry: entry_t;
    do_release: boolean;
    release_last: boolean;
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
      if offer <= MAX_BEATS then
        current.kind := RequestRead;
        current.length := offer;
      else
        current.kind := RequestToken;
      end;
    end;

    -- Decide release on the state at the start of the cycle
    do_release := false;
    release_last := false;
    if ready & order_count > 0 then
      entry := order[0];
      if !entry.is_read then
        do_release := true;
        release_last := true;
      elsif tags[entry.tag].complete then
        do_release := true;
        release_last := release_beat = tags[entry.tag].length - 1;
      end;
    end;

    -- Decide issue on the state at the start of the cycle
    do_issue := false;
    if current.kind = RequestRead then
      do_issue := !tags[next_tag].busy & free_beats >= current.length &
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
      if !tags[tag].busy then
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
      slots[slot].serial := burst.serial;
      slots[slot].beat := memory[id].beat;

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
        tag := entry.tag;
        if entry.serial != release_serial then
          error "release order differs from issue order";
        end;
        slot := (tags[tag].base + release_beat) % BUFFER_BEATS;
        if !slots[slot].reserved | slots[slot].tag != tag |
           !slots[slot].written then
          error "released beat was never written for this read";
        end;
        if slots[slot].serial != entry.serial |
           slots[slot].beat != release_beat then
          error "released beat is not the data returned for this read";
        end;
        slots[slot].written := false;
        undefine slots[slot].serial;
        undefine slots[slot].beat;
        if release_last then
          for b: 0..MAX_BEATS - 1 do
            if b < tags[tag].length then
              slot := (tags[tag].base + b) % BUFFER_BEATS;
              slots[slot].reserved := false;
              undefine slots[slot].tag;
            end;
          end;
          free_beats := free_beats + tags[tag].length;
          tags[tag].busy := false;
          undefine tags[tag].length;
          undefine tags[tag].base;
          undefine tags[tag].complete;
          release_serial := (release_serial + 1) % (2 * TAG_COUNT);
          release_beat := 0;
        else
          release_beat := release_beat + 1;
        end;
      end;
      if release_last then
        for e: 0..ORDER_DEPTH - 2 do
          order[e] := order[e + 1];
        end;
        undefine order[ORDER_DEPTH - 1];
        order_count := order_count - 1;
      end;
    end;

    -- Issue the request
    if do_issue then
      if current.kind = RequestRead then
        tag := next_tag;
        tags[tag].busy := true;
        tags[tag].length := current.length;
        tags[tag].base := write_pointer;
        tags[tag].complete := false;
        for b: 0..MAX_BEATS - 1 do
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
        next_tag := (next_tag + 1) % TAG_COUNT;

        -- Send AR
        id := tag % ID_COUNT;
        assert memory[id].count < TAG_COUNT / ID_COUNT
          "too many reads on one ID";
        memory[id].burst[memory[id].count].serial := issue_serial;
        memory[id].burst[memory[id].count].length := current.length;
        memory[id].count := memory[id].count + 1;

        order[order_count].is_read := true;
        order[order_count].tag := tag;
        order[order_count].serial := issue_serial;
        issue_serial := (issue_serial + 1) % (2 * TAG_COUNT);
      else
        order[order_count].is_read := false;
      end;
      order_count := order_count + 1;
      request.kind := RequestNone;
      undefine request.length;
    else
      request := current;
    end;
  end;
end;

-- Reset the engine in mid-traffic
rule "reset"
  !draining
==>
begin
  reset_engine();
  if MEMORY_RESET = 1 then
    reset_memory();
  end;
end;

-- Check draining
-- The streamer may stop sending at any time. A drain that cannot empty the
-- engine then stops in a state where every cycle leaves the state as it is,
-- which the checker reports as a deadlock.
rule "drain start"
  !draining
==>
begin
  draining := true;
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

invariant "free count matches reserved slots"
  free_beats + reserved_beats() = BUFFER_BEATS;

invariant "every busy tag has one release entry"
  forall t: tag_t do
    entries_of(t) = (tags[t].busy ? 1 : 0)
  endforall;
