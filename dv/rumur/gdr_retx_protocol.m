-- Retransmission protocol model

const
  PSN_SPACE: 8;
  PSN_HALF: 4;
  WINDOW: 2;
  START_PSN: 6;
  MESSAGES: 4;
  READ_LENGTH: 2;
  RETRY_LIMIT: 3;
  FAULT_BUDGET: 1;
  EARLY_TIMEOUT_BUDGET: 1;

  -- Message order in PSN order
  MSG_READ: 0;
  MSG_ATOMIC: 1;
  MSG_ATOMIC_NEXT: 2;
  MSG_WRITE: 3;

  -- Replay records per QP, and how far apart the requester keeps atomics
  RECORDS: 1;

  -- Rule switches, all true in the checked model
  CONFIRM_RETRANSMISSION: true;
  HELD_DUPLICATE_ACK_ONLY: true;
  REREQUEST_UNDER_READ_PSN: true;
  RESERVE_ENTRY_FOR_EPSN: true;
  RESPONSE_ACKS_EARLIER_PSNS: true;
  SEL_NAK_ONCE_PER_ROUND: true;
  KEEP_ATOMICS_APART: true;
  DROP_UNDONE_DUPLICATE: true;

type
  psn_t: 0..PSN_SPACE-1;
  seq_t: 0..MESSAGES;
  msg_t: 0..MESSAGES-1;
  offset_t: 0..READ_LENGTH-1;
  sack_t: 1..WINDOW-1;
  value_t: 0..3;
  record_t: 0..RECORDS-1;
  atomic_t: MSG_ATOMIC..MSG_ATOMIC_NEXT;
  entry_t: 0..1;
  request_slot_t: scalarset(2);
  response_slot_t: scalarset(1);

  kind_t: enum {K_READ, K_ATOMIC, K_WRITE, K_ACK, K_SEQ_NAK, K_SEL_NAK,
                K_READ_RESP, K_ATOMIC_RESP};

  packet_t: record
    kind: kind_t;
    psn: psn_t;
    una: psn_t;
    first: offset_t;
    last: offset_t;
    sack: array [sack_t] of boolean;
    value: value_t;
    ghost: msg_t;
  end;

  request_link_t: array [request_slot_t] of packet_t;
  response_link_t: array [response_slot_t] of packet_t;

  entry_state_t: enum {E_HELD_READ, E_HELD_ATOMIC, E_EXEC_READ, E_EXEC_ATOMIC};
  rsp_entry_t: record
    state: entry_state_t;
    msg: msg_t;
    cur: offset_t;
    last: offset_t;
    slot: record_t;
  end;

  replay_record_t: record
    valid: boolean;
    done: boolean;
    psn: psn_t;
    value: value_t;
    ghost: atomic_t;
  end;

var
  -- Links
  req_link: request_link_t;
  rsp_link: response_link_t;
  faults: 0..FAULT_BUDGET;
  early_timeouts: 0..EARLY_TIMEOUT_BUDGET;

  -- Bitmap pools, one entry each, also wanted by other QPs
  other_rsp_bitmap: boolean;
  other_req_bitmap: boolean;

  -- Responder
  epsn: seq_t;
  rsp_bitmap: boolean;
  rsp_mark: array [msg_t] of boolean;
  rsp_entries: 1..2;
  entry: array [entry_t] of rsp_entry_t;
  end_record_busy: boolean;
  rec: array [record_t] of replay_record_t;
  next_record: record_t;
  atomic_send: array [atomic_t] of boolean;
  atomic_value: array [atomic_t] of value_t;
  first_result: array [atomic_t] of value_t;
  ack_pending: boolean;
  seq_nak_pending: boolean;
  seq_nak_armed: boolean;
  sel_nak_pending: array [msg_t] of boolean;
  mem_value: value_t;
  atomic_executions: array [atomic_t] of 0..2;
  write_commits: 0..2;
  rsp_completions: 0..2;

  -- Requester
  next: seq_t;
  cum: seq_t;
  req_bitmap: boolean;
  req_mark: array [msg_t] of boolean;
  read_got: array [offset_t] of boolean;
  atomic_done: array [atomic_t] of boolean;
  atomic_result: array [atomic_t] of value_t;
  completions: seq_t;
  cursor: seq_t;
  goback_to: seq_t;
  fallback_taken: boolean;
  issued: array [msg_t] of boolean;
  sel_valid: boolean;
  sel_psn: msg_t;
  timer_entry: boolean;
  deadline_armed: boolean;
  retry: 0..RETRY_LIMIT+1;
  qp_error: boolean;

