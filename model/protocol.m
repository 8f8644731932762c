-- Two-window transport protocol

const
  TXN_COUNT: 3;
  WINDOW: 4;
  SEQ_SPACE: 16;
  SEQ_HALF: 8;
  SEQ_START: 15;
  RETRANSMIT_LIMIT: 1;
  RNR_ATTEMPTS: 1;
  ITT_SIZE: 2;
  PUSH_RESERVE: 1;
  TTT_SIZE: 3;
  HOLD_RESERVE: 0;
  NET_SIZE: 2;
  FAULT_BUDGET: 2;

type
  seq_t: 0..SEQ_SPACE-1;
  txn_t: 0..TXN_COUNT-1;
  txn_count_t: 0..TXN_COUNT;
  itt_t: 0..ITT_SIZE-1;
  attempt_t: 0..RNR_ATTEMPTS;
  retransmit_t: 0..RETRANSMIT_LIMIT;
  bit_t: 0..WINDOW-1;
  bitmap_t: array [bit_t] of boolean;
  slot_t: scalarset(NET_SIZE);

  op_t: enum { PUSH, PULL };
  window_t: enum { DATA_WINDOW, REQUEST_WINDOW };
  copy_t: enum { FIRST_COPY, RNR_RETRY, RESYNC_COPY };
  target_state_t: enum {
    HELD, SKIP, WITH_ULP, CLOSED, NACKED, RNR_WAIT, PULL_QUEUED, PULL_SENT
  };
  nack_t: enum { RNR, COMPLETION_IN_ERROR, ORDER_WAIT, NONE_PENDING, OUT_OF_WINDOW };
  answer_t: enum { ACCEPT, NOT_READY, REJECT };
  delivery_t: enum { NEVER, AT_ULP, RNR_ANSWERED, FINISHED };
  kind_t: enum {
    PUSH_DATA, PULL_REQUEST, RESYNC, PULL_DATA, PULL_RESYNC,
    TARGET_ACK, INITIATOR_ACK, NACK, NACK_QUERY
  };

  -- ITT entry, live from post to completion walk
  initiator_entry_t: record
    done: boolean;
    op: op_t;
    psn: seq_t;
    itt: itt_t;
    attempt: attempt_t;
  end;

  -- Initiator packet descriptor
  descriptor_t: record
    copy: copy_t;
    op: op_t;
    psn: seq_t;
    itt: itt_t;
    attempt: attempt_t;
    retransmits: retransmit_t;
    order_wait: boolean;
  end;

  -- TTT entry
  target_entry_t: record
    state: target_state_t;
    op: op_t;
    psn: seq_t;
    itt: itt_t;
    attempt: attempt_t;
    nack: nack_t;
    in_error: boolean;
    must_refuse: boolean;
  end;

  -- Target packet descriptor of pull data
  pull_descriptor_t: record
    copy: copy_t;
    psn: seq_t;
    itt: itt_t;
    in_error: boolean;
    retransmits: retransmit_t;
  end;

  message_t: record
    kind: kind_t;
    window: window_t;
    psn: seq_t;
    rsn: seq_t;
    itt: itt_t;
    attempt: attempt_t;
    resync: boolean;
    in_error: boolean;
    nack: nack_t;
    data_base: seq_t;
    data_received: bitmap_t;
    data_acked: bitmap_t;
    request_base: seq_t;
    request_received: bitmap_t;
    receipt_psn: seq_t;
    receipt_attempt: attempt_t;
  end;

-- Tables are indexed by transaction for brevity. Every lookup on arrival
-- uses only what the message carries.
var
  ordered: boolean;
  faults: 0..FAULT_BUDGET;
  net: array [slot_t] of message_t;

  -- initiator
  posted: txn_count_t;
  completion_head: txn_count_t;
  next_data_psn: seq_t;
  next_request_psn: seq_t;
  peer_acked_base: seq_t;
  peer_received_base: seq_t;
  peer_request_base: seq_t;
  initiator: array [txn_t] of initiator_entry_t;
  descriptor: array [txn_t] of descriptor_t;
  pull_base: seq_t;
  pull_received: bitmap_t;

  -- target
  acked_base: seq_t;
  data_received: bitmap_t;
  data_acked: bitmap_t;
  request_base: seq_t;
  request_received: bitmap_t;
  deliver_rsn: seq_t;
  target: array [txn_t] of target_entry_t;
  pull_descriptor: array [txn_t] of pull_descriptor_t;
  next_pull_psn: seq_t;
  peer_pull_base: seq_t;
  held: array [txn_t] of txn_t;
  held_count: txn_count_t;
  nack_list: array [txn_t] of txn_t;
  nack_count: txn_count_t;

  -- checker only
  delivery: array [txn_t] of delivery_t;
  completed: array [txn_t] of boolean;


