-- Context store slice pipeline

const
  PORTS: 3;
  CONNS: 3;
  LINES: 2;
  SEGMENTS: 2;
  BANKS: 2;
  DEPTH: 2;
  REQUESTS: 3;
  FILL_LATENCY: 2;
  HOLD_MAX: 2;
  QUEUE: 4;
  WAIT_BOUND: 15;
  DIRECT_PORT: 2;
  PASS_PORT: 0;

type
  port_t: 0..PORTS-1;
  port_count_t: 0..PORTS;
  conn_t: 0..CONNS-1;
  line_t: 0..LINES-1;
  line_count_t: 0..LINES;
  seg_t: 0..SEGMENTS-1;
  bank_t: 0..BANKS-1;
  depth_t: 0..DEPTH-1;
  depth_count_t: 0..DEPTH;
  waiter_t: 0..PORTS*DEPTH-1;
  waiter_count_t: 0..PORTS*DEPTH;
  queue_t: 0..QUEUE-1;
  queue_count_t: 0..QUEUE;
  mask_t: 0..3;
  segments_t: array [seg_t] of boolean;

  request_t: record
    conn: conn_t;
    admitted: boolean;
    line: line_t;
    age: 0..WAIT_BOUND;
  end;

  -- A released lock stays parked until its data is written to the line.
  port_state_t: record
    requests: array [depth_t] of request_t;
    count: depth_count_t;
    holding: boolean;
    line: line_t;
    held: 0..HOLD_MAX;
    parked: boolean;
    parked_line: line_t;
    parked_mask: mask_t;
  end;

  -- The data flags say whether a copy holds the latest released value.
  -- A parked release waits for the write stage, which writes the dirty copy
  -- of its segments and leaves the segments that a direct release takes in
  -- the same cycle for the next one.
  line_state_t: record
    tag: conn_t;
    valid: boolean;
    locked: boolean;
    waiters: array [waiter_t] of port_t;
    waiter_count: waiter_count_t;
    dirty: segments_t;
    data: segments_t;
  end;

  operation_t: enum { WRITE_BACK, FILL };
  bank_entry_t: record
    operation: operation_t;
    conn: conn_t;
    line: line_t;
    dirty: segments_t;
    data: segments_t;
  end;

  fill_t: record
    line: line_t;
    data: segments_t;
    remaining: 1..FILL_LATENCY;
  end;

var
  phase: port_count_t;
  issued: 0..REQUESTS;
  port: array [port_t] of port_state_t;
  release: array [port_t] of mask_t;
  arrival: array [port_t] of conn_t;
  line: array [line_t] of line_state_t;
  recent: line_t;
  pointer: port_t;
  bank_queue: array [bank_t] of array [queue_t] of bank_entry_t;
  bank_count: array [bank_t] of queue_count_t;
  fills: array [bank_t] of array [queue_t] of fill_t;
  sram: array [conn_t] of segments_t;
  stage_valid: boolean;
  stage_port: port_t;
  stage_rest: segments_t;
  stalled: boolean;

  -- checker only
  holder: array [conn_t] of port_count_t;
  admitted_order: array [conn_t] of array [waiter_t] of port_t;
  admitted_count: array [conn_t] of waiter_count_t;


-- Helpers

-- Each port's view: ports 0 and 1 see one segment each, and the direct
-- port sees both.
function in_view(p: port_t; s: seg_t): boolean;
begin
  return p = DIRECT_PORT | p = s;
end;

function bank_of(c: conn_t): bank_t;
begin
  return c % BANKS;
end;

function has_bit(mask: mask_t; s: seg_t): boolean;
var rest: mask_t;
begin
  rest := mask;
  for i: seg_t do
    if i < s then rest := rest / 2; end;
  end;
  return rest % 2 = 1;
end;

function line_of(c: conn_t): line_count_t;
begin
  for l: line_t do
    if !isundefined(line[l].tag) then
      if line[l].tag = c then return l; end;
    end;
  end;
  return LINES;
end;

function first_unadmitted(p: port_t): depth_count_t;
begin
  for d: depth_t do
    if d < port[p].count then
      if !port[p].requests[d].admitted then return d; end;
    end;
  end;
  return DEPTH;
end;

function free_line(l: line_t): boolean;
begin
  return !line[l].locked & line[l].waiter_count = 0 &
         (isundefined(line[l].tag) | line[l].valid);
end;

procedure push_bank(b: bank_t; entry: bank_entry_t);
begin
  assert bank_count[b] < QUEUE "bank queue overflow";
  bank_queue[b][bank_count[b]] := entry;
  bank_count[b] := bank_count[b] + 1;
end;

