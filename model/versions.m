-- Table versions and retire events

const
  TABLE_COUNT: 2;
  SLOT_COUNT: 3;
  REGION_COUNT: 3;
  GENERATION_COUNT: 4;
  QUEUE_DEPTH: 2;
  READ_LIMIT: 1;

  -- Rule switches, each 1 in the checked model and 0 for the faulty variant
  FREE_ON_COMMIT: 1;
  HOST_SKIPS_LIVE_GENERATION: 1;
  DROP_KEEPS_RESERVED_ROOM: 1;
  COMMIT_APART_FROM_DROP: 1;

type
  table_t: scalarset(TABLE_COUNT);
  job_t: scalarset(SLOT_COUNT);
  region_t: scalarset(REGION_COUNT);
  generation_t: 0..GENERATION_COUNT - 1;
  half_t: 0..1;
  queue_count_t: 0..QUEUE_DEPTH;
  reserved_count_t: 0..TABLE_COUNT;

  descriptor_t: record
    valid: boolean;
    region: region_t;
  end;

  table_state_t: record
    slot: array [half_t] of descriptor_t;
    active: half_t;
    generation: generation_t;
  end;

  event_t: record
    table: table_t;
    generation: generation_t;
  end;

  phase_t: enum { JobIdle, JobStreaming, JobEnding, JobDropWait };

  job_state_t: record
    phase: phase_t;
    holds: boolean;
    table: table_t;
    generation: generation_t;
    region: region_t;
    reads: 0..READ_LIMIT;
  end;

  -- Region use as the host sees it
  use_t: enum { RegionFree, RegionStaged, RegionActive, RegionOld,
                RegionRetired, RegionReturned };

  region_state_t: record
    use: use_t;
    table: table_t;
    generation: generation_t;
  end;

var
  tables: array [table_t] of table_state_t;
  jobs: array [job_t] of job_state_t;
  regions: array [region_t] of region_state_t;
  queue: array [0..QUEUE_DEPTH - 1] of event_t;
  queue_count: queue_count_t;
  reserved: array [0..TABLE_COUNT - 1] of event_t;
  reserved_count: reserved_count_t;
  commit_pending: boolean;
  commit_applied: boolean;
  commit_mask: array [table_t] of boolean;
  draining: boolean;

-- Count queue room

function free_room(): queue_count_t;
begin
  return QUEUE_DEPTH - queue_count - reserved_count;
end;

function commit_need(): reserved_count_t;
var
  need: reserved_count_t;
begin
  need := 0;
  for t: table_t do
    if commit_mask[t] & tables[t].slot[tables[t].active].valid then
      need := need + 1;
    end;
  end;
  return need;
end;

function drop_has_room(): boolean;
begin
  if DROP_KEEPS_RESERVED_ROOM = 1 then
    return free_room() >= 1;
  else
    return queue_count < QUEUE_DEPTH;
  end;
end;

function held(t: table_t; g: generation_t): boolean;
begin
  return exists j: job_t do
    jobs[j].holds & jobs[j].table = t & jobs[j].generation = g
  endexists;
end;

-- The host refuses to create a generation that one of its versions of the
-- table still carries, because an event could then name either of them.
function host_may_commit(t: table_t): boolean;
var
  next: generation_t;
begin
  if HOST_SKIPS_LIVE_GENERATION = 0 then
    return true;
  end;
  next := (tables[t].generation + 1) % GENERATION_COUNT;
  return !exists r: region_t do
    (regions[r].use = RegionActive | regions[r].use = RegionOld |
     regions[r].use = RegionRetired) &
    regions[r].table = t & regions[r].generation = next
  endexists;
end;

procedure clear_region(r: region_t);
begin
  regions[r].use := RegionFree;
  undefine regions[r].table;
  undefine regions[r].generation;
end;

-- Check a read against the version's memory

procedure check_read(j: job_t);
var
  r: region_t;
begin
  r := jobs[j].region;
  switch regions[r].use
  case RegionActive, RegionOld:
    if regions[r].table != jobs[j].table |
       regions[r].generation != jobs[j].generation then
      error "job reads memory of a version that it does not hold";
    end;
  case RegionRetired, RegionReturned:
    error "read touches a version after its retire event";
  else
    error "read touches memory that the host has reused";
  end;
end;

procedure raise_event(t: table_t; g: generation_t);
var
  matches: 0..REGION_COUNT;
begin
  matches := 0;
  for r: region_t do
    if regions[r].use = RegionOld then
      if regions[r].table = t & regions[r].generation = g then
        matches := matches + 1;
        for j: job_t do
          if jobs[j].holds then
            if jobs[j].region = r then
              error "retire event for a version that a job still holds";
            end;
          end;
        end;
        regions[r].use := RegionRetired;
      end;
    end;
  end;
  if matches = 0 then
    error "retire event for a version that is not retiring";
  end;
  if matches > 1 then
    error "retire event names two versions";
  end;
end;