-- Serial arithmetic

function distance(from_seq: seq_t; to_seq: seq_t): seq_t;
begin
  return (to_seq + SEQ_SPACE - from_seq) % SEQ_SPACE;
end;

function increment(value: seq_t): seq_t;
begin
  return (value + 1) % SEQ_SPACE;
end;

function offset(base: seq_t; count: 0..WINDOW): seq_t;
begin
  return (base + count) % SEQ_SPACE;
end;

function is_old(base: seq_t; value: seq_t): boolean;
begin
  return distance(base, value) >= SEQ_HALF;
end;

function later(left: seq_t; right: seq_t): seq_t;
begin
  if is_old(left, right) then return left; else return right; end;
end;

function rsn_of(t: txn_t): seq_t;
begin
  return (SEQ_START + t) % SEQ_SPACE;
end;

function txn_of(rsn: seq_t): txn_t;
begin
  return distance(SEQ_START, rsn);
end;

function leading_ones(bits: bitmap_t): 0..WINDOW;
var count: 0..WINDOW;
begin
  count := 0;
  while count < WINDOW & bits[count] do count := count + 1; end;
  return count;
end;

procedure shift(var bits: bitmap_t);
begin
  for b: bit_t do
    if b < WINDOW - 1 then bits[b] := bits[b + 1]; else bits[b] := false; end;
  end;
end;

function bit_set(base: seq_t; bits: bitmap_t; value: seq_t): boolean;
var position: seq_t;
begin
  position := distance(base, value);
  if position >= SEQ_HALF then return true; end;
  if position >= WINDOW then return false; end;
  return bits[position];
end;

function covers(old_base: seq_t; old_bits: bitmap_t; new_base: seq_t; new_bits: bitmap_t): boolean;
begin
  if is_old(old_base, new_base) then return false; end;
  return forall b: bit_t do
    old_bits[b] -> bit_set(new_base, new_bits, offset(old_base, b))
  endforall;
end;


-- Network

function net_free(): boolean;
begin
  return exists s: slot_t do isundefined(net[s].kind) endexists;
end;

function net_empty(): boolean;
begin
  return forall s: slot_t do isundefined(net[s].kind) endforall;
end;

procedure send(message: message_t);
begin
  for s: slot_t do
    if isundefined(net[s].kind) then
      net[s] := message;
      return;
    end;
  end;
  error "network full";
end;

-- A timer that expires while an answer is still in the network is early,
-- and an early expiry is charged to the fault budget like a loss.
function answer_pending(t: txn_t; ack: kind_t): boolean;
begin
  return exists s: slot_t do
    !isundefined(net[s].kind) &
    (net[s].kind = ack | net[s].kind = NACK |
     (net[s].kind != NACK_QUERY & net[s].kind != TARGET_ACK &
      net[s].kind != INITIATOR_ACK & net[s].rsn = rsn_of(t)))
  endexists;
end;

function query_pending(): boolean;
begin
  return exists s: slot_t do
    !isundefined(net[s].kind) &
    (net[s].kind = NACK_QUERY | net[s].kind = NACK | net[s].kind = TARGET_ACK)
  endexists;
end;

function may_expire(early: boolean): boolean;
begin
  return !early | faults < FAULT_BUDGET;
end;

procedure expire(early: boolean);
begin
  if early then faults := faults + 1; end;
end;


-- Target messages

procedure fill_ack(var message: message_t);
begin
  message.data_base := acked_base;
  message.data_received := data_received;
  message.data_acked := data_acked;
  message.request_base := request_base;
  message.request_received := request_received;
end;

procedure acknowledge();
var message: message_t;
begin
  undefine message;
  message.kind := TARGET_ACK;
  fill_ack(message);
  send(message);
end;

procedure acknowledge_retry(psn: seq_t; attempt: attempt_t);
var message: message_t;
begin
  undefine message;
  message.kind := TARGET_ACK;
  fill_ack(message);
  message.receipt_psn := psn;
  message.receipt_attempt := attempt;
  send(message);
end;

