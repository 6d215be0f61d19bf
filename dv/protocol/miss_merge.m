-- LEFT OUT
-- The credit reserve is left out, because entries and nodes always come back
-- with the read's response and the reserve does not decide progress here.
-- Also left out are the second AR of a row that crosses 4 KB, weights, the
-- cache fill, in-order retirement (a bag leaves its slot with its last
-- outcome) and the pooling pipeline. Bags hold one row each, and the items of
-- different bags are issued in any interleaving.

const
  NUM_ENTRIES: 2;
  NUM_ROWS: 2;
  MAX_FANOUT: 2;
  NUM_NODES: 3;      -- node pool, smaller than NUM_ENTRIES * MAX_FANOUT
  NUM_SLOTS: 3;
  BAG_LEN: 1;
  ROW_BEATS: 2;
  TAG_COUNT: 2;      -- one-bit allocation tag
  GEN_COUNT: 2;      -- one-bit generation, wraps on the second abort
  MAX_ABORTS: 2;

  -- Protocol rules, each can be switched off to show what it guards
  RECHECK_OPEN: true;
  CHECK_TAG: true;
  BYPASS_ALLOCATE: true;
  CLOSE_ON_FIRST_BEAT: true;
  HOLD_EXPIRED_ENTRY: true;
  FREE_AFTER_TIMEOUT_WALK: true;
  STALE_EVERY_ENTRY: true;
  STALE_BIT: true;

type
  EntryId: scalarset(NUM_ENTRIES);
  Row: scalarset(NUM_ROWS);
  SlotId: scalarset(NUM_SLOTS);
  ItemId: 0..BAG_LEN-1;
  ItemCount: 0..BAG_LEN;
  BeatId: 0..ROW_BEATS-1;
  BeatCount: 0..ROW_BEATS;
  NodeIndex: 0..MAX_FANOUT-1;
  NodeCount: 0..MAX_FANOUT;
  NodeTotal: 0..NUM_ENTRIES * MAX_FANOUT;
  Tag: 0..TAG_COUNT-1;
  Gen: 0..GEN_COUNT-1;
  Epoch: 0..MAX_ABORTS;

  EntryState: enum { ENTRY_FREE, ENTRY_OPEN, ENTRY_CLOSED };
  Response: enum { RESP_OKAY, RESP_ERROR };
  WalkKind: enum { WALK_BEAT, WALK_TIMEOUT };

  -- the hardware generation of a node is its epoch modulo GEN_COUNT
  Node: record
    slot: SlotId;
    item: ItemId;                       -- ghost
    epoch: Epoch;                       -- ghost
    done: boolean;                      -- ghost, outcome delivered
  end;

  Entry: record
    state: EntryState;
    row: Row;
    tag: Tag;
    nodes: array [NodeIndex] of Node;
    count: NodeCount;
    beats: BeatCount;                   -- beats accepted
    poison: boolean;
    stale: boolean;
    expired: boolean;
    timeout_walk: boolean;              -- timeout outcome not yet walked
  end;

  Request: record
    valid: boolean;
    slot: SlotId;
    item: ItemId;
    row: Row;
    epoch: Epoch;
    matched: boolean;                   -- stage 1 compare result
    match_entry: EntryId;
    match_tag: Tag;
  end;

  Walker: record
    busy: boolean;
    kind: WalkKind;
    entry: EntryId;
    beat: BeatId;
    row: Row;                           -- ghost, the row the beat carries
    read_error: boolean;                -- ghost, an error beat in this read
    last: boolean;
    position: NodeCount;
  end;

  -- memory side, one response stream per issued ID
  Read: record
    busy: boolean;
    row: Row;
    sent: BeatCount;
    failed: boolean;                    -- ghost, an error beat was sent
  end;

  Item: record
    row: Row;
    next_beat: BeatCount;
    done: boolean;
  end;

  Slot: record
    active: boolean;
    epoch: Epoch;
    issued: ItemCount;
    count: ItemCount;                   -- outcomes received
    items: array [ItemId] of Item;
  end;

var
  entries: array [EntryId] of Entry;
  reads: array [EntryId] of Read;
  slots: array [SlotId] of Slot;
  stage1: Request;
  stage2: Request;
  walker: Walker;
  epoch: Epoch;                         -- ghost, counts aborts
  draining: boolean;                    -- ghost, no new bags or aborts