procedure push_event(t: table_t; g: generation_t);
begin
  assert queue_count < QUEUE_DEPTH "event pushed into a full queue";
  queue[queue_count].table := t;
  queue[queue_count].generation := g;
  queue_count := queue_count + 1;
end;

procedure finish_commit();
begin
  commit_pending := false;
  commit_applied := false;
  for t: table_t do
    commit_mask[t] := false;
  end;
end;

procedure release_job(j: job_t);
begin
  jobs[j].phase := JobIdle;
  jobs[j].holds := false;
  undefine jobs[j].table;
  undefine jobs[j].generation;
  undefine jobs[j].region;
  jobs[j].reads := 0;
end;

-- Drop a hold, raising the event if this was the last holder
procedure retire_hold(j: job_t);
var
  t: table_t;
  g: generation_t;
begin
  t := jobs[j].table;
  g := jobs[j].generation;
  release_job(j);
  raise_event(t, g);
  push_event(t, g);
end;

startstate "reset"
  for t: table_t do
    for h: half_t do
      tables[t].slot[h].valid := false;
      undefine tables[t].slot[h].region;
    end;
    tables[t].active := 0;
    tables[t].generation := 0;
    commit_mask[t] := false;
  end;
  for j: job_t do
    release_job(j);
  end;
  for r: region_t do
    clear_region(r);
  end;
  undefine queue;
  queue_count := 0;
  undefine reserved;
  reserved_count := 0;
  commit_pending := false;
  commit_applied := false;
  draining := false;
end;

-- Stage a valid descriptor
ruleset t: table_t; r: region_t do
  rule "staging write"
    !draining & !(commit_pending & commit_mask[t]) &
    regions[r].use = RegionFree
  ==>
  var
    staged: half_t;
  begin
    staged := 1 - tables[t].active;
    if tables[t].slot[staged].valid then
      if regions[tables[t].slot[staged].region].use = RegionStaged then
        clear_region(tables[t].slot[staged].region);
      end;
    end;
    tables[t].slot[staged].valid := true;
    tables[t].slot[staged].region := r;
    regions[r].use := RegionStaged;
  end;
end;

-- Stage an invalid descriptor
ruleset t: table_t do
  rule "staging clear"
    !draining & !(commit_pending & commit_mask[t]) &
    tables[t].slot[1 - tables[t].active].valid
  ==>
  var
    staged: half_t;
  begin
    staged := 1 - tables[t].active;
    if regions[tables[t].slot[staged].region].use = RegionStaged then
      clear_region(tables[t].slot[staged].region);
    end;
    tables[t].slot[staged].valid := false;
    undefine tables[t].slot[staged].region;
  end;
end;

-- Request a commit of one or two tables
ruleset first: table_t; second: table_t do
  rule "commit request"
    !draining & !commit_pending &
    host_may_commit(first) & host_may_commit(second)
  ==>
  begin
    commit_pending := true;
    commit_mask[first] := true;
    commit_mask[second] := true;
  end;
end;

-- Apply the pending commit between two admissions
procedure apply_commit();
var
  old: half_t;
  new: half_t;
  old_generation: generation_t;
  r: region_t;
begin
  for t: table_t do
    if commit_mask[t] then
      old := tables[t].active;
      new := 1 - old;
      old_generation := tables[t].generation;
      tables[t].active := new;
      tables[t].generation := (old_generation + 1) % GENERATION_COUNT;

      -- Record the new version
      if tables[t].slot[new].valid then
        r := tables[t].slot[new].region;
        if regions[r].use = RegionStaged then
          regions[r].use := RegionActive;
          regions[r].table := t;
          regions[r].generation := tables[t].generation;
        end;
      end;

      -- Retire the old version at once if nobody holds it
      if tables[t].slot[old].valid then
        r := tables[t].slot[old].region;
        if regions[r].use = RegionActive & regions[r].table = t then
          regions[r].use := RegionOld;
        end;
        if !held(t, old_generation) then
          raise_event(t, old_generation);
          reserved[reserved_count].table := t;
          reserved[reserved_count].generation := old_generation;
          reserved_count := reserved_count + 1;
        end;
        if FREE_ON_COMMIT = 1 then
          tables[t].slot[old].valid := false;
          undefine tables[t].slot[old].region;
        end;
      end;
    end;
  end;
  commit_applied := true;
  if reserved_count = 0 then
    finish_commit();
  end;
end;

function commit_ready(): boolean;
begin
  return commit_pending & !commit_applied & free_room() >= commit_need();
end;

rule "commit apply"
  commit_ready()
==>
begin
  apply_commit();
end;

-- Push one reserved event per cycle
rule "reserved push"
  reserved_count > 0
==>
begin
  push_event(reserved[0].table, reserved[0].generation);
  for i: 0..TABLE_COUNT - 2 do
    reserved[i] := reserved[i + 1];
  end;
  undefine reserved[TABLE_COUNT - 1];
  reserved_count := reserved_count - 1;
  if reserved_count = 0 then
    finish_commit();
  end;
end;