procedure send_nack(t: txn_count_t; with_ack: boolean);
var message: message_t;
begin
  undefine message;
  message.kind := NACK;
  if t = TXN_COUNT then
    message.nack := NONE_PENDING;
  else
    message.nack := target[t].nack;
    message.window := DATA_WINDOW;
    message.psn := target[t].psn;
    message.rsn := rsn_of(t);
    message.itt := target[t].itt;
    message.attempt := target[t].attempt;
  end;
  if with_ack then fill_ack(message); end;
  send(message);
end;

procedure send_order_wait(window: window_t; incoming: message_t);
var message: message_t;
begin
  undefine message;
  message.kind := NACK;
  message.nack := ORDER_WAIT;
  message.window := window;
  message.psn := incoming.psn;
  message.rsn := incoming.rsn;
  message.resync := incoming.kind = RESYNC;
  if incoming.kind = PUSH_DATA then message.attempt := incoming.attempt; end;
  send(message);
end;

procedure send_pull_copy(t: txn_t);
var message: message_t;
begin
  undefine message;
  if pull_descriptor[t].copy = RESYNC_COPY then
    message.kind := PULL_RESYNC;
  else
    message.kind := PULL_DATA;
    message.in_error := pull_descriptor[t].in_error;
  end;
  message.psn := pull_descriptor[t].psn;
  message.rsn := rsn_of(t);
  message.itt := pull_descriptor[t].itt;
  send(message);
end;


-- Initiator messages

procedure send_initiator_copy(t: txn_t);
var message: message_t;
begin
  undefine message;
  message.psn := descriptor[t].psn;
  message.rsn := rsn_of(t);
  if descriptor[t].copy = RESYNC_COPY then
    message.kind := RESYNC;
    if descriptor[t].op = PUSH then
      message.window := DATA_WINDOW;
    else
      message.window := REQUEST_WINDOW;
    end;
  elsif descriptor[t].op = PUSH then
    message.kind := PUSH_DATA;
    message.itt := descriptor[t].itt;
    message.attempt := descriptor[t].attempt;
  else
    message.kind := PULL_REQUEST;
    message.itt := descriptor[t].itt;
  end;
  send(message);
end;

procedure initiator_acknowledge();
var message: message_t;
begin
  undefine message;
  message.kind := INITIATOR_ACK;
  message.data_base := pull_base;
  message.data_received := pull_received;
  send(message);
end;


-- Initiator bookkeeping

function present_initiator(t: txn_t): boolean;
begin
  return !isundefined(initiator[t].done);
end;

function active(t: txn_t): boolean;
begin
  return present_initiator(t) & !initiator[t].done;
end;

function itt_owner(i: itt_t): txn_count_t;
begin
  for t: txn_t do
    if present_initiator(t) & initiator[t].itt = i then return t; end;
  end;
  return TXN_COUNT;
end;

function pulls_outstanding(): txn_count_t;
var count: txn_count_t;
begin
  count := 0;
  for t: txn_t do
    if present_initiator(t) & initiator[t].op = PULL then count := count + 1; end;
  end;
  return count;
end;

procedure report(t: txn_t);
begin
  assert !completed[t] "transaction completed twice";
  if ordered then
    assert forall u: txn_t do u < t -> completed[u] endforall
      "ordered completion out of RSN order";
  end;
  completed[t] := true;
end;

-- Pop finished entries at the RSN list head
procedure completion_walk();
begin
  while completion_head < posted & initiator[completion_head].done do
    if !completed[completion_head] then report(completion_head); end;
    undefine initiator[completion_head];
    completion_head := completion_head + 1;
  end;
end;

procedure finish(t: txn_t);
begin
  initiator[t].done := true;
  if initiator[t].op = PULL & !ordered then report(t); end;
  completion_walk();
end;

procedure start_copy(t: txn_t; copy: copy_t);
begin
  if present_initiator(t) then
    descriptor[t].op := initiator[t].op;
    descriptor[t].psn := initiator[t].psn;
  end;
  descriptor[t].copy := copy;
  descriptor[t].order_wait := false;
  if copy = RESYNC_COPY then
    undefine descriptor[t].retransmits;
    undefine descriptor[t].itt;
    undefine descriptor[t].attempt;
  else
    descriptor[t].retransmits := 0;
    descriptor[t].itt := initiator[t].itt;
    descriptor[t].attempt := initiator[t].attempt;
  end;
  send_initiator_copy(t);
end;


-- Target bookkeeping

function present(t: txn_t): boolean;
begin
  return !isundefined(target[t].state);
end;

function ttt_used(): txn_count_t;
var count: txn_count_t;
begin
  count := 0;
  for t: txn_t do
    if present(t) then count := count + 1; end;
  end;
  return count;
