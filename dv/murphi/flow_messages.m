-- Flow tracker message model

-- Three flows share one left row and one right row. Each row has one entry.
-- The stash has one entry, which flows of other rows may hold for the whole
-- run. With the stash free all three flows carry one fingerprint, so every
-- valid entry is a candidate for every lookup and the key compare in the
-- cache decides. With the stash held one flow has a fingerprint of its own,
-- so it displaces an idle flow without walking the others' records first.
-- Three records come from a free pool. The cache has one way and one
-- write-back slot.
const
  FLOWS: 3;
  RECORDS: 3;
  SLOTS: 3;
  WAYS: 1;
  PACKETS: 2;
  STAGES: 2;
  WRITEBACKS: 1;
  GENS: 1;

type
  flow_t: scalarset(FLOWS);
  record_t: scalarset(RECORDS);
  -- slot 0 is the left row, 1 the right row, 2 the stash
  slot_t: 0..SLOTS-1;
  fingerprint_t: 0..1;
  row_slot_t: 0..1;
  way_t: 0..WAYS-1;
  packet_t: scalarset(PACKETS);
  position_t: 0..PACKETS-1;
  writeback_t: 0..WRITEBACKS-1;
  gen_t: 0..GENS-1;
  count_t: 0..PACKETS;
  stage_count_t: 0..STAGES;

  -- A copy outside the cache keeps only what the checks need
  copy_t: record
    owner: flow_t;
    gen: gen_t;
    stale: boolean;
    old: boolean;
  end;

  context_t: record
    owner: flow_t;
    gen: gen_t;
    stale: boolean;
    old: boolean;
  end;

  index_entry_t: record
    valid: boolean;
    fingerprint: fingerprint_t;
    rec: record_t;
  end;

  -- I2: the index result of an op waiting for the cache stage
  op_kind_t: enum { OP_FOUND, OP_INSTALL, OP_DISPLACE };

  op_t: record
    packet: packet_t;
    kind: op_kind_t;
    rec: record_t;
    slot: slot_t;
  end;

  way_state_t: enum { WAY_INVALID, WAY_WAIT_WRITE, WAY_FILLING, WAY_VALID };

  way_entry_t: record
    state: way_state_t;
    rec: record_t;
    fresh: boolean;
    fresh_owner: flow_t;
    ctx: context_t;
    dirty: boolean;
    inflight: count_t;
    last_valid: boolean;
    last: packet_t;
    joined: array [position_t] of packet_t;
    joined_count: count_t;
  end;

  access_state_t: enum { ACCESS_IDLE, ACCESS_ISSUED, ACCESS_DONE };

  read_slot_t: record
    state: access_state_t;
    rec: record_t;
    data: copy_t;
  end;

  writeback_entry_t: record
    state: access_state_t;
    rec: record_t;
    data: copy_t;
  end;

  sweep_t: record
    state: access_state_t;
    rec: record_t;
    void: boolean;
    data: copy_t;
  end;

  packet_state_t: enum { PKT_FREE, PKT_QUEUED, PKT_INDEXED, PKT_JOINED,
                         PKT_LOOKED_UP, PKT_SCANNED, PKT_COMPLETED,
                         PKT_RELEASED };

  packet_entry_t: record
    state: packet_state_t;
    flow: flow_t;
    rejected: array [record_t] of boolean;
    rec: record_t;
    gen: gen_t;
    pred_valid: boolean;
    pred: packet_t;
    succ_valid: boolean;
    succ: packet_t;
  end;

var
  index: array [slot_t] of index_entry_t;
  stash_other: boolean;
  fingerprint: array [flow_t] of fingerprint_t;
  pool_free: array [record_t] of boolean;
  stages: array [0..STAGES-1] of op_t;
  stage_count: stage_count_t;
  dram: array [record_t] of copy_t;
  ways: array [way_t] of way_entry_t;
  reads: array [way_t] of read_slot_t;
  writebacks: array [writeback_t] of writeback_entry_t;
  sweep: sweep_t;
  packets: array [packet_t] of packet_entry_t;
  -- lookups waiting for the index: false matches back from the cache first,
  -- then new packets
  queue: array [position_t] of packet_t;
  queue_count: count_t;
  retry_count: count_t;
  -- lookups that went back to the index, in the order they went back
  order: array [position_t] of packet_t;
  order_count: count_t;

  -- specification state of each flow, kept beside the design
  ghost_present: array [flow_t] of boolean;
  ghost_rec: array [flow_t] of record_t;
  ghost_expired: array [flow_t] of boolean;
  ghost_before: array [packet_t] of array [packet_t] of boolean;
  ghost_uncompleted_before: array [packet_t] of array [packet_t] of boolean;

