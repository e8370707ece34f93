-- Flow tracker context pipeline, cycle by cycle

-- Two flows own records 0 and 1, which share one cache way, so a miss on one
-- evicts the other. The TCP and carry arrays are 1R1W RAMs read in the R
-- stage; tags, the miss table and the ownership fields are flops that only
-- the M stages read and write.
const
  PACKETS: 2;
  VALUES: 2;

type
  flow_t: 0..1;
  packet_t: 0..PACKETS-1;
  count_t: 0..PACKETS;
  value_t: 0..VALUES-1;

  lookup_op_t: enum { LOOKUP_NONE, LOOKUP, FILL, AGE };
  side_op_t: enum { SIDE_NONE, CARRY_READ, CARRY_WRITE, COMPLETION, RELEASE };

  lookup_stage_t: record
    op: lookup_op_t;
    packet: packet_t;
    replay: boolean;
    tcp: value_t;
    carry: value_t;
  end;

  side_stage_t: record
    op: side_op_t;
    packet: packet_t;
    drop_flow_verdict: boolean;
    carry: value_t;
  end;

  data_t: record
    seq: value_t;
    carry: value_t;
    drop_flow: boolean;
  end;

  miss_state_t: enum { MISS_IDLE, MISS_WAIT_WRITE, MISS_READ, MISS_FILLED,
                       MISS_FILLING, MISS_REPLAY };
  access_state_t: enum { ACCESS_IDLE, ACCESS_ISSUED, ACCESS_DONE };

  packet_state_t: enum { PKT_FREE, PKT_QUEUED, PKT_IN_PIPE, PKT_JOINED,
                         PKT_LOOKED_UP, PKT_CARRY_READ, PKT_CARRY_WRITE,
                         PKT_COMPLETION, PKT_COMPLETED, PKT_RELEASE };

  packet_entry_t: record
    state: packet_state_t;
    flow: flow_t;
    busy: boolean;
  end;

var
  -- way flops
  way_valid: boolean;
  way_rec: flow_t;
  inflight: count_t;
  drop_flow: boolean;

  -- 1R1W arrays, one entry each for the one way
  tcp_ram: value_t;
  carry_ram: value_t;

  -- miss table (one entry) and its joined lookups in order
  miss_state: miss_state_t;
  miss_rec: flow_t;
  miss_data: data_t;
  joined: array [packet_t] of packet_t;
  joined_count: count_t;

  writeback_state: access_state_t;
  writeback_rec: flow_t;
  writeback_data: data_t;
  read_state: access_state_t;
  read_rec: flow_t;
  read_data: data_t;
  dram: array [flow_t] of data_t;

  lookup_r: lookup_stage_t;
  lookup_m: lookup_stage_t;
  side_r: side_stage_t;
  side_m: side_stage_t;

  -- lookup inputs: packets in arrival order
  queue: array [packet_t] of packet_t;
  queue_count: count_t;
  packets: array [packet_t] of packet_entry_t;

  -- specification state
  ghost_seq: array [flow_t] of value_t;
  ghost_carry: array [flow_t] of value_t;
  ghost_drop_flow: array [flow_t] of boolean;
  ghost_before: array [packet_t] of array [packet_t] of boolean;

function next_value(v: value_t): value_t;
begin
  if v = VALUES-1 then return 0; else return v + 1; end;
end;

-- Earlier packets of the same flow that have not reached a given state
function waits_for_lookup(p: packet_t): boolean;
begin
  return exists q: packet_t do
    ghost_before[p][q]
    & (packets[q].state = PKT_QUEUED | packets[q].state = PKT_IN_PIPE
       | packets[q].state = PKT_JOINED)
  end;
end;

function waits_for_completion(p: packet_t): boolean;
begin
  return exists q: packet_t do
    ghost_before[p][q]
    & packets[q].state != PKT_COMPLETED & packets[q].state != PKT_RELEASE
  end;
end;

function waits_for_release(p: packet_t): boolean;
begin
  return exists q: packet_t do ghost_before[p][q] end;
end;

procedure push_front(p: packet_t);
begin
  for i: packet_t do
    if PACKETS-1-i < queue_count then
      queue[PACKETS-i] := queue[PACKETS-1-i];
    end;
  end;
  queue[0] := p;
  queue_count := queue_count + 1;
  packets[p].state := PKT_QUEUED;
end;

procedure pop_front();
begin
  for i: packet_t do
    if i + 1 < queue_count then queue[i] := queue[i+1]; end;
  end;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
end;