-- Convert a sequence index to its wire PSN
function wire(s: seq_t): psn_t;
begin
  return (START_PSN + s) % PSN_SPACE;
end;

-- Return the forward distance between two wire PSNs
function distance(origin: psn_t; target: psn_t): psn_t;
begin
  return (target + PSN_SPACE - origin) % PSN_SPACE;
end;

function kind_of(m: msg_t): kind_t;
begin
  if m = MSG_READ then return K_READ; end;
  if m = MSG_ATOMIC | m = MSG_ATOMIC_NEXT then return K_ATOMIC; end;
  return K_WRITE;
end;

function read_complete(): boolean;
begin
  return forall o: offset_t do read_got[o] end;
end;

function response_complete(m: msg_t): boolean;
begin
  if m = MSG_READ then return read_complete(); end;
  if kind_of(m) = K_ATOMIC then return atomic_done[m]; end;
  return false;
end;

-- Oldest unacknowledged PSN
function una(): seq_t;
var u: seq_t;
begin
  u := cum;
  for m: msg_t do
    if m < next & m < u & kind_of(m) != K_WRITE & !response_complete(m) then
      u := m;
    end;
  end;
  return u;
end;

-- A READ or atomic is done once its response is complete and an ACK, or its own response,
-- has moved the cumulative PSN past it
function acknowledged(m: msg_t): boolean;
begin
  if kind_of(m) = K_WRITE then
    return m < cum | req_mark[m];
  end;
  return response_complete(m) & m < cum;
end;

-- A marked PSN above the cumulative ACK is held by the responder
function needs_resend(m: msg_t): boolean;
begin
  return m < next & !acknowledged(m) & !(req_mark[m] & m >= cum);
end;

function highest_mark(): seq_t;
var h: seq_t;
begin
  h := 0;
  for m: msg_t do
    if req_mark[m] then h := m + 1; end;
  end;
  return h;
end;

function recovery_limit(): seq_t;
var h: seq_t;
begin
  h := highest_mark();
  if goback_to > h then return goback_to; end;
  return h;
end;

function request_link_empty(): boolean;
begin
  return forall s: request_slot_t do isundefined(req_link[s].kind) end;
end;

function request_link_room(): boolean;
begin
  return exists s: request_slot_t do isundefined(req_link[s].kind) end;
end;

function response_link_empty(): boolean;
begin
  return forall s: response_slot_t do isundefined(rsp_link[s].kind) end;
end;

function entries_free(): 0..2;
var n: 0..2;
begin
  n := 0;
  for e: entry_t do
    if e < rsp_entries & isundefined(entry[e].state) then n := n + 1; end;
  end;
  return n;
end;

function responder_idle(): boolean;
begin
  return !ack_pending & !seq_nak_pending
       & (forall a: atomic_t do !atomic_send[a] end)
       & (forall m: msg_t do !sel_nak_pending[m] end)
       & (forall e: entry_t do isundefined(entry[e].state) end);
end;

-- With one record, the second atomic waits for the first one's response
function atomics_apart(m: msg_t): boolean;
begin
  return !KEEP_ATOMICS_APART | m != MSG_ATOMIC_NEXT | atomic_done[MSG_ATOMIC];
end;

function window_open(): boolean;
begin
  return next < MESSAGES & next < una() + WINDOW & atomics_apart(next);
end;

