-- LEFT OUT
-- The model holds one set. It leaves out the allocation masks (every way is
-- allowed), the replacement policy (any candidate way may be chosen), keep
-- cache and the invalidation of the whole cache. The miss tracker is abstract.
-- A miss may start a read, and one that starts none is taken as merged, so two
-- reads of one row can be in flight. The tracker sends at most one event a
-- cycle: a beat of a read, an expiry or an abort. The FIP table has one entry
-- per read, as in the design. The design compares two cycles after the tag
-- read and keeps the victims of those cycles. Here the compare follows the tag
-- read by one cycle and the FIP check stands for that history. The design
-- writes a line's tag at its victim choice and sets its valid bit at the
-- commit, and its victim choice reads a copy of the tags. Here tag and valid
-- bit land together at the commit, and the victim choice reads the tags and
-- the FIP table directly, which gives the same lookups and choices.

const
  NUM_WAYS: 2;
  NUM_ROWS: 3;
  LINE_BEATS: 2;
  HIT_DEPTH: 2;
  NUM_READS: 2;

  -- Pipeline rules, each can be switched off to show what it guards
  FIP_MISSES: true;                     -- a lookup matching a FIP way misses
  VICTIM_BYPASS: true;                  -- and one whose set takes a first beat
  VICTIM_SKIPS_PINNED: true;
  COMMIT_ONLY_CLEAN: true;
  ABANDON_INVALIDATES: true;            -- the victim is invalid from its choice
  RELEASE_WITH_TAG_WRITE: true;
  ONE_WAY_PER_ROW: true;                -- no victim for a row valid or filling
  TAG_WRITE_BLOCKS_READ: true;          -- structural, a tag bank has one port

type
  WayId: 0..NUM_WAYS-1;
  Row: scalarset(NUM_ROWS);
  ReadId: 0..NUM_READS-1;
  BeatId: 0..LINE_BEATS-1;
  BeatCount: 0..LINE_BEATS;
  HitIndex: 0..HIT_DEPTH-1;
  HitCount: 0..HIT_DEPTH;
  FipIndex: ReadId;                     -- one entry per read
  PinCount: 0..HIT_DEPTH;

  FillState: enum { FILL_IDLE, FILL_WRITING, FILL_COMMIT, FILL_ABANDON };
  Event: enum { EVENT_NONE, EVENT_BEAT_OKAY, EVENT_BEAT_ERROR, EVENT_EXPIRE,
                EVENT_ABORT };

  Tag: record
    valid: boolean;
    row: Row;
  end;

  Lookup: record
    valid: boolean;
    row: Row;
    tags: array [WayId] of Tag;         -- tag RAM output of the read cycle
  end;

  Hit: record
    way: WayId;
    row: Row;                           -- ghost, the row looked up
    beat: BeatCount;
  end;

  -- COMMIT and ABANDON wait for the tag write of the next cycle
  Fip: record
    state: FillState;
    way: WayId;
    read: ReadId;
    row: Row;
  end;

  -- read in the miss tracker
  Read: record
    busy: boolean;
    row: Row;
    beats: BeatCount;
    poison: boolean;
    expired: boolean;
    stale: boolean;
    filling: boolean;
    fip: FipIndex;
  end;

var
  tags: array [WayId] of Tag;
  data: array [WayId] of array [BeatId] of Row; -- row of a good beat
  lookup: Lookup;                       -- between tag read and compare
  hits: array [HitIndex] of Hit;        -- head at index 0
  hit_count: HitCount;
  pins: array [WayId] of PinCount;
  fips: array [FipIndex] of Fip;
  late_writes: array [FipIndex] of Fip; -- tag writes after an early release
  reads: array [ReadId] of Read;
  draining: boolean;                    -- ghost, no new lookups or aborts

-- HELPERS

function in_fip(w: WayId): boolean;
begin
  return exists f: FipIndex do fips[f].state != FILL_IDLE & fips[f].way = w end;
end;

function is_candidate(w: WayId): boolean;
begin
  return !in_fip(w) & (pins[w] = 0 | !VICTIM_SKIPS_PINNED);
end;

function any_candidate(): boolean;
begin
  return exists w: WayId do is_candidate(w) end;
end;

-- Row a way holds: its fill's row while it is in the FIP table, else its tag's
function holds(w: WayId; row: Row): boolean;
begin
  return (exists f: FipIndex do
            (fips[f].state != FILL_IDLE & fips[f].way = w & fips[f].row = row)
            | (late_writes[f].state = FILL_COMMIT & late_writes[f].way = w
               & late_writes[f].row = row)
          end)
         | (!in_fip(w) & tags[w].valid & tags[w].row = row);