function next_gen(g: gen_t): gen_t;
begin
  if g = GENS-1 then return 0; else return g + 1; end;
end;

function way_of(r: record_t): 0..WAYS;
begin
  for w: way_t do
    if ways[w].state != WAY_INVALID & ways[w].rec = r then return w; end;
  end;
  return WAYS;
end;

function indexed(r: record_t): boolean;
begin
  return exists s: slot_t do index[s].valid & index[s].rec = r end;
end;

function writeback_pending(r: record_t): boolean;
begin
  return exists k: writeback_t do
    writebacks[k].state != ACCESS_IDLE & writebacks[k].rec = r end;
end;

function writeback_free(): boolean;
begin
  return exists k: writeback_t do writebacks[k].state = ACCESS_IDLE end;
end;

function flow_live_packets(f: flow_t): boolean;
begin
  return exists p: packet_t do
    packets[p].state != PKT_FREE & packets[p].flow = f end;
end;

function in_flight(p: packet_t): boolean;
begin
  return packets[p].state = PKT_LOOKED_UP
       | packets[p].state = PKT_SCANNED | packets[p].state = PKT_COMPLETED
       | packets[p].state = PKT_RELEASED;
end;

-- An install or displacement in I2 that has not written the index yet
function install_waiting(): boolean;
begin
  return exists i: 0..STAGES-1 do
    i < stage_count & stages[i].kind != OP_FOUND end;
end;

function slot_promised(s: slot_t): boolean;
begin
  return exists i: 0..STAGES-1 do
    i < stage_count & stages[i].kind = OP_INSTALL & stages[i].slot = s end;
end;

function named_in_stage(r: record_t): boolean;
begin
  return exists i: 0..STAGES-1 do
    i < stage_count & stages[i].kind = OP_FOUND & stages[i].rec = r end;
end;

procedure clear_way(w: way_t);
begin
  undefine ways[w];
  ways[w].state := WAY_INVALID;
  ways[w].joined_count := 0;
end;

procedure clear_packet(p: packet_t);
begin
  undefine packets[p];
  packets[p].state := PKT_FREE;
end;

procedure new_context(var c: context_t; f: flow_t; g: gen_t);
begin
  c.owner := f;
  c.gen := g;
  c.stale := false;
  c.old := false;
end;

procedure forget_flow(f: flow_t);
begin
  ghost_present[f] := false;
  undefine ghost_rec[f];
  ghost_expired[f] := false;
end;

procedure ghost_new_flow(f: flow_t; r: record_t);
begin
  if ghost_present[f] & !ghost_expired[f] then
    error "live flow not found by its lookup";
  end;
  if ghost_present[f] & ghost_rec[f] != r then
    forget_flow(f);
  end;
  for g: flow_t do
    if g != f & ghost_present[g] then
      if ghost_rec[g] = r then forget_flow(g); end;
    end;
  end;
  ghost_present[f] := true;
  ghost_rec[f] := r;
  ghost_expired[f] := false;
end;

-- Eviction and aging share this path. The caller has checked that a dirty
-- entry finds a free write-back slot.
procedure evict(w: way_t);
var done: boolean;
begin
  assert ways[w].state = WAY_VALID "evicting an entry that is not valid";
  assert ways[w].inflight = 0 "evicting an entry with packets in flight";
  assert !ways[w].last_valid "evicting an entry with a live last packet";
  if ways[w].dirty then
    done := false;
    for k: writeback_t do
      if !done & writebacks[k].state = ACCESS_IDLE then
        writebacks[k].state := ACCESS_ISSUED;
        writebacks[k].rec := ways[w].rec;
        writebacks[k].data.owner := ways[w].ctx.owner;
        writebacks[k].data.gen := ways[w].ctx.gen;
        writebacks[k].data.stale := ways[w].ctx.stale;
        writebacks[k].data.old := ways[w].ctx.old;
        done := true;
      end;
    end;
    assert done "write-back slot expected";
  end;
  clear_way(w);
end;