function quiescent(): boolean;
begin
  return request_link_empty() & response_link_empty() & responder_idle()
       & (forall m: msg_t do !issued[m] end)
       & cursor >= recovery_limit() & !window_open();
end;

-- The timer fires while only an ACK is on its way back
function ack_in_flight(): boolean;
begin
  return request_link_empty() & responder_idle()
       & (exists s: response_slot_t do
            !isundefined(rsp_link[s].kind) & rsp_link[s].kind = K_ACK
          end);
end;

function all_done(): boolean;
begin
  return completions = MESSAGES & rsp_completions = 1 & !qp_error
       & request_link_empty() & response_link_empty() & responder_idle()
       & (forall m: msg_t do !issued[m] end)
       & !timer_entry & !rsp_bitmap & !req_bitmap & !end_record_busy;
end;

procedure send_to_responder(p: packet_t);
var done: boolean;
begin
  done := false;
  for s: request_slot_t do
    if !done & isundefined(req_link[s].kind) then
      req_link[s] := p;
      done := true;
    end;
  end;
  assert done "request sent without room";
end;

procedure send_to_requester(p: packet_t);
begin
  for s: response_slot_t do
    assert isundefined(rsp_link[s].kind) "response sent without room";
    rsp_link[s] := p;
  end;
end;

-- Build a request packet for message m
procedure send_request(m: msg_t);
var p: packet_t;
begin
  assert !acknowledged(m) "acknowledged packet sent again";
  undefine p;
  p.kind := kind_of(m);
  p.psn := wire(m);
  p.una := wire(una());
  p.ghost := m;
  if m = MSG_READ & read_complete() then
    -- Send a complete READ that no ACK covers again whole
    p.first := 0;
    p.last := READ_LENGTH - 1;
  elsif m = MSG_READ then
    -- Re-request the missing range from its first offset
    p.first := READ_LENGTH - 1;
    p.last := 0;
    for o: offset_t do
      if !read_got[o] then
        if o < p.first then p.first := o; end;
        if o > p.last then p.last := o; end;
      end;
    end;
  end;
  send_to_responder(p);
end;

-- Write the deadline after the oldest unacknowledged PSN moves
procedure write_deadline(old_una: seq_t);
begin
  if una() = next then
    deadline_armed := false;
  end;
  if una() > old_una then
    retry := 0;
  end;
end;

procedure return_req_bitmap();
begin
  for m: msg_t do
    if m < cum then req_mark[m] := false; end;
  end;
  if req_bitmap & (forall m: msg_t do !req_mark[m] end) then
    req_bitmap := false;
  end;
end;

procedure start_goback(from: seq_t);
begin
  cursor := from;
  goback_to := next;
  sel_valid := false;
  undefine sel_psn;
end;

-- Move the cumulative ACK to the responder's ePSN
procedure take_cumulative(ack_epsn: seq_t);
var old_una: seq_t;
begin
  old_una := una();
  assert ack_epsn <= next "ACK beyond the next PSN";
  if ack_epsn > cum then
    cum := ack_epsn;
    fallback_taken := false;
  end;
  if cursor < una() then cursor := una(); end;
  if goback_to < cursor then goback_to := cursor; end;
  return_req_bitmap();
  write_deadline(old_una);
end;

-- Convert an ACK's wire ePSN to a sequence index
function ack_index(psn: psn_t): seq_t;
var d: psn_t;
begin
  d := distance(wire(cum), psn);
  if d < PSN_HALF then
    assert cum + d <= MESSAGES "ACK names an unsent PSN";
    return cum + d;
  end;
  assert cum >= PSN_SPACE - d "stale ACK before the first PSN";
  return cum - (PSN_SPACE - d);
end;

procedure requester_receive(p: packet_t);
var a: seq_t;
    q: 0..MESSAGES+WINDOW;
    new_mark: boolean;
    old_una: seq_t;