end;

function row_resident(row: Row): boolean;
begin
  return exists w: WayId do holds(w, row) end;
end;

function tag_write_due(): boolean;
begin
  return exists f: FipIndex do
    fips[f].state = FILL_COMMIT | fips[f].state = FILL_ABANDON
    | late_writes[f].state != FILL_IDLE
  end;
end;

-- A clean first beat that finds a candidate chooses its victim in this cycle. A first beat
-- with an error allocates nothing, so the old line stays.
function victim_due(event: Event; target: ReadId): boolean;
begin
  return event = EVENT_BEAT_OKAY
         & !reads[target].expired & !reads[target].stale
         & reads[target].beats = 0 & any_candidate()
         & fips[target].state = FILL_IDLE & late_writes[target].state = FILL_IDLE
         & !(ONE_WAY_PER_ROW & row_resident(reads[target].row));
end;

-- any first beat of a live read, chosen victim or not
function first_beat(event: Event; target: ReadId): boolean;
begin
  return (event = EVENT_BEAT_OKAY | event = EVENT_BEAT_ERROR)
         & !reads[target].expired & !reads[target].stale
         & reads[target].beats = 0;
end;

function count_hits(w: WayId): HitCount;
var total: HitCount;
begin
  total := 0;
  for h: HitIndex do
    if h < hit_count then
      if hits[h].way = w then
        total := total + 1;
      end;
    end;
  end;
  return total;
end;

function free_read_exists(): boolean;
begin
  return exists r: ReadId do !reads[r].busy end;
end;

function is_quiescent(): boolean;
begin
  return !lookup.valid & hit_count = 0
         & (forall f: FipIndex do
              fips[f].state = FILL_IDLE & late_writes[f].state = FILL_IDLE
            end)
         & (forall r: ReadId do !reads[r].busy end);
end;

procedure clear_fip(var entry: Fip);
begin
  undefine entry;
  entry.state := FILL_IDLE;
end;

procedure clear_read(r: ReadId);
begin
  undefine reads[r];
  reads[r].busy := false;
end;

procedure pop_hit();
begin
  assert pins[hits[0].way] > 0 "pin released twice";
  pins[hits[0].way] := pins[hits[0].way] - 1;
  for h: HitIndex do
    if h + 1 < HIT_DEPTH then
      hits[h] := hits[h + 1];
    end;
  end;
  undefine hits[HIT_DEPTH - 1];
  hit_count := hit_count - 1;
end;

-- A commit writes its tag in the next cycle. An abandoned fill whose victim was invalidated
-- at its choice has nothing to write and leaves the table at once.
procedure end_fill(r: ReadId; commit: boolean);
var f: FipIndex;
begin
  f := reads[r].fip;
  assert fips[f].state = FILL_WRITING & fips[f].read = r "fill ended twice";
  fips[f].state := (commit ? FILL_COMMIT : FILL_ABANDON);
  if !commit & ABANDON_INVALIDATES then
    clear_fip(fips[f]);
  elsif !RELEASE_WITH_TAG_WRITE then
    late_writes[f] := fips[f];
    clear_fip(fips[f]);
  end;
  reads[r].filling := false;
  undefine reads[r].fip;
end;

procedure write_tag(entry: Fip);
begin
  if entry.state = FILL_COMMIT then
    tags[entry.way].valid := true;
    tags[entry.way].row := entry.row;
  end;
end;

-- A lookup enters only with room in the hit queue for itself and the one
-- ahead of it, and waits while a tag bank is written.
function lookup_accepted(event: Event): boolean;
begin
  return event != EVENT_ABORT & hit_count + (lookup.valid ? 1 : 0) < HIT_DEPTH
         & (!tag_write_due() | !TAG_WRITE_BLOCKS_READ);
end;

-- tag read of a new lookup
function offer(row: Row): Lookup;
var incoming: Lookup;
begin
  incoming.valid := true;
  incoming.row := row;
  for w: WayId do
    incoming.tags[w] := tags[w];
  end;
  return incoming;
end;

function no_offer(): Lookup;
var incoming: Lookup;
begin
  undefine incoming;
  incoming.valid := false;
  return incoming;
end;

-- Data of an invalid way that no hit, fill or lookup can read is dead.
procedure forget_dead_data();
begin
  for w: WayId do
    if !tags[w].valid & !in_fip(w) & pins[w] = 0
       & !(lookup.valid & lookup.tags[w].valid)
       & !(exists f: FipIndex do
             late_writes[f].state != FILL_IDLE & late_writes[f].way = w
           end) then
      undefine data[w];
    end;
  end;
