-- Context pipeline model

const
  COUNT_MOD: 2;
  POOL_ENTRIES: 3;
  PACKET_BUDGET: 3;
  ACK_BUDGET: 2;

  -- QP 0 is a sender that always has work, QP 1 receives
  SENDER: 0;

  -- Rule switches, all true in the checked model
  FORWARD_IN_PIPELINE: true;
  RESERVE_TAIL_ENTRY: true;
  FILL_WAITS_FOR_WRITEBACK: true;
  READY_SET_YIELDS: true;
  SEND_WAITS_FOR_LIST: true;

type
  qp_t: 0..1;
  count_t: 0..COUNT_MOD-1;
  bank_t: enum {RSP, REQ};
  pool_index_t: 0..POOL_ENTRIES-1;
  pool_count_t: 0..POOL_ENTRIES;

  event_kind_t: enum {EV_HEAD, EV_TAIL, EV_COMBINED, EV_ACK, EV_SEND, EV_WAKE};

  op_t: record
    kind: event_kind_t;
    qp: qp_t;
    tag: count_t;
    value: count_t;
  end;

  pipe_t: array [0..1] of op_t;

  pending_t: record
    kind: event_kind_t;
    tag: count_t;
  end;

  verdict_t: enum {V_HIT, V_PENDING, V_DROPPED};
  miss_state_t: enum {M_IDLE, M_WAIT, M_FILL_READ, M_FILL_WRITE, M_REPLAY};

  -- Issue choices per cycle
  a_choice_t: enum {A_NONE, A_HEAD0, A_HEAD1, A_COMBINED0, A_COMBINED1,
                    A_TAIL, A_REPLAY};
  b_choice_t: enum {B_NONE, B_ACK0, B_ACK1, B_SEND, B_WAKE, B_REPLAY};

var
  -- Tag array and banks of the one way
  slot_valid: boolean;
  slot_qp: qp_t;
  slot_dirty: boolean;
  slot_value: array [bank_t] of count_t;

  -- Host memory and the posted write-back
  memory: array [qp_t] of array [bank_t] of count_t;
  writeback_valid: boolean;
  writeback_qp: qp_t;
  writeback_value: array [bank_t] of count_t;

  -- Miss entry
  miss_state: miss_state_t;
  miss_qp: qp_t;
  fill_value: array [bank_t] of count_t;

  -- Pending lists sharing one pool
  pending: array [qp_t] of array [pool_index_t] of pending_t;
  pending_length: array [qp_t] of pool_count_t;
  tail_reserved: array [qp_t] of 0..1;

  -- Pipelines A and B, stage 0 reads and stage 1 writes
  pipe_a: pipe_t;
  pipe_b: pipe_t;

  -- Parser packet in progress
  packet_open: boolean;
  packet_qp: qp_t;
  packet_verdict: verdict_t;
  packets: 0..PACKET_BUDGET;
  acks: 0..ACK_BUDGET;
  head_drops: 0..PACKET_BUDGET;

  -- Scheduler
  ready: boolean;
  parked: boolean;

  -- Events accepted and applied, per QP and bank
  accepted: array [qp_t] of array [bank_t] of count_t;
  applied: array [qp_t] of array [bank_t] of count_t;

function bank_of(k: event_kind_t): bank_t;
begin
  if k = EV_HEAD | k = EV_TAIL | k = EV_COMBINED then return RSP; end;
  return REQ;
end;

function resident(q: qp_t): boolean;
begin
  return slot_valid & slot_qp = q;
end;

function has_list(q: qp_t): boolean;
begin
  return miss_state != M_IDLE & miss_qp = q;
end;

function pool_used(): pool_count_t;
begin
  return pending_length[0] + pending_length[1] + tail_reserved[0] + tail_reserved[1];
end;

function pool_free(): pool_count_t;
begin
  return POOL_ENTRIES - pool_used();
end;

function op_of(q: qp_t; p: pipe_t): boolean;
begin
  return exists s: 0..1 do !isundefined(p[s].kind) & p[s].qp = q end;
end;

function list_has(q: qp_t; b: bank_t): boolean;
begin
  return exists i: pool_index_t do
    i < pending_length[q] & bank_of(pending[q][i].kind) = b
  end;
end;