begin
  switch p.kind
  case K_ACK:
    a := ack_index(p.psn);
    new_mark := false;
    for k: sack_t do
      q := a + k;
      if p.sack[k] then
        assert q < next "SACK names an unsent PSN";
        if q >= cum & q >= a & !req_mark[q] then new_mark := true; end;
      end;
    end;
    take_cumulative(a);
    if new_mark & !req_bitmap & !other_req_bitmap then
      req_bitmap := true;
    end;
    if new_mark & req_bitmap then
      for k: sack_t do
        q := a + k;
        if p.sack[k] & q >= cum then req_mark[q] := true; end;
      end;
    elsif new_mark & !fallback_taken then
      -- Go back once per cumulative PSN while the pool is empty
      fallback_taken := true;
      start_goback(cum);
    end;

  case K_SEQ_NAK:
    a := ack_index(p.psn);
    take_cumulative(a);
    if cursor >= recovery_limit() then
      start_goback(cum);
    end;

  case K_SEL_NAK:
    a := ack_index(p.psn);
    -- Forget a remembered resend that the cumulative PSN has passed
    if sel_valid & sel_psn < cum then
      sel_valid := false;
      undefine sel_psn;
    end;
    -- Resend a selectively NAKed PSN that no round covers, once per round
    if a < next & a >= cum & !acknowledged(a) & a >= cursor & a >= recovery_limit()
       & !(sel_valid & sel_psn = a) then
      issued[a] := true;
      if SEL_NAK_ONCE_PER_ROUND then
        sel_valid := true;
        sel_psn := a;
      end;
    end;

  case K_READ_RESP:
    -- While the QP holds a bitmap only ACKs move the cumulative PSN
    old_una := una();
    if RESPONSE_ACKS_EARLIER_PSNS & !req_bitmap then take_cumulative(p.ghost + 1); end;
    read_got[p.first] := true;
    write_deadline(old_una);

  case K_ATOMIC_RESP:
    old_una := una();
    if RESPONSE_ACKS_EARLIER_PSNS & !req_bitmap then take_cumulative(p.ghost + 1); end;
    assert p.value = first_result[p.ghost]
      "atomic answered with a result other than the first";
    if !atomic_done[p.ghost] then
      atomic_done[p.ghost] := true;
      atomic_result[p.ghost] := p.value;
    end;
    write_deadline(old_una);

  else
    error "requester received a request";
  end;
end;

-- Dispatch an atomic: its record takes the PSN, not yet done
procedure dispatch_atomic(m: msg_t; e: entry_t);
begin
  if KEEP_ATOMICS_APART then
    assert !rec[next_record].valid | rec[next_record].done
      "record reused while its atomic executes";
  end;
  atomic_executions[m] := atomic_executions[m] + 1;
  if atomic_executions[m] = 1 then first_result[m] := mem_value; end;
  rec[next_record].valid := true;
  rec[next_record].done := false;
  rec[next_record].psn := wire(m);
  rec[next_record].ghost := m;
  undefine rec[next_record].value;
  entry[e].state := E_EXEC_ATOMIC;
  entry[e].msg := m;
  entry[e].slot := next_record;
  mem_value := mem_value + 1;
  next_record := (next_record + 1) % RECORDS;
end;

function find_free_entry(): entry_t;
begin
  for e: entry_t do
    if e < rsp_entries & isundefined(entry[e].state) then return e; end;
  end;
  error "no free entry";
  return 0;
end;

-- Pass ePSN over one PSN and release what waited for it
procedure pass_epsn();
begin
  if epsn = MSG_WRITE then
    assert end_record_busy "message end passed without a record";
    rsp_completions := rsp_completions + 1;
    end_record_busy := false;
  end;
  for f: entry_t do
    if !isundefined(entry[f].state) & entry[f].msg = epsn then
      if entry[f].state = E_HELD_READ then
        entry[f].state := E_EXEC_READ;
        entry[f].cur := 0;
        entry[f].last := READ_LENGTH - 1;
      elsif entry[f].state = E_HELD_ATOMIC then
        dispatch_atomic(epsn, f);
      end;
    end;
  end;
  rsp_mark[epsn] := false;
  epsn := epsn + 1;
  seq_nak_armed := true;