procedure join(p: packet_t);
begin
  joined[joined_count] := p;
  joined_count := joined_count + 1;
  packets[p].state := PKT_JOINED;
end;

procedure pop_joined();
begin
  for i: packet_t do
    if i + 1 < joined_count then joined[i] := joined[i+1]; end;
  end;
  joined_count := joined_count - 1;
  undefine joined[joined_count];
end;

procedure start_miss(r: flow_t);
begin
  miss_rec := r;
  if writeback_state != ACCESS_IDLE & writeback_rec = r then
    miss_state := MISS_WAIT_WRITE;
  else
    miss_state := MISS_READ;
    read_state := ACCESS_ISSUED;
    read_rec := r;
  end;
end;

-- A stalled lookup in M goes back to the front of the input, and the op in
-- R behind it is flushed ahead of it, so the input keeps arrival order.
procedure flush_lookup_r();
begin
  if lookup_r.op = LOOKUP then push_front(lookup_r.packet); end;
  if lookup_r.op = FILL then miss_state := MISS_FILLED; end;
  undefine lookup_r;
  lookup_r.op := LOOKUP_NONE;
end;

startstate
begin
  way_valid := false;
  undefine way_rec;
  inflight := 0;
  drop_flow := false;
  undefine tcp_ram;
  undefine carry_ram;
  miss_state := MISS_IDLE;
  undefine miss_rec;
  undefine miss_data;
  undefine joined;
  joined_count := 0;
  writeback_state := ACCESS_IDLE;
  undefine writeback_rec;
  undefine writeback_data;
  read_state := ACCESS_IDLE;
  undefine read_rec;
  undefine read_data;
  for f: flow_t do
    dram[f].seq := 0;
    dram[f].carry := 0;
    dram[f].drop_flow := false;
    ghost_seq[f] := 0;
    ghost_carry[f] := 0;
    ghost_drop_flow[f] := false;
  end;
  undefine lookup_r;
  lookup_r.op := LOOKUP_NONE;
  undefine lookup_m;
  lookup_m.op := LOOKUP_NONE;
  undefine side_r;
  side_r.op := SIDE_NONE;
  undefine side_m;
  side_m.op := SIDE_NONE;
  undefine queue;
  queue_count := 0;
  for p: packet_t do
    undefine packets[p];
    packets[p].state := PKT_FREE;
    for q: packet_t do ghost_before[p][q] := false; end;
  end;
end;

ruleset p: packet_t; f: flow_t do
  rule "arrive"
    packets[p].state = PKT_FREE
  ==>
  begin
    packets[p].flow := f;
    packets[p].busy := false;
    queue[queue_count] := p;
    queue_count := queue_count + 1;
    packets[p].state := PKT_QUEUED;
    for q: packet_t do
      ghost_before[p][q] := q != p & packets[q].state != PKT_FREE
                            & packets[q].flow = f;
    end;
  end;
end;

-- DRAM: reads and writes take effect and answer in any order
rule "dram read"
  read_state = ACCESS_ISSUED
==>
begin
  read_data := dram[read_rec];
  read_state := ACCESS_DONE;
end;

rule "read data"
  read_state = ACCESS_DONE
==>
begin
  if miss_state != MISS_READ | miss_rec != read_rec then
    error "read data for no miss";
  end;
  miss_data := read_data;
  miss_state := MISS_FILLED;
  read_state := ACCESS_IDLE;
  undefine read_rec;
  undefine read_data;
end;

rule "dram write"
  writeback_state = ACCESS_ISSUED
==>
begin
  dram[writeback_rec] := writeback_data;
  writeback_state := ACCESS_DONE;
end;

rule "write response"
  writeback_state = ACCESS_DONE
==>
begin
  if miss_state = MISS_WAIT_WRITE & miss_rec = writeback_rec then
    miss_state := MISS_READ;
    read_state := ACCESS_ISSUED;
    read_rec := writeback_rec;
  end;
  writeback_state := ACCESS_IDLE;
  undefine writeback_rec;
  undefine writeback_data;
end;