-- Admit a job on a valid table
ruleset j: job_t; t: table_t do
  rule "admit"
    !draining & jobs[j].phase = JobIdle &
    tables[t].slot[tables[t].active].valid
  ==>
  begin
    jobs[j].phase := JobStreaming;
    jobs[j].holds := true;
    jobs[j].table := t;
    jobs[j].generation := tables[t].generation;
    jobs[j].region := tables[t].slot[tables[t].active].region;
  end;
end;

-- Admit a job that fails or names an invalid table
ruleset j: job_t do
  rule "admit failed"
    !draining & jobs[j].phase = JobIdle
  ==>
  begin
    jobs[j].phase := JobEnding;
  end;
end;

ruleset j: job_t do
  rule "read issue"
    !draining & jobs[j].phase = JobStreaming & jobs[j].holds &
    jobs[j].reads < READ_LIMIT
  ==>
  begin
    check_read(j);
    jobs[j].reads := jobs[j].reads + 1;
  end;
end;

ruleset j: job_t do
  rule "read return"
    jobs[j].reads > 0
  ==>
  begin
    switch jobs[j].phase
    case JobStreaming, JobEnding:
      check_read(j);
      jobs[j].reads := jobs[j].reads - 1;
    else
      error "read return to a job slot that is not streaming";
    end;
  end;
end;

-- End the stream, normally or by abort
ruleset j: job_t do
  rule "job end"
    jobs[j].phase = JobStreaming
  ==>
  begin
    jobs[j].phase := JobEnding;
  end;
end;

-- Drop the hold of a released job
-- The version counts as inactive when the job's generation differs from
-- seen_generation, the table generation that the release logic reads.
procedure end_hold(j: job_t; seen_generation: generation_t);
var
  last: boolean;
begin
  if !jobs[j].holds then
    release_job(j);
  else
    last := !exists k: job_t do
      k != j & jobs[k].holds &
      jobs[k].table = jobs[j].table & jobs[k].generation = jobs[j].generation
    endexists;
    if !last | jobs[j].generation = seen_generation then
      release_job(j);
    elsif drop_has_room() then
      retire_hold(j);
    else
      jobs[j].phase := JobDropWait;
    end;
  end;
end;

function seen_generation(j: job_t): generation_t;
begin
  if jobs[j].holds then
    return tables[jobs[j].table].generation;
  end;
  return 0;
end;

-- Release the job-end token after every read of the job
ruleset j: job_t do
  rule "job-end release"
    jobs[j].phase = JobEnding & jobs[j].reads = 0
  ==>
  begin
    end_hold(j, seen_generation(j));
  end;
end;

-- Apply a commit and release a job-end token in one cycle
-- Both read the state from before the cycle, as logic that does not keep
-- them apart would. This rule exists only in the faulty variant.
ruleset j: job_t do
  rule "commit apply with job-end release"
    COMMIT_APART_FROM_DROP = 0 & commit_ready() &
    jobs[j].phase = JobEnding & jobs[j].reads = 0
  ==>
  var
    seen: generation_t;
  begin
    seen := seen_generation(j);
    apply_commit();
    end_hold(j, seen);
  end;
end;

ruleset j: job_t do
  rule "drop retry"
    jobs[j].phase = JobDropWait & drop_has_room()
  ==>
  begin
    retire_hold(j);
  end;
end;

rule "event pop"
  queue_count > 0
==>
var
  matches: 0..REGION_COUNT;
begin
  matches := 0;
  for r: region_t do
    if regions[r].use = RegionRetired then
      if regions[r].table = queue[0].table &
         regions[r].generation = queue[0].generation then
        matches := matches + 1;
        regions[r].use := RegionReturned;
      end;
    end;
  end;
  if matches != 1 then
    error "popped event does not name exactly one retired version";
  end;
  for i: 0..QUEUE_DEPTH - 2 do
    queue[i] := queue[i + 1];
  end;
  undefine queue[QUEUE_DEPTH - 1];
  queue_count := queue_count - 1;
end;

-- Reuse memory that the host got back
ruleset r: region_t do
  rule "memory reuse"
    regions[r].use = RegionReturned
  ==>
  begin
    clear_region(r);
  end;
end;

invariant "queue and reservations fit"
  queue_count + reserved_count <= QUEUE_DEPTH;

invariant "a held version is never retired"
  forall j: job_t do
    jobs[j].holds ->
      (regions[jobs[j].region].use = RegionActive |
       regions[jobs[j].region].use = RegionOld)
  endforall;

function quiescent(): boolean;
begin
  return !commit_pending & queue_count = 0 &
    (forall j: job_t do jobs[j].phase = JobIdle endforall) &
    (forall r: region_t do
       regions[r].use != RegionOld & regions[r].use != RegionRetired &
       regions[r].use != RegionReturned
     endforall);
end;

-- Check draining
-- From any state the host may stop starting work. Every remaining rule then
-- makes progress, so a drain that cannot reach quiescence stops in a state
-- with no move, which the checker reports as a deadlock.
rule "drain start"
  !draining
==>
begin
  draining := true;
end;

rule "drain done"
  draining & quiescent()
==>
begin
  draining := false;
end;