end;

-- Advance ePSN over the packet at ePSN and every marked PSN behind it
procedure advance_epsn();
begin
  pass_epsn();
  while epsn < MESSAGES & rsp_mark[epsn] do
    pass_epsn();
  end;
  if rsp_bitmap & (forall m: msg_t do !rsp_mark[m] end) then
    rsp_bitmap := false;
  end;
end;

-- Accept a new request at or ahead of ePSN
procedure accept_new(m: msg_t; at_epsn: boolean);
var need: 0..2;
    e: entry_t;
begin
  -- Borrow a bitmap for the first hole
  if !at_epsn & !rsp_bitmap then
    -- Send one sequence NAK per ePSN
    if other_rsp_bitmap then
      if seq_nak_armed then
        seq_nak_pending := true;
        seq_nak_armed := false;
      end;
      return;
    end;
    rsp_bitmap := true;
  end;

  -- Check the pooled resource, keeping one for the packet at ePSN
  need := 1;
  if !at_epsn & RESERVE_ENTRY_FOR_EPSN then need := 2; end;
  if (m = MSG_WRITE & (end_record_busy | (!at_epsn & RESERVE_ENTRY_FOR_EPSN)))
   | (m != MSG_WRITE & entries_free() < need) then
    sel_nak_pending[m] := true;
    if rsp_bitmap & (forall q: msg_t do !rsp_mark[q] end) then
      rsp_bitmap := false;
    end;
    return;
  end;

  -- Place or hold the request
  if m = MSG_WRITE then
    write_commits := write_commits + 1;
    end_record_busy := true;
  elsif m = MSG_READ then
    e := find_free_entry();
    entry[e].msg := m;
    if at_epsn then
      entry[e].state := E_EXEC_READ;
      entry[e].cur := 0;
      entry[e].last := READ_LENGTH - 1;
    else
      entry[e].state := E_HELD_READ;
    end;
  else
    e := find_free_entry();
    if at_epsn then
      dispatch_atomic(m, e);
    else
      entry[e].msg := m;
      entry[e].state := E_HELD_ATOMIC;
    end;
  end;

  if at_epsn then
    advance_epsn();
  else
    rsp_mark[m] := true;
  end;
  ack_pending := true;
end;

procedure responder_receive(p: packet_t);
var d: psn_t;
    m: msg_t;
    e: entry_t;
    found: boolean;
begin
  if p.kind != K_READ & p.kind != K_ATOMIC & p.kind != K_WRITE then
    error "responder received a response or ACK";
  end;

  -- Clear the records behind the requester's oldest unacknowledged PSN, when
  -- that PSN is not after ePSN and within a window of the request's own
  for r: record_t do
    if rec[r].valid & distance(p.una, wire(epsn)) < PSN_HALF &
       distance(p.una, p.psn) < WINDOW then
      d := distance(rec[r].psn, p.una);
      if d > 0 & d < PSN_HALF then
        assert rec[r].done & atomic_done[rec[r].ghost]
          "record cleared before the requester has the result";
        undefine rec[r];
        rec[r].valid := false;
      end;
    end;
  end;

  d := distance(wire(epsn), p.psn);
  if d < WINDOW then
    assert epsn + d = p.ghost "window classification names the wrong PSN";
    m := epsn + d;
    if d = 0 | !rsp_mark[m] then
      accept_new(m, d = 0);
    elsif HELD_DUPLICATE_ACK_ONLY then
      ack_pending := true;
    elsif p.kind = K_ATOMIC & entries_free() > 0 then
      dispatch_atomic(m, find_free_entry());
    else
      ack_pending := true;
    end;

  elsif d >= PSN_SPACE - PSN_HALF then
    assert epsn >= PSN_SPACE - d & epsn - (PSN_SPACE - d) = p.ghost
      "duplicate classification names the wrong PSN";
    m := p.ghost;
    if p.kind = K_WRITE then
      ack_pending := true;
    elsif p.kind = K_READ then
      -- Execute a duplicate READ for the requested range, and acknowledge it
      if entries_free() > 0 then
        ack_pending := true;
        e := find_free_entry();
        entry[e].state := E_EXEC_READ;
        entry[e].msg := m;
        entry[e].cur := p.first;
        entry[e].last := p.last;
      end;
    else
      -- Answer from a done record, drop on an undone or missing one
      found := false;
      for r: record_t do
        if rec[r].valid & rec[r].psn = p.psn then
          assert rec[r].ghost = m "record matches another atomic";
          found := true;
          if rec[r].done then
            ack_pending := true;
            atomic_send[m] := true;
            atomic_value[m] := rec[r].value;
          elsif !DROP_UNDONE_DUPLICATE & entries_free() > 0 then
            dispatch_atomic(m, find_free_entry());
          end;
        end;
      end;
      if !found then
        assert atomic_done[m] "stale duplicate dropped before the requester has the result";
      end;
    end;

  else
    error "packet outside the window";
  end;