-- HELPERS

function gen_of(value: Epoch): Gen;
begin
  return value % GEN_COUNT;
end;

function nodes_in_use(): NodeTotal;
var total: NodeTotal;
begin
  total := 0;
  for e: EntryId do
    if entries[e].state != ENTRY_FREE then
      total := total + entries[e].count;
    end;
  end;
  return total;
end;

function walking(e: EntryId): boolean;
begin
  return walker.busy & walker.entry = e;
end;

procedure clear_request(var request: Request);
begin
  undefine request;
  request.valid := false;
end;

procedure clear_walker();
begin
  undefine walker;
  walker.busy := false;
end;

procedure free_entry(e: EntryId);
var tag: Tag;
begin
  tag := entries[e].tag;
  undefine entries[e];
  entries[e].state := ENTRY_FREE;
  entries[e].tag := tag;
end;

-- nodes go back to the pool
procedure forget_nodes(e: EntryId);
begin
  undefine entries[e].nodes;
  undefine entries[e].row;
  undefine entries[e].poison;
  entries[e].count := 0;
end;

-- An expired or stale entry is freed once its response has drained and its
-- timeout walk, if any, is done.
procedure try_free(e: EntryId);
begin
  if entries[e].beats = ROW_BEATS
     & (!entries[e].timeout_walk | !FREE_AFTER_TIMEOUT_WALK)
     & !walking(e) then
    free_entry(e);
  end;
end;

procedure deliver(e: EntryId; n: NodeIndex; kind: WalkKind; row: Row;
                  beat: BeatId; last: boolean);
begin
  alias node: entries[e].nodes[n] do
  alias slot: slots[node.slot] do
  alias item: slot.items[node.item] do
    if node.done then
      error "contribution to a node after its outcome";
    end;
    if !slot.active then
      error "contribution to a free slot";
    end;
    if slot.epoch != node.epoch then
      error "contribution of another generation";
    end;
    if item.done | slot.count = BAG_LEN then
      error "second outcome to an item";
    end;

    if kind = WALK_BEAT then
      if row != item.row then
        error "contribution carries another row";
      end;
      if beat != item.next_beat then
        error "beat delivered out of order";
      end;
      item.next_beat := item.next_beat + 1;
      if last then
        assert entries[e].poison = walker.read_error "outcome ignores an error beat";
        item.done := true;
        slot.count := slot.count + 1;
        node.done := true;
      end;
    else
      item.done := true;
      slot.count := slot.count + 1;
      node.done := true;
    end;

    -- bag complete
    if slot.count = BAG_LEN then
      for i: ItemId do
        assert slot.items[i].done "bag complete with an item open";
      end;
      undefine slot;
      slot.active := false;
    end;
  end;
  end;
  end;
end;

-- A request in stage 1 behind this allocation takes the new entry as its match.
procedure bypass_allocation(e: EntryId);
begin
  if BYPASS_ALLOCATE & stage1.valid & stage1.row = entries[e].row then
    stage1.matched := true;
    stage1.match_entry := e;
    stage1.match_tag := entries[e].tag;
  end;
end;

procedure compare(var request: Request);
begin
  request.matched := false;
  for e: EntryId do
    if entries[e].state = ENTRY_OPEN & entries[e].row = request.row then
      request.matched := true;
      request.match_entry := e;
      request.match_tag := entries[e].tag;
    end;
  end;
end;

function node_of(request: Request): Node;
var node: Node;
begin
  node.slot := request.slot;
  node.item := request.item;
  node.epoch := request.epoch;
  node.done := false;
  return node;
end;

function stage2_can_append(): boolean;
begin
  if !stage2.matched then
    return false;
  end;
  alias entry: entries[stage2.match_entry] do
    if CHECK_TAG & entry.tag != stage2.match_tag then
      return false;
    end;
    return entry.state = ENTRY_OPEN | !RECHECK_OPEN;
  end;
end;

procedure finish_walk();
var e: EntryId;
    kind: WalkKind;
    last: boolean;