procedure pop_waiter(l: line_t);
begin
  for w: waiter_t do
    if w + 1 < line[l].waiter_count then line[l].waiters[w] := line[l].waiters[w + 1]; end;
  end;
  undefine line[l].waiters[line[l].waiter_count - 1];
  line[l].waiter_count := line[l].waiter_count - 1;
end;

procedure pop_request(p: port_t; first: depth_t);
begin
  for d: depth_t do
    if d >= first & d + 1 < port[p].count then
      port[p].requests[d] := port[p].requests[d + 1];
    end;
  end;
  undefine port[p].requests[port[p].count - 1];
  port[p].count := port[p].count - 1;
end;


-- Cycle stages

procedure grant(p: port_t; d: depth_t);
var l: line_t; c: conn_t;
begin
  l := port[p].requests[d].line;
  c := line[l].tag;

  assert c = port[p].requests[d].conn "grant for the wrong connection";
  assert d = 0 | p = PASS_PORT "grant out of request order";
  assert forall e: depth_t do e < d -> port[p].requests[e].conn != c endforall
         "grant passes an older request of its own connection";
  assert holder[c] = PORTS "two holders of one connection";
  assert admitted_count[c] > 0 & admitted_order[c][0] = p "grant out of admission order";
  assert forall s: seg_t do in_view(p, s) -> line[l].data[s] endforall "grant sees stale data";
  assert forall s: seg_t do line[l].data[s] endforall "stale segment outside the view";

  holder[c] := p;
  for w: waiter_t do
    if w + 1 < admitted_count[c] then
      admitted_order[c][w] := admitted_order[c][w + 1];
    end;
  end;
  undefine admitted_order[c][admitted_count[c] - 1];
  admitted_count[c] := admitted_count[c] - 1;

  line[l].locked := true;
  pop_waiter(l);
  recent := l;
  pop_request(p, d);
  port[p].holding := true;
  port[p].line := l;
  port[p].held := 1;
end;

-- Park a release. Until it drains, only the parked copy holds the new
-- segments, and the line stays locked.
procedure park_release(p: port_t; mask: mask_t);
var l: line_t; c: conn_t;
begin
  l := port[p].line;
  c := line[l].tag;
  for s: seg_t do
    if has_bit(mask, s) then
      line[l].data[s] := false;
      sram[c][s] := false;
      for b: bank_t do
        for q: queue_t do
          if q < bank_count[b] then
            if bank_queue[b][q].conn = c & bank_queue[b][q].operation = WRITE_BACK then
              bank_queue[b][q].data[s] := false;
            end;
          end;
        end;
      end;
    end;
  end;
  port[p].holding := false;
  undefine port[p].line;
  undefine port[p].held;
  port[p].parked := true;
  port[p].parked_line := l;
  port[p].parked_mask := mask;
end;

-- Unlock a line whose release is all in the line RAM
procedure unlock(l: line_t);
begin
  assert line[l].locked "unlock of an unlocked line";
  line[l].locked := false;
  holder[line[l].tag] := PORTS;
end;

-- A direct release writes its segments in its own cycle and unlocks the line
procedure direct_release(mask: mask_t);
var l: line_t;
begin
  l := port[DIRECT_PORT].line;
  for s: seg_t do
    if has_bit(mask, s) then
      line[l].data[s] := true;
      line[l].dirty[s] := true;
    end;
  end;
  unlock(l);
  port[DIRECT_PORT].holding := false;
  undefine port[DIRECT_PORT].line;
  undefine port[DIRECT_PORT].held;
end;

-- The write stage writes the segments of its parked release that no direct
-- release takes this cycle, and finishes when none is left
procedure write_stage(blocked: mask_t);
var p: port_t; l: line_t;
begin
  if stage_valid then
    p := stage_port;
    l := port[p].parked_line;
    assert port[p].parked "write stage without a parked release";
    for s: seg_t do
      if stage_rest[s] & !has_bit(blocked, s) then
        line[l].data[s] := true;
        line[l].dirty[s] := true;
        stage_rest[s] := false;
      end;
    end;
    if forall s: seg_t do !stage_rest[s] endforall then
      unlock(l);
      port[p].parked := false;
      undefine port[p].parked_line;
      undefine port[p].parked_mask;
      stage_valid := false;
      undefine stage_port;
      undefine stage_rest;
    end;
  end;
  stalled := stage_valid;
end;

-- Take a parked release into the write stage for the next cycle
procedure start_drain(p: port_t);
begin
  assert !stage_valid "drain started over a busy write stage";
  stage_valid := true;
  stage_port := p;
  for s: seg_t do stage_rest[s] := has_bit(port[p].parked_mask, s); end;
end;

-- The write stage frees up this cycle
function stage_frees(blocked: mask_t): boolean;
begin
  if !stage_valid then return true; end;
  return forall s: seg_t do !(stage_rest[s] & has_bit(blocked, s)) endforall;
