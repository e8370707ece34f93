-- Flow tracker message model

-- Two flows with one fingerprint share one record, which stands for both of
-- their buckets, so each flow's lookup reads the other's record and a new
-- flow displaces the old one. The record has one cache way. A packet's
-- overlap bit says whether its sequence range overlaps the flow's dropped
-- range.
const
  FLOWS: 2;
  RECORDS: 1;
  WAYS: 1;
  PACKETS: 2;
  WRITEBACKS: 2;
  GENS: 2;

type
  flow_t: 0..FLOWS-1;
  record_t: 0..RECORDS-1;
  way_t: 0..WAYS-1;
  packet_t: 0..PACKETS-1;
  writeback_t: 0..WRITEBACKS-1;
  gen_t: 0..GENS-1;
  count_t: 0..PACKETS;
  fingerprint_t: 0..1;

  -- A copy outside the cache keeps only what the checks need. A copy that
  -- is not stale holds the flow's latest drop-flow flag and dropped range,
  -- which the fill takes from the flow's specification state.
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
    drop_flow: boolean;
    range_valid: boolean;
  end;

  index_entry_t: record
    valid: boolean;
    fingerprint: fingerprint_t;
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
    joined: array [packet_t] of packet_t;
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

  packet_state_t: enum { PKT_FREE, PKT_QUEUED, PKT_JOINED, PKT_LOOKED_UP,
                         PKT_SCANNED, PKT_COMPLETED,
                         PKT_RELEASED };

  packet_entry_t: record
    state: packet_state_t;
    flow: flow_t;
    overlap: boolean;
    rec: record_t;
    gen: gen_t;
    pred_valid: boolean;
    pred: packet_t;
    succ_valid: boolean;
    succ: packet_t;
    drop: boolean;
    flag_drop: boolean;
    inherit: boolean;
    must_drop: boolean;
  end;

var
  index: array [record_t] of index_entry_t;
  dram: array [record_t] of copy_t;
  ways: array [way_t] of way_entry_t;
  reads: array [way_t] of read_slot_t;
  writebacks: array [writeback_t] of writeback_entry_t;
  sweep: sweep_t;
  packets: array [packet_t] of packet_entry_t;
  queue: array [packet_t] of packet_t;
  queue_count: count_t;

  -- specification state of each flow, kept beside the design
  ghost_present: array [flow_t] of boolean;
  ghost_rec: array [flow_t] of record_t;
  ghost_expired: array [flow_t] of boolean;
  ghost_drop_flow: array [flow_t] of boolean;
  ghost_range_valid: array [flow_t] of boolean;
  ghost_before: array [packet_t] of array [packet_t] of boolean;
  ghost_uncompleted_before: array [packet_t] of array [packet_t] of boolean;

function fingerprint(f: flow_t): fingerprint_t;
begin
  if f = 2 then return 1; else return 0; end;
end;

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
  c.drop_flow := false;
  c.range_valid := false;
  c.old := false;
end;

procedure forget_flow(f: flow_t);
begin
  ghost_present[f] := false;
  undefine ghost_rec[f];
  ghost_expired[f] := false;
  ghost_drop_flow[f] := false;
  ghost_range_valid[f] := false;
end;

procedure ghost_new_flow(f: flow_t; r: record_t);
begin
  if ghost_present[f] & !ghost_expired[f] then
    error "live flow not found by its lookup";
  end;
  for g: flow_t do
    if g != f & ghost_present[g] & ghost_rec[g] = r then
      forget_flow(g);
    end;
  end;
  ghost_present[f] := true;
  ghost_rec[f] := r;
  ghost_expired[f] := false;
  ghost_drop_flow[f] := false;
  ghost_range_valid[f] := false;
end;

procedure check_flow_state(w: way_t);
var f: flow_t;
begin
  f := ways[w].ctx.owner;
  if ghost_present[f] & ghost_rec[f] = ways[w].rec & !ways[w].ctx.stale then
    assert ways[w].ctx.drop_flow = ghost_drop_flow[f] "drop-flow flag differs from the flow's";
    assert ways[w].ctx.range_valid = ghost_range_valid[f] "dropped range differs from the flow's";
  end;