begin
  e := walker.entry;
  kind := walker.kind;
  last := walker.last;
  clear_walker();
  if kind = WALK_TIMEOUT then
    entries[e].timeout_walk := false;
    if STALE_BIT then
      forget_nodes(e);
    end;
    try_free(e);
  elsif last then
    free_entry(e);
  end;
end;

function is_quiescent(): boolean;
begin
  return !stage1.valid & !stage2.valid & !walker.busy
         & (forall e: EntryId do entries[e].state = ENTRY_FREE & !reads[e].busy end)
         & (forall s: SlotId do !slots[s].active end);
end;

-- node of a live entry still waiting for its outcome
function node_pending(e: EntryId; n: NodeIndex): boolean;
begin
  if entries[e].state = ENTRY_FREE | entries[e].stale | n >= entries[e].count then
    return false;
  end;
  if isundefined(entries[e].nodes[n].done) then
    return false;
  end;
  return !entries[e].nodes[n].done;
end;

function holders(s: SlotId; i: ItemId): 0..NUM_ENTRIES * MAX_FANOUT + 2;
var total: 0..NUM_ENTRIES * MAX_FANOUT + 2;
begin
  total := 0;
  if stage1.valid & stage1.slot = s & stage1.item = i then
    total := total + 1;
  end;
  if stage2.valid & stage2.slot = s & stage2.item = i then
    total := total + 1;
  end;
  for e: EntryId do
    for n: NodeIndex do
      if node_pending(e, n) & entries[e].nodes[n].slot = s
         & entries[e].nodes[n].item = i then
        total := total + 1;
      end;
    end;
  end;
  return total;
end;

-- START

startstate "reset"
begin
  for e: EntryId do
    undefine entries[e];
    entries[e].state := ENTRY_FREE;
    entries[e].tag := 0;
    undefine reads[e];
    reads[e].busy := false;
  end;
  for s: SlotId do
    undefine slots[s];
    slots[s].active := false;
  end;
  clear_request(stage1);
  clear_request(stage2);
  clear_walker();
  epoch := 0;
  draining := false;
end;

-- BAGS

ruleset s: SlotId; row: Row do
  rule "start bag"
    !draining & !slots[s].active
  ==>
  begin
    slots[s].active := true;
    slots[s].epoch := epoch;
    slots[s].issued := 0;
    slots[s].count := 0;
    for i: ItemId do
      slots[s].items[i].row := row;
      slots[s].items[i].next_beat := 0;
      slots[s].items[i].done := false;
    end;
  end;
end;

-- CAM PIPELINE

ruleset s: SlotId do
  rule "issue item to stage 1"
    slots[s].active & slots[s].issued < BAG_LEN & !stage1.valid
  ==>
  begin
    stage1.valid := true;
    stage1.slot := s;
    stage1.item := slots[s].issued;
    stage1.row := slots[s].items[slots[s].issued].row;
    stage1.epoch := epoch;
    compare(stage1);
    slots[s].issued := slots[s].issued + 1;
  end;
end;

rule "stage 1 to stage 2"
  stage1.valid & !stage2.valid
==>
begin
  stage2 := stage1;
  clear_request(stage1);
end;

rule "stage 2 appends"
  stage2.valid & stage2_can_append() & nodes_in_use() < NUM_NODES
==>
begin
  alias entry: entries[stage2.match_entry] do
    if entry.state != ENTRY_OPEN then
      error "append to a closed or freed entry";
    end;
    entry.nodes[entry.count] := node_of(stage2);
    entry.count := entry.count + 1;
    if entry.count = MAX_FANOUT then
      entry.state := ENTRY_CLOSED;
    end;
  end;
  clear_request(stage2);
end;

ruleset e: EntryId do
  rule "stage 2 allocates"
    stage2.valid & !stage2_can_append() & entries[e].state = ENTRY_FREE
    & nodes_in_use() < NUM_NODES
  ==>
  begin
    if reads[e].busy then
      error "read issued on an ID with a response outstanding";
    end;

    alias entry: entries[e] do
      entry.state := ENTRY_OPEN;
      entry.row := stage2.row;
      entry.tag := (entry.tag + 1) % TAG_COUNT;
      entry.nodes[0] := node_of(stage2);
      entry.count := 1;
      entry.beats := 0;
      entry.poison := false;
      entry.stale := false;
      entry.expired := false;
      entry.timeout_walk := false;
    end;
    bypass_allocation(e);

    -- AR with ID = entry
    reads[e].busy := true;
    reads[e].row := stage2.row;
    reads[e].sent := 0;
    reads[e].failed := false;
    clear_request(stage2);
  end;