function evictable(w: way_t): boolean;
begin
  return ways[w].state = WAY_INVALID
       | (ways[w].state = WAY_VALID & ways[w].inflight = 0
          & ways[w].joined_count = 0
          & (!ways[w].dirty | writeback_free()));
end;

function free_way(): 0..WAYS;
begin
  for w: way_t do
    if evictable(w) then return w; end;
  end;
  return WAYS;
end;

-- Every write of a cached context leaves all other copies of that record
-- (DRAM, write-back data, read data) older than the cache.
procedure touch(w: way_t);
var r: record_t;
begin
  r := ways[w].rec;
  ways[w].ctx.stale := false;
  ways[w].dirty := true;
  if !isundefined(dram[r].owner) then dram[r].stale := true; end;
  for k: writeback_t do
    if writebacks[k].state != ACCESS_IDLE then
      if writebacks[k].rec = r then writebacks[k].data.stale := true; end;
    end;
  end;
  for v: way_t do
    if reads[v].state = ACCESS_DONE then
      if reads[v].rec = r then reads[v].data.stale := true; end;
    end;
  end;
  if sweep.state = ACCESS_DONE then
    if sweep.rec = r then sweep.data.stale := true; end;
  end;
end;

procedure sweep_touch(r: record_t);
begin
  if sweep.state != ACCESS_IDLE then
    if sweep.rec = r then sweep.void := true; end;
  end;
end;

procedure install_fresh(w: way_t);
var g: gen_t;
begin
  g := 0;
  if !isundefined(dram[ways[w].rec].gen) then
    g := next_gen(dram[ways[w].rec].gen);
  end;
  new_context(ways[w].ctx, ways[w].fresh_owner, g);
  ways[w].state := WAY_VALID;
  ways[w].inflight := 0;
  ways[w].last_valid := false;
  undefine ways[w].fresh_owner;
  undefine ways[w].fresh;
  touch(w);
end;

-- A miss or a new record takes way w for record r. Both wait for an
-- unacknowledged write-back of r.
procedure take_way(w: way_t; r: record_t; fresh: boolean; f: flow_t);
begin
  if ways[w].state = WAY_VALID then evict(w); end;
  ways[w].rec := r;
  ways[w].fresh := fresh;
  if fresh then ways[w].fresh_owner := f; end;
  ways[w].joined_count := 0;
  sweep_touch(r);
  if writeback_pending(r) then
    ways[w].state := WAY_WAIT_WRITE;
  elsif fresh then
    install_fresh(w);
  else
    ways[w].state := WAY_FILLING;
    undefine ways[w].fresh;
    reads[w].state := ACCESS_ISSUED;
    reads[w].rec := r;
  end;
end;

procedure join(p: packet_t; w: way_t);
var n: count_t;
begin
  n := ways[w].joined_count;
  ways[w].joined[n] := p;
  ways[w].joined_count := n + 1;
  packets[p].state := PKT_JOINED;
end;

procedure pop_joined(w: way_t);
var n: count_t;
begin
  n := ways[w].joined_count;
  for i: position_t do
    if i + 1 < n then ways[w].joined[i] := ways[w].joined[i+1]; end;
  end;
  ways[w].joined_count := n - 1;
  undefine ways[w].joined[n - 1];
end;

procedure dequeue_head();
begin
  for i: position_t do
    if i + 1 < queue_count then queue[i] := queue[i+1]; end;
  end;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
  if retry_count > 0 then retry_count := retry_count - 1; end;
end;

procedure pop_stage();
begin
  for i: 0..STAGES-1 do
    if i + 1 < stage_count then stages[i] := stages[i+1]; end;
  end;
  stage_count := stage_count - 1;
  undefine stages[stage_count];
end;

procedure push_stage(p: packet_t; kind: op_kind_t);
begin
  stages[stage_count].packet := p;
  stages[stage_count].kind := kind;
  stage_count := stage_count + 1;
  packets[p].state := PKT_INDEXED;
end;

-- Lookups that go back to the index wait ahead of new packets
procedure requeue(p: packet_t; front: boolean);
var at: count_t;
begin
  if front then at := 0; else at := retry_count; end;
  for i: position_t do
    if PACKETS-1-i >= at & PACKETS-1-i < queue_count then
      queue[PACKETS-i] := queue[PACKETS-1-i];
    end;
  end;
  queue[at] := p;
  queue_count := queue_count + 1;
  retry_count := retry_count + 1;
  packets[p].state := PKT_QUEUED;