end;

function direct_mask(): mask_t;
begin
  if isundefined(release[DIRECT_PORT]) then return 0; end;
  return release[DIRECT_PORT];
end;

procedure run_banks();
var entry: bank_entry_t; slot: queue_count_t;
begin
  for b: bank_t do
    -- Retire fills whose latency has run out
    for q: queue_t do
      if !isundefined(fills[b][q].line) then
        if fills[b][q].remaining = 1 then
          line[fills[b][q].line].data := fills[b][q].data;
          line[fills[b][q].line].valid := true;
          undefine fills[b][q];
        else
          fills[b][q].remaining := fills[b][q].remaining - 1;
        end;
      end;
    end;

    -- Access the bank for the oldest queued operation
    if bank_count[b] > 0 then
      entry := bank_queue[b][0];
      for q: queue_t do
        if q + 1 < bank_count[b] then bank_queue[b][q] := bank_queue[b][q + 1]; end;
      end;
      undefine bank_queue[b][bank_count[b] - 1];
      bank_count[b] := bank_count[b] - 1;
      if entry.operation = WRITE_BACK then
        for s: seg_t do
          if entry.dirty[s] then sram[entry.conn][s] := entry.data[s]; end;
        end;
      else
        slot := QUEUE;
        for q: queue_t do
          if slot = QUEUE & isundefined(fills[b][q].line) then slot := q; end;
        end;
        assert slot < QUEUE "fill pipeline overflow";
        fills[b][slot].line := entry.line;
        fills[b][slot].data := sram[entry.conn];
        fills[b][slot].remaining := FILL_LATENCY;
      end;
    end;
  end;
end;

-- Admit one request. A miss takes an empty line, else the least recently
-- used line that is unlocked and has no waiters. With none, admission stalls.
procedure admit(p: port_t);
var d: depth_t; c: conn_t; l: line_count_t; victim: line_count_t; entry: bank_entry_t;
begin
  d := first_unadmitted(p);
  c := port[p].requests[d].conn;
  l := line_of(c);

  if l = LINES then
    victim := LINES;
    for v: line_t do
      if victim = LINES & isundefined(line[v].tag) then victim := v; end;
    end;
    if victim = LINES then
      for v: line_t do
        if free_line(v) & (victim = LINES | v != recent) then victim := v; end;
      end;
    end;
    if victim = LINES then
      pointer := p;
      return;
    end;

    if !isundefined(line[victim].tag) then
      if exists s: seg_t do line[victim].dirty[s] endexists then
        undefine entry;
        entry.operation := WRITE_BACK;
        entry.conn := line[victim].tag;
        entry.dirty := line[victim].dirty;
        entry.data := line[victim].data;
        push_bank(bank_of(line[victim].tag), entry);
      end;
    end;

    undefine entry;
    entry.operation := FILL;
    entry.conn := c;
    entry.line := victim;
    push_bank(bank_of(c), entry);

    line[victim].tag := c;
    line[victim].valid := false;
    for s: seg_t do
      line[victim].dirty[s] := false;
      line[victim].data[s] := false;
    end;
    recent := victim;
    l := victim;
  end;

  line[l].waiters[line[l].waiter_count] := p;
  line[l].waiter_count := line[l].waiter_count + 1;
  port[p].requests[d].admitted := true;
  port[p].requests[d].line := l;
  admitted_order[c][admitted_count[c]] := p;
  admitted_count[c] := admitted_count[c] + 1;
  pointer := (p + 1) % PORTS;
end;

-- A port grants its oldest request, and the passing port may grant a younger one whose line
-- is ready while an older one waits. The line's waiter queue keeps the order per connection.
function grantable(p: port_t; d: depth_t): boolean;
var l: line_t;
begin
  if port[p].holding | port[p].parked | d >= port[p].count then return false; end;
  if d > 0 & p != PASS_PORT then return false; end;
  if p = DIRECT_PORT & stalled then return false; end;
  if !port[p].requests[d].admitted then return false; end;
  l := port[p].requests[d].line;
  return line[l].valid & !line[l].locked & line[l].waiters[0] = p &
         forall e: depth_t do e < d -> port[p].requests[e].conn != port[p].requests[d].conn endforall;
end;

function any_grantable(p: port_t): boolean;
begin
  return exists d: depth_t do grantable(p, d) endexists;
end;

function candidate(): port_count_t;
var p: port_t;
begin
  for i: port_t do
    p := (pointer + i) % PORTS;
    if first_unadmitted(p) < DEPTH then return p; end;
  end;
  return PORTS;
end;


-- Start