end;

function blocking(t: txn_t): boolean;
begin
  return present(t) & ((target[t].state = NACKED & target[t].nack = RNR) |
                       target[t].state = RNR_WAIT);
end;

function blocker(): txn_count_t;
begin
  if ordered then
    for t: txn_t do
      if blocking(t) then return t; end;
    end;
  end;
  return TXN_COUNT;
end;

procedure deliver(t: txn_t);
begin
  assert delivery[t] = NEVER | delivery[t] = RNR_ANSWERED "PSN delivered to the ULP twice";
  if ordered then
    assert forall u: txn_t do
             u < t -> delivery[u] != NEVER & delivery[u] != RNR_ANSWERED
           endforall
      "ordered delivery out of RSN order";
  end;
  delivery[t] := AT_ULP;
  target[t].state := WITH_ULP;
end;

procedure close_delivery(t: txn_t);
begin
  if delivery[t] != AT_ULP then delivery[t] := FINISHED; end;
end;

procedure mark_received(window: window_t; value: seq_t; acked: boolean);
begin
  if window = DATA_WINDOW then
    data_received[distance(acked_base, value)] := true;
    if acked then
      data_acked[distance(acked_base, value)] := true;
      while data_acked[0] do
        shift(data_received);
        shift(data_acked);
        acked_base := increment(acked_base);
      end;
    end;
  else
    request_received[distance(request_base, value)] := true;
    while request_received[0] do
      shift(request_received);
      request_base := increment(request_base);
    end;
  end;
end;

procedure allocate(window: window_t; t: txn_t; state: target_state_t; message: message_t);
begin
  target[t].state := state;
  if window = DATA_WINDOW then
    target[t].op := PUSH;
  else
    target[t].op := PULL;
  end;
  target[t].psn := message.psn;
  if message.kind != RESYNC then
    target[t].itt := message.itt;
    target[t].attempt := 0;
  end;
end;

procedure push_nack(t: txn_t; nack: nack_t);
begin
  target[t].state := NACKED;
  target[t].nack := nack;
  nack_list[nack_count] := t;
  nack_count := nack_count + 1;
  send_nack(t, false);
end;

procedure unlink_nack(t: txn_t);
var found: boolean;
begin
  found := false;
  for n: txn_t do
    if n < nack_count then
      if nack_list[n] = t then found := true; end;
      if found & n + 1 < nack_count then nack_list[n] := nack_list[n + 1]; end;
    end;
  end;
  assert found "NACKED entry missing from the NACK list";
  undefine nack_list[nack_count - 1];
  nack_count := nack_count - 1;
  undefine target[t].nack;
end;

procedure drain_held();
var head: txn_t;
begin
  while held_count > 0 & blocker() = TXN_COUNT & txn_of(deliver_rsn) = held[0] do
    head := held[0];
    for n: txn_t do
      if n + 1 < held_count then held[n] := held[n + 1]; end;
    end;
    undefine held[held_count - 1];
    held_count := held_count - 1;
    if target[head].state = SKIP then
      undefine target[head];
    else
      deliver(head);
    end;
    deliver_rsn := increment(deliver_rsn);
  end;
end;

function may_hold(rsn: seq_t): boolean;
var tail: seq_t;
begin
  if held_count = 0 then
    return !is_old(deliver_rsn, rsn);
  end;
  tail := rsn_of(held[held_count - 1]);
  return !is_old(tail, rsn) & rsn != tail;
end;


-- Target arrivals

-- An ordered arrival that is neither next nor above the held tail is dropped
-- unacknowledged with ORDER-WAIT. With no TTT entry free it is dropped silently.
procedure new_arrival(window: window_t; t: txn_t; message: message_t);
var closing: boolean;
begin
  closing := message.kind = RESYNC;
  assert !ordered | !is_old(deliver_rsn, message.rsn) "new PSN behind the delivery point";

  if !ordered | (message.rsn = deliver_rsn & blocker() = TXN_COUNT) then
    if closing then
      close_delivery(t);
    else
      if ttt_used() >= TTT_SIZE then return; end;
      allocate(window, t, WITH_ULP, message);
      deliver(t);
    end;
    mark_received(window, message.psn, closing);
    if ordered then
      deliver_rsn := increment(deliver_rsn);
      drain_held();
    end;
  elsif may_hold(message.rsn) then
    if ttt_used() >= TTT_SIZE - HOLD_RESERVE then return; end;
    if closing then
      allocate(window, t, SKIP, message);
      close_delivery(t);
    else
      allocate(window, t, HELD, message);
    end;
    held[held_count] := t;
    held_count := held_count + 1;
    mark_received(window, message.psn, closing);
  else
    send_order_wait(window, message);
    return;
  end;
  acknowledge();