end;

function in_order(p: packet_t): boolean;
begin
  return exists i: position_t do i < order_count & order[i] = p end;
end;

-- While a lookup is on its way back to the index, every other lookup of its
-- rows that reaches the cache stage goes back behind it, so the packets of a
-- flow pass the cache stage in arrival order
function must_wait(p: packet_t): boolean;
begin
  return order_count > 0 & order[0] != p;
end;

procedure send_back(p: packet_t);
begin
  if !in_order(p) then
    order[order_count] := p;
    order_count := order_count + 1;
  end;
  requeue(p, false);
end;

-- A false match goes back with its record rejected
procedure retry(p: packet_t; r: record_t);
begin
  if !in_order(p) then
    order[order_count] := p;
    order_count := order_count + 1;
  end;
  requeue(p, true);
  packets[p].rejected[r] := true;
end;

procedure leave_order(p: packet_t);
begin
  if order_count > 0 then
    if order[0] = p then
      for i: position_t do
        if i + 1 < order_count then order[i] := order[i+1]; end;
      end;
      order_count := order_count - 1;
      undefine order[order_count];
    end;
  end;
end;

procedure hit(p: packet_t; w: way_t);
var f: flow_t;
begin
  f := packets[p].flow;
  leave_order(p);
  if ways[w].ctx.old & ways[w].inflight = 0 then
    ghost_new_flow(f, ways[w].rec);
    new_context(ways[w].ctx, f, next_gen(ways[w].ctx.gen));
    touch(w);
  end;
  assert ghost_present[f] "hit for a flow without a record";
  assert ghost_rec[f] = ways[w].rec "hit on a record the flow does not own";
  assert !ways[w].ctx.stale "lookup read a context older than the last write";
  assert indexed(ways[w].rec) "hit on a record without an index entry";
  ghost_expired[f] := false;
  ways[w].ctx.old := false;
  touch(w);
  packets[p].rec := ways[w].rec;
  packets[p].gen := ways[w].ctx.gen;
  packets[p].pred_valid := false;
  if ways[w].last_valid then
    if packets[ways[w].last].state != PKT_RELEASED then
      packets[p].pred_valid := true;
      packets[p].pred := ways[w].last;
      packets[ways[w].last].succ_valid := true;
      packets[ways[w].last].succ := p;
    end;
  end;
  ways[w].last_valid := true;
  ways[w].last := p;
  ways[w].inflight := ways[w].inflight + 1;
  packets[p].state := PKT_LOOKED_UP;
  packets[p].succ_valid := false;
  undefine packets[p].rejected;
end;

-- A displacement victim has nothing in flight, no open miss and no write-back
-- in flight
function victim_ok(r: record_t): boolean;
var w: 0..WAYS;
begin
  w := way_of(r);
  if w = WAYS then return !writeback_pending(r); end;
  return ways[w].state = WAY_VALID & ways[w].inflight = 0
         & ways[w].joined_count = 0;
end;

-- Index stage (I1): first candidate not rejected, in the order left row,
-- right row, stash
function candidate_slot(p: packet_t): 0..SLOTS;
begin
  for s: slot_t do
    if index[s].valid & index[s].fingerprint = fingerprint[packets[p].flow] then
      if !packets[p].rejected[index[s].rec] then return s; end;
    end;
  end;
  return SLOTS;
end;

-- A new flow takes a free row entry (left on a tie), else the stash
function place_slot(): 0..SLOTS;
begin
  for s: slot_t do
    if !index[s].valid & !slot_promised(s) & !(s = 2 & stash_other) then
      return s;
    end;
  end;
  return SLOTS;
end;

function index_ready(): boolean;
begin
  return queue_count > 0 & stage_count < STAGES & !install_waiting();
end;

procedure check_cached(p: packet_t; w: 0..WAYS);
begin
  if w = WAYS then error "message for a record that is not cached"; end;
  if ways[w].state != WAY_VALID then error "message for a record that is not valid"; end;
  if ways[w].inflight = 0 then error "message for an entry with nothing in flight"; end;
end;