end;

-- ONE CYCLE
--
-- Decisions read the registers as they were at the start of the cycle.
-- Tag writes and FIP releases of entries that ended in an earlier cycle
-- land at the end.

procedure cycle(incoming: Lookup; event: Event; target: ReadId;
                grant: boolean; victim: WayId; start_read: boolean);
var tag_write: boolean;
    writes_now: array [FipIndex] of boolean;
    late_now: array [FipIndex] of boolean;
    victim_chosen: boolean;
    first_now: boolean;
    compare_hit: boolean;
    hit_way: WayId;
    lookup_row: Row;
    compare_miss: boolean;
    new_fip: FipIndex;
    found: boolean;
    reading: boolean;
    read_way: WayId;
    writing: boolean;
    write_way: WayId;
    last: boolean;
    accept: boolean;
begin
  -- TAG WRITES DUE
  tag_write := tag_write_due();
  for f: FipIndex do
    writes_now[f] := fips[f].state = FILL_COMMIT | fips[f].state = FILL_ABANDON;
    late_now[f] := late_writes[f].state != FILL_IDLE;
  end;

  -- VICTIM CHOICE
  victim_chosen := victim_due(event, target);
  first_now := first_beat(event, target);

  -- COMPARE
  compare_hit := false;
  compare_miss := false;
  if lookup.valid & event != EVENT_ABORT then
    for w: WayId do
      if !compare_hit & lookup.tags[w].valid then
        if lookup.tags[w].row = lookup.row
           & (!in_fip(w) | !FIP_MISSES)
           & !(first_now & VICTIM_BYPASS) then
          compare_hit := true;
          hit_way := w;
        end;
      end;
    end;
    compare_miss := !compare_hit;
    lookup_row := lookup.row;
  end;

  -- LOOKUP INPUT AND TAG READ
  accept := incoming.valid & lookup_accepted(event);

  -- HIT DATA READ
  reading := false;
  if grant & hit_count > 0 & event != EVENT_ABORT then
    reading := true;
    read_way := hits[0].way;
    if in_fip(read_way) then
      error "hit reads a line in the FIP table";
    end;
    if isundefined(data[read_way][hits[0].beat]) then
      error "hit reads data that no good beat wrote";
    end;
    if data[read_way][hits[0].beat] != hits[0].row then
      error "hit reads another row's data";
    end;
  end;

  -- RETURN BEAT AND FILL
  writing := false;
  if event = EVENT_BEAT_OKAY | event = EVENT_BEAT_ERROR then
    alias read: reads[target] do
      last := (read.beats = LINE_BEATS - 1);
      if !read.expired & !read.stale then
        if event = EVENT_BEAT_ERROR then
          read.poison := true;
        end;
        if victim_chosen then
          assert is_candidate(victim) "victim is no candidate";
          if row_resident(read.row) then
            error "victim chosen for a row that a way holds";
          end;
          new_fip := target;
          fips[new_fip].state := FILL_WRITING;
          fips[new_fip].way := victim;
          fips[new_fip].read := target;
          fips[new_fip].row := read.row;
          if ABANDON_INVALIDATES then
            tags[victim].valid := false;
            undefine tags[victim].row;
          end;
          read.filling := true;
          read.fip := new_fip;
        end;
        if read.filling then
          writing := true;
          write_way := fips[read.fip].way;
          if event = EVENT_BEAT_OKAY then
            data[write_way][read.beats] := read.row;
          else
            undefine data[write_way][read.beats];
          end;
          if last then
            end_fill(target, !read.poison | !COMMIT_ONLY_CLEAN);
          end;
        end;
      end;
      if last then
        clear_read(target);
      else
        read.beats := read.beats + 1;
      end;
    end;
  end;

  if reading & writing then
    if read_way = write_way then
      error "fill writes the way a hit is reading";
    end;
  end;

  -- EXPIRY AND ABORT
  if event = EVENT_EXPIRE then
    reads[target].expired := true;
    if reads[target].filling then
      end_fill(target, false);
    end;
  end;
  if event = EVENT_ABORT then
    for r: ReadId do
      if reads[r].busy & !reads[r].stale then
        reads[r].stale := true;
        if reads[r].filling then
          end_fill(r, false);
        end;
      end;
    end;
    while hit_count > 0 do
      pop_hit();
    end;
  end;

  -- HIT QUEUE
  if reading then
    hits[0].beat := hits[0].beat + 1;
    if hits[0].beat = LINE_BEATS then
      pop_hit();
    end;
  end;
  if compare_hit then
    hits[hit_count].way := hit_way;
    hits[hit_count].row := lookup_row;
    hits[hit_count].beat := 0;
    hit_count := hit_count + 1;
    pins[hit_way] := pins[hit_way] + 1;
  end;

  -- MISS
  if compare_miss & start_read then
    found := false;
    for r: ReadId do
      if !found & !reads[r].busy then
        found := true;
        reads[r].busy := true;
        reads[r].row := lookup_row;
        reads[r].beats := 0;
        reads[r].poison := false;
        reads[r].expired := false;
        reads[r].stale := false;
        reads[r].filling := false;
      end;
    end;
  end;

  -- TAG WRITE AND FIP RELEASE
  for f: FipIndex do
    if writes_now[f] then
      write_tag(fips[f]);
      clear_fip(fips[f]);
    end;
    if late_now[f] then
      write_tag(late_writes[f]);
      clear_fip(late_writes[f]);
    end;
  end;

  if accept then
    lookup := incoming;
  else
    undefine lookup;
    lookup.valid := false;
  end;
  forget_dead_data();