-- Pins of the way
function pinned(): boolean;
var h: qp_t;
begin
  if !slot_valid then return false; end;
  h := slot_qp;
  return (packet_open & packet_qp = h & packet_verdict != V_DROPPED)
       | (tail_reserved[h] = 1)
       | op_of(h, pipe_a) | op_of(h, pipe_b)
       | pending_length[h] > 0
       | (h = SENDER & ready);
end;

-- Current context value of a QP, wherever it is held
function current(q: qp_t; b: bank_t): count_t;
begin
  if resident(q) then return slot_value[b]; end;
  if writeback_valid & writeback_qp = q then return writeback_value[b]; end;
  return memory[q][b];
end;

procedure append(q: qp_t; k: event_kind_t);
begin
  assert pending_length[q] < POOL_ENTRIES "pending list overflow";
  pending[q][pending_length[q]].kind := k;
  pending[q][pending_length[q]].tag := accepted[q][bank_of(k)];
  pending_length[q] := pending_length[q] + 1;
  accepted[q][bank_of(k)] := (accepted[q][bank_of(k)] + 1) % COUNT_MOD;
end;

-- Remove the oldest pending event of one pipeline
procedure take_pending(q: qp_t; b: bank_t; var k: event_kind_t; var t: count_t);
var found: boolean;
begin
  found := false;
  for i: pool_index_t do
    if !found & i < pending_length[q] then
      if bank_of(pending[q][i].kind) = b then
        found := true;
        k := pending[q][i].kind;
        t := pending[q][i].tag;
        for j: pool_index_t do
          if j >= i & j + 1 < pending_length[q] then
            pending[q][j] := pending[q][j + 1];
          end;
        end;
        pending_length[q] := pending_length[q] - 1;
        undefine pending[q][pending_length[q]];
      end;
    end;
  end;
  assert found "replay with no event";
end;

procedure issue(var p: pipe_t; q: qp_t; k: event_kind_t; t: count_t);
begin
  assert resident(q) "event issued for a QP that does not own the way";
  p[0].kind := k;
  p[0].qp := q;
  p[0].tag := t;
  undefine p[0].value;
end;

procedure issue_new(var p: pipe_t; q: qp_t; k: event_kind_t);
begin
  issue(p, q, k, accepted[q][bank_of(k)]);
  accepted[q][bank_of(k)] := (accepted[q][bank_of(k)] + 1) % COUNT_MOD;
end;

-- Look up a new event, returning false when it must wait or be dropped
function accept(q: qp_t; k: event_kind_t; entries: pool_count_t): boolean;
begin
  if has_list(q) then
    return pool_free() >= entries;
  end;
  if resident(q) then
    return true;
  end;
  return miss_state = M_IDLE & pool_free() >= entries;
end;

procedure route(var p: pipe_t; q: qp_t; k: event_kind_t);
begin
  if !has_list(q) & resident(q) then
    issue_new(p, q, k);
  else
    if miss_state = M_IDLE then
      miss_state := M_WAIT;
      miss_qp := q;
    end;
    append(q, k);
  end;
end;

-- Read stage with forwarding from the write stage
procedure advance(var p: pipe_t; b: bank_t);
var v: count_t;
begin
  -- Write the stage 1 result
  if !isundefined(p[1].kind) then
    assert resident(p[1].qp) "write to a way owned by another QP";
    assert p[1].tag = applied[p[1].qp][b] "events applied out of order";
    assert p[1].value = (p[1].tag + 1) % COUNT_MOD "update lost or doubled";
    applied[p[1].qp][b] := p[1].value;
    if p[1].kind = EV_WAKE then
      ready := true;
      parked := false;
    end;
  end;

  -- Read stage 0, forwarding the value being written
  if !isundefined(p[0].kind) then
    v := slot_value[b];
    if FORWARD_IN_PIPELINE & !isundefined(p[1].kind) then
      v := p[1].value;
    end;
    p[0].value := (v + 1) % COUNT_MOD;
  end;

  if !isundefined(p[1].kind) then
    slot_value[b] := p[1].value;
    slot_dirty := true;
  end;
  p[1] := p[0];
  undefine p[0];
end;

function a_allowed(a: a_choice_t): boolean;
begin
  switch a
  case A_NONE: return true;
  case A_HEAD0, A_HEAD1, A_COMBINED0, A_COMBINED1:
    return !packet_open & packets < PACKET_BUDGET;
  case A_TAIL: return packet_open;
  case A_REPLAY: return miss_state = M_REPLAY & list_has(miss_qp, RSP);
  end;
  return false;