end;

-- Eviction and aging share this path. The caller has checked that a dirty
-- entry finds a free write-back slot.
procedure evict(w: way_t);
var done: boolean;
begin
  assert ways[w].state = WAY_VALID "evicting an entry that is not valid";
  assert ways[w].inflight = 0 "evicting an entry with packets in flight";
  assert !ways[w].last_valid "evicting an entry with a live last packet";
  check_flow_state(w);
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
    if writebacks[k].state != ACCESS_IDLE & writebacks[k].rec = r then
      writebacks[k].data.stale := true;
    end;
  end;
  for v: way_t do
    if reads[v].state = ACCESS_DONE & reads[v].rec = r then
      reads[v].data.stale := true;
    end;
  end;
  if sweep.state = ACCESS_DONE & sweep.rec = r then sweep.data.stale := true; end;
end;

procedure sweep_touch(r: record_t);
begin
  if sweep.state != ACCESS_IDLE & sweep.rec = r then
    sweep.void := true;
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

procedure dequeue_head();
begin
  for i: packet_t do
    if i + 1 < queue_count then queue[i] := queue[i+1]; end;
  end;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
end;

-- Joined lookups go back to the front of the lookup queue in their own order.
procedure replay(w: way_t);
var n: count_t; m: count_t;
begin
  n := ways[w].joined_count;
  m := queue_count;
  if n > 0 then
    for i: packet_t do
      if PACKETS-1-i < m then
        queue[PACKETS-1-i+n] := queue[PACKETS-1-i];
      end;
    end;
    for i: packet_t do
      if i < n then
        queue[i] := ways[w].joined[i];
        packets[queue[i]].state := PKT_QUEUED;
      end;
    end;
    queue_count := m + n;
  end;
  undefine ways[w].joined;
  ways[w].joined_count := 0;
end;

procedure hit(p: packet_t; w: way_t);
var f: flow_t;
begin
  f := packets[p].flow;
  if ways[w].ctx.old & ways[w].inflight = 0 then
    ghost_new_flow(f, ways[w].rec);
    new_context(ways[w].ctx, f, next_gen(ways[w].ctx.gen));
    touch(w);
  end;
  assert ghost_present[f] & ghost_rec[f] = ways[w].rec "hit on a record the flow does not own";
  assert !ways[w].ctx.stale "lookup read a context older than the last write";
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
  packets[p].inherit := false;
  packets[p].must_drop := false;
end;

function victim_ok(r: record_t): boolean;
var w: 0..WAYS;
begin
  w := way_of(r);
  if w = WAYS then return true; end;
  return ways[w].state = WAY_VALID & ways[w].inflight = 0;
end;

-- One lookup at the head of the queue. A lookup that must wait changes
-- nothing; the rule then fires without effect.
procedure lookup(victim: record_t);
var p: packet_t; f: flow_t; w: 0..WAYS; v: 0..WAYS; done: boolean;
    free_found: boolean; r: record_t;
begin
  p := queue[0];
  f := packets[p].flow;
  done := false;

  -- candidates from the index, left bucket first
  for c: record_t do
    if !done & index[c].valid & index[c].fingerprint = fingerprint(f) then
      w := way_of(c);
      if w != WAYS then
        if ways[w].state != WAY_VALID then
          dequeue_head();
          join(p, w);
          done := true;
        elsif ways[w].ctx.owner = f then
          dequeue_head();
          hit(p, w);
          done := true;
        end;
      else
        v := free_way();
        if v != WAYS then
          dequeue_head();
          take_way(v, c, false, f);
          join(p, v);
        end;
        done := true;
      end;
    end;
  end;
  if done then return; end;

  -- new flow: a free record, left bucket first, else a victim with nothing
  -- in flight
  free_found := false;
  for c: record_t do
    if !free_found & !index[c].valid then
      free_found := true;
      r := c;
    end;
  end;
  if !free_found then
    if !victim_ok(victim) then return; end;
    r := victim;
  end;
  w := way_of(r);
  if w != WAYS then
    if ways[w].state != WAY_VALID then return; end;
    ghost_new_flow(f, r);
    new_context(ways[w].ctx, f, next_gen(ways[w].ctx.gen));
    touch(w);
    index[r].valid := true;
    index[r].fingerprint := fingerprint(f);
    dequeue_head();
    hit(p, w);
    return;
  end;
  v := free_way();
  if v = WAYS then return; end;
  ghost_new_flow(f, r);
  index[r].valid := true;
  index[r].fingerprint := fingerprint(f);
  dequeue_head();
  take_way(v, r, true, f);
  if ways[v].state = WAY_VALID then
    hit(p, v);
  else
    join(p, v);
  end;
