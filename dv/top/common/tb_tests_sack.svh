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
    tb_link_config(d, 10, 10, 30, 5, 0, 0, 5, 80, 10, 0, 40);
    set_stall(d, 10);
  end
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d QPs both ways with loss, reordering and duplication", 2 * PAIRS);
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

function automatic longint new_frames(input int d);
  return tb_link_count(d, LINK_DATA_SENT) - tb_link_count(d, LINK_RETX_FRAMES);
endfunction

task automatic test_sack_pools();
  localparam int QPS = BITMAPS + 32;
  logic [31:0] value;
  reset_both();

  // Ticks of 512 cycles, so the closed holes outlast the sending with few retries
  setup_engines(512);
  for (int i = 0; i < QPS; i++) begin
    connect(0, 16'h1000 + i, 16'h2000 + i, 0, 0);
    connect(1, 16'h3000 + i, 16'h4000 + i, 0, 0);
  end
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d QPs each way with a hole held open behind one packet", QPS);
  for (int i = 0; i < QPS; i++) begin
    tb_link_drop_psn(0, 16'h2000 + i, tb_model_next_psn(0, 16'h1000 + i), -1);
    tb_link_drop_psn(1, 16'h4000 + i, tb_model_next_psn(1, 16'h3000 + i), -1);
  end
  for (int i = 0; i < QPS; i++) begin
    for (int e = 0; e < ENGINES; e++) begin
      int qpn = (e == 0 ? 16'h1000 : 16'h3000) + i;
      post_write(e, qpn, 1 + int'($urandom % 200), WQE_WRITE, RING_NONE);
      post_write(e, qpn, 1 + int'($urandom % 200), i % 8 == 0 ? WQE_WRITE_IMM : WQE_WRITE);
    end
  end

  // Wait until every second packet has reached its responder
  begin
    int waited = 0;
    while ((new_frames(0) < 2 * QPS || new_frames(1) < 2 * QPS) && waited < 300000) begin
      wait_cycles(100);
      waited += 100;
    end
    check(waited < 300000, $sformatf("both packets of every QP sent within %0d cycles", waited));
    wait_cycles(3000);
  end

  // Check the responders fell back once their pool ran dry
  for (int e = 0; e < ENGINES; e++) begin
    reg_read(e, REG_RX_DROP_NO_BITMAP, value);
    $display("tb: engine %0d dropped %0d packets without a bitmap", e, value);
    check(value >= 32'(QPS - BITMAPS), $sformatf(
          "engine %0d RX_DROP_NO_BITMAP %0d, at least %0d with %0d holes and %0d bitmaps", e,
          value, QPS - BITMAPS, QPS, BITMAPS));
  end

  $display("tb: open the holes");
  tb_link_drop_clear(0);
  tb_link_drop_clear(1);
  wait_complete("holes in every QP", 2000000);
  link_report("both pools exhausted");
  final_checks();
endtask
`TB_REGISTER_TEST(sack_pools)

// Same traffic on every QP, started together, timed to the last completion
task automatic recovery_run(input int qps, input int messages, input int length,
                            output longint cycles, output longint retx_bytes,
                            output longint dropped_bytes, output longint data_bytes);
  longint start;
  longint last_progress;
  int last_outstanding;
  longint retx_before = tb_link_count(0, LINK_RETX_BYTES);
  longint dropped_before = tb_link_count(0, LINK_DROPPED_BYTES);
  longint data_before = tb_link_count(0, LINK_DATA_BYTES);
  for (int pair = 0; pair < qps; pair++) begin
    for (int i = 0; i < messages; i++) post_write(0, 16'h0E00 + pair, length, WQE_WRITE, RING_NONE);
  end
  start = cycle;
  for (int pair = 0; pair < qps; pair++) ring_sq(0, 16'h0E00 + pair);

  // Stop a run that completes nothing for 100,000 cycles, because it has stalled
  last_outstanding = tb_outstanding(0) + tb_outstanding(1);
  last_progress = cycle;
  while (tb_outstanding(0) + tb_outstanding(1) != 0 && cycle - start < 2000000 &&
         cycle - last_progress < 100000) begin
    wait_cycles(1);
    if (tb_outstanding(0) + tb_outstanding(1) != last_outstanding) begin
      last_outstanding = tb_outstanding(0) + tb_outstanding(1);
      last_progress = cycle;
    end
  end
  check(tb_outstanding(0) + tb_outstanding(1) == 0, "recovery traffic completed");
  cycles = cycle - start;
  retx_bytes = tb_link_count(0, LINK_RETX_BYTES) - retx_before;
  dropped_bytes = tb_link_count(0, LINK_DROPPED_BYTES) - dropped_before;
  data_bytes = tb_link_count(0, LINK_DATA_BYTES) - data_before;
endtask

task automatic test_sack_recovery();
  localparam int QPS = 16;
  const int MESSAGES = sized(24, 8);
  localparam int LENGTH = 16 * 1024;
  localparam int LOSS_PER_MILLE = 1;
  localparam real RETX_TARGET = 1.5;
  localparam real GOODPUT_TARGET = 0.97;
  longint lossless_cycles;
  longint lossy_cycles;
  longint retx_bytes;
  longint dropped_bytes;
  longint data_bytes;
  real retx_ratio;
  real goodput_ratio;
  reset_both();
  setup_engines();
  large_regions(64'h0100_0000);
  for (int pair = 0; pair < QPS; pair++) connect(0, 16'h0E00 + pair, 16'h0F00 + pair, 0, 0);

  // Pace both directions to 200 Gb/s
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 1, 40);
  engine_enable(0);
  engine_enable(1);

  $display("tb: lossless run, %0d QPs of %0d messages of %0d bytes at 1 KB MTU", QPS, MESSAGES,
           LENGTH);
  recovery_run(QPS, MESSAGES, LENGTH, lossless_cycles, retx_bytes, dropped_bytes, data_bytes);
  $display("tb: lossless run took %0d cycles, %0d payload bytes sent, %0d sent again",
           lossless_cycles, data_bytes, retx_bytes);
  quiesce();

  $display("tb: same traffic with %0d per mille random loss both ways", LOSS_PER_MILLE);
  for (int d = 0; d < ENGINES; d++) begin
    tb_link_config(d, LOSS_PER_MILLE, 0, 0, 0, 0, 0, 0, 100, 0, 1, 40);
  end
  recovery_run(QPS, MESSAGES, LENGTH, lossy_cycles, retx_bytes, dropped_bytes, data_bytes);
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 1, 40);

  // Report and check the figures
  retx_ratio = dropped_bytes == 0 ? 0.0 : real'(retx_bytes) / real'(dropped_bytes);
  goodput_ratio = real'(lossless_cycles) / real'(lossy_cycles);
  $display("tb: recovery: dropped %0d payload bytes in %0d frames, retransmitted %0d bytes",
           dropped_bytes, tb_link_count(0, LINK_DROPPED_DATA), retx_bytes);
  $display("tb: recovery: retransmitted over dropped bytes %0.3f, target at most %0.2f",
           retx_ratio, RETX_TARGET);
  $display("tb: recovery: lossy run %0d cycles, goodput %0.4f of the lossless run, target %0.2f",
           lossy_cycles, goodput_ratio, GOODPUT_TARGET);
  check(dropped_bytes > 0, "the lossy run dropped payload, so the ratio can be measured");
  check(retx_ratio <= RETX_TARGET, $sformatf(
        "retransmitted bytes %0.3f times the dropped bytes, target at most %0.2f", retx_ratio,
        RETX_TARGET));
  check(goodput_ratio >= GOODPUT_TARGET, $sformatf(
        "goodput %0.4f of the lossless run, target at least %0.2f", goodput_ratio, GOODPUT_TARGET));
  link_report("recovery");
  final_checks();
endtask
`TB_REGISTER_TEST(sack_recovery)