end;

-- Reset both ends of the connection, keeping the pool configuration
procedure reset_connection();
begin
  undefine req_link;
  undefine rsp_link;
  faults := 0;
  early_timeouts := 0;
  epsn := 0;
  rsp_bitmap := false;
  for m: msg_t do
    rsp_mark[m] := false;
    req_mark[m] := false;
    sel_nak_pending[m] := false;
    issued[m] := false;
  end;
  undefine entry;
  end_record_busy := false;
  undefine rec;
  for r: record_t do rec[r].valid := false; end;
  next_record := 0;
  undefine atomic_value;
  undefine first_result;
  for a: atomic_t do
    atomic_send[a] := false;
    atomic_executions[a] := 0;
    atomic_done[a] := false;
  end;
  ack_pending := false;
  seq_nak_pending := false;
  seq_nak_armed := true;
  mem_value := 0;
  write_commits := 0;
  rsp_completions := 0;
  next := 0;
  cum := 0;
  req_bitmap := false;
  for o: offset_t do read_got[o] := false; end;
  undefine atomic_result;
  completions := 0;
  cursor := 0;
  goback_to := 0;
  fallback_taken := false;
  sel_valid := false;
  undefine sel_psn;
  timer_entry := false;
  deadline_armed := false;
  retry := 0;
  qp_error := false;
end;

-- Pool configurations: responder entries, and which bitmap pool another
-- QP holds for the whole run
ruleset config: 0..3 do
  startstate "init"
  begin
    rsp_entries := 2;
    other_rsp_bitmap := false;
    other_req_bitmap := false;
    switch config
    case 0: rsp_entries := 1;
    case 2: other_rsp_bitmap := true;
    case 3: other_req_bitmap := true;
    end;
    reset_connection();
  end;
end;

-- Requester rules

rule "send new packet"
  !qp_error & window_open() & request_link_room()
==>
begin
  timer_entry := true;
  deadline_armed := true;
  send_request(next);
  next := next + 1;
end;

rule "issue hole retransmission"
  !qp_error & cursor < recovery_limit()
==>
begin
  if needs_resend(cursor) then
    issued[cursor] := true;
  end;
  cursor := cursor + 1;
end;

ruleset m: msg_t do
  rule "confirm retransmission"
    issued[m] & (request_link_room() | !needs_resend(m) | qp_error)
    & (REREQUEST_UNDER_READ_PSN | m != MSG_READ | m >= cum | una() + WINDOW > next)
  ==>
  begin
    issued[m] := false;
    if !qp_error & (needs_resend(m) | !CONFIRM_RETRANSMISSION) then
      send_request(m);
    end;
  end;
end;

rule "write completion"
  !qp_error & completions < MESSAGES & completions < cum
  & (kind_of(completions) = K_WRITE | response_complete(completions))
==>
begin
  if kind_of(completions) = K_WRITE then
    assert write_commits = 1 "WRITE completed without landing";
  end;
  completions := completions + 1;
end;