end;

procedure check_cached(p: packet_t; w: 0..WAYS);
begin
  if w = WAYS then error "message for a record that is not cached"; end;
  if ways[w].state != WAY_VALID then error "message for a record that is not valid"; end;
  if ways[w].inflight = 0 then error "message for an entry with nothing in flight"; end;
end;

startstate
begin
  undefine index;
  for r: record_t do index[r].valid := false; end;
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
  undefine ghost_rec;
  for f: flow_t do
    ghost_present[f] := false;
    ghost_expired[f] := false;
    ghost_drop_flow[f] := false;
    ghost_range_valid[f] := false;
  end;
  for p: packet_t do
    for q: packet_t do
      ghost_before[p][q] := false;
      ghost_uncompleted_before[p][q] := false;
    end;
  end;
end;

-- Packet arrival
ruleset p: packet_t; f: flow_t; overlap: boolean do
  rule "arrive"
    packets[p].state = PKT_FREE
  ==>
  begin
    packets[p].state := PKT_QUEUED;
    packets[p].flow := f;
    packets[p].overlap := overlap;
    queue[queue_count] := p;
    queue_count := queue_count + 1;
    for q: packet_t do
      if q != p & packets[q].state != PKT_FREE & packets[q].state != PKT_RELEASED
         & packets[q].flow = f then
        ghost_before[p][q] := true;
        if packets[q].state != PKT_COMPLETED & packets[q].state != PKT_RELEASED then
          ghost_uncompleted_before[p][q] := true;
        end;
      end;
    end;
  end;
end;

ruleset victim: record_t do
  rule "lookup"
    queue_count > 0
  ==>
  begin
    lookup(victim);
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
  var f: flow_t;
  begin
    if ways[w].state != WAY_FILLING | ways[w].rec != reads[w].rec then
      error "fill for a way that is not filling";
    end;
    ways[w].ctx.owner := reads[w].data.owner;
    ways[w].ctx.gen := reads[w].data.gen;
    ways[w].ctx.stale := reads[w].data.stale;
    ways[w].ctx.old := reads[w].data.old;
    f := reads[w].data.owner;
    if !reads[w].data.stale & ghost_present[f] & ghost_rec[f] = reads[w].rec then
      ways[w].ctx.drop_flow := ghost_drop_flow[f];
      ways[w].ctx.range_valid := ghost_range_valid[f];
    else
      ways[w].ctx.drop_flow := false;
      ways[w].ctx.range_valid := false;
    end;
    ways[w].state := WAY_VALID;
    ways[w].dirty := false;
    ways[w].inflight := 0;
    ways[w].last_valid := false;
    undefine reads[w];
    reads[w].state := ACCESS_IDLE;
    replay(w);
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
        if ways[w].state = WAY_WAIT_WRITE & ways[w].rec = r then
          if ways[w].fresh then
            install_fresh(w);
            replay(w);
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

-- Aging sweep of the context cache
ruleset w: way_t do
  rule "age out"
    ways[w].state = WAY_VALID & ways[w].inflight = 0
    & (!ways[w].dirty | writeback_free())
  ==>
  begin
    evict(w);
  end;
end;

-- Table sweep: frees the index entry of a timed-out record in DRAM
ruleset r: record_t do
  rule "sweep read"
    sweep.state = ACCESS_IDLE & index[r].valid & way_of(r) = WAYS
    & !writeback_pending(r)
  ==>
  begin
    sweep.state := ACCESS_ISSUED;
    sweep.rec := r;
    sweep.void := false;
  end;
end;

rule "sweep dram read"
  sweep.state = ACCESS_ISSUED
