// Requester tests of the two-engine testbench

import "DPI-C" function void tb_link_ack_mode(
  input int d,
  input int mode
);
import "DPI-C" function void tb_link_drop_acks(
  input int d,
  input int qpn,
  input int psn,
  input int copies
);
import "DPI-C" function void tb_link_trace(
  input int d,
  input int qpn
);
import "DPI-C" function int tb_link_trace_count(input int d);
import "DPI-C" function longint tb_link_trace_field(
  input int d,
  input int index,
  input int which
);

// ACK rewriting of the link (tb_link.c)
localparam int ACKS_KEPT = 0;
localparam int ACKS_ONE_NAK = 2;
localparam int ACKS_FIRST_NAK = 3;

// Fields of a traced request
localparam int TRACE_PSN = 0;
localparam int TRACE_OPCODE = 1;
localparam int TRACE_OLDEST = 2;
localparam int TRACE_CYCLE = 3;

localparam logic [15:0] REG_NAK_RX = 16'h01A8;
localparam logic [15:0] REG_CACHE_HITS = 16'h01B8;
localparam int PSN_MASK = 24'hFFFFFF;
localparam int MTU_1K = 0;
localparam int MTU_4K = 2;

// PSN a at or before PSN b, in the half of the space before b
function automatic bit psn_not_after(input int a, input int b);
  return ((b - a) & PSN_MASK) < HALF_PSN_SPACE;
endfunction

// Wait for every completion, and end the test when no frame moves on either link for the
// quiet span or the limit passes, reporting what was left
task automatic wait_progress(input string what, input int quiet, input int limit);
  longint frames = tb_link_count(0, LINK_SENT) + tb_link_count(1, LINK_SENT);
  longint moved = cycle;
  longint start = cycle;
  logic [31:0] timeouts;
  while (tb_outstanding(
      0
  ) + tb_outstanding(
      1
  ) != 0 && cycle - moved < quiet && cycle - start < limit) begin
    wait_cycles(100);
    if (tb_link_count(0, LINK_SENT) + tb_link_count(1, LINK_SENT) != frames) begin
      frames = tb_link_count(0, LINK_SENT) + tb_link_count(1, LINK_SENT);
      moved  = cycle;
    end
  end
  if (tb_outstanding(0) + tb_outstanding(1) == 0) begin
    $display("tb: %s complete at cycle %0d", what, cycle);
    return;
  end
  reg_read(0, REG_TIMEOUTS, timeouts);
  fail($sformatf(
       "%s: %0d completions still expected at cycle %0d, no frame on either link since cycle %0d, engine 0 TIMEOUTS %0d, frames sent %0d and %0d",
       what,
       tb_outstanding(
           0
       ) + tb_outstanding(
           1
       ),
       cycle,
       moved,
       timeouts,
       tb_link_count(
           0, LINK_SENT
       ),
       tb_link_count(
           1, LINK_SENT
       )
       ));
  tb_outstanding_report(0);
  tb_outstanding_report(1);
  finish_test();
endtask

// Ring a list of QPs back to back, and end the test when the doorbell slave stops taking them
task automatic ring_all(input int e, input int qpns[$], input int limit);
  int rung = 0;
  longint start = cycle;
  fork
    begin
      foreach (qpns[i]) begin
        ring_sq(e, qpns[i]);
        rung++;
      end
    end
  join_none
  while (rung < qpns.size() && cycle - start < limit) wait_cycles(10);
  check(rung == qpns.size(), $sformatf(
        "engine %0d doorbell slave answered %0d of %0d single-beat DB_SQ bursts within %0d cycles",
        e,
        rung,
        qpns.size(),
        limit
        ));
  if (rung != qpns.size()) finish_test();
endtask

// Data region of both engines at least the given size, since buffers are never reused
task automatic data_region(input longint bytes);
  longint size = REGION_BYTES;
  while (size < bytes) size *= 2;
  for (int e = 0; e < ENGINES; e++) begin
    region_end[e] = region_base[e] + size;
    data_next[e]  = region_base[e];
    region(e, DATA_REGION, RIGHT_ALL, region_base[e], size, data_key[e]);
  end
endtask

// Distinct QPNs of one cache set, away from the probe's pairs
function automatic void set_qpns(input int count, input int set, output int qpns[$]);
  qpns = {};
  for (int i = 0; i < count; i++) qpns.push_back(((i + 1) << 8) | set);
endfunction