end;

-- A resync for a PSN already received closes its entry.
procedure close_entry(window: window_t; t: txn_t; message: message_t);
begin
  if window = DATA_WINDOW & !is_old(acked_base, message.psn) then
    mark_received(window, message.psn, true);
  end;
  close_delivery(t);
  if present(t) then
    switch target[t].state
    case HELD:
      target[t].state := SKIP;
    case WITH_ULP:
      target[t].state := CLOSED;
    case NACKED:
      unlink_nack(t);
      undefine target[t];
      drain_held();
    case RNR_WAIT:
      undefine target[t];
      drain_held();
    else
    end;
  end;
  acknowledge();
end;

procedure push_arrival(message: message_t);
var t: txn_t; position: seq_t;
begin
  t := txn_of(message.rsn);
  position := distance(acked_base, message.psn);
  if is_old(acked_base, message.psn) then
    acknowledge();
    return;
  end;
  assert position < WINDOW "push PSN above the window";
  if !data_received[position] then
    assert message.attempt = 0 "RNR retry for a PSN never received";
    new_arrival(DATA_WINDOW, t, message);
    return;
  end;

  if message.attempt = 0 | !present(t) then
    acknowledge();
  elsif target[t].state = NACKED & target[t].nack = RNR &
        message.attempt = target[t].attempt + 1 then
    if ordered & blocker() != t then
      send_order_wait(DATA_WINDOW, message);
    else
      unlink_nack(t);
      target[t].attempt := message.attempt;
      deliver(t);
      drain_held();
      acknowledge_retry(message.psn, message.attempt);
    end;
  elsif message.attempt = target[t].attempt & target[t].state != NACKED then
    acknowledge_retry(message.psn, message.attempt);
  else
    acknowledge();
  end;
end;

procedure request_arrival(message: message_t);
begin
  if is_old(request_base, message.psn) then
    acknowledge();
    return;
  end;
  assert distance(request_base, message.psn) < WINDOW "pull request PSN above the window";
  if request_received[distance(request_base, message.psn)] then
    acknowledge();
    return;
  end;
  new_arrival(REQUEST_WINDOW, txn_of(message.rsn), message);
end;

procedure resync_arrival(message: message_t);
var t: txn_t; base: seq_t; received: boolean;
begin
  t := txn_of(message.rsn);
  if message.window = DATA_WINDOW then base := acked_base; else base := request_base; end;
  if is_old(base, message.psn) then
    received := true;
  else
    assert distance(base, message.psn) < WINDOW "resync PSN above the window";
    if message.window = DATA_WINDOW then
      received := data_received[distance(base, message.psn)];
    else
      received := request_received[distance(base, message.psn)];
    end;
  end;
  if received then
    close_entry(message.window, t, message);
  else
    new_arrival(message.window, t, message);
  end;
end;

-- A none-pending answer carries the acknowledgment state, because the last
-- ACK may have been lost with no NACK left to provoke another.
procedure query_arrival();
begin
  if nack_count > 0 then
    send_nack(nack_list[0], false);
  else
    send_nack(TXN_COUNT, true);
  end;
end;

procedure initiator_ack_arrival(message: message_t);
begin
  assert !is_old(message.data_base, next_pull_psn) "ACK base beyond the pull data sent";
  for b: bit_t do
    if message.data_received[b] then
      assert is_old(next_pull_psn, offset(message.data_base, b)) "ACK for pull data never sent";
    end;
  end;
  for t: txn_t do
    if !isundefined(pull_descriptor[t].copy) then
      if bit_set(message.data_base, message.data_received, pull_descriptor[t].psn) then
        if pull_descriptor[t].copy = FIRST_COPY then undefine target[t]; end;
        undefine pull_descriptor[t];
      end;
    end;
  end;
  peer_pull_base := later(peer_pull_base, message.data_base);
end;


-- Initiator arrivals

function covered(old: message_t; new: message_t): boolean;
begin
  return old.kind = TARGET_ACK & isundefined(old.receipt_psn) &
         covers(old.data_base, old.data_received, new.data_base, new.data_received) &
         covers(old.data_base, old.data_acked, new.data_base, new.data_acked) &
         covers(old.request_base, old.request_received, new.request_base, new.request_received);