-- The stash entry is either free or held by flows of other rows for the
-- whole run
ruleset other: boolean; odd: flow_t do startstate
begin
  undefine index;
  for s: slot_t do index[s].valid := false; end;
  stash_other := other;
  for f: flow_t do
    if other & f = odd then fingerprint[f] := 1; else fingerprint[f] := 0; end;
  end;
  for r: record_t do pool_free[r] := true; end;
  undefine stages;
  stage_count := 0;
  undefine dram;
  for w: way_t do
    clear_way(w);
    undefine reads[w];
    reads[w].state := ACCESS_IDLE;
  end;
  undefine writebacks;
  for k: writeback_t do writebacks[k].state := ACCESS_IDLE; end;
  undefine sweep;
  sweep.state := ACCESS_IDLE;
  for p: packet_t do clear_packet(p); end;
  undefine queue;
  queue_count := 0;
  retry_count := 0;
  undefine order;
  order_count := 0;
  undefine ghost_rec;
  for f: flow_t do
    ghost_present[f] := false;
    ghost_expired[f] := false;
    end;
  for p: packet_t do
    for q: packet_t do
      ghost_before[p][q] := false;
      ghost_uncompleted_before[p][q] := false;
    end;
  end;
end;
end;

-- Packet arrival
ruleset p: packet_t; f: flow_t do
  rule "arrive"
    packets[p].state = PKT_FREE
  ==>
  begin
    packets[p].state := PKT_QUEUED;
    packets[p].flow := f;
    for r: record_t do packets[p].rejected[r] := false; end;
    queue[queue_count] := p;
    queue_count := queue_count + 1;
    for q: packet_t do
      if q != p & packets[q].state != PKT_FREE & packets[q].state != PKT_RELEASED then
        if packets[q].flow = f then
          ghost_before[p][q] := true;
          if packets[q].state != PKT_COMPLETED then
            ghost_uncompleted_before[p][q] := true;
          end;
        end;
      end;
    end;
  end;
end;

-- Index stage. An op waits in I1 while an install of its rows is in I2, so
-- it sees that install once it has been written.
rule "index found"
  index_ready() & candidate_slot(queue[0]) != SLOTS
==>
var p: packet_t; r: record_t;
begin
  p := queue[0];
  r := index[candidate_slot(p)].rec;
  dequeue_head();
  push_stage(p, OP_FOUND);
  stages[stage_count - 1].rec := r;
end;

ruleset r: record_t do
  rule "index new flow"
    index_ready() & candidate_slot(queue[0]) = SLOTS
    & place_slot() != SLOTS & pool_free[r]
  ==>
  var p: packet_t; s: slot_t;
  begin
    p := queue[0];
    s := place_slot();
    dequeue_head();
    push_stage(p, OP_INSTALL);
    stages[stage_count - 1].rec := r;
    stages[stage_count - 1].slot := s;
    pool_free[r] := false;
  end;
end;

rule "index displace"
  index_ready() & candidate_slot(queue[0]) = SLOTS & place_slot() = SLOTS
==>
var p: packet_t;
begin
  p := queue[0];
  dequeue_head();
  push_stage(p, OP_DISPLACE);
end;

-- Cache stage (C0) for the op at the head of I2. Fills and replays go first.
function replay_waiting(): boolean;
begin
  return exists w: way_t do ways[w].state = WAY_VALID & ways[w].joined_count > 0 end;
end;

rule "cache sends back"
  stage_count > 0 & !replay_waiting() & must_wait(stages[0].packet)
==>
var p: packet_t;
begin
  p := stages[0].packet;
  if stages[0].kind = OP_INSTALL then pool_free[stages[0].rec] := true; end;
  pop_stage();
  send_back(p);
end;

rule "cache found"
  stage_count > 0 & stages[0].kind = OP_FOUND & !replay_waiting()
  & !must_wait(stages[0].packet)
==>
var p: packet_t; f: flow_t; r: record_t; w: 0..WAYS; v: 0..WAYS;
begin
  p := stages[0].packet;
  f := packets[p].flow;
  r := stages[0].rec;
  w := way_of(r);
  if w != WAYS then
    if ways[w].state != WAY_VALID then
      pop_stage();
      join(p, w);
    elsif ways[w].ctx.owner = f then
      pop_stage();
      hit(p, w);
    else
      pop_stage();
      retry(p, r);
    end;
  else
    v := free_way();
    if v != WAYS then
      pop_stage();
      take_way(v, r, false, f);
      join(p, v);
    end;
  end;
end;