-- One clock. lookup_choice: 0 none, 1 next lookup input, 2 aging probe.
-- side_choice picks the packet whose next side request enters R (PACKETS for
-- none), and verdict says whether its completion is a drop-flow verdict.
ruleset lookup_choice: 0..2; side_choice: 0..PACKETS; verdict: boolean do
  rule "clock"
    (side_choice < PACKETS -> (packets[side_choice].state != PKT_FREE
                               & !packets[side_choice].busy))
    & (verdict -> side_choice < PACKETS)
  ==>
  var p: packet_t; f: flow_t; stalled: boolean;
      lookup_wrote_tcp: boolean; lookup_wrote_carry: boolean;
      new_tcp: value_t; new_carry: value_t;
      side_wrote_carry: boolean; side_new_carry: value_t;
      side_ok: boolean;
  begin
    stalled := false;
    lookup_wrote_tcp := false;
    lookup_wrote_carry := false;
    side_wrote_carry := false;

    -- lookup port, M stage
    switch lookup_m.op
    case LOOKUP:
      p := lookup_m.packet;
      f := packets[p].flow;
      if miss_state != MISS_IDLE & miss_rec = f & !lookup_m.replay then
        join(p);
      elsif way_valid & way_rec = f then
        if waits_for_lookup(p) then error "lookup overtook an earlier lookup of its flow"; end;
        if lookup_m.tcp != ghost_seq[f] then error "lookup read a stale expected sequence"; end;
        new_tcp := next_value(lookup_m.tcp);
        ghost_seq[f] := new_tcp;
        tcp_ram := new_tcp;
        lookup_wrote_tcp := true;
        inflight := inflight + 1;
        packets[p].state := PKT_LOOKED_UP;
      elsif miss_state != MISS_IDLE then
        stalled := true;
      elsif way_valid & inflight > 0 then
        stalled := true;
      elsif way_valid & writeback_state != ACCESS_IDLE then
        stalled := true;
      else
        if way_valid then
          writeback_state := ACCESS_ISSUED;
          writeback_rec := way_rec;
          writeback_data.seq := lookup_m.tcp;
          writeback_data.carry := lookup_m.carry;
          writeback_data.drop_flow := drop_flow;
          way_valid := false;
          undefine way_rec;
          drop_flow := false;
        end;
        start_miss(f);
        join(p);
      end;
      if stalled then
        flush_lookup_r();
        push_front(p);
      end;
    case FILL:
      way_valid := true;
      way_rec := miss_rec;
      inflight := 0;
      drop_flow := miss_data.drop_flow;
      tcp_ram := miss_data.seq;
      carry_ram := miss_data.carry;
      lookup_wrote_tcp := true;
      lookup_wrote_carry := true;
      new_tcp := miss_data.seq;
      new_carry := miss_data.carry;
      undefine miss_data;
      miss_state := MISS_REPLAY;
    case AGE:
      if way_valid & inflight = 0 & miss_state = MISS_IDLE
         & writeback_state = ACCESS_IDLE then
        writeback_state := ACCESS_ISSUED;
        writeback_rec := way_rec;
        writeback_data.seq := lookup_m.tcp;
        writeback_data.carry := lookup_m.carry;
        writeback_data.drop_flow := drop_flow;
        way_valid := false;
        undefine way_rec;
        drop_flow := false;
      end;
    else
    end;
    undefine lookup_m;
    lookup_m.op := LOOKUP_NONE;

    -- side port, M stage; it sees the lookup port's flop updates of this cycle
    switch side_m.op
    case CARRY_READ:
      p := side_m.packet;
      f := packets[p].flow;
      if !way_valid | way_rec != f then error "carry read for a record that is not cached"; end;
      if side_m.carry != ghost_carry[f] then error "carry read is stale"; end;
      packets[p].state := PKT_CARRY_WRITE;
    case CARRY_WRITE:
      p := side_m.packet;
      f := packets[p].flow;
      if !way_valid | way_rec != f then error "carry write for a record that is not cached"; end;
      side_new_carry := next_value(ghost_carry[f]);
      ghost_carry[f] := side_new_carry;
      carry_ram := side_new_carry;
      side_wrote_carry := true;
      packets[p].state := PKT_COMPLETION;
    case COMPLETION:
      p := side_m.packet;
      f := packets[p].flow;
      if !way_valid | way_rec != f then error "completion for a record that is not cached"; end;
      if drop_flow != ghost_drop_flow[f] then error "completion read a stale drop-flow flag"; end;
      if side_m.drop_flow_verdict then
        drop_flow := true;
        ghost_drop_flow[f] := true;
      end;
      packets[p].state := PKT_COMPLETED;
    case RELEASE:
      p := side_m.packet;
      f := packets[p].flow;
      if !way_valid | way_rec != f then error "release notice for a record that is not cached"; end;
      if inflight = 0 then error "in-flight count underflow"; end;
      inflight := inflight - 1;
      for q: packet_t do ghost_before[q][p] := false; end;
      undefine packets[p];
      packets[p].state := PKT_FREE;
    else
    end;
    if side_m.op != SIDE_NONE & side_m.op != RELEASE then
      packets[side_m.packet].busy := false;
    end;
    undefine side_m;
    side_m.op := SIDE_NONE;

    -- R to M with same-index forwarding of this cycle's RAM writes
    if !stalled then
      lookup_m := lookup_r;
      if lookup_m.op != LOOKUP_NONE then
        if lookup_wrote_tcp then lookup_m.tcp := new_tcp; end;
        if lookup_wrote_carry then lookup_m.carry := new_carry; end;
        if side_wrote_carry then lookup_m.carry := side_new_carry; end;
      end;
    end;
    side_m := side_r;
    if side_m.op = CARRY_READ then
      if lookup_wrote_carry then side_m.carry := new_carry; end;
      if side_wrote_carry then side_m.carry := side_new_carry; end;
    end;

    -- lookup port, R stage: fill first, then joined lookups in order, then
    -- new lookups and aging
    undefine lookup_r;
    lookup_r.op := LOOKUP_NONE;
    if !stalled then
      if miss_state = MISS_FILLED then
        lookup_r.op := FILL;
        miss_state := MISS_FILLING;
      elsif miss_state = MISS_REPLAY & joined_count > 0 then
        lookup_r.op := LOOKUP;
        lookup_r.replay := true;
        lookup_r.packet := joined[0];
        packets[joined[0]].state := PKT_IN_PIPE;
        pop_joined();
      elsif lookup_choice = 1 & queue_count > 0 then
        lookup_r.op := LOOKUP;
        lookup_r.replay := false;
        lookup_r.packet := queue[0];
        packets[queue[0]].state := PKT_IN_PIPE;
        pop_front();
      elsif lookup_choice = 2 then
        lookup_r.op := AGE;
      end;
      if lookup_r.op = LOOKUP | lookup_r.op = AGE then
        if !isundefined(tcp_ram) then lookup_r.tcp := tcp_ram; end;
        if !isundefined(carry_ram) then lookup_r.carry := carry_ram; end;
      end;
    end;
    -- The miss entry stays open until its last replay has left M, so a
    -- lookup that entered R behind the fill joins instead of overtaking.
    if miss_state = MISS_REPLAY & joined_count = 0
       & !(lookup_r.op = LOOKUP & lookup_r.replay)
       & !(lookup_m.op = LOOKUP & lookup_m.replay) then
      miss_state := MISS_IDLE;
      undefine miss_rec;
    end;

    -- side port, R stage: the next step of one packet. A packet starts its
    -- scan only after the earlier packets of its flow have completed, and
    -- its release notice comes after theirs.
    undefine side_r;
    side_r.op := SIDE_NONE;
    if side_choice < PACKETS then
      p := side_choice;
      side_ok := true;
      switch packets[p].state
      case PKT_LOOKED_UP:
        if waits_for_completion(p) then side_ok := false;
        else
          side_r.op := CARRY_READ;
          side_r.carry := carry_ram;
          packets[p].state := PKT_CARRY_READ;
        end;
      case PKT_CARRY_WRITE:
        side_r.op := CARRY_WRITE;
      case PKT_COMPLETION:
        side_r.op := COMPLETION;
        side_r.drop_flow_verdict := verdict;
      case PKT_COMPLETED:
        if waits_for_release(p) then side_ok := false;
        else
          side_r.op := RELEASE;
          packets[p].state := PKT_RELEASE;
        end;
      else
        side_ok := false;
      end;
      if side_ok then
        side_r.packet := p;
        packets[p].busy := true;
      end;
    end;
  end;
end;

function in_flight(p: packet_t): boolean;
begin
  return packets[p].state = PKT_LOOKED_UP | packets[p].state = PKT_CARRY_READ
       | packets[p].state = PKT_CARRY_WRITE | packets[p].state = PKT_COMPLETION
       | packets[p].state = PKT_COMPLETED | packets[p].state = PKT_RELEASE;
end;

function inflight_count(): count_t;
var n: count_t;
begin
  n := 0;
  for p: packet_t do
    if in_flight(p) then n := n + 1; end;
  end;
  return n;
end;

invariant "in-flight count matches the packets in flight"
  inflight_count() = (way_valid ? inflight : 0);

invariant "packets in flight keep their record cached"
  forall p: packet_t do
    in_flight(p) -> (way_valid & way_rec = packets[p].flow)
  end;

liveness "all packets leave"
  forall p: packet_t do packets[p].state = PKT_FREE end;