end;

procedure ack_arrival(message: message_t);
var receipt: boolean; received: boolean; acked: boolean;
begin
  assert !is_old(message.data_base, next_data_psn) "ACK base beyond the pushes sent";
  assert !is_old(message.request_base, next_request_psn) "ACK base beyond the pull requests sent";
  for b: bit_t do
    if message.data_received[b] then
      assert is_old(next_data_psn, offset(message.data_base, b)) "ACK for a push never sent";
    end;
    if message.request_received[b] then
      assert is_old(next_request_psn, offset(message.request_base, b))
        "ACK for a pull request never sent";
    end;
  end;

  for t: txn_t do
    if !isundefined(descriptor[t].copy) then
      if descriptor[t].op = PULL then
        if bit_set(message.request_base, message.request_received, descriptor[t].psn) then
          undefine descriptor[t];
        end;
      else
        received := bit_set(message.data_base, message.data_received, descriptor[t].psn);
        acked := bit_set(message.data_base, message.data_acked, descriptor[t].psn);
        receipt := false;
        if descriptor[t].copy = RNR_RETRY & !isundefined(message.receipt_psn) then
          receipt := message.receipt_psn = descriptor[t].psn &
                     message.receipt_attempt = descriptor[t].attempt;
        end;
        switch descriptor[t].copy
        case FIRST_COPY:
          if received then undefine descriptor[t]; end;
        case RNR_RETRY:
          if acked | receipt then undefine descriptor[t]; end;
        case RESYNC_COPY:
          if acked then undefine descriptor[t]; end;
        end;
      end;
    end;
    if active(t) then
      if initiator[t].op = PUSH &
         bit_set(message.data_base, message.data_acked, initiator[t].psn) then
        finish(t);
      end;
    end;
  end;

  peer_acked_base := later(peer_acked_base, message.data_base);
  peer_received_base := later(peer_received_base,
                              offset(message.data_base, leading_ones(message.data_received)));
  peer_request_base := later(peer_request_base, message.request_base);

  -- Drop ACKs in flight that this one covers, since they can change nothing.
  for s: slot_t do
    if !isundefined(net[s].kind) then
      if covered(net[s], message) then undefine net[s]; end;
    end;
  end;
end;

procedure pull_arrival(message: message_t);
var t: txn_t; position: seq_t;
begin
  t := txn_of(message.rsn);
  position := distance(pull_base, message.psn);
  if !is_old(pull_base, message.psn) then
    assert position < WINDOW "pull data PSN above the window";
    if !pull_received[position] then
      pull_received[position] := true;
      while pull_received[0] do
        shift(pull_received);
        pull_base := increment(pull_base);
      end;
      if itt_owner(message.itt) = t & active(t) then
        assert initiator[t].op = PULL "pull data for a push";
        finish(t);
      end;
    end;
  end;
  initiator_acknowledge();
end;

procedure nack_arrival(message: message_t);
var t: txn_t;
begin
  assert message.nack != OUT_OF_WINDOW "out-of-window NACK";
  if !isundefined(message.data_base) then ack_arrival(message); end;
  if message.nack = NONE_PENDING then return; end;

  t := txn_of(message.rsn);
  assert t < posted "NACK for a transaction never posted";

  if message.nack = ORDER_WAIT then
    if isundefined(descriptor[t].copy) then return; end;
    assert descriptor[t].psn = message.psn "ORDER-WAIT PSN does not match its RSN";
    if message.resync != (descriptor[t].copy = RESYNC_COPY) then return; end;
    if !message.resync & descriptor[t].op = PUSH then
      if message.attempt != descriptor[t].attempt then return; end;
    end;
    if !message.resync then descriptor[t].retransmits := 0; end;
    descriptor[t].order_wait := true;
    return;
  end;

  if !active(t) then return; end;
  assert initiator[t].op = PUSH "RNR or CIE NACK for a pull";
  assert initiator[t].psn = message.psn "NACK PSN does not match its RSN";
  if initiator[t].attempt != message.attempt then return; end;
  if message.nack = RNR then
    assert initiator[t].attempt < RNR_ATTEMPTS "RNR attempts beyond the model bound";
    initiator[t].attempt := initiator[t].attempt + 1;
    start_copy(t, RNR_RETRY);
  else
    start_copy(t, RESYNC_COPY);
    finish(t);
  end;
end;


-- Idle