rule "cache install"
  stage_count > 0 & stages[0].kind = OP_INSTALL & !replay_waiting()
  & !must_wait(stages[0].packet) & free_way() != WAYS
==>
var p: packet_t; f: flow_t; r: record_t; s: slot_t; v: way_t;
begin
  p := stages[0].packet;
  f := packets[p].flow;
  r := stages[0].rec;
  s := stages[0].slot;
  assert !index[s].valid & !(s = 2 & stash_other) "install into a slot that is taken";
  assert way_of(r) = WAYS "record from the pool is cached";
  v := free_way();
  pop_stage();
  ghost_new_flow(f, r);
  index[s].valid := true;
  index[s].fingerprint := fingerprint[f];
  index[s].rec := r;
  take_way(v, r, true, f);
  if ways[v].state = WAY_VALID then
    hit(p, v);
  else
    join(p, v);
  end;
end;

-- Displacement picks an idle row entry in C0, against the cache as it stands
ruleset s: row_slot_t do
  rule "cache displace"
    stage_count > 0 & stages[0].kind = OP_DISPLACE & !replay_waiting()
    & !must_wait(stages[0].packet) & place_slot() = SLOTS & index[s].valid
  ==>
  var p: packet_t; f: flow_t; r: record_t; w: 0..WAYS; v: 0..WAYS;
  begin
    p := stages[0].packet;
    f := packets[p].flow;
    r := index[s].rec;
    if victim_ok(r) then
      w := way_of(r);
      if w != WAYS then
        pop_stage();
        ghost_new_flow(f, r);
        index[s].fingerprint := fingerprint[f];
        new_context(ways[w].ctx, f, next_gen(ways[w].ctx.gen));
        touch(w);
        hit(p, w);
      else
        v := free_way();
        if v != WAYS then
          pop_stage();
          ghost_new_flow(f, r);
          index[s].fingerprint := fingerprint[f];
          take_way(v, r, true, f);
          if ways[v].state = WAY_VALID then
            hit(p, v);
          else
            join(p, v);
          end;
        end;
      end;
    end;
  end;
end;

-- An entry of the rows freed while the displacement waited, so it goes back
-- to the index for a free entry
rule "cache displace finds a free entry"
  stage_count > 0 & stages[0].kind = OP_DISPLACE & !replay_waiting()
  & !must_wait(stages[0].packet) & place_slot() != SLOTS
==>
var p: packet_t;
begin
  p := stages[0].packet;
  pop_stage();
  requeue(p, false);
end;

-- Replay of a filled miss, in the order the packets joined
ruleset w: way_t do
  rule "replay"
    ways[w].state = WAY_VALID & ways[w].joined_count > 0
  ==>
  var p: packet_t;
  begin
    p := ways[w].joined[0];
    pop_joined(w);
    if must_wait(p) then
      send_back(p);
    elsif ways[w].ctx.owner = packets[p].flow then
      hit(p, w);
    else
      retry(p, ways[w].rec);
    end;
  end;
end;

-- DRAM: reads and writes take effect and answer in any order
ruleset w: way_t do
  rule "dram read"
    reads[w].state = ACCESS_ISSUED
  ==>
  begin
    if isundefined(dram[reads[w].rec].owner) then
      error "read of a record that was never written";
    end;
    reads[w].data := dram[reads[w].rec];
    reads[w].state := ACCESS_DONE;
  end;

  rule "fill"
    reads[w].state = ACCESS_DONE
  ==>
  begin
    if ways[w].state != WAY_FILLING | ways[w].rec != reads[w].rec then
      error "fill for a way that is not filling";
    end;
    ways[w].ctx.owner := reads[w].data.owner;
    ways[w].ctx.gen := reads[w].data.gen;
    ways[w].ctx.stale := reads[w].data.stale;
    ways[w].ctx.old := reads[w].data.old;
    ways[w].state := WAY_VALID;
    ways[w].dirty := false;
    ways[w].inflight := 0;
    ways[w].last_valid := false;
    undefine reads[w];
    reads[w].state := ACCESS_IDLE;
  end;
end;