end;

-- RETURNS

ruleset e: EntryId; response: Response do
  rule "accept beat"
    reads[e].busy & !walker.busy
  ==>
  var beat: BeatId;
      row: Row;
      last: boolean;
      read_error: boolean;
  begin
    beat := reads[e].sent;
    row := reads[e].row;
    last := (beat = ROW_BEATS - 1);
    read_error := reads[e].failed | response = RESP_ERROR;
    if last then
      undefine reads[e];
      reads[e].busy := false;
    else
      reads[e].sent := reads[e].sent + 1;
      reads[e].failed := read_error;
    end;

    alias entry: entries[e] do
      if entry.state = ENTRY_FREE then
        error "beat for a free entry";
      end;
      if entry.beats = ROW_BEATS then
        error "beat after the last";
      end;
      entry.beats := entry.beats + 1;

      if (STALE_BIT & entry.stale) | entry.expired then
        try_free(e);
      else
        if CLOSE_ON_FIRST_BEAT | last then
          entry.state := ENTRY_CLOSED;
        end;
        if response = RESP_ERROR then
          entry.poison := true;
        end;
        walker.busy := true;
        walker.kind := WALK_BEAT;
        walker.entry := e;
        walker.beat := beat;
        walker.row := row;
        walker.read_error := read_error;
        walker.last := last;
        walker.position := 0;
      end;
    end;
  end;
end;

rule "walker delivers"
  walker.busy
==>
var dropped: boolean;
begin
  alias entry: entries[walker.entry] do
    dropped := !STALE_BIT & gen_of(entry.nodes[walker.position].epoch) != gen_of(epoch);
    if !dropped then
      deliver(walker.entry, walker.position, walker.kind, walker.row,
              walker.beat, walker.last);
    end;
    walker.position := walker.position + 1;
    if walker.position = entry.count then
      finish_walk();
    end;
  end;
end;

-- EXPIRY

ruleset e: EntryId do
  rule "watchdog expires"
    entries[e].state != ENTRY_FREE & entries[e].beats < ROW_BEATS
    & !entries[e].expired & !entries[e].stale
  ==>
  begin
    entries[e].expired := true;
    entries[e].state := ENTRY_CLOSED;
    if HOLD_EXPIRED_ENTRY then
      entries[e].timeout_walk := true;
    else
      -- timeout delivered at once and the ID given back
      for n: NodeIndex do
        if n < entries[e].count then
          deliver(e, n, WALK_TIMEOUT, entries[e].row, 0, false);
        end;
      end;
      if !walking(e) then
        free_entry(e);
      end;
    end;
  end;

  rule "walker starts timeout"
    !walker.busy & entries[e].state != ENTRY_FREE & entries[e].timeout_walk
  ==>
  begin
    walker.busy := true;
    walker.kind := WALK_TIMEOUT;
    walker.entry := e;
    walker.beat := 0;
    walker.row := entries[e].row;
    walker.read_error := false;
    walker.last := false;
    walker.position := 0;
  end;
end;

-- ABORT

rule "abort"
  !draining & epoch < MAX_ABORTS
==>
begin
  epoch := epoch + 1;

  -- The walker drops the rest of a stale entry's node list.
  if STALE_BIT & walker.busy then
    if entries[walker.entry].state = ENTRY_OPEN | STALE_EVERY_ENTRY then
      if walker.last then
        free_entry(walker.entry);
      end;
      clear_walker();
    end;
  end;

  for e: EntryId do
    if entries[e].state = ENTRY_OPEN
       | (STALE_EVERY_ENTRY & entries[e].state != ENTRY_FREE) then
      entries[e].state := ENTRY_CLOSED;
      entries[e].stale := true;
      entries[e].timeout_walk := false;
      if STALE_BIT then
        forget_nodes(e);
      end;
      try_free(e);
    end;
  end;

  for s: SlotId do
    undefine slots[s];
    slots[s].active := false;
  end;
  clear_request(stage1);
  clear_request(stage2);