rule "timer expiry"
  timer_entry
  & (!deadline_armed | quiescent() | qp_error
     | (early_timeouts < EARLY_TIMEOUT_BUDGET & ack_in_flight()))
==>
begin
  if !deadline_armed | qp_error then
    timer_entry := false;
  else
    if !quiescent() then early_timeouts := early_timeouts + 1; end;
    retry := retry + 1;
    if retry > RETRY_LIMIT then
      qp_error := true;
    else
      start_goback(una());
    end;
  end;
end;

-- Responder rules

rule "send ACK"
  ack_pending & response_link_empty()
==>
var p: packet_t;
begin
  undefine p;
  p.kind := K_ACK;
  p.psn := wire(epsn);
  for k: sack_t do
    p.sack[k] := epsn + k < MESSAGES & rsp_mark[epsn + k];
  end;
  ack_pending := false;
  send_to_requester(p);
end;

rule "send sequence NAK"
  seq_nak_pending & response_link_empty()
==>
var p: packet_t;
begin
  undefine p;
  p.kind := K_SEQ_NAK;
  p.psn := wire(epsn);
  seq_nak_pending := false;
  send_to_requester(p);
end;

ruleset m: msg_t do
  rule "send selective NAK"
    sel_nak_pending[m] & response_link_empty()
  ==>
  var p: packet_t;
  begin
    undefine p;
    p.kind := K_SEL_NAK;
    p.psn := wire(m);
    sel_nak_pending[m] := false;
    send_to_requester(p);
  end;
end;

ruleset e: entry_t do
  rule "send READ response"
    !isundefined(entry[e].state) & entry[e].state = E_EXEC_READ
    & response_link_empty()
  ==>
  var p: packet_t;
  begin
    undefine p;
    p.kind := K_READ_RESP;
    p.first := entry[e].cur;
    p.ghost := entry[e].msg;
    send_to_requester(p);
    if entry[e].cur = entry[e].last then
      undefine entry[e];
    else
      entry[e].cur := entry[e].cur + 1;
    end;
  end;
end;

-- The atomic-done event writes the result into its record if it still
-- holds the atomic's PSN
ruleset e: entry_t do
  rule "atomic done"
    !isundefined(entry[e].state) & entry[e].state = E_EXEC_ATOMIC
  ==>
  var m: msg_t;
      r: record_t;
  begin
    m := entry[e].msg;
    r := entry[e].slot;
    if rec[r].valid & rec[r].psn = wire(m) then
      rec[r].done := true;
      rec[r].value := first_result[m];
    end;
    atomic_send[m] := true;
    atomic_value[m] := first_result[m];
    undefine entry[e];
  end;
end;

ruleset a: atomic_t do
  rule "send atomic response"
    atomic_send[a] & response_link_empty()
  ==>
  var p: packet_t;
  begin
    undefine p;
    p.kind := K_ATOMIC_RESP;
    p.value := atomic_value[a];
    p.ghost := a;
    atomic_send[a] := false;
    undefine atomic_value[a];
    send_to_requester(p);
  end;
end;

-- Link rules

ruleset s: request_slot_t do
  rule "deliver request"
    !isundefined(req_link[s].kind)
  ==>
  var p: packet_t;
  begin
    p := req_link[s];
    undefine req_link[s];
    responder_receive(p);
  end;

  rule "drop request"
    !isundefined(req_link[s].kind) & faults < FAULT_BUDGET
  ==>
  begin
    undefine req_link[s];
    faults := faults + 1;
  end;

  rule "duplicate request"
    !isundefined(req_link[s].kind) & faults < FAULT_BUDGET
    & request_link_room()
  ==>
  begin
    send_to_responder(req_link[s]);
    faults := faults + 1;
  end;
end;

ruleset s: response_slot_t do
  rule "deliver response"
    !isundefined(rsp_link[s].kind)
  ==>
  var p: packet_t;
  begin
    p := rsp_link[s];
    undefine rsp_link[s];
    if !qp_error then requester_receive(p); end;
  end;

  rule "drop response"
    !isundefined(rsp_link[s].kind) & faults < FAULT_BUDGET
  ==>
  begin
    undefine rsp_link[s];
    faults := faults + 1;
  end;