ruleset k: writeback_t do
  rule "dram write"
    writebacks[k].state = ACCESS_ISSUED
  ==>
  begin
    dram[writebacks[k].rec] := writebacks[k].data;
    writebacks[k].state := ACCESS_DONE;
  end;

  rule "write response"
    writebacks[k].state = ACCESS_DONE
  ==>
  var r: record_t;
  begin
    r := writebacks[k].rec;
    undefine writebacks[k];
    writebacks[k].state := ACCESS_IDLE;
    if !writeback_pending(r) then
      for w: way_t do
        if ways[w].state = WAY_WAIT_WRITE then
          if ways[w].rec = r then
            if ways[w].fresh then
              install_fresh(w);
            else
              ways[w].state := WAY_FILLING;
              undefine ways[w].fresh;
              reads[w].state := ACCESS_ISSUED;
              reads[w].rec := r;
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- Aging sweep of the context cache
ruleset w: way_t do
  rule "age out"
    ways[w].state = WAY_VALID & ways[w].inflight = 0 & ways[w].joined_count = 0
    & (!ways[w].dirty | writeback_free())
  ==>
  begin
    evict(w);
  end;
end;

-- A stash entry moves to a row entry that has freed, unless that entry is
-- promised to an install in I2
ruleset s: row_slot_t do
  rule "stash leaves"
    index[2].valid & !index[s].valid & !slot_promised(s)
  ==>
  begin
    index[s] := index[2];
    undefine index[2];
    index[2].valid := false;
  end;
end;

-- Table sweep: frees a timed-out record that is not cached, and its index
-- entry, and returns the record to the pool
ruleset s: slot_t do
  rule "sweep read"
    sweep.state = ACCESS_IDLE & index[s].valid
  ==>
  begin
    if way_of(index[s].rec) = WAYS & !writeback_pending(index[s].rec)
       & dram[index[s].rec].old then
      sweep.state := ACCESS_ISSUED;
      sweep.rec := index[s].rec;
      sweep.void := false;
    end;
  end;
end;

rule "sweep dram read"
  sweep.state = ACCESS_ISSUED
==>
begin
  if isundefined(dram[sweep.rec].owner) then
    error "sweep read of a record that was never written";
  end;
  sweep.data := dram[sweep.rec];
  sweep.state := ACCESS_DONE;
end;

rule "sweep return"
  sweep.state = ACCESS_DONE
==>
var f: flow_t;
begin
  if !sweep.void & sweep.data.old & !named_in_stage(sweep.rec) then
    f := sweep.data.owner;
    if ghost_present[f] & !ghost_expired[f] then
      if ghost_rec[f] = sweep.rec then
        error "table sweep freed the record of a live flow";
      end;
    end;
    for s: slot_t do
      if index[s].valid then
        if index[s].rec = sweep.rec then
          undefine index[s];
          index[s].valid := false;
        end;
      end;
    end;
    pool_free[sweep.rec] := true;
    undefine dram[sweep.rec];
    for g: flow_t do
      if ghost_present[g] then
        if ghost_rec[g] = sweep.rec then forget_flow(g); end;
      end;
    end;
  end;
  undefine sweep;
  sweep.state := ACCESS_IDLE;
end;

-- Time passes for an idle flow: every copy of its record is now old
ruleset f: flow_t do
  rule "flow times out"
    ghost_present[f] & !ghost_expired[f] & !flow_live_packets(f)
  ==>
  begin
    ghost_expired[f] := true;
    for w: way_t do
      if ways[w].state = WAY_VALID then
        if ways[w].ctx.owner = f then ways[w].ctx.old := true; end;
      end;
      if reads[w].state = ACCESS_DONE then
        if reads[w].data.owner = f then reads[w].data.old := true; end;
      end;
    end;
    for r: record_t do
      if !isundefined(dram[r].owner) then
        if dram[r].owner = f then dram[r].old := true; end;
      end;
    end;
    for k: writeback_t do
      if writebacks[k].state != ACCESS_IDLE then
        if writebacks[k].data.owner = f then writebacks[k].data.old := true; end;
      end;
    end;
    if sweep.state = ACCESS_DONE then
      if sweep.data.owner = f then sweep.data.old := true; end;
    end;
  end;
end;

-- Scan with carry read and carry write, or no scan at all. The dispatcher
-- keeps one packet of a flow in scan and takes a flow's packets in order,
-- and a flow is held until its carry write is acknowledged, so the read and
-- the write of one packet are one step here.
ruleset p: packet_t; carry: boolean do
  rule "scan"
    packets[p].state = PKT_LOOKED_UP
    & !(exists q: packet_t do ghost_uncompleted_before[p][q] end)
  ==>
  var w: 0..WAYS;
  begin
    w := way_of(packets[p].rec);
    check_cached(p, w);
    if carry & ways[w].ctx.gen = packets[p].gen then
      assert !ways[w].ctx.stale "carry read an old context";
      touch(w);
    end;
    packets[p].state := PKT_SCANNED;
  end;