==>
begin
  sweep.data := dram[sweep.rec];
  sweep.state := ACCESS_DONE;
end;

rule "sweep return"
  sweep.state = ACCESS_DONE
==>
var f: flow_t;
begin
  if !sweep.void & sweep.data.old then
    f := sweep.data.owner;
    if ghost_present[f] & ghost_rec[f] = sweep.rec & !ghost_expired[f] then
      error "table sweep freed the record of a live flow";
    end;
    index[sweep.rec].valid := false;
    undefine index[sweep.rec].fingerprint;
    for g: flow_t do
      if ghost_present[g] & ghost_rec[g] = sweep.rec then
        forget_flow(g);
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

-- Completion: verdict 0 pass, 1 drop, 2 drop-flow, 3 class or MAC-error drop
ruleset p: packet_t; verdict: 0..3 do
  rule "completion"
    packets[p].state = PKT_SCANNED
  ==>
  var w: 0..WAYS; f: flow_t; drop: boolean; ghost_drop: boolean;
  begin
    w := way_of(packets[p].rec);
    check_cached(p, w);
    f := packets[p].flow;
    drop := verdict != 0;
    packets[p].flag_drop := false;
    if ways[w].ctx.gen = packets[p].gen then
      assert ways[w].ctx.drop_flow = ghost_drop_flow[f] "completion read a stale drop-flow flag";
      assert ways[w].ctx.range_valid = ghost_range_valid[f] "completion read a stale dropped range";
      ghost_drop := ghost_drop_flow[f]
                    | (ghost_range_valid[f] & packets[p].overlap);
      if ways[w].ctx.drop_flow then
        drop := true;
        packets[p].flag_drop := true;
      end;
      if ways[w].ctx.range_valid then
        if packets[p].overlap then drop := true; end;
      end;
      if ghost_drop & !drop then error "completion passed a packet that must be dropped"; end;
      if verdict = 2 then
        ways[w].ctx.drop_flow := true;
        ghost_drop_flow[f] := true;
        packets[p].flag_drop := true;
      end;
      if drop & verdict != 3 then
        ways[w].ctx.range_valid := true;
        ghost_range_valid[f] := true;
      end;
      assert !ways[w].ctx.stale "completion read an old context";
      touch(w);
    end;
    packets[p].drop := drop;
    packets[p].state := PKT_COMPLETED;
    for q: packet_t do
      ghost_uncompleted_before[q][p] := false;
      if ghost_before[q][p] & packets[p].flag_drop & packets[q].state != PKT_QUEUED
         & packets[q].state != PKT_JOINED then
        packets[q].must_drop := true;
      end;
    end;
  end;
end;

-- Release scheduler: verdict in and predecessor gone
ruleset p: packet_t do
  rule "release"
    packets[p].state = PKT_COMPLETED & !packets[p].pred_valid
  ==>
  begin
    if packets[p].inherit then packets[p].drop := true; packets[p].flag_drop := true; end;
    if packets[p].must_drop & !packets[p].drop then
      error "packet after a drop-flow verdict was passed";
    end;
    if exists q: packet_t do ghost_before[p][q] end then
      error "packet released ahead of an earlier packet of its flow";
    end;
    if packets[p].succ_valid & packets[p].flag_drop then
      packets[packets[p].succ].inherit := true;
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

invariant "a cached record has its index entry"
  forall w: way_t do
    ways[w].state != WAY_INVALID -> index[ways[w].rec].valid
  end;

invariant "a valid entry has its owner's fingerprint in the index"
  forall w: way_t do
    ways[w].state = WAY_VALID
      -> index[ways[w].rec].fingerprint = fingerprint(ways[w].ctx.owner)
  end;

invariant "an idle entry has no last packet"
  forall w: way_t do
    (ways[w].state = WAY_VALID & ways[w].inflight = 0) -> !ways[w].last_valid
  end;

-- Every lookup, including the ones that join a miss, finishes
liveness "lookup queue drains"
  queue_count = 0 & forall w: way_t do ways[w].joined_count = 0 end;

liveness "all packets leave"
  forall p: packet_t do packets[p].state = PKT_FREE end;