end;

function b_allowed(b: b_choice_t): boolean;
begin
  switch b
  case B_NONE: return true;
  case B_ACK0, B_ACK1: return acks < ACK_BUDGET;
  case B_SEND: return ready & !(SEND_WAITS_FOR_LIST & has_list(SENDER));
  case B_WAKE:
    return parked & miss_state != M_WAIT & accept(SENDER, EV_WAKE, 1);
  case B_REPLAY: return miss_state = M_REPLAY & list_has(miss_qp, REQ);
  end;
  return false;
end;

-- The miss entry moves on only in a cycle that leaves both issue slots free
function miss_step_allowed(): boolean;
begin
  switch miss_state
  case M_IDLE, M_REPLAY, M_FILL_READ: return false;
  case M_WAIT:
    if !slot_valid then
      return !FILL_WAITS_FOR_WRITEBACK | !writeback_valid | writeback_qp != miss_qp;
    end;
    return !pinned() & !(slot_dirty & writeback_valid);
  case M_FILL_WRITE: return true;
  end;
  return false;
end;

procedure miss_step();
begin
  switch miss_state
  case M_WAIT:
    if !slot_valid then
      miss_state := M_FILL_READ;
    else
      -- Evict the victim, posting its write-back when dirty
      if slot_dirty then
        writeback_valid := true;
        writeback_qp := slot_qp;
        writeback_value := slot_value;
      else
        assert memory[slot_qp][RSP] = slot_value[RSP]
             & memory[slot_qp][REQ] = slot_value[REQ] "clean victim differs from memory";
      end;
      slot_valid := false;
      undefine slot_qp;
      undefine slot_value;
      slot_dirty := false;
    end;
  case M_FILL_WRITE:
    slot_valid := true;
    slot_qp := miss_qp;
    slot_value := fill_value;
    slot_dirty := false;
    undefine fill_value;
    miss_state := M_REPLAY;
  end;
end;

startstate
begin
  -- The sender starts resident and ready
  slot_valid := true;
  slot_qp := SENDER;
  slot_dirty := false;
  for b: bank_t do
    slot_value[b] := 0;
    for q: qp_t do
      memory[q][b] := 0;
      accepted[q][b] := 0;
      applied[q][b] := 0;
    end;
  end;
  writeback_valid := false;
  undefine writeback_qp;
  undefine writeback_value;
  miss_state := M_IDLE;
  undefine miss_qp;
  undefine fill_value;
  undefine pending;
  for q: qp_t do
    pending_length[q] := 0;
    tail_reserved[q] := 0;
  end;
  undefine pipe_a;
  undefine pipe_b;
  packet_open := false;
  undefine packet_qp;
  undefine packet_verdict;
  packets := 0;
  acks := 0;
  head_drops := 0;
  ready := true;
  parked := false;
end;

-- Memory answers between clock edges
rule "write-back done"
  writeback_valid
==>
begin
  memory[writeback_qp] := writeback_value;
  writeback_valid := false;
  undefine writeback_qp;
  undefine writeback_value;
end;

rule "fill read done"
  miss_state = M_FILL_READ
==>
begin
  fill_value := memory[miss_qp];
  miss_state := M_FILL_WRITE;
end;

-- A cycle whose issue slots go to the miss entry
rule "clock with miss step"
  miss_step_allowed()
==>
begin
  advance(pipe_a, RSP);
  advance(pipe_b, REQ);
  miss_step();
end;