// Post a WRITE or SEND whose payload is read from laddr, and ring it with DB_SQ_INLINE
task automatic post_fetched_inline(input int e, input int qpn, input int peer_qpn, input int len,
                                   input int opcode);
  bit [511:0] record;
  int index = int'(sq_producer[e][qpn] & 16'hFFFF);
  if (opcode == WQE_SEND) begin
    if (!send_ssn[e].exists(qpn)) send_ssn[e][qpn] = 0;
    post_recv(1 - e, peer_qpn, len + 64);
    void'(tb_wqe(
        e, qpn, index, WQE_SEND, 0, len, buffer(e, len), 0, 0, data_key[e], int'($urandom), record
    ));
    tb_wqe_ssn(e, qpn, index, int'(send_ssn[e][qpn]));
    record[319:288] = send_ssn[e][qpn];
    send_ssn[e][qpn]++;
  end else begin
    void'(tb_wqe(
        e,
        qpn,
        index,
        WQE_WRITE,
        0,
        len,
        buffer(
            e, len
        ),
        buffer(
            1 - e, len
        ),
        data_key[1-e],
        data_key[e],
        int'($urandom),
        record
    ));
  end
  sq_producer[e][qpn]++;
  ring_posted(e, qpn, RING_INLINE, record);
endtask

// Check a QP's requests in wire order: first copies in PSN order, and no more rounds than the
// NAKs and timeouts that start them
task automatic check_wire_order(input string what, input int first_psn, input int rounds);
  int next = first_psn;
  int back = 0;
  int disorder = 0;
  int previous = -1;
  string shown = "";
  for (int i = 0; i < tb_link_trace_count(0); i++) begin
    int psn = int'(tb_link_trace_field(0, i, TRACE_PSN));
    if (i < 48) shown = {shown, $sformatf(" %0h", (psn - first_psn) & PSN_MASK)};
    if (psn_not_after(next, psn)) begin
      if (psn != next) begin
        if (disorder < 4) begin
          $display("tb: %s: first copy of PSN +0x%0h left at cycle %0d while +0x%0h had not", what,
                   (psn - first_psn) & PSN_MASK, tb_link_trace_field(0, i, TRACE_CYCLE),
                   (next - first_psn) & PSN_MASK);
        end
        disorder++;
      end
      next = (psn + 1) & PSN_MASK;
    end
    if (previous >= 0 && !psn_not_after(previous, psn)) back++;
    previous = psn;
  end
  $display("tb: %s: %0d requests on the wire, relative PSNs:%s", what, tb_link_trace_count(0),
           shown);
  check(disorder == 0, $sformatf(
        "%s: %0d first copies left ahead of a lower PSN not yet sent", what, disorder));
  check(back <= rounds, $sformatf(
        "%s: the PSN went back %0d times on the wire, with %0d NAKs and timeouts to start a round",
        what,
        back,
        rounds
        ));
endtask