function idle(): boolean;
begin
  return posted = TXN_COUNT & completion_head = TXN_COUNT &
         held_count = 0 & nack_count = 0 &
         (forall t: txn_t do
            completed[t] &
            !present_initiator(t) &
            isundefined(descriptor[t].copy) &
            isundefined(pull_descriptor[t].copy) &
            !present(t)
          endforall);
end;


-- Start

ruleset connection_ordered: boolean do
  startstate
  begin
    undefine net;
    ordered := connection_ordered;
    faults := 0;

    posted := 0;
    completion_head := 0;
    next_data_psn := SEQ_START;
    next_request_psn := SEQ_START;
    peer_acked_base := SEQ_START;
    peer_received_base := SEQ_START;
    peer_request_base := SEQ_START;
    undefine initiator;
    undefine descriptor;
    pull_base := SEQ_START;

    acked_base := SEQ_START;
    request_base := SEQ_START;
    for b: bit_t do
      pull_received[b] := false;
      data_received[b] := false;
      data_acked[b] := false;
      request_received[b] := false;
    end;
    deliver_rsn := SEQ_START;
    undefine target;
    undefine pull_descriptor;
    next_pull_psn := SEQ_START;
    peer_pull_base := SEQ_START;
    undefine held;
    held_count := 0;
    undefine nack_list;
    nack_count := 0;

    for t: txn_t do
      delivery[t] := NEVER;
      completed[t] := false;
    end;
  end;
end;


-- Initiator rules

ruleset new_op: op_t do
  rule "ULP posts a transaction"
    posted < TXN_COUNT & net_free() &
    (exists i: itt_t do itt_owner(i) = TXN_COUNT endexists) &
    (new_op = PUSH -> distance(peer_acked_base, next_data_psn) < WINDOW) &
    (new_op = PULL -> distance(peer_request_base, next_request_psn) < WINDOW &
                      pulls_outstanding() < ITT_SIZE - PUSH_RESERVE)
  ==>
  var t: txn_t; chosen: boolean;
  begin
    t := posted;
    chosen := false;
    for i: itt_t do
      if !chosen & itt_owner(i) = TXN_COUNT then
        initiator[t].itt := i;
        chosen := true;
      end;
    end;
    initiator[t].done := false;
    initiator[t].op := new_op;
    initiator[t].attempt := 0;
    if new_op = PUSH then
      initiator[t].psn := next_data_psn;
      next_data_psn := increment(next_data_psn);
    else
      initiator[t].psn := next_request_psn;
      next_request_psn := increment(next_request_psn);
    end;
    posted := posted + 1;
    start_copy(t, FIRST_COPY);
  end;
end;

ruleset t: txn_t do
  rule "initiator retransmit timer"
    !isundefined(descriptor[t].copy) & net_free() &
    may_expire(answer_pending(t, TARGET_ACK))
  ==>
  begin
    expire(answer_pending(t, TARGET_ACK));

    -- A resync is resent without limit. Letting it put the connection in
    -- ERROR would let the search leave any stuck state that way.
    if descriptor[t].order_wait | descriptor[t].copy = RESYNC_COPY then
      send_initiator_copy(t);
    elsif descriptor[t].retransmits < RETRANSMIT_LIMIT then
      descriptor[t].retransmits := descriptor[t].retransmits + 1;
      send_initiator_copy(t);
    else
      start_copy(t, RESYNC_COPY);
      if active(t) then finish(t); end;
    end;
  end;
end;

rule "initiator NACK query"
  peer_acked_base != peer_received_base & net_free() &
  may_expire(query_pending())
==>
var message: message_t;
begin
  expire(query_pending());
  undefine message;
  message.kind := NACK_QUERY;
  message.psn := peer_acked_base;
  send(message);
end;


-- Target rules

-- On an ordered connection the ULP answers RNR for every later request it
-- already holds once it has answered RNR for one.
function must_refuse(t: txn_t): boolean;
begin
  return !isundefined(target[t].must_refuse);
end;

procedure refuse_later(t: txn_t);
begin
  for u: txn_t do
    if u > t & present(u) then
      if target[u].state = WITH_ULP | target[u].state = CLOSED then
        target[u].must_refuse := true;
      end;
    end;
  end;
end;