ruleset a: a_choice_t; b: b_choice_t do
  rule "clock"
    a_allowed(a) & b_allowed(b)
  ==>
  var q: qp_t;
      k: event_kind_t;
      t: count_t;
  begin
    -- Advance both pipelines
    advance(pipe_a, RSP);
    advance(pipe_b, REQ);

    -- Issue into pipeline A
    switch a
    case A_HEAD0, A_HEAD1:
      packets := packets + 1;
      q := (a = A_HEAD0) ? 0 : 1;
      packet_open := true;
      packet_qp := q;
      -- Accept or drop once, keeping a pending entry for the TAIL
      if !has_list(q) & resident(q) then
        issue_new(pipe_a, q, EV_HEAD);
        packet_verdict := V_HIT;
      elsif accept(q, EV_HEAD, RESERVE_TAIL_ENTRY ? 2 : 1) then
        route(pipe_a, q, EV_HEAD);
        packet_verdict := V_PENDING;
        if RESERVE_TAIL_ENTRY then tail_reserved[q] := 1; end;
      else
        packet_verdict := V_DROPPED;
        head_drops := head_drops + 1;
      end;

    case A_COMBINED0, A_COMBINED1:
      packets := packets + 1;
      q := (a = A_COMBINED0) ? 0 : 1;
      if accept(q, EV_COMBINED, 1) then
        route(pipe_a, q, EV_COMBINED);
      else
        head_drops := head_drops + 1;
      end;

    case A_TAIL:
      q := packet_qp;
      switch packet_verdict
      case V_DROPPED:
        packet_open := false;
        undefine packet_qp;
        undefine packet_verdict;
      case V_HIT:
        assert !has_list(q) & resident(q) "TAIL lost the way its HEAD hit";
        issue_new(pipe_a, q, EV_TAIL);
      case V_PENDING:
        tail_reserved[q] := 0;
        if has_list(q) then
          assert pool_free() >= 1 "TAIL of an accepted HEAD dropped";
          append(q, EV_TAIL);
        else
          issue_new(pipe_a, q, EV_TAIL);
        end;
      end;
      packet_open := false;
      undefine packet_qp;
      undefine packet_verdict;

    case A_REPLAY:
      take_pending(miss_qp, RSP, k, t);
      issue(pipe_a, miss_qp, k, t);
    end;

    -- Issue into pipeline B
    switch b
    case B_ACK0, B_ACK1:
      acks := acks + 1;
      q := (b = B_ACK0) ? 0 : 1;
      if accept(q, EV_ACK, 1) then
        route(pipe_b, q, EV_ACK);
      end;
    case B_SEND:
      issue_new(pipe_b, SENDER, EV_SEND);
    case B_WAKE:
      -- Pipeline A took its pending entries first in this cycle
      if accept(SENDER, EV_WAKE, 1) then
        parked := false;
        route(pipe_b, SENDER, EV_WAKE);
      end;
    case B_REPLAY:
      take_pending(miss_qp, REQ, k, t);
      issue(pipe_b, miss_qp, k, t);
    end;

    -- Free the miss entry once its list has replayed
    if miss_state = M_REPLAY & pending_length[miss_qp] = 0 then
      miss_state := M_IDLE;
      undefine miss_qp;
    end;

    -- A miss that finds the way pinned by the ready set takes it back
    if READY_SET_YIELDS & miss_state = M_WAIT & slot_valid
       & slot_qp = SENDER & miss_qp != SENDER & ready then
      ready := false;
      parked := true;
    end;
  end;
end;

-- Properties

invariant "every update is applied exactly once"
  forall q: qp_t do forall b: bank_t do
    current(q, b) = applied[q][b]
  end end;

invariant "the way holds its QP while pinned"
  forall q: qp_t do
    (op_of(q, pipe_a) | op_of(q, pipe_b)) -> resident(q)
  end;

invariant "pending entries stay within the pool"
  pool_used() <= POOL_ENTRIES
  & forall q: qp_t do
      (pending_length[q] > 0 -> has_list(q))
          & (tail_reserved[q] = 1 -> (packet_open & packet_qp = q & packet_verdict = V_PENDING))
    end;

invariant "the ready set holds only a resident sender"
  ready -> resident(SENDER);

invariant "the sender is ready, parked or waking"
  ready | parked
  | (exists s: 0..1 do !isundefined(pipe_b[s].kind) & pipe_b[s].kind = EV_WAKE end)
  | (exists i: pool_index_t do
       i < pending_length[SENDER] & pending[SENDER][i].kind = EV_WAKE
     end);

liveness "every miss is served"
  miss_state = M_IDLE;

liveness "the sender returns to the ready set"
  ready;

cover "forwarding" exists s: 0..1 do !isundefined(pipe_a[s].kind) end
  & !isundefined(pipe_a[0].kind) & !isundefined(pipe_a[1].kind)
  & pipe_a[0].qp = pipe_a[1].qp;
cover "dirty write-back" writeback_valid;
cover "HEAD dropped" head_drops > 0;
cover "TAIL through the pending list" exists q: qp_t do tail_reserved[q] = 1 end;
cover "receiver takes the way" resident(1);