// Two one-packet WRITEs on each of 255 QPs, the first packet of each lost once, so that every
// QP borrows a bitmap and resends it as a hole
task automatic test_retx_hole_many_qps();
  localparam int TIMEOUT = 4000;
  int count = 255;
  int wqes = sized(4, 2);
  int qpns[$];
  int peers[$];
  int firsts[$];
  bit used[int];
  logic [31:0] timeouts;
  logic [31:0] timeouts_after;
  reset_both();
  setup_engines();
  for (int i = 0; i < count; i++) begin
    int qpn;
    int peer;
    int first = int'($urandom & PSN_MASK);
    do qpn = int'($urandom % 16'hFF00); while (used.exists(qpn) || qpn == 0);
    used[qpn] = 1;
    do peer = int'($urandom % 16'hFF00); while (used.exists(peer) || peer == 0);
    used[peer] = 1;
    connect(0, qpn, peer, 0, MTU_1K, first, -1, 7, -1, TIMEOUT);
    tb_link_drop_psn(0, peer, first, 1);
    qpns.push_back(qpn);
    peers.push_back(peer);
    firsts.push_back(first);
  end
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d QPs post %0d one-packet WRITEs each, the first packet of each lost once",
           count, wqes);
  foreach (qpns[i]) begin
    for (int n = 0; n < wqes; n++)
    post_write(0, qpns[i], 1 + int'($urandom % 500), WQE_WRITE, RING_NONE);
  end
  ring_all(0, qpns, 200000);

  // Wait far less than the timeout, since every hole is resent at once
  reg_read(0, REG_TIMEOUTS, timeouts);
  wait_progress("WRITEs with a hole on every QP", 40000, 300000);
  reg_read(0, REG_TIMEOUTS, timeouts_after);
  check(timeouts_after == timeouts, $sformatf(
        "every hole resent without a timeout (TIMEOUTS +%0d)", timeouts_after - timeouts));
  foreach (peers[i]) begin
    check(tb_link_drop_count(0, peers[i], firsts[i]) == 1, $sformatf(
          "first packet of QP 0x%04h lost once", qpns[i]));
  end
  final_checks();
endtask
`TB_REGISTER_TEST(retx_hole_many_qps)

// One QP of mixed WQEs at 4 KB MTU under random loss, with a peer that has no SACK ranges
task automatic test_retx_goback_mix();
  localparam int TIMEOUT = 80;
  localparam int WQES = 26;
  int rounds = sized(12, 3);
  reset_both();
  setup_read_engines();
  data_region(longint'(rounds) * WQES * 2 * 12288);
  engine_enable(0);
  engine_enable(1);
  tb_link_ack_mode(1, ACKS_ONE_NAK);
  tb_link_config(0, 100, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  tb_link_config(1, 30, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);

  // Run each round on a QP of its own, so that each meets other losses
  for (int round = 0; round < rounds; round++) begin
    int qpn = 16'h0C21 + 16'h0101 * round;
    int peer = 16'h2D21 + 16'h0101 * round;
    connect(0, qpn, peer, QP_READ_ATOMIC, MTU_4K, -1, -1, 7, -1, TIMEOUT);
    $display(
        "tb: round %0d: %0d mixed WQEs on QP 0x%04h, 10%% of requests and 3%% of answers lost, one NAK per gap",
        round, WQES, qpn);
    for (int n = 0; n < WQES; n++) begin
      int len = 1 + int'($urandom % 12000);
      case (n % 6)
        0: post_write(0, qpn, len, WQE_WRITE, RING_NONE);
        1: post_send_recv(0, qpn, peer, len, WQE_SEND, RING_NONE);
        2: post_read(0, qpn, len, -1, -1, RING_NONE);
        3: post_atomic(0, qpn, WQE_FETCH_ADD, atomic_slot(1), 0, longint'($urandom), RING_NONE);
        4: post_write(0, qpn, len, WQE_WRITE_IMM, RING_NONE);
        default:
        post_atomic(0, qpn, WQE_CMP_SWAP, atomic_slot(1), 0, longint'($urandom), RING_NONE);
      endcase
    end
    ring_sq(0, qpn);
    wait_progress($sformatf("round %0d of mixed WQEs under loss", round), 60000, 400000);
  end
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  tb_link_ack_mode(1, ACKS_KEPT);
  final_checks();
endtask
`TB_REGISTER_TEST(retx_goback_mix)

// 24 QPs of one cache set, one WRITE each, rung back to back
task automatic test_sched_set_doorbells();
  localparam int SET = 8'h5A;
  int count = 24;
  int rounds = sized(4, 1);
  int qpns[$];
  logic [31:0] hits;
  reset_both();
  setup_engines();
  for (int e = 0; e < ENGINES; e++) set_read_latency(e, 8);
  set_qpns(count, SET, qpns);
  foreach (qpns[i]) connect(0, qpns[i], 16'h2000 + i, 0, MTU_1K, -1, -1, 7, -1, TIMEOUT_TICKS, 2);
  engine_enable(0);
  engine_enable(1);

  for (int round = 0; round < rounds; round++) begin
    $display("tb: round %0d: %0d QPs of set 0x%02h ring one WRITE each", round, count, SET);
    foreach (qpns[i]) post_write(0, qpns[i], 1 + int'($urandom % 1000), WQE_WRITE, RING_NONE);
    ring_all(0, qpns, 20000);
    wait_progress($sformatf("round %0d of one-set WRITEs", round), 20000, 200000);
  end
  reg_read(0, REG_CACHE_HITS, hits);
  $display("tb: engine 0 CACHE_HITS %0d", hits);
  for (int e = 0; e < ENGINES; e++) set_read_latency(e, MEMORY_LATENCY);
  final_checks();
endtask
`TB_REGISTER_TEST(sched_set_doorbells)

// 16 QPs of one cache set take turns at its four ways, one WRITE each a round
task automatic test_sched_set_handover();
  localparam int SET = 8'hC3;
  int count = 16;
  int rounds = sized(16, 4);
  int qpns[$];
  reset_both();
  setup_engines();
  set_qpns(count, SET, qpns);
  foreach (qpns[i]) connect(0, qpns[i], 16'h3000 + 16'h0101 * i, 0, MTU_1K);
  engine_enable(0);
  engine_enable(1);

  for (int round = 0; round < rounds; round++) begin
    $display("tb: round %0d: %0d QPs of set 0x%02h post one WRITE each", round, count, SET);
    foreach (qpns[i]) post_write(0, qpns[i], 1 + int'($urandom % 3000), WQE_WRITE, RING_NONE);
    ring_all(0, qpns, 20000);
    wait_progress($sformatf("round %0d of one-set WRITEs", round), 20000, 200000);
  end
  final_checks();
endtask
`TB_REGISTER_TEST(sched_set_handover)

// Eight requester QPs of one cache set with twelve READs each, answered in order
task automatic test_read_set_responses();
  localparam int SET = 8'h6B;
  int count = 8;
  int reads = sized(48, 12);
  int qpns[$];
  reset_both();
  setup_read_engines();
  for (int e = 0; e < ENGINES; e++) set_read_latency(e, 8);
  data_region(longint'(count) * reads * 2 * 3200);
  set_qpns(count, SET, qpns);
  foreach (qpns[i]) connect(0, qpns[i], 16'h4000 + 16'h0103 * i, QP_READ_ATOMIC, MTU_1K);
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d QPs of set 0x%02h post %0d READs of 1 to 3 MTUs each", count, SET, reads);
  for (int n = 0; n < reads; n++) begin
    foreach (qpns[i]) post_read(0, qpns[i], 1 + int'($urandom % 3072), -1, -1, RING_NONE);
  end
  ring_all(0, qpns, 20000);
  wait_progress("READs of one cache set", 20000, sized(1000000, 200000));
  for (int e = 0; e < ENGINES; e++) set_read_latency(e, MEMORY_LATENCY);
  final_checks();
endtask
`TB_REGISTER_TEST(read_set_responses)

// WRITEs and SENDs without inline_data rung by DB_SQ_INLINE go out whole
task automatic test_inline_doorbell_fetch();
  localparam int QP = 16'h0E27;
  localparam int PEER = 16'h0F27;
  int lengths[$] = {33, 1000, 1024, 1025, 3000, 2048};
  longint frames;
  longint expected = 0;
  reset_both();
  setup_engines();
  connect(0, QP, PEER, 0, MTU_1K);
  engine_enable(0);
  engine_enable(1);
  if (!ci_form) for (int n = 0; n < 30; n++) lengths.push_back(33 + int'($urandom % 3968));

  frames = tb_link_count(0, LINK_DATA_SENT);
  foreach (lengths[i]) begin
    int opcode = i % 2 == 0 ? WQE_WRITE : WQE_SEND;
    $display("tb: %s of %0d bytes without inline_data, rung by DB_SQ_INLINE",
             opcode == WQE_WRITE ? "WRITE" : "SEND", lengths[i]);
    post_fetched_inline(0, QP, PEER, lengths[i], opcode);
    expected += (lengths[i] + 1023) / 1024;
    wait_progress($sformatf("message of %0d bytes", lengths[i]), 20000, 100000);
  end
  quiesce();
  check(tb_link_count(0, LINK_DATA_SENT) - frames == expected, $sformatf(
        "%0d request frames sent for the messages, expected %0d",
        tb_link_count(
            0, LINK_DATA_SENT
        ) - frames,
        expected
        ));
  final_checks();
endtask
`TB_REGISTER_TEST(inline_doorbell_fetch)

// A READ or atomic resent as a hole and answered, whose covering ACK is lost, is sent again by
// the timeout and completes
task automatic unacked_answer(input int qpn, input int peer, input int opcode, input int len,
                              input bit lose_before);
  int first = int'($urandom & PSN_MASK);
  logic [31:0] timeouts;
  logic [31:0] timeouts_after;
  connect(0, qpn, peer, QP_READ_ATOMIC, MTU_1K, first);
  if (lose_before) tb_link_drop_psn(0, peer, first + 1, 1);
  tb_link_drop_psn(0, peer, first + 2, 1);
  tb_link_drop_acks(1, qpn, first + 2, 1);
  reg_read(0, REG_TIMEOUTS, timeouts);
  post_write(0, qpn, 600, WQE_WRITE, RING_NONE);
  post_write(0, qpn, 600, WQE_WRITE, RING_NONE);
  if (opcode == WQE_READ) post_read(0, qpn, len, -1, -1, RING_NONE);
  else post_atomic(0, qpn, opcode, atomic_slot(1), 0, longint'($urandom), RING_NONE);
  post_write(0, qpn, 600, WQE_WRITE, RING_NONE);
  ring_sq(0, qpn);
  wait_progress($sformatf("%s with its covering ACK lost", opcode == WQE_READ ? "READ" : "atomic"),
                30000, 200000);
  reg_read(0, REG_TIMEOUTS, timeouts_after);
  $display("tb: QP 0x%04h took %0d timeouts", qpn, timeouts_after - timeouts);
  check(tb_link_drop_count(0, peer, first + 2) == 1, $sformatf(
        "first copy of the %s at PSN 0x%06h lost",
        opcode == WQE_READ ? "READ" : "atomic",
        (first + 2) & PSN_MASK
        ));
  settle();
endtask

task automatic test_read_unacked_timeout();
  reset_both();
  setup_read_engines();
  engine_enable(0);
  engine_enable(1);
  unacked_answer(16'h0A31, 16'h0B31, WQE_READ, 800, 0);
  unacked_answer(16'h0A32, 16'h0B32, WQE_FETCH_ADD, 8, 0);
  unacked_answer(16'h0A33, 16'h0B33, WQE_READ, 800, 1);
  unacked_answer(16'h0A34, 16'h0B34, WQE_FETCH_ADD, 8, 1);
  if (!ci_form) unacked_answer(16'h0A35, 16'h0B35, WQE_READ, 3000, 0);
  tb_link_drop_acks(1, 0, 0, 0);
  final_checks();
endtask
`TB_REGISTER_TEST(read_unacked_timeout)

// A READ or atomic whose response is lost after the peer's ACK covered it: every later request
// carries oldest_psn at or before it until its response is complete
task automatic oldest_behind_answer(input int qpn, input int peer, input int opcode);
  int first = int'($urandom & PSN_MASK);
  int seen = int'(tb_read_count(
      0, opcode == WQE_READ ? SEEN_READ_RESPONSES : SEEN_ATOMIC_RESPONSES
  ));
  longint answered = -1;
  int late = 0;
  string name = opcode == WQE_READ ? "READ" : "atomic";
  connect(0, qpn, peer, QP_READ_ATOMIC, MTU_1K, first);
  tb_link_trace(0, peer);
  impair(1, opcode == WQE_READ ? OP_READ_RESP : OP_ATOMIC_RESP, 0);
  tb_link_drop_psn(0, peer, first + 2, 1);
  if (opcode == WQE_READ) post_read(0, qpn, 700, -1, -1, RING_NONE);
  else post_atomic(0, qpn, opcode, atomic_slot(1), 0, longint'($urandom), RING_NONE);
  for (int n = 0; n < 3; n++) post_write(0, qpn, 500, WQE_WRITE, RING_NONE);
  ring_sq(0, qpn);
  fork
    begin
      while (tb_read_count(
          0, opcode == WQE_READ ? SEEN_READ_RESPONSES : SEEN_ATOMIC_RESPONSES
      ) == seen) begin
        @(posedge clk);
      end
      answered = cycle;
    end
  join_none
  wait_progress($sformatf("%s with its response lost", name), 30000, 200000);
  for (int i = 0; i < tb_link_trace_count(0); i++) begin
    int oldest = int'(tb_link_trace_field(0, i, TRACE_OLDEST));
    if ((answered < 0 || tb_link_trace_field(
            0, i, TRACE_CYCLE
        ) < answered) && !psn_not_after(
            oldest, first
        )) begin
      if (late < 4) begin
        $display("tb: PSN 0x%06h left at cycle %0d with oldest_psn 0x%06h, the %s at 0x%06h open",
                 tb_link_trace_field(0, i, TRACE_PSN), tb_link_trace_field(0, i, TRACE_CYCLE),
                 oldest, name, first);
      end
      late++;
    end
  end
  check(answered >= 0 && late == 0, $sformatf(
        "%0d requests carried an oldest_psn after the open %s (response at cycle %0d)",
        late,
        name,
        answered
        ));
  settle();
endtask

task automatic test_atomic_oldest_psn();
  reset_both();
  setup_read_engines();
  engine_enable(0);
  engine_enable(1);
  tb_link_ack_mode(1, ACKS_ONE_NAK);
  oldest_behind_answer(16'h0A41, 16'h0B41, WQE_CMP_SWAP);
  oldest_behind_answer(16'h0A42, 16'h0B42, WQE_READ);
  if (!ci_form) oldest_behind_answer(16'h0A43, 16'h0B43, WQE_FETCH_ADD);
  tb_link_ack_mode(1, ACKS_KEPT);
  final_checks();
endtask
`TB_REGISTER_TEST(atomic_oldest_psn)

// NAKs the link has delivered to engine 0, by syndrome
typedef struct {
  longint all_naks;
  longint sequence_naks;
  longint selective_naks;
  longint rnr_naks;
} naks_in_t;

function automatic naks_in_t naks_in();
  naks_in_t naks;
  naks.all_naks = tb_link_count(1, LINK_NAKS_IN);
  naks.sequence_naks = tb_link_count(1, LINK_SEQUENCE_NAKS_IN);
  naks.selective_naks = tb_link_count(1, LINK_SELECTIVE_NAKS_IN);
  naks.rnr_naks = tb_link_count(1, LINK_RNR_NAKS_IN);
  return naks;
endfunction

// Check the NAKs of one lost first copy. A sequence NAK starts the go-back, and NAK_RX must count
// it with every other NAK the link delivered. Selective NAKs come from READs and atomics the
// responder refuses beyond eight ahead of epsn (Request checks, step 8). Each names a PSN sent
// before the go-back began, so it lies before round_end and must not be sent alone (Requester
// reactions, Selective NAK), which the caller's one-round check covers. A refused READ leaves a
// second hole, so a peer that NAKs at each epsn can send a second sequence NAK while the round
// runs, which acts only as an ACK. Only a peer that NAKs once is held to exactly one.
task automatic check_loss_naks(input string what, input naks_in_t start, input logic [31:0] nak_rx,
                               input int acks);
  naks_in_t after = naks_in();
  longint sequence_naks = after.sequence_naks - start.sequence_naks;
  $display("tb: %s: NAKs delivered to engine 0: %0d sequence, %0d selective, %0d RNR, %0d in all",
           what, sequence_naks, after.selective_naks - start.selective_naks,
           after.rnr_naks - start.rnr_naks, after.all_naks - start.all_naks);
  check(longint'(nak_rx) == after.all_naks - start.all_naks, $sformatf(
        "%s: NAK_RX +%0d counts the %0d NAKs delivered", what, nak_rx, after.all_naks - start.all_naks));
  check(sequence_naks >= 1 && (acks != ACKS_FIRST_NAK || sequence_naks == 1) &&
        after.rnr_naks == start.rnr_naks, $sformatf(
        "%s: %s and no RNR NAK for one loss (%0d sequence, %0d RNR)", what,
        acks == ACKS_FIRST_NAK ? "one sequence NAK" : "a sequence NAK", sequence_naks,
        after.rnr_naks - start.rnr_naks));
endtask

// Check that the resends form one go-back round: it starts at the lost PSN, climbs in PSN order
// and ends at the first new PSN, and no PSN leaves again after it. A PSN that an ACK covered
// before its resend was chosen is left out of the round, so the round may step over PSNs, and the
// transmit-order check fails a step over a PSN that was neither acknowledged nor marked.
task automatic check_goback_round(input string what, input int first_psn, input int lost_psn);
  bit sent[int];
  int state = 0;
  int expected = lost_psn;
  int round_from = -1;
  int round_to = -1;
  int misplaced = 0;
  string shown = "";
  for (int i = 0; i < tb_link_trace_count(0); i++) begin
    int psn = int'(tb_link_trace_field(0, i, TRACE_PSN));
    bit again = sent.exists(psn);
    bit wrong = 0;
    string place = "";
    sent[psn] = 1;
    case (state)
      // Open the round at the first resend, which must be the lost PSN
      0: begin
        if (again) begin
          state = 1;
          round_from = i;
          wrong = psn != lost_psn;
          place = $sformatf("round start, lost +0x%0h", (lost_psn - first_psn) & PSN_MASK);
          expected = (psn + 1) & PSN_MASK;
        end
      end
      // Close the round at the first new PSN
      1: begin
        if (!again) begin
          state = 2;
          round_to = i;
        end else begin
          wrong = !psn_not_after(expected, psn);
          place = $sformatf("round expects +0x%0h or later", (expected - first_psn) & PSN_MASK);
          expected = (psn + 1) & PSN_MASK;
        end
      end
      // Leave every PSN after the round once
      default: begin
        wrong = again;
        place = "after the round";
      end
    endcase
    if (wrong && misplaced++ < 4) begin
      shown = {
        shown,
        $sformatf(
            " +0x%0h at cycle %0d (%s);",
            (psn - first_psn) & PSN_MASK,
            tb_link_trace_field(
                0, i, TRACE_CYCLE
            ),
            place
        )
      };
    end
  end
  $display("tb: %s: go-back round from request %0d to %0d of %0d on the wire", what, round_from,
           round_to, tb_link_trace_count(0));
  check(round_from >= 0 && misplaced == 0, $sformatf(
        "%s: one go-back round in PSN order from the lost PSN and one copy of every PSN outside it (%0d copies out of place:%s)",
        what,
        misplaced,
        round_from < 0 ? " no resend at all" : shown
        ));
endtask

// 30 WQEs cycling a 3-packet WRITE, a READ and a fetch-and-add, one of the first six PSNs lost
// once, and a peer without SACK ranges that sends one sequence NAK in all or one at each epsn
task automatic wire_order_run(input int qpn, input int peer, input int lost, input int acks);
  int first = int'($urandom & PSN_MASK);
  string what = $sformatf(
      "QP 0x%04h, PSN +%0d lost, %s",
      qpn,
      lost,
      acks == ACKS_ONE_NAK ? "NAK at each epsn" : "one NAK"
  );
  int copies[int];
  int most = 0;
  logic [31:0] naks;
  logic [31:0] timeouts;
  logic [31:0] naks_after;
  logic [31:0] timeouts_after;
  naks_in_t delivered;
  tb_link_ack_mode(1, acks);
  connect(0, qpn, peer, QP_READ_ATOMIC, MTU_1K, first);
  tb_link_trace(0, peer);
  tb_link_drop_psn(0, peer, first + lost, 1);
  reg_read(0, REG_NAK_RX, naks);
  reg_read(0, REG_TIMEOUTS, timeouts);
  delivered = naks_in();
  for (int n = 0; n < 30; n++) begin
    case (n % 3)
      0: post_write(0, qpn, 2049 + int'($urandom % 1023), WQE_WRITE, RING_NONE);
      1: post_read(0, qpn, 1 + int'($urandom % 1024), -1, -1, RING_NONE);
      default: post_atomic(0, qpn, WQE_FETCH_ADD, atomic_slot(1), 0, longint'($urandom), RING_NONE);
    endcase
  end
  ring_sq(0, qpn);
  wait_progress($sformatf("stream with PSN +%0d lost", lost), 30000, 200000);
  settle();
  reg_read(0, REG_NAK_RX, naks_after);
  reg_read(0, REG_TIMEOUTS, timeouts_after);
  check_wire_order(what, first, int'(naks_after - naks) + int'(timeouts_after - timeouts));

  // Count the copies of each PSN, at most a first copy and one resend
  for (int i = 0; i < tb_link_trace_count(0); i++) begin
    int psn = int'(tb_link_trace_field(0, i, TRACE_PSN));
    copies[psn] = copies.exists(psn) ? copies[psn] + 1 : 1;
    if (copies[psn] > most) most = copies[psn];
  end
  $display("tb: %s: NAK_RX +%0d, %0d timeouts, at most %0d copies of a PSN", what,
           naks_after - naks, timeouts_after - timeouts, most);
  check_goback_round(what, first, (first + lost) & PSN_MASK);
  check_loss_naks(what, delivered, naks_after - naks, acks);
  check(timeouts_after == timeouts && most <= 2, $sformatf(
        "%s: no timeout and at most two copies of a PSN for one loss (TIMEOUTS +%0d, %0d copies)",
        what,
        timeouts_after - timeouts,
        most
        ));
endtask

task automatic test_retx_wire_order();
  int losses[$] = '{2, 4};
  int qpn = 16'h0A51;
  if (!ci_form) losses = '{0, 1, 2, 3, 4, 5};
  reset_both();
  setup_read_engines();
  engine_enable(0);
  engine_enable(1);
  foreach (losses[i]) begin
    wire_order_run(qpn, qpn + 16'h0100, losses[i], ACKS_FIRST_NAK);
    wire_order_run(qpn + 1, qpn + 16'h0101, losses[i], ACKS_ONE_NAK);
    qpn += 2;
  end
  tb_link_ack_mode(1, ACKS_KEPT);
  final_checks();
endtask
`TB_REGISTER_TEST(retx_wire_order)

// Work posted while CONTROL.ENABLE is 0 waits until it is set
task automatic test_enable_send_hold();
  localparam int QP = 16'h0A61;
  localparam int PEER = 16'h0B61;
  localparam int HOLD = 4000;
  longint frames;
  logic [31:0] sent;
  logic [31:0] sent_after;
  reset_both();
  setup_read_engines();
  connect(0, QP, PEER, QP_READ_ATOMIC, MTU_1K);
  engine_enable(0);
  engine_enable(1);
  post_write(0, QP, 2000);
  wait_step("WRITE while enabled");
  quiesce();

  for (int step = 0; step < sized(4, 2); step++) begin
    $display("tb: ENABLE written 0, then a %s posted and rung", step % 2 ? "READ" : "WRITE");
    reg_write(0, REG_CONTROL, 32'd0);
    frames = tb_link_count(0, LINK_SENT);
    reg_read(0, REG_TX_PACKETS, sent);
    if (step % 2) post_read(0, QP, 1500);
    else post_write(0, QP, 1500);
    wait_cycles(HOLD);
    reg_read(0, REG_TX_PACKETS, sent_after);
    check(tb_link_count(0, LINK_SENT) == frames && sent_after == sent, $sformatf(
          "nothing sent in %0d cycles while ENABLE is 0 (%0d frames, TX_PACKETS +%0d)",
          HOLD,
          tb_link_count(
              0, LINK_SENT
          ) - frames,
          sent_after - sent
          ));
    check(tb_outstanding(0) != 0, "the WQE waits while ENABLE is 0");
    engine_enable(0);
    wait_progress("WQE after ENABLE is set", 20000, 100000);
    quiesce();
  end
  final_checks();
endtask
`TB_REGISTER_TEST(enable_send_hold)

// RETX_PACKETS against the frames the link saw sent again, for a READ and an atomic lost once
task automatic count_resends(input int qpn, input int peer, input int opcode, input int recovery);
  string names[3] = '{"SACK hole", "sequence-NAK go-back", "timeout"};
  int first = int'($urandom & PSN_MASK);
  longint frames = tb_link_count(0, LINK_RETX_FRAMES);
  logic [31:0] counted;
  logic [31:0] counted_after;
  string what = $sformatf(
      "%s lost once, recovered by %s", opcode == WQE_READ ? "READ" : "atomic", names[recovery]
  );
  connect(0, qpn, peer, QP_READ_ATOMIC, MTU_1K, first);
  tb_link_ack_mode(1, recovery == 1 ? ACKS_ONE_NAK : ACKS_KEPT);
  tb_link_drop_psn(0, peer, first, 1);
  reg_read(0, REG_RETX_PACKETS, counted);
  if (opcode == WQE_READ) post_read(0, qpn, 900, -1, -1, RING_NONE);
  else post_atomic(0, qpn, opcode, atomic_slot(1), 0, longint'($urandom), RING_NONE);
  if (recovery != 2) post_write(0, qpn, 300, WQE_WRITE, RING_NONE);
  ring_sq(0, qpn);
  wait_progress(what, 30000, 200000);
  settle();
  reg_read(0, REG_RETX_PACKETS, counted_after);
  $display("tb: %s: RETX_PACKETS +%0d, frames sent again %0d", what, counted_after - counted,
           tb_link_count(0, LINK_RETX_FRAMES) - frames);
  check(tb_link_count(0, LINK_RETX_FRAMES
        ) - frames >= 1 && longint'(counted_after - counted) == tb_link_count(0, LINK_RETX_FRAMES
        ) - frames, $sformatf(
        "%s: RETX_PACKETS +%0d, frames sent again %0d",
        what,
        counted_after - counted,
        tb_link_count(
            0, LINK_RETX_FRAMES
        ) - frames
        ));
endtask

task automatic test_retx_count_reads();
  int qpn = 16'h0A71;
  reset_both();
  setup_read_engines();
  engine_enable(0);
  engine_enable(1);
  for (int recovery = 0; recovery < 3; recovery++) begin
    count_resends(qpn, qpn + 16'h0100, WQE_READ, recovery);
    count_resends(qpn + 1, qpn + 16'h0101, WQE_FETCH_ADD, recovery);
    qpn += 2;
  end
  tb_link_ack_mode(1, ACKS_KEPT);
  final_checks();
endtask
`TB_REGISTER_TEST(retx_count_reads)