ruleset t: txn_t do
  ruleset answer: answer_t do
    rule "target ULP answers"
      present(t) & net_free() &
      (target[t].state = WITH_ULP | target[t].state = CLOSED) &
      (ordered -> forall u: txn_t do
                    u < t -> !present(u) | (target[u].state != WITH_ULP & target[u].state != CLOSED)
                  endforall) &
      (answer = NOT_READY -> target[t].attempt < RNR_ATTEMPTS | must_refuse(t)) &
      (answer != NOT_READY -> !must_refuse(t) | target[t].state = CLOSED)
    ==>
    begin
      -- The ULP cannot tell a CLOSED entry from any other, so its RNR rule
      -- applies here too.
      if answer = NOT_READY & ordered then refuse_later(t); end;

      if target[t].state = CLOSED then
        undefine target[t];
        delivery[t] := FINISHED;
      elsif answer = NOT_READY then
        assert target[t].attempt < RNR_ATTEMPTS "RNR attempts beyond the model bound";
        delivery[t] := RNR_ANSWERED;
        undefine target[t].must_refuse;
        if target[t].op = PUSH then
          push_nack(t, RNR);
        else
          target[t].state := RNR_WAIT;
        end;
      else
        delivery[t] := FINISHED;
        if target[t].op = PULL then
          target[t].state := PULL_QUEUED;
          target[t].in_error := answer = REJECT;
        elsif answer = ACCEPT then
          mark_received(DATA_WINDOW, target[t].psn, true);
          undefine target[t];
          acknowledge();
        else
          push_nack(t, COMPLETION_IN_ERROR);
        end;
      end;
    end;
  end;

  rule "target RNR timer redelivers a pull"
    present(t) & target[t].state = RNR_WAIT & (blocker() = t | !ordered)
  ==>
  begin
    target[t].attempt := target[t].attempt + 1;
    deliver(t);
    drain_held();
  end;

  rule "target sends pull data"
    present(t) & target[t].state = PULL_QUEUED & net_free() &
    distance(peer_pull_base, next_pull_psn) < WINDOW
  ==>
  begin
    pull_descriptor[t].copy := FIRST_COPY;
    pull_descriptor[t].psn := next_pull_psn;
    pull_descriptor[t].itt := target[t].itt;
    pull_descriptor[t].in_error := target[t].in_error;
    pull_descriptor[t].retransmits := 0;
    next_pull_psn := increment(next_pull_psn);
    target[t].state := PULL_SENT;
    undefine target[t].in_error;
    send_pull_copy(t);
  end;

  rule "target retransmit timer"
    !isundefined(pull_descriptor[t].copy) & net_free() &
    may_expire(answer_pending(t, INITIATOR_ACK))
  ==>
  begin
    expire(answer_pending(t, INITIATOR_ACK));
    if pull_descriptor[t].copy = RESYNC_COPY then
      send_pull_copy(t);
    elsif pull_descriptor[t].retransmits < RETRANSMIT_LIMIT then
      pull_descriptor[t].retransmits := pull_descriptor[t].retransmits + 1;
      send_pull_copy(t);
    else
      undefine target[t];
      pull_descriptor[t].copy := RESYNC_COPY;
      undefine pull_descriptor[t].retransmits;
      undefine pull_descriptor[t].in_error;
      send_pull_copy(t);
    end;
  end;
end;


-- Network rules

ruleset s: slot_t do
  rule "network delivers"
    !isundefined(net[s].kind)
  ==>
  var message: message_t;
  begin
    message := net[s];
    undefine net[s];
    switch message.kind
    case PUSH_DATA:
      push_arrival(message);
    case PULL_REQUEST:
      request_arrival(message);
    case RESYNC:
      resync_arrival(message);
    case NACK_QUERY:
      query_arrival();
    case INITIATOR_ACK:
      initiator_ack_arrival(message);
    case TARGET_ACK:
      ack_arrival(message);
    case PULL_DATA, PULL_RESYNC:
      pull_arrival(message);
    case NACK:
      nack_arrival(message);
    end;
  end;

  rule "network loses"
    !isundefined(net[s].kind) & faults < FAULT_BUDGET
  ==>
  begin
    faults := faults + 1;
    undefine net[s];
  end;

  rule "network duplicates"
    !isundefined(net[s].kind) & net_free() & faults < FAULT_BUDGET
  ==>
  begin
    faults := faults + 1;
    send(net[s]);
  end;
end;

rule "idle"
  idle()
==>
begin
end;


-- Properties


invariant "resources returned at idle"
  (posted = TXN_COUNT & completion_head = TXN_COUNT & net_empty() &
   peer_acked_base = peer_received_base &
   (forall t: txn_t do
      isundefined(descriptor[t].copy) & isundefined(pull_descriptor[t].copy) &
      (!present(t) | target[t].state = NACKED)
    endforall))
  -> idle();

liveness "every transaction completes"
  idle();