end;

-- Restart after completion or a drained error, so that no state is final
rule "restart"
  all_done()
  | (qp_error & request_link_empty() & response_link_empty() & !timer_entry
     & (forall m: msg_t do !issued[m] end))
==>
begin
  if !qp_error then
    assert (forall a: atomic_t do atomic_executions[a] = 1 end)
         & write_commits = 1 & read_complete()
      "message missing at the end";
  end;
  reset_connection();
end;

-- Properties

invariant "every message lands at most once"
  write_commits <= 1 & rsp_completions <= 1
  & forall a: atomic_t do atomic_executions[a] <= 1 end;

invariant "requester completions follow work-request order"
  completions <= MESSAGES
  & forall m: msg_t do
      m < completions ->
        (kind_of(m) = K_WRITE -> (write_commits = 1 & m < cum))
        & (kind_of(m) != K_WRITE -> response_complete(m))
    end;

invariant "responder marks stay inside the window"
  forall m: msg_t do
    rsp_mark[m] -> (m > epsn & m < epsn + WINDOW & rsp_bitmap)
  end;

invariant "requester marks need a bitmap"
  forall m: msg_t do req_mark[m] -> (req_bitmap & m >= cum & m < next) end;

invariant "bitmaps are returned when no hole is left"
  (rsp_bitmap -> exists m: msg_t do rsp_mark[m] end)
  & (req_bitmap -> exists m: msg_t do req_mark[m] end)
  & !(rsp_bitmap & other_rsp_bitmap) & !(req_bitmap & other_req_bitmap);

invariant "outstanding data holds a timer entry"
  (una() < next & !qp_error) -> (timer_entry & deadline_armed);

invariant "responder entries are used only within the pool"
  forall e: entry_t do
    !isundefined(entry[e].state) ->
      (e < rsp_entries
       & ((entry[e].state = E_HELD_READ | entry[e].state = E_HELD_ATOMIC)
          -> (entry[e].msg > epsn & rsp_mark[entry[e].msg]))
       & ((entry[e].state = E_EXEC_READ | entry[e].state = E_EXEC_ATOMIC)
          -> entry[e].msg < epsn))
  end;

invariant "the message-end record is held only until ePSN passes it"
  end_record_busy -> (epsn <= MSG_WRITE & write_commits = 1);

invariant "a duplicate atomic gets the first result"
  forall a: atomic_t do atomic_done[a] -> atomic_result[a] = first_result[a] end;

invariant "a done record holds its atomic's first result"
  forall r: record_t do
    (rec[r].valid & rec[r].done) -> rec[r].value = first_result[rec[r].ghost]
  end;

invariant "the ePSN never passes the next PSN"
  cum <= epsn & epsn <= next;

invariant "the retry limit is never reached within the fault budget"
  !qp_error;

liveness "every message can complete"
  all_done() | qp_error;

cover "a timeout round" retry > 0;
cover "record answers a duplicate" exists a: atomic_t do atomic_send[a] & atomic_done[a] end;
cover "record reused by the next atomic" exists r: record_t do rec[r].valid & rec[r].ghost = MSG_ATOMIC_NEXT end;
cover "record not done while a request is on the link" exists r: record_t do rec[r].valid & !rec[r].done & atomic_executions[rec[r].ghost] = 1 end & !request_link_empty();
cover "held atomic" exists e: entry_t do !isundefined(entry[e].state) & entry[e].state = E_HELD_ATOMIC end;
cover "partial READ re-request" read_got[1] & !read_got[0] & issued[MSG_READ];
cover "complete READ sent again before its ACK" read_complete() & issued[MSG_READ];
cover "selective NAK" exists m: msg_t do sel_nak_pending[m] end;
cover "sequence NAK" seq_nak_pending;
cover "requester bitmap in use" req_bitmap;
cover "pool-empty fallback" other_req_bitmap & goback_to > cursor;
