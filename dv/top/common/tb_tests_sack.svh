// Loss recovery and selective acknowledgment tests

localparam int BITMAPS = 256;
localparam int TIMER_ENTRIES = 4096;
localparam int TIMEOUT_OFFSETS = 7;

// Requester events at engine 0's context cache, by the cycle each is first presented
longint requester_tick;
longint requester_tick_cycle;
longint requester_tick_period;
longint requester_deadline[int];
longint requester_expiries[int][$];
longint requester_ack_events[int][$];
bit requester_expiry_waiting;
bit requester_ack_waiting;

always @(posedge clk) begin
  if (g_engine[0].u_dut.u_timer_wheel.regs_tick_count != 32'(requester_tick)) begin
    requester_tick_period = cycle - requester_tick_cycle;
    requester_tick = longint'(g_engine[0].u_dut.u_timer_wheel.regs_tick_count);
    requester_tick_cycle = cycle;
  end
  if (g_engine[0].u_dut.u_ctx_cache.ctx_sched_wb_valid) begin
    requester_deadline[int'(g_engine[0].u_dut.u_ctx_cache.ctx_sched_wb_qpn)] =
        longint'(g_engine[0].u_dut.u_ctx_cache.ctx_sched_wb_req.deadline);
  end

  // Record an expiry or an ACK event once, in the cycle it is first valid
  if (g_engine[0].u_dut.u_ctx_cache.pb_client_valid[1]) begin
    if (!requester_expiry_waiting) begin
      requester_expiries[int'(g_engine[0].u_dut.u_ctx_cache.pb_client_op[1].qpn)].push_back(cycle);
    end
    requester_expiry_waiting = !g_engine[0].u_dut.u_ctx_cache.pb_client_ready[1];
  end else begin
    requester_expiry_waiting = 1'b0;
  end
  if (g_engine[0].u_dut.u_ctx_cache.rx_ctx_event_valid) begin
    if (!requester_ack_waiting && g_engine[0].u_dut.u_ctx_cache.rx_ctx_event.ev.opcode == 8'h11) begin
      requester_ack_events[int'(g_engine[0].u_dut.u_ctx_cache.rx_ctx_event.ev.qpn)].push_back(cycle);
    end
    requester_ack_waiting = !g_engine[0].u_dut.u_ctx_cache.rx_ctx_event_ready;
  end else begin
    requester_ack_waiting = 1'b0;
  end
end

// Data regions larger than the default, for long traffic
task automatic large_regions(input longint bytes);
  for (int e = 0; e < ENGINES; e++) begin
    region_base[e] = VA_BASE + 64'h0100_0000_0000 * e + 64'h0020_0000_0000;
    region_end[e]  = region_base[e] + bytes;
    data_next[e]   = region_base[e];
    region(e, DATA_REGION, RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE, region_base[e], bytes,
           data_key[e]);
  end
endtask

task automatic link_report(input string what);
  logic [31:0] timeouts;
  logic [31:0] stale;
  logic [31:0] pool_drops;
  for (int d = 0; d < ENGINES; d++) begin
    reg_read(d, REG_TIMEOUTS, timeouts);
    reg_read(d, REG_RX_STALE, stale);
    reg_read(d, REG_CACHE_DROP_POOL, pool_drops);
    $display("tb: %s: engine %0d counted %0d timeouts, %0d stale ACKs, %0d pending-pool drops",
             what, d, timeouts, stale, pool_drops);
    $display("tb: %s: engine %0d sent %0d data frames (%0d again) and %0d ACKs with SACK ranges",
             what, d, tb_link_count(d, LINK_DATA_SENT), tb_link_count(d, LINK_RETX_FRAMES),
             tb_link_count(d, LINK_SACK_ACKS));
    $display("tb: %s: link from engine %0d dropped %0d frames, %0d of them data", what, d,
             tb_link_count(d, LINK_DROPPED), tb_link_count(d, LINK_DROPPED_DATA));
  end
endtask

// Counters every SACK test reads at the end
task automatic check_no_bitmap_drops(input int limit);
  logic [31:0] value;
  for (int e = 0; e < ENGINES; e++) begin
    reg_read(e, REG_RX_DROP_NO_BITMAP, value);
    check(value <= 32'(limit), $sformatf(
          "engine %0d RX_DROP_NO_BITMAP %0d, at most %0d with bitmaps free", e, value, limit));
  end
endtask

task automatic check_sack_seen();
  longint seen = tb_link_count(0, LINK_SACK_ACKS) + tb_link_count(1, LINK_SACK_ACKS);
  check(seen > 0, "out-of-order arrivals drew ACKs with SACK ranges");
endtask

task automatic test_sack_random();
  localparam int PAIRS = 20;
  localparam int MESSAGES = 6;
  localparam int LINK_RX_VALID_CYCLES = 27;
  localparam int LINK_RX_HELD_CYCLES = 28;
  localparam int LINK_RX_LONGEST_HELD = 29;
  localparam int LINK_RX_SPAN = 30;
  localparam int LINK_RX_OFFERED_BYTES = 31;
  localparam int LINK_RX_WAIT_SUM = 32;
  localparam int LINK_RX_WAIT_MAX = 33;
  localparam int LINK_RX_WAIT_FRAMES = 34;
  localparam int LINK_RESENDS_EXEMPT = 35;
  localparam int LINK_RESENDS_LATE = 36;
  localparam int LINK_RX_BUSY_CYCLES = 38;
  localparam int LINK_RX_BEATS = 39;
  bit paced = $test$plusargs("unpaced") == 0;
  int stall = $test$plusargs("no_stall") != 0 ? 0 : 10;
  reset_both();
  setup_engines();
  large_regions(64'h0040_0000);
  for (int pair = 0; pair < PAIRS; pair++) begin
    connect(pair % 2, 16'h0A00 + pair, 16'h0B00 + pair, pair % 4 == 1 ? QP_IPV6 : 0, pair % 3);
  end

  // Aim forged frames at a canary region behind the window
  for (int e = 0; e < ENGINES; e++) begin
    int key;
    longint va = VA_BASE + 64'h0100_0000_0000 * e + 64'h0080_0000_0000;
    region(e, CANARY_REGION, RIGHT_REMOTE_WRITE, va, 64'h4000, key);
    tb_link_canary(e, key, va + 64);
  end
  for (int d = 0; d < ENGINES; d++) begin
    tb_link_config(d, 10, 10, 30, 5, 0, 0, 5, 80, 10, int'(paced), 40);
    set_stall(d, stall);
  end
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d QPs both ways with loss, reordering and duplication, links %s, %0d%% %s",
           2 * PAIRS, paced ? "paced at 200 Gb/s" : "unpaced", stall, "AXI stalls");
  for (int round = 0; round < 3; round++) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int i = 0; i < MESSAGES / 3; i++) begin
        post_write(pair % 2, 16'h0A00 + pair, 1 + int'($urandom % 16000),
                   i == 0 ? WQE_WRITE_IMM : WQE_WRITE, RING_NONE);
      end
      ring_sq(pair % 2, 16'h0A00 + pair);
    end
    wait_cycles(3000);
  end
  wait_complete("random impairments", 2000000);
  link_report("random impairments");

  // Report the receive rates and the resends Rule RX-1 makes no claim on
  for (int d = 0; d < ENGINES; d++) begin
    longint span = tb_link_count(d, LINK_RX_SPAN);
    longint frames = tb_link_count(d, LINK_RX_WAIT_FRAMES);
    longint busy = tb_link_count(d, LINK_RX_BUSY_CYCLES);
    if (span < 1) span = 1;
    if (frames < 1) frames = 1;
    if (busy < 1) busy = 1;
    $display("tb: receive port of engine %0d: offered %.1f, taken %.1f bytes a cycle in %0d cycles",
             1 - d, real'(tb_link_count(d, LINK_RX_OFFERED_BYTES)) / real'(span),
             real'(tb_link_count(d, LINK_BYTES_DELIVERED)) / real'(span), span);
    $display("tb: receive port of engine %0d: held back %0d of %0d valid cycles, longest %0d",
             1 - d, tb_link_count(d, LINK_RX_HELD_CYCLES), tb_link_count(d, LINK_RX_VALID_CYCLES),
             tb_link_count(d, LINK_RX_LONGEST_HELD));
    $display("tb: receive port of engine %0d: frames waited %.0f cycles in the link, %0d at most",
             1 - d, real'(tb_link_count(d, LINK_RX_WAIT_SUM)) / real'(frames),
             tb_link_count(d, LINK_RX_WAIT_MAX));
    $display("tb: receive port of engine %0d: %.1f bytes and %.2f beats a cycle in %0d cycles %s",
             1 - d, real'(tb_link_count(d, LINK_BYTES_DELIVERED)) / real'(busy),
             real'(tb_link_count(d, LINK_RX_BEATS)) / real'(busy), busy,
             "with a frame waiting");
    $display("tb: engine %0d sent %0d acknowledged PSNs again, %0d of them exempt from Rule RX-1",
             d, tb_link_count(d, LINK_RESENDS_LATE), tb_link_count(d, LINK_RESENDS_EXEMPT));
  end
  check_sack_seen();
  check_no_bitmap_drops(0);
  for (int d = 0; d < ENGINES; d++) begin
    tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
    set_stall(d, 0);
  end
  final_checks();
endtask
`TB_REGISTER_TEST(sack_random)

task automatic test_sack_wrap();
  int forward_holes[4] = '{24'hFFFFFA, 24'hFFFFFD, 24'h000001, 24'h000004};
  int reverse_holes[3] = '{24'hFFFFFE, 24'h000000, 24'h000003};
  logic [31:0] value;
  reset_both();
  setup_engines();
  connect(0, 16'h0811, 16'h0911, 0, 0, 24'hFFFFF8);
  connect(1, 16'h0912, 16'h0812, QP_IPV6, 1, 24'hFFFFFC);

  // Drop the first copy of PSNs on both sides of the wrap
  foreach (forward_holes[i]) tb_link_drop_psn(0, 16'h0911, forward_holes[i], 1);
  foreach (reverse_holes[i]) tb_link_drop_psn(1, 16'h0812, reverse_holes[i], 1);
  engine_enable(0);
  engine_enable(1);

  $display("tb: 16 packets from PSN 0xFFFFF8 and 10 from 0xFFFFFC, holes on both sides of 0");
  post_write(0, 16'h0811, 16 * 1024);
  post_write(1, 16'h0912, 5 * 2048, WQE_WRITE, RING_NONE);
  post_write(1, 16'h0912, 5 * 2048 - 100, WQE_WRITE_IMM);
  wait_complete("wrap with holes");
  link_report("wrap with holes");
  check(tb_link_count(0, LINK_DROPPED_DATA) == 4 && tb_link_count(1, LINK_DROPPED_DATA) == 3,
        "every planned hole was dropped once");

  // Place holes more than a window past the start of one message
  begin
    int first = tb_model_next_psn(0, 16'h0811);
    $display("tb: 300-packet message from PSN 0x%06h, holes at packets 270 and 290", first);
    tb_link_drop_psn(0, 16'h0911, (first + 270) & 24'hFFFFFF, 1);
    tb_link_drop_psn(0, 16'h0911, (first + 290) & 24'hFFFFFF, 1);
    post_write(0, 16'h0811, 300 * 1024 - 17);
    wait_complete("long message with holes");
    check(tb_link_count(0, LINK_DROPPED_DATA) == 6, "both holes of the long message dropped");
  end
  check_sack_seen();
  check_no_bitmap_drops(0);

  // Recover the holes without a timeout
  for (int e = 0; e < ENGINES; e++) begin
    reg_read(e, REG_TIMEOUTS, value);
    check(value == 0, $sformatf("engine %0d TIMEOUTS %0d, expected 0", e, value));
  end
  final_checks();
endtask
`TB_REGISTER_TEST(sack_wrap)

// One hole, with the ACK that fills it released at a chosen cycle near the timeout
task automatic timeout_attempt(input int qpn, input int peer_qpn, input bit calibrate,
                               input longint offset, inout longint expiry_lag,
                               inout longint ack_lag, output longint delta);
  int hole = (tb_model_next_psn(0, qpn) + 1) & 24'hFFFFFF;
  longint deadline_cycle;
  longint release_at;
  longint expiry;
  longint ack;
  int waited = 0;
  requester_expiries[qpn].delete();
  requester_ack_events[qpn].delete();
  tb_link_drop_psn(0, peer_qpn, hole, 1);
  tb_link_hold_acks(1, qpn, hole);
  post_write(0, qpn, 4 * 1024);

  // Wait for the filling ACK to be held
  while (tb_link_held(1) == 0 && waited < 20000) begin
    wait_cycles(10);
    waited += 10;
  end
  check(tb_link_held(1) != 0, $sformatf("QP 0x%0h hole filled within 20000 cycles", qpn));
  wait_cycles(200);

  // Predict the expiry cycle from the deadline in REQ and the tick count
  deadline_cycle = requester_tick_cycle +
      (requester_deadline[qpn] - requester_tick) * requester_tick_period;
  release_at = calibrate ? deadline_cycle + 300 : deadline_cycle + expiry_lag - ack_lag + offset;
  check(release_at > cycle + 2, $sformatf(
        "QP 0x%0h release at %0d still ahead (now %0d)", qpn, release_at, cycle));
  tb_link_release(1, release_at);
  while (cycle < release_at + 400) wait_cycles(10);

  // Pair the expiry at the deadline with the first ACK event after the release
  expiry = -1;
  ack = -1;
  foreach (requester_expiries[qpn][i]) begin
    if (expiry < 0 && requester_expiries[qpn][i] >= deadline_cycle - TICK_CYCLES / 2) begin
      expiry = requester_expiries[qpn][i];
    end
  end
  foreach (requester_ack_events[qpn][i]) begin
    if (ack < 0 && requester_ack_events[qpn][i] >= release_at) ack = requester_ack_events[qpn][i];
  end
  check(expiry >= 0 && ack >= 0, $sformatf(
        "QP 0x%0h expiry (%0d) and held ACK (%0d) both reached the context cache", qpn, expiry,
        ack));
  if (calibrate) begin
    expiry_lag = expiry - deadline_cycle;
    ack_lag = ack - release_at;
  end
  delta = ack - expiry;
  $display("tb: QP 0x%0h deadline tick %0d, expiry at %0d, filling ACK at %0d (%0d cycles apart)",
           qpn, requester_deadline[qpn], expiry, ack, delta);
  wait_complete("timeout attempt");
endtask

task automatic test_sack_timeout_ack();
  longint offsets[TIMEOUT_OFFSETS] = '{0, 0, -1, 1, 0, -2, 2};
  longint expiry_lag = 0;
  longint ack_lag = 0;
  longint delta;
  int same_cycle = 0;
  logic [31:0] value;
  reset_both();
  setup_engines();
  for (int i = 0; i <= TIMEOUT_OFFSETS; i++) connect(0, 16'h0C00 + i, 16'h0D00 + i, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: calibrate the expiry and ACK paths on a timeout that comes first");
  timeout_attempt(16'h0C00, 16'h0D00, 1, 0, expiry_lag, ack_lag, delta);
  $display("tb: expiry %0d cycles after its tick, ACK event %0d cycles after its release",
           expiry_lag, ack_lag);

  $display("tb: release the filling ACK around the expiry cycle");
  for (int i = 0; i < TIMEOUT_OFFSETS; i++) begin
    timeout_attempt(16'h0C01 + i, 16'h0D01 + i, 0, offsets[i], expiry_lag, ack_lag, delta);
    if (delta == 0) same_cycle++;
  end
  check(same_cycle > 0, $sformatf(
        "the filling ACK met its expiry at the context cache in one cycle in %0d of %0d attempts",
        same_cycle, TIMEOUT_OFFSETS));
  reg_read(0, REG_TIMEOUTS, value);
  $display("tb: requester counted %0d timeouts", value);
  link_report("timeout meets its ACK");

  // Let the last deadlines pass, so every expiry has freed its timer entry
  wait_cycles((TIMEOUT_TICKS + 8) * TICK_CYCLES);
  check(g_engine[0].u_dut.u_timer_wheel.timer_pool_count == TIMER_ENTRIES &&
        g_engine[1].u_dut.u_timer_wheel.timer_pool_count == TIMER_ENTRIES, $sformatf(
        "timer entries free at the end: %0d and %0d of %0d",
        g_engine[0].u_dut.u_timer_wheel.timer_pool_count,
        g_engine[1].u_dut.u_timer_wheel.timer_pool_count, TIMER_ENTRIES));
  final_checks();
endtask
`TB_REGISTER_TEST(sack_timeout_ack)

// Wait until the link has dropped the held PSN toward every listed QP and sent the packets behind it
task automatic wait_holes(input int d, input int peers[$], input int psns[$], input int packets,
                          input int limit = 400000);
  int waited = 0;
  int open = 0;
  while (waited < limit) begin
    open = 0;
    foreach (peers[i]) begin
      if (tb_link_drop_count(d, peers[i], psns[i]) > 0 &&
          tb_link_qp_frames(d, peers[i]) >= longint'(packets)) begin
        open++;
      end
    end
    if (open == peers.size()) break;
    wait_cycles(200);
    waited += 200;
  end
  $display("tb: %0d of %0d holes from engine %0d open after %0d cycles", open, peers.size(), d,
           waited);
  check(open == peers.size(), $sformatf(
        "engine %0d: every one of %0d QPs holds its hole within %0d cycles (%0d do)", d,
        peers.size(), limit, open));
endtask

import "DPI-C" function int tb_link_qp_sequence_naks(
  input int engine,
  input int qpn
);
import "DPI-C" function int tb_link_psn_state(
  input int d,
  input int qpn,
  input int psn
);

// Wait until the responder has answered the packet behind every held hole, with SACK ranges
// (a bitmap lent) or with a sequence NAK (none left)
task automatic wait_answered(input int d, input int peers[$], input int psns[$], input int limit);
  int waited = 0;
  int answered = 0;
  int shown = 0;
  while (waited < limit) begin
    answered = 0;
    foreach (peers[i]) begin
      if (tb_link_qp_sacked(1 - d, peers[i]) != 0 ||
          tb_link_qp_sequence_naks(1 - d, peers[i]) != 0) begin
        answered++;
      end
    end
    if (answered == peers.size()) break;
    wait_cycles(500);
    waited += 500;
  end
  $display("tb: engine %0d answered the packet behind %0d of %0d holes after %0d cycles", 1 - d,
           answered, peers.size(), waited);
  check(answered == peers.size(), $sformatf(
        "engine %0d answered the packet behind the hole of each of %0d QPs within %0d cycles (%0d did)",
        1 - d, peers.size(), limit, answered));

  // Show where the packet behind a hole stopped, and the responder's drop counters
  if (answered != peers.size()) begin
    logic [31:0] value;
    for (int reason = 0; reason < DROP_REASONS; reason++) begin
      reg_read(1 - d, REG_RX_DROP_BASE + 16'(4 * reason), value);
      if (value != 0) $display("tb: engine %0d drop counter %0d reads %0d", 1 - d, reason, value);
    end
    reg_read(1 - d, REG_CACHE_DROP_POOL, value);
    $display("tb: engine %0d CACHE_DROP_POOL reads %0d", 1 - d, value);
    reg_read(1 - d, REG_CACHE_DROP_MISS, value);
    $display("tb: engine %0d CACHE_DROP_MISS reads %0d", 1 - d, value);
  end
  foreach (peers[i]) begin
    if (shown < 8 && tb_link_qp_sacked(1 - d, peers[i]) == 0 &&
        tb_link_qp_sequence_naks(1 - d, peers[i]) == 0) begin
      int state = tb_link_psn_state(d, peers[i], (psns[i] + 1) & 24'hFFFFFF);
      $display("tb: engine %0d QP %0d: hole PSN 0x%06x dropped %0d times, next PSN %s, %s, %0d frames",
               1 - d, peers[i], psns[i], tb_link_drop_count(d, peers[i], psns[i]),
               state[0] ? "sent" : "never sent", state[1] ? "delivered" : "not delivered",
               tb_link_qp_frames(d, peers[i]));
      shown++;
    end
  end
endtask

task automatic test_sack_pools();
  localparam int QPS_FULL = BITMAPS + 32;
  localparam int QPS_CI = BITMAPS + 8;
  localparam int HANDOFFS = 4;
  localparam int TICK = 512;
  localparam int TIMEOUT_CYCLES = TIMEOUT_TICKS * TICK;
  localparam int HOLE_LIMIT = 200000;
  localparam int FALLBACK_LIMIT = 4 * TIMEOUT_CYCLES;
  localparam int RECOVERY_LIMIT = 16 * TIMEOUT_CYCLES;
  // Every timeout of a held hole costs a retry, so allow one for each timeout of the longest
  // hold the waits permit (both directions' hole waits and the fall-back wait), and four more
  localparam int RETRY_LIMIT = (2 * HOLE_LIMIT + FALLBACK_LIMIT) / TIMEOUT_CYCLES + 4;
  int qps = $test$plusargs("ci") ? QPS_CI : QPS_FULL;
  int requester_base[ENGINES] = '{16'h1000, 16'h3000};
  int responder_base[ENGINES] = '{16'h2000, 16'h4000};
  int holes[ENGINES][$];
  int peers[ENGINES][$];
  int starved[ENGINES][$];
  logic [31:0] no_bitmap[ENGINES];
  logic [31:0] fallbacks[ENGINES];
  logic [31:0] value;
  reset_both();
  check_pool_registers();

  // Ticks of 512 cycles, so the held holes cost few retries
  setup_engines(TICK);
  for (int i = 0; i < qps; i++) begin
    for (int e = 0; e < ENGINES; e++) begin
      connect(e, requester_base[e] + i, responder_base[e] + i, 0, 0, -1, -1, RETRY_LIMIT);
    end
  end
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d QPs each way with a retry limit of %0d, every copy of each first PSN dropped until all hold a hole",
           qps, RETRY_LIMIT);
  for (int e = 0; e < ENGINES; e++) begin
    for (int i = 0; i < qps; i++) begin
      holes[e].push_back(tb_model_next_psn(e, requester_base[e] + i));
      peers[e].push_back(responder_base[e] + i);
      tb_link_drop_psn(e, peers[e][i], holes[e][i], -1);
    end
  end
  for (int i = 0; i < qps; i++) begin
    for (int e = 0; e < ENGINES; e++) begin
      post_write(e, requester_base[e] + i, 1 + int'($urandom % 200), WQE_WRITE, RING_NONE);
      post_write(e, requester_base[e] + i, 1 + int'($urandom % 200));
    end
  end
  for (int e = 0; e < ENGINES; e++) wait_answered(e, peers[e], holes[e], HOLE_LIMIT);
  wait_cycles(3000);

  // Check that both pools of each direction ran dry, the responder's by its drops and NAKs
  for (int e = 0; e < ENGINES; e++) begin
    int responder = 1 - e;
    int sacked = 0;
    int repeated = 0;
    foreach (peers[e][i]) begin
      int naks = tb_link_qp_sequence_naks(responder, peers[e][i]);
      if (tb_link_qp_sacked(responder, peers[e][i]) != 0) begin
        sacked++;
        if (naks != 0) repeated++;
      end else if (naks != 0) begin
        starved[e].push_back(i);
        if (naks != 1) repeated++;
      end
    end
    reg_read(responder, REG_RX_DROP_NO_BITMAP, no_bitmap[responder]);
    $display("tb: engine %0d: %0d QPs sent SACK ranges, %0d sequence NAKs, %0d packets dropped without a bitmap",
             responder, sacked, starved[e].size(), no_bitmap[responder]);
    check(sacked == BITMAPS, $sformatf(
          "engine %0d sent SACK ranges for %0d QPs, one per bitmap of %0d", responder, sacked,
          BITMAPS));
    check(starved[e].size() == qps - BITMAPS, $sformatf(
          "engine %0d sent sequence NAKs for %0d QPs without SACK ranges, expected %0d", responder,
          starved[e].size(), qps - BITMAPS));
    check(repeated == 0, $sformatf(
          "engine %0d: %0d QPs drew a sequence NAK other than the one for their first drop at epsn",
          responder, repeated));
    check(no_bitmap[responder] >= 32'(qps - BITMAPS), $sformatf(
          "engine %0d RX_DROP_NO_BITMAP %0d, at least %0d with %0d holes and %0d bitmaps",
          responder, no_bitmap[responder], qps - BITMAPS, qps, BITMAPS));
    check(tb_link_bitmaps_lent(e) == BITMAPS, $sformatf(
          "engine %0d requester borrowed %0d bitmaps as the ACKs show, expected %0d", e,
          tb_link_bitmaps_lent(e), BITMAPS));
    check_pool_free(responder, POOL_RESPONDER_BITMAPS, 0, "holes open");
    check_pool_free(e, POOL_REQUESTER_BITMAPS, 0, "holes open");
  end

  // Fill a few SACKed holes but hold their ACKs, so the responder lends the freed bitmaps to
  // starved QPs while their requester still finds its pool empty
  $display("tb: fill %0d SACKed holes each way with their ACKs held back", HANDOFFS);
  for (int e = 0; e < ENGINES; e++) begin
    int filled = 0;
    foreach (peers[e][i]) begin
      if (filled < HANDOFFS && tb_link_qp_sacked(1 - e, peers[e][i]) != 0) begin
        tb_link_hold_acks(1 - e, requester_base[e] + i, holes[e][i]);
        tb_link_drop_stop(e, peers[e][i]);
        filled++;
      end
    end
    check(filled == HANDOFFS, $sformatf("engine %0d has %0d SACKed holes to fill", e, filled));
  end
  begin
    int waited = 0;
    do begin
      wait_cycles(1000);
      waited += 1000;
      for (int e = 0; e < ENGINES; e++) reg_read(e, REG_RETX_FALLBACKS, fallbacks[e]);
    end while ((fallbacks[0] < HANDOFFS || fallbacks[1] < HANDOFFS) && waited < FALLBACK_LIMIT);
    $display("tb: waited %0d cycles for %0d fallbacks on each engine", waited, HANDOFFS);
  end

  // Check the fall-back and the drops while both pools stay empty
  for (int e = 0; e < ENGINES; e++) begin
    int responder = 1 - e;
    int lent = 0;
    int repeated = 0;
    foreach (starved[e][j]) begin
      int i = starved[e][j];
      if (tb_link_qp_sacked(responder, peers[e][i]) != 0) lent++;
      if (tb_link_qp_sequence_naks(responder, peers[e][i]) != 1) repeated++;
    end
    $display("tb: engine %0d counted %0d fallbacks and ignored the ranges of %0d ACKs, %0d starved QPs now SACKed",
             e, fallbacks[e], tb_link_count(responder, LINK_RANGES_IGNORED), lent);
    check(fallbacks[e] == HANDOFFS, $sformatf(
          "engine %0d requester went back from the acknowledged PSN %0d times with its pool empty within %0d cycles, once for each of %0d starved QPs lent a bitmap",
          e, fallbacks[e], FALLBACK_LIMIT, HANDOFFS));
    check(tb_link_count(responder, LINK_RANGES_IGNORED) != 0, $sformatf(
          "engine %0d requester ignored the ranges of an ACK with its pool empty", e));
    check(lent == HANDOFFS, $sformatf(
          "engine %0d lent the %0d bitmaps freed by filled holes to %0d starved QPs", responder,
          HANDOFFS, lent));
    check(repeated == 0, $sformatf(
          "engine %0d: %0d starved QPs drew more than one sequence NAK while epsn stayed",
          responder, repeated));
    reg_read(responder, REG_RX_DROP_NO_BITMAP, value);
    check(value > no_bitmap[responder], $sformatf(
          "engine %0d still drops packets without a bitmap while its requester peer falls back (%0d, was %0d)",
          responder, value, no_bitmap[responder]));
    check_pool_free(responder, POOL_RESPONDER_BITMAPS, 0, "both pools exhausted");
    check_pool_free(e, POOL_REQUESTER_BITMAPS, 0, "both pools exhausted");
  end

  $display("tb: release the held ACKs and open every hole");
  for (int d = 0; d < ENGINES; d++) begin
    tb_link_release(d, cycle + 10);
    tb_link_drop_clear(d);
  end
  wait_complete("holes in every QP", RECOVERY_LIMIT);
  link_report("both pools exhausted");
  quiesce();
  check_pools_full("after the holes");
  final_checks();
endtask
`TB_REGISTER_TEST(sack_pools)

// Figures of one run of sack_recovery, summed over both directions of the link
typedef struct {
  longint cycles;
  longint data_bytes;
  longint retx_bytes;
  longint dropped_bytes;
  longint dropped_frames;
  longint timeouts;
} recovery_figures_t;

// Requester QPs of sack_recovery on each engine, and their peers
localparam int RECOVERY_QP[ENGINES] = '{'h0E00, 'h0F10};
localparam int RECOVERY_PEER[ENGINES] = '{'h0F00, 'h0E10};

function automatic longint link_total(input int which);
  return tb_link_count(0, which) + tb_link_count(1, which);
endfunction

task automatic timeouts_total(output longint total);
  logic [31:0] value;
  total = 0;
  for (int e = 0; e < ENGINES; e++) begin
    reg_read(e, REG_TIMEOUTS, value);
    total += longint'(value);
  end
endtask

// Print every timeout of either requester, read in its retransmission unit's execute stage,
// with its QP's acknowledged and next PSN and deadline, under +recovery_trace
bit recovery_trace;
always @(posedge clk) begin
  if (recovery_trace && g_engine[0].u_dut.u_retx.u_exec.ctx_exec_b_valid &&
      (g_engine[0].u_dut.u_retx.u_exec.verdict.timer_timeout ||
       g_engine[0].u_dut.u_retx.u_exec.verdict.timer_retry_err)) begin
    $display("tb: trace: engine 0 timeout at cycle %0d, QP 0x%04h, acked PSN 0x%06h, next PSN 0x%06h, deadline tick %0d, tick %0d",
             cycle, g_engine[0].u_dut.u_retx.u_exec.op.qpn,
             g_engine[0].u_dut.u_retx.u_exec.req.acked_psn,
             g_engine[0].u_dut.u_retx.u_exec.req.next_psn,
             g_engine[0].u_dut.u_retx.u_exec.req.deadline, requester_tick);
  end
  if (recovery_trace && g_engine[1].u_dut.u_retx.u_exec.ctx_exec_b_valid &&
      (g_engine[1].u_dut.u_retx.u_exec.verdict.timer_timeout ||
       g_engine[1].u_dut.u_retx.u_exec.verdict.timer_retry_err)) begin
    $display("tb: trace: engine 1 timeout at cycle %0d, QP 0x%04h, acked PSN 0x%06h, next PSN 0x%06h, deadline tick %0d",
             cycle, g_engine[1].u_dut.u_retx.u_exec.op.qpn,
             g_engine[1].u_dut.u_retx.u_exec.req.acked_psn,
             g_engine[1].u_dut.u_retx.u_exec.req.next_psn,
             g_engine[1].u_dut.u_retx.u_exec.req.deadline);
  end
end

// Print the header of every frame that an engine takes from its receive port, in the cycle of
// its last beat, under +recovery_trace. The first beat holds the base and ACK headers of an
// untagged IPv4 frame.
logic [511:0] recovery_first_beat[ENGINES];
bit recovery_in_frame[ENGINES];
always @(posedge clk) begin
  for (int e = 0; e < ENGINES; e++) begin
    if (recovery_trace && rx_tvalid[e] && rx_tready[e]) begin
      if (!recovery_in_frame[e]) recovery_first_beat[e] = rx_tdata[e];
      recovery_in_frame[e] = !rx_tlast[e];
      if (rx_tlast[e]) begin
        $display("tb: trace: engine %0d received opcode 0x%02h QP 0x%06h PSN 0x%06h cum 0x%06h at cycle %0d",
                 e, recovery_first_beat[e][8*42+:8],
                 {recovery_first_beat[e][8*47+:8], recovery_first_beat[e][8*48+:8],
                  recovery_first_beat[e][8*49+:8]},
                 {recovery_first_beat[e][8*51+:8], recovery_first_beat[e][8*52+:8],
                  recovery_first_beat[e][8*53+:8]},
                 {recovery_first_beat[e][8*59+:8], recovery_first_beat[e][8*60+:8],
                  recovery_first_beat[e][8*61+:8]}, cycle);
      end
    end
  end
end

// Same traffic on every QP, timed from the first doorbell to the last completion. Each QP
// writes its messages round robin into its own ring of target buffers, and an engine posts a
// message only while fewer than a cap are outstanding on it, so the send queues never fill and
// a buffer is written again only when the window has long passed the message before. Engine 0
// always sends, and with two ways engine 1 sends the same traffic back on QPs of its own.
task automatic recovery_run(input int ways, input int qps, input int messages, input int length,
                            input longint targets[], output recovery_figures_t figures);
  localparam int OUTSTANDING_CAP = 128;
  localparam int REPORT_EVERY = 1000000;
  localparam int STALL_CYCLES = 100000;
  longint start;
  longint last_progress;
  longint next_report;
  longint timeouts_before;
  longint timeouts_after;
  int last_outstanding;
  longint last_frames;
  int posted[ENGINES] = '{0, 0};
  int total = qps * messages;
  int ring = targets.size() / (ways * qps);
  longint source_next[ENGINES];
  longint retx_before = link_total(LINK_RETX_BYTES);
  longint dropped_before = link_total(LINK_DROPPED_BYTES);
  longint frames_before = link_total(LINK_DROPPED_DATA);
  longint data_before = link_total(LINK_DATA_BYTES);
  for (int e = 0; e < ENGINES; e++) source_next[e] = data_next[e];
  timeouts_total(timeouts_before);
  start = cycle;
  next_report = cycle + REPORT_EVERY;
  last_outstanding = 0;
  last_frames = 0;
  last_progress = cycle;
  while ((posted[0] < total || posted[ways-1] < total ||
          tb_outstanding(0) + tb_outstanding(1) != 0) &&
         cycle - last_progress < STALL_CYCLES) begin
    // Post while under the cap, each engine reading every source from one area
    for (int e = 0; e < ways; e++) begin
      while (posted[e] < total && tb_outstanding(e) < OUTSTANDING_CAP) begin
        int pair = posted[e] % qps;
        int index = posted[e] / qps;
        data_next[e] = source_next[e];
        post_write(e, RECOVERY_QP[e] + pair, length, WQE_WRITE, RING_SQ, -1,
                   targets[(e*qps+pair)*ring+index%ring]);
        posted[e]++;
      end
    end
    wait_cycles(16);

    // Stop a run that neither completes nor sends anything for STALL_CYCLES, because it has
    // stalled. A QP's first message can take longer than that to complete.
    if (tb_outstanding(0) + tb_outstanding(1) != last_outstanding ||
        link_total(LINK_SENT) != last_frames || posted[0] < total || posted[ways-1] < total) begin
      last_outstanding = tb_outstanding(0) + tb_outstanding(1);
      last_frames = link_total(LINK_SENT);
      last_progress = cycle;
    end
    if (cycle >= next_report) begin
      $display("tb: %0d and %0d of %0d messages posted, %0d and %0d outstanding, %0d data frames dropped at cycle %0d",
               posted[0], posted[ways-1], total, tb_outstanding(0), tb_outstanding(1),
               link_total(LINK_DROPPED_DATA) - frames_before, cycle);
      $fflush;
      next_report = cycle + REPORT_EVERY;
    end
  end
  for (int e = 0; e < ENGINES; e++) data_next[e] = source_next[e] + length + 128;
  check(posted[0] == total && posted[ways-1] == total &&
        tb_outstanding(0) + tb_outstanding(1) == 0, "recovery traffic completed");
  if (tb_outstanding(0) + tb_outstanding(1) != 0) begin
    tb_outstanding_report(0);
    tb_outstanding_report(1);
  end
  figures.cycles = cycle - start;
  timeouts_total(timeouts_after);
  figures.timeouts = timeouts_after - timeouts_before;
  figures.retx_bytes = link_total(LINK_RETX_BYTES) - retx_before;
  figures.dropped_bytes = link_total(LINK_DROPPED_BYTES) - dropped_before;
  figures.dropped_frames = link_total(LINK_DROPPED_DATA) - frames_before;
  figures.data_bytes = link_total(LINK_DATA_BYTES) - data_before;
endtask

// The measured sample of at least 200 dropped frames needs +recovery_sample. Without it the
// test runs a regression form, +ci runs a short form, and +recovery_messages=N sets any size.
// +recovery_ways=2 sends the same traffic from both engines, with the sample's messages split
// between them. +recovery_run=lossless or +recovery_run=lossy runs one
// of the two runs alone, so that the runs of the sample can go side by side, and the recovery
// target compares their cycles. Only the sample is checked against the targets. A shorter form
// drops too few frames for the ratios, and one loss recovered by a timeout costs a large part
// of its run, so it prints the figures and checks only that every dropped byte was sent again.
task automatic test_sack_recovery();
  localparam int FULL_QPS = 16;
  localparam int SHORT_QPS = 4;
  localparam int MTU_4K = 2;
  localparam int LENGTH = 256 * 1024;
  localparam int TARGETS = 8;
  localparam int SAMPLE_MESSAGES = 250;
  localparam int REGRESS_MESSAGES = 16;
  localparam int SHORT_MESSAGES = 1;
  localparam int SAMPLE_FRAMES = 200;
  localparam int LOSS_PER_MILLE = 1;
  localparam int SHORT_LOSS_PER_MILLE = 20;
  localparam longint SHORT_CYCLE_LIMIT = 150_000;
  localparam real RETX_TARGET = 1.5;
  localparam real GOODPUT_TARGET = 0.97;

  // Set the timeout above the worst time from a PSN's assignment to its ACK at this load.
  // The deadline runs from the assignment, and at 4 KB MTU a packet then waits behind up to
  // about 50 others in the transmit path (about 4,700 cycles at link rate) before it leaves,
  // so the bench's 64 ticks (4,096 cycles) time out QPs whose packets were never lost.
  localparam int RECOVERY_TIMEOUT_TICKS = 256;
  localparam string SHORT_NOTE = " (short form, not checked)";
  int messages;
  int qps;
  int loss;
  int ways;
  int timeout_ticks;
  bit sample;
  bit run_lossless;
  bit run_lossy;
  string run_name;
  longint targets[];
  recovery_figures_t lossless;
  recovery_figures_t lossy;
  real retx_ratio;
  real goodput_ratio;
  sample = $test$plusargs("recovery_sample");
  recovery_trace = $test$plusargs("recovery_trace");
  timeout_ticks = RECOVERY_TIMEOUT_TICKS;
  void'($value$plusargs("recovery_timeout_ticks=%d", timeout_ticks));
  ways = 1;
  void'($value$plusargs("recovery_ways=%d", ways));
  check(ways == 1 || ways == ENGINES, $sformatf("+recovery_ways=%0d is 1 or 2", ways));
  ways = ways == 1 ? 1 : ENGINES;

  // Split the sample's messages between the ways, so its frame count stays
  messages = sample ? SAMPLE_MESSAGES / ways :
             $test$plusargs("ci") ? SHORT_MESSAGES : REGRESS_MESSAGES;
  void'($value$plusargs("recovery_messages=%d", messages));
  run_name = "both";
  void'($value$plusargs("recovery_run=%s", run_name));
  run_lossless = run_name != "lossy";
  run_lossy = run_name != "lossless";
  check(run_name == "both" || run_name == "lossless" || run_name == "lossy", $sformatf(
        "+recovery_run=%0s names lossless, lossy or both", run_name));

  // Give the short form a higher loss, so its few frames still lose several
  qps = $test$plusargs("ci") && !sample ? SHORT_QPS : FULL_QPS;
  loss = $test$plusargs("ci") && !sample ? SHORT_LOSS_PER_MILLE : LOSS_PER_MILLE;

  // Keep the short form's budget to a few times its traffic, so a stalled run ends early
  if ($test$plusargs("ci") && !sample && !$test$plusargs("cycle_limit")) begin
    cycle_limit = SHORT_CYCLE_LIMIT;
  end
  reset_both();
  setup_engines();
  large_regions(64'h0400_0000);
  for (int e = 0; e < ways; e++) begin
    for (int pair = 0; pair < qps; pair++) begin
      connect(e, RECOVERY_QP[e] + pair, RECOVERY_PEER[e] + pair, 0, MTU_4K, -1, -1, 7, -1,
              timeout_ticks);
    end
  end

  // Give every QP its ring of targets on the other engine
  targets = new[ways * qps * TARGETS];
  foreach (targets[t]) targets[t] = buffer(1 - t / (qps * TARGETS), LENGTH);

  // Pace both directions to 200 Gb/s
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 1, 40);
  engine_enable(0);
  engine_enable(1);

  if (run_lossless) begin
    $display("tb: lossless run, %0d QPs %0s of %0d messages of %0d bytes at 4 KB MTU%0s", qps,
             ways == ENGINES ? "each way" : "from engine 0", messages, LENGTH,
             sample ? ", measured sample" : ", short form");
    recovery_run(ways, qps, messages, LENGTH, targets, lossless);
    $display("tb: recovery: lossless run %0d cycles, %0d payload bytes sent, %0d sent again, %0d timeouts",
             lossless.cycles, lossless.data_bytes, lossless.retx_bytes, lossless.timeouts);
    check(lossless.timeouts == 0 && lossless.retx_bytes == 0, $sformatf(
          "lossless run with %0d timeouts and %0d bytes sent again, none expected with %0d-tick timeouts",
          lossless.timeouts, lossless.retx_bytes, timeout_ticks));
    quiesce();
  end

  if (run_lossy) begin
    $display("tb: %0d per mille random loss both ways, %0d QPs %0s of %0d messages of %0d bytes",
             loss, qps, ways == ENGINES ? "each way" : "from engine 0", messages, LENGTH);
    for (int d = 0; d < ENGINES; d++) tb_link_config(d, loss, 0, 0, 0, 0, 0, 0, 100, 0, 1, 40);
    recovery_run(ways, qps, messages, LENGTH, targets, lossy);
    for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 1, 40);

    // Report and check the figures
    retx_ratio = lossy.dropped_bytes == 0 ? 0.0 :
                 real'(lossy.retx_bytes) / real'(lossy.dropped_bytes);
    $display("tb: recovery: lossy run %0d cycles, %0d timeouts", lossy.cycles, lossy.timeouts);
    $display("tb: recovery: dropped %0d payload bytes in %0d frames, retransmitted %0d bytes%0s",
             lossy.dropped_bytes, lossy.dropped_frames, lossy.retx_bytes,
             sample ? "" : " (short form)");
    $display("tb: recovery: retransmitted over dropped bytes %0.3f, target at most %0.2f%0s",
             retx_ratio, RETX_TARGET, sample ? "" : SHORT_NOTE);
    check(lossy.dropped_bytes > 0, "the lossy run dropped payload, so the ratio can be measured");

    // Require a resend for every dropped copy. Every PSN reached the responder at least once, so
    // each PSN was sent at least once more than it was dropped.
    check(lossy.retx_bytes >= lossy.dropped_bytes, $sformatf(
          "retransmitted %0d payload bytes, at least the %0d dropped", lossy.retx_bytes,
          lossy.dropped_bytes));

    // Check the targets on the measured sample only
    if (sample) begin
      check(lossy.dropped_frames >= SAMPLE_FRAMES, $sformatf(
            "%0d dropped data frames, the figures need at least %0d", lossy.dropped_frames,
            SAMPLE_FRAMES));
      check(retx_ratio <= RETX_TARGET, $sformatf(
            "retransmitted bytes %0.3f times the dropped bytes, target at most %0.2f",
            retx_ratio, RETX_TARGET));
    end
  end

  // Compare the runs here when both ran, or else in the recovery target
  if (run_lossless && run_lossy) begin
    goodput_ratio = real'(lossless.cycles) / real'(lossy.cycles);
    $display("tb: recovery: goodput %0.4f of the lossless run, target %0.2f%0s", goodput_ratio,
             GOODPUT_TARGET, sample ? "" : SHORT_NOTE);
    if (sample) begin
      check(goodput_ratio >= GOODPUT_TARGET, $sformatf(
            "goodput %0.4f of the lossless run, target at least %0.2f", goodput_ratio,
            GOODPUT_TARGET));
    end
  end
  link_report("recovery");
  final_checks();
endtask
`TB_REGISTER_TEST(sack_recovery)