startstate
begin
  phase := 0;
  issued := 0;
  for p: port_t do
    undefine port[p].requests;
    port[p].count := 0;
    port[p].holding := false;
    undefine port[p].line;
    undefine port[p].held;
    port[p].parked := false;
    undefine port[p].parked_line;
    undefine port[p].parked_mask;
  end;
  undefine release;
  undefine arrival;
  for l: line_t do
    undefine line[l].tag;
    line[l].valid := false;
    line[l].locked := false;
    undefine line[l].waiters;
    line[l].waiter_count := 0;
    undefine line[l].dirty;
    undefine line[l].data;
  end;
  recent := 0;
  pointer := 0;
  undefine bank_queue;
  undefine fills;
  for b: bank_t do bank_count[b] := 0; end;
  stage_valid := false;
  undefine stage_port;
  undefine stage_rest;
  stalled := false;
  for c: conn_t do
    for s: seg_t do sram[c][s] := true; end;
    holder[c] := PORTS;
    admitted_count[c] := 0;
  end;
  undefine admitted_order;
end;


-- Client inputs, one port at a time

ruleset choice: 0..CONNS; mask: 0..4 do
  rule "client acts"
    phase < PORTS &
    (choice < CONNS -> port[phase].count < DEPTH & issued < REQUESTS) &
    (mask < 4 -> port[phase].holding &
                  forall s: seg_t do has_bit(mask, s) -> in_view(phase, s) endforall) &
    (mask = 4 & port[phase].holding -> port[phase].held < HOLD_MAX)
  ==>
  begin
    if choice < CONNS then
      arrival[phase] := choice;
      issued := issued + 1;
    end;
    if mask < 4 then release[phase] := mask; end;
    phase := phase + 1;
  end;
end;


-- One clock cycle. When the write stage frees up, any parked release that
-- is not in it may be taken next.

ruleset drained: port_count_t; pick: depth_t do
rule "clock"
  phase = PORTS &
  (grantable(PASS_PORT, pick) | (pick = 0 & !any_grantable(PASS_PORT))) &
  (drained < PORTS -> port[drained].parked & stage_frees(direct_mask()) &
                      !(stage_valid & stage_port = drained)) &
  (drained = PORTS -> !stage_frees(direct_mask()) |
                      forall p: port_t do !port[p].parked | (stage_valid & stage_port = p) endforall)
==>
var granted: array [port_t] of boolean; chosen: port_count_t;
begin
  -- Decide grants and admission from the state at the start of the cycle. The passing port
  -- grants any one of its ready requests.
  for p: port_t do granted[p] := p = PASS_PORT ? grantable(p, pick) : grantable(p, 0); end;
  chosen := candidate();

  run_banks();
  if chosen < PORTS then admit(chosen); end;
  write_stage(direct_mask());
  if drained < PORTS then start_drain(drained); end;

  for p: port_t do
    if !isundefined(release[p]) then
      if p = DIRECT_PORT then
        direct_release(release[p]);
      else
        park_release(p, release[p]);
      end;
    elsif port[p].holding then
      port[p].held := port[p].held + 1;
    end;
  end;

  for p: port_t do
    if granted[p] then grant(p, p = PASS_PORT ? pick : 0); end;
  end;

  -- Queue this cycle's new requests
  for p: port_t do
    if !isundefined(arrival[p]) then
      port[p].requests[port[p].count].conn := arrival[p];
      port[p].requests[port[p].count].admitted := false;
      port[p].requests[port[p].count].age := 0;
      port[p].count := port[p].count + 1;
    end;
  end;

  -- Age the requests still waiting. The bound stands in for a liveness
  -- property, since every run has a finite number of requests.
  for p: port_t do
    for d: depth_t do
      if d < port[p].count then
        assert port[p].requests[d].age < WAIT_BOUND "request waited past the bound";
        port[p].requests[d].age := port[p].requests[d].age + 1;
      end;
    end;
  end;

  undefine release;
  undefine arrival;
  phase := 0;
end;
end;


-- Properties

invariant "one line per connection"
  forall l: line_t do forall m: line_t do
    (l != m & !isundefined(line[l].tag) & !isundefined(line[m].tag)) -> line[l].tag != line[m].tag
  endforall endforall;

invariant "lock matches a holder or a parked release"
  forall l: line_t do
    line[l].locked -> exists p: port_t do
      (port[p].holding & port[p].line = l) | (port[p].parked & port[p].parked_line = l)
    endexists
  endforall;

invariant "a parked release keeps its line locked"
  forall p: port_t do
    port[p].parked -> line[port[p].parked_line].locked
  endforall;

invariant "the direct port never parks"
  !port[DIRECT_PORT].parked;

invariant "the write stage holds a parked release"
  stage_valid -> port[stage_port].parked;