end;

-- START

startstate "after the invalidation sweep"
begin
  for w: WayId do
    tags[w].valid := false;
    undefine tags[w].row;
    undefine data[w];
    pins[w] := 0;
  end;
  undefine lookup;
  lookup.valid := false;
  undefine hits;
  hit_count := 0;
  for f: FipIndex do
    clear_fip(fips[f]);
    clear_fip(late_writes[f]);
  end;
  for r: ReadId do
    clear_read(r);
  end;
  draining := false;
end;

-- CLOCK
--
-- One rule fires one cycle, with the lookup offered (or not), the tracker's
-- event and the choices of the cycle. Choices that do not matter in a cycle
-- are held at one value.

function start_allowed(event: Event; start_read: boolean): boolean;
begin
  return !start_read | (lookup.valid & free_read_exists() & event != EVENT_ABORT);
end;

-- While draining, no lookup enters and every cycle must make progress.
function drain_allowed(offered: boolean; event: Event; grant: boolean): boolean;
begin
  return !draining
         | (!offered & event != EVENT_ABORT
            & (event != EVENT_NONE | grant | lookup.valid | tag_write_due()));
end;

function beat_allowed(target: ReadId; beat_error: boolean; victim: WayId): boolean;
begin
  return reads[target].busy
         & (victim_due((beat_error ? EVENT_BEAT_ERROR : EVENT_BEAT_OKAY), target)
            ? is_candidate(victim) : victim = 0);
end;

function expiry_allowed(target: ReadId): boolean;
begin
  return reads[target].busy & !reads[target].expired & !reads[target].stale;
end;

ruleset grant: boolean; start_read: boolean do
  rule "cycle"
    (hit_count > 0 | !grant) & start_allowed(EVENT_NONE, start_read)
    & drain_allowed(false, EVENT_NONE, grant)
  ==>
  begin
    cycle(no_offer(), EVENT_NONE, 0, grant, 0, start_read);
  end;

  ruleset row: Row do
    rule "cycle with lookup"
      (hit_count > 0 | !grant) & start_allowed(EVENT_NONE, start_read)
      & drain_allowed(true, EVENT_NONE, grant)
    ==>
    begin
      cycle(offer(row), EVENT_NONE, 0, grant, 0, start_read);
    end;
  end;

  ruleset target: ReadId do
    rule "cycle with expiry"
      expiry_allowed(target)
      & (hit_count > 0 | !grant) & start_allowed(EVENT_EXPIRE, start_read)
      & drain_allowed(false, EVENT_EXPIRE, grant)
    ==>
    begin
      cycle(no_offer(), EVENT_EXPIRE, target, grant, 0, start_read);
    end;

    ruleset row: Row do
      rule "cycle with lookup and expiry"
        expiry_allowed(target)
        & (hit_count > 0 | !grant) & start_allowed(EVENT_EXPIRE, start_read)
        & drain_allowed(true, EVENT_EXPIRE, grant)
      ==>
      begin
        cycle(offer(row), EVENT_EXPIRE, target, grant, 0, start_read);
      end;
    end;

    ruleset beat_error: boolean; victim: WayId do
      rule "cycle with beat"
        beat_allowed(target, beat_error, victim)
        & (hit_count > 0 | !grant) & start_allowed(EVENT_BEAT_OKAY, start_read)
        & drain_allowed(false, EVENT_BEAT_OKAY, grant)
      ==>
      begin
        cycle(no_offer(), (beat_error ? EVENT_BEAT_ERROR : EVENT_BEAT_OKAY),
              target, grant, victim, start_read);
      end;

      ruleset row: Row do
        rule "cycle with lookup and beat"
          beat_allowed(target, beat_error, victim)
          & (hit_count > 0 | !grant) & start_allowed(EVENT_BEAT_OKAY, start_read)
          & drain_allowed(true, EVENT_BEAT_OKAY, grant)
        ==>
        begin
          cycle(offer(row), (beat_error ? EVENT_BEAT_ERROR : EVENT_BEAT_OKAY),
                target, grant, victim, start_read);
        end;
      end;
    end;
  end;