end;

-- From any state the model can stop taking new work. Every rule but idle
-- then makes progress, so a stuck state that is not quiescent is a deadlock
-- or a lost contribution.
rule "drain"
  !draining
==>
begin
  draining := true;
end;

rule "idle"
  is_quiescent()
==>
begin
end;

-- PROPERTIES

invariant "entry owns its ID and key"
  forall e: EntryId do
    entries[e].state = ENTRY_FREE | entries[e].stale | entries[e].expired
    | ((reads[e].busy -> reads[e].row = entries[e].row)
       & (entries[e].beats < ROW_BEATS -> reads[e].busy))
  end;

invariant "free entry has no read outstanding"
  forall e: EntryId do
    entries[e].state = ENTRY_FREE -> !reads[e].busy
  end;

invariant "one open entry per key"
  forall e: EntryId do
    forall f: EntryId do
      (e != f & entries[e].state = ENTRY_OPEN & entries[f].state = ENTRY_OPEN)
      -> entries[e].row != entries[f].row
    end
  end;

invariant "pending node belongs to a live bag"
  forall e: EntryId do
    forall n: NodeIndex do
      !node_pending(e, n)
      | (slots[entries[e].nodes[n].slot].active
         & slots[entries[e].nodes[n].slot].epoch = entries[e].nodes[n].epoch)
    end
  end;

invariant "pending node asks for the entry's row"
  forall e: EntryId do
    forall n: NodeIndex do
      !node_pending(e, n)
      | slots[entries[e].nodes[n].slot].items[entries[e].nodes[n].item].row
        = entries[e].row
    end
  end;

-- An issued item of a live bag sits in exactly one place until its outcome:
-- a pipeline stage or one node of a live entry.
invariant "item held exactly once"
  forall s: SlotId do
    forall i: ItemId do
      !slots[s].active | i >= slots[s].issued
      | (slots[s].items[i].done ? holders(s, i) = 0 : holders(s, i) = 1)
    end
  end;

-- COVERAGE

cover "entry full of merged nodes"
  exists e: EntryId do
    entries[e].state != ENTRY_FREE & entries[e].count = MAX_FANOUT
  end;

cover "node pool empty"
  nodes_in_use() = NUM_NODES;

cover "stage 2 finds its match closed"
  stage2.valid & stage2.matched
  & entries[stage2.match_entry].state != ENTRY_OPEN
  & entries[stage2.match_entry].tag = stage2.match_tag;

cover "stage 2 finds its match reallocated"
  stage2.valid & stage2.matched & entries[stage2.match_entry].state = ENTRY_OPEN
  & entries[stage2.match_entry].tag != stage2.match_tag;

cover "allocation ahead of a request for the same row"
  stage1.valid & stage2.valid & stage1.row = stage2.row & !stage1.matched
  & !stage2.matched;

cover "timeout outcome waits for the walker"
  walker.busy & walker.kind = WALK_BEAT
  & exists e: EntryId do
      entries[e].state != ENTRY_FREE & entries[e].timeout_walk
    end;

cover "late response after the timeout walk"
  exists e: EntryId do
    entries[e].state != ENTRY_FREE & entries[e].expired & !entries[e].timeout_walk
    & entries[e].beats < ROW_BEATS
  end;

cover "response drained after the timeout walk is queued"
  exists e: EntryId do
    entries[e].state != ENTRY_FREE & entries[e].timeout_walk
    & entries[e].beats = ROW_BEATS
  end;

cover "poisoned last beat walked"
  walker.busy & walker.last & entries[walker.entry].poison
  & walker.position = MAX_FANOUT - 1;

cover "stale entry draining after two aborts"
  epoch = MAX_ABORTS & exists e: EntryId do
    entries[e].state != ENTRY_FREE & entries[e].stale & reads[e].busy & entries[e].beats > 0
  end;

cover "live and stale entries for one row"
  exists e: EntryId do
    exists f: EntryId do
      e != f & entries[e].state != ENTRY_FREE & entries[e].stale & reads[e].busy
      & entries[f].state = ENTRY_OPEN
      & reads[e].row = entries[f].row
    end
  end;

cover "every slot waiting"
  forall s: SlotId do slots[s].active & slots[s].issued = BAG_LEN end;