end;

-- Completion
ruleset p: packet_t do
  rule "completion"
    packets[p].state = PKT_SCANNED
  ==>
  var w: 0..WAYS;
  begin
    w := way_of(packets[p].rec);
    check_cached(p, w);
    if ways[w].ctx.gen = packets[p].gen then
      assert !ways[w].ctx.stale "completion read an old context";
      touch(w);
    end;
    packets[p].state := PKT_COMPLETED;
    for q: packet_t do ghost_uncompleted_before[q][p] := false; end;
  end;
end;

-- Release scheduler: verdict in and predecessor gone
ruleset p: packet_t do
  rule "release"
    packets[p].state = PKT_COMPLETED & !packets[p].pred_valid
  ==>
  begin
    if exists q: packet_t do ghost_before[p][q] end then
      error "packet released ahead of an earlier packet of its flow";
    end;
    if packets[p].succ_valid then
      packets[packets[p].succ].pred_valid := false;
    end;
    packets[p].state := PKT_RELEASED;
    for q: packet_t do ghost_before[q][p] := false; end;
  end;

  rule "release notice"
    packets[p].state = PKT_RELEASED
  ==>
  var w: 0..WAYS;
  begin
    w := way_of(packets[p].rec);
    check_cached(p, w);
    ways[w].inflight := ways[w].inflight - 1;
    if ways[w].last_valid & ways[w].last = p then
      ways[w].last_valid := false;
      undefine ways[w].last;
    end;
    for q: packet_t do
      if in_flight(q) & packets[q].state != PKT_RELEASED then if packets[q].pred_valid then
        if packets[q].pred = p then error "release notice with a live successor link"; end;
      end; end;
    end;
    clear_packet(p);
  end;
end;

-- Ownership: the in-flight count is the number of looked-up, unreleased
-- packets of that record, and their entry stays valid
function inflight_count(r: record_t): count_t;
var n: count_t;
begin
  n := 0;
  for p: packet_t do
    if in_flight(p) then
      if packets[p].rec = r then n := n + 1; end;
    end;
  end;
  return n;
end;

invariant "in-flight count matches the packets in flight"
  forall r: record_t do
    (way_of(r) = WAYS -> inflight_count(r) = 0)
    & (way_of(r) != WAYS -> (ways[way_of(r)].state = WAY_VALID
                             -> ways[way_of(r)].inflight = inflight_count(r))
                          & (ways[way_of(r)].state != WAY_VALID
                             -> inflight_count(r) = 0))
  end;

invariant "a packet in flight belongs to the flow of its record"
  forall p: packet_t do
    in_flight(p) -> (ghost_present[packets[p].flow]
                     & ghost_rec[packets[p].flow] = packets[p].rec)
  end;

invariant "a cached record has its index entry"
  forall w: way_t do
    ways[w].state != WAY_INVALID -> indexed(ways[w].rec)
  end;

invariant "an idle entry has no last packet"
  forall w: way_t do
    (ways[w].state = WAY_VALID & ways[w].inflight = 0) -> !ways[w].last_valid
  end;

-- Index and pool
invariant "one index entry per record"
  forall s: slot_t do forall t: slot_t do
    (s != t & index[s].valid & index[t].valid) -> index[s].rec != index[t].rec
  end end;

invariant "a record in the free pool is referenced by no index entry"
  forall s: slot_t do
    index[s].valid -> !pool_free[index[s].rec]
  end;

invariant "every record is in the pool, the index or an install"
  forall r: record_t do
    pool_free[r] | indexed(r)
    | exists i: 0..STAGES-1 do
        i < stage_count & stages[i].kind = OP_INSTALL & stages[i].rec = r end
  end;

invariant "one index entry per live flow"
  forall f: flow_t do
    ghost_present[f] -> indexed(ghost_rec[f])
  end;

invariant "one flow per record"
  forall f: flow_t do forall g: flow_t do
    (f != g & ghost_present[f] & ghost_present[g]) -> ghost_rec[f] != ghost_rec[g]
  end end;