end;

rule "cycle with abort"
  !draining
==>
begin
  cycle(no_offer(), EVENT_ABORT, 0, false, 0, false);
end;

-- From any cycle the lookups can stop. Every cycle after that makes
-- progress, so a stuck state that is not quiescent is a deadlock or a leaked
-- pin or FIP entry.
rule "drain"
  !draining
==>
begin
  draining := true;
end;

rule "idle"
  draining & is_quiescent()
==>
begin
end;

-- PROPERTIES

invariant "pins count the hits of their way"
  forall w: WayId do pins[w] = count_hits(w) end;

invariant "pinned way is not in the FIP table"
  forall w: WayId do pins[w] > 0 -> !in_fip(w) end;

invariant "a row is held by one way at most"
  forall v: WayId do
    forall w: WayId do
      v != w -> !(exists r: Row do holds(v, r) & holds(w, r) end)
    end
  end;

invariant "FIP entries hold distinct ways"
  forall f: FipIndex do
    forall g: FipIndex do
      (f != g & fips[f].state != FILL_IDLE & fips[g].state != FILL_IDLE)
      -> fips[f].way != fips[g].way
    end
  end;

invariant "writing fill belongs to its read"
  forall f: FipIndex do
    fips[f].state = FILL_WRITING
    -> (reads[fips[f].read].busy & reads[fips[f].read].filling
        & reads[fips[f].read].fip = f)
  end;

invariant "filling read has its FIP entry"
  forall r: ReadId do
    (reads[r].busy & reads[r].filling)
    -> (fips[reads[r].fip].state = FILL_WRITING & fips[reads[r].fip].read = r)
  end;

-- A valid tag outside the FIP table names the row of every data beat.
invariant "valid tag matches its data"
  forall w: WayId do
    (tags[w].valid & !in_fip(w))
    -> forall b: BeatId do
         !isundefined(data[w][b]) & data[w][b] = tags[w].row
       end
  end;

-- COVERAGE

cover "both hits on one pinned way"
  hit_count = HIT_DEPTH & pins[0] = HIT_DEPTH;

cover "two fills in flight"
  forall f: FipIndex do fips[f].state = FILL_WRITING end;

cover "lookup holds the old tag of a way being filled"
  lookup.valid & exists w: WayId do
    lookup.tags[w].valid & lookup.tags[w].row = lookup.row & in_fip(w)
  end;

cover "second read of a row while its first fills"
  exists r: ReadId do
    exists q: ReadId do
      r != q & reads[r].busy & reads[q].busy & reads[r].row = reads[q].row
      & reads[r].filling
    end
  end;

cover "no way free for a first beat"
  exists r: ReadId do
    reads[r].busy & reads[r].beats = 0 & !reads[r].expired & !reads[r].stale
  end
  & !any_candidate();

cover "abandoned fill left an invalid victim"
  exists w: WayId do !tags[w].valid & !in_fip(w) & pins[w] = 0 end
  & exists r: ReadId do reads[r].busy & reads[r].expired end;

cover "read left without a line after an error first beat"
  exists r: ReadId do
    reads[r].busy & reads[r].beats > 0 & !reads[r].filling & !reads[r].expired
    & !reads[r].stale
  end;

cover "expired read drains after its first beat"
  exists r: ReadId do reads[r].busy & reads[r].expired & reads[r].beats > 0 end;

cover "stale read drains after its first beat"
  exists r: ReadId do reads[r].busy & reads[r].stale & reads[r].beats > 0 end;

cover "fill committing"
  exists f: FipIndex do fips[f].state = FILL_COMMIT end;

cover "hit waits while another way fills"
  hit_count > 0 & exists f: FipIndex do fips[f].state = FILL_WRITING end;

cover "victim choice can race a compare"
  lookup.valid
  & (exists w: WayId do
       lookup.tags[w].valid & lookup.tags[w].row = lookup.row & is_candidate(w)
     end)
  & (exists r: ReadId do
       reads[r].busy & reads[r].beats = 0 & !reads[r].expired & !reads[r].stale
     end);
