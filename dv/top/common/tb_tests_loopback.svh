// Loop-back tests: one engine's transmit port looped back to its own receive port

import "DPI-C" function int tb_qp_outstanding(
  input int engine,
  input int qpn,
  input int recv
);

localparam int LOOP_ENGINE = 0;
localparam int LOOP_FIRST_QPN = 16'h0A00;
localparam int LOOP_PEER_OFFSET = 16'h0100;
localparam int LOOP_TIMEOUT_TICKS = 128;

// Requester entries a QP may have open before the test posts more to it
localparam int LOOP_OPEN_WQES = 24;

// Cycles without a completion, while completions are expected, that end the test
localparam int LOOP_QUIET_CYCLES = 150_000;

// Memory latency and the transmit stops of the impaired link
localparam int LOOP_MEMORY_MIN = 100;
localparam int LOOP_MEMORY_MAX = 400;
localparam int LOOP_MEMORY_STALL_PCT = 30;
localparam int LOOP_READY_PCT = 60;
localparam int LOOP_STOP_RATE = 60;
localparam int LOOP_STOP_MIN = 100;
localparam int LOOP_STOP_MAX = 1500;

bit loop_traffic_done;
bit loop_reads;
int loop_quiet_cycles = LOOP_QUIET_CYCLES;
longint loop_last_frame;

// Note the last beat the looped engine sent
always @(posedge clk) begin
  if (tx_tvalid[LOOP_ENGINE] && tx_tready[LOOP_ENGINE]) loop_last_frame <= cycle;
end

// Route the engine's frames back to itself, before any QP is connected
task automatic loop_back_engine(input int e);
  loop_back[e] = 1'b1;
  tb_link_loopback(e, 1);
endtask

function automatic int loop_qpn(input int pair);
  return LOOP_FIRST_QPN + pair;
endfunction

function automatic int loop_peer_qpn(input int pair);
  return LOOP_FIRST_QPN + LOOP_PEER_OFFSET + pair;
endfunction

// Lengths around one, two and three MTUs, and random ones up to max_len
function automatic int loop_length(input int mtu, input int max_len);
  // Draw the choice once, since a case expression may be evaluated once per item
  int choice = int'($urandom % 6);
  case (choice)
    0: return 1 + int'($urandom % 64);
    1: return mtu - 1 + int'($urandom % 3);
    2: return 2 * mtu - 1 + int'($urandom % 3);
    3: return 3 * mtu - 1 + int'($urandom % 3);
    default: return 1 + int'($urandom % max_len);
  endcase
endfunction

// Hand the CQ entries written so far back to the engine, because one CQ of 4,096 entries
// takes every completion of the loop-back QPs and a full CQ drops entries
localparam int LOOP_CQ_CONSUME = 1024;
int loop_cq_consumed;

task automatic loop_consume_cq();
  logic [511:0] record = '0;
  loop_cq_consumed = tb_cq_written(LOOP_ENGINE, CQN);
  record[15:0] = 16'(loop_cq_consumed);
  db_ring(LOOP_ENGINE, DB_CQ, CQN, record);
endtask

// Counters that describe a stop
task automatic loop_counters(input string what);
  logic [15:0] addresses[$] = {
    REG_TIMEOUTS, REG_RETX_PACKETS, REG_QP_ERRORS, REG_RETX_FALLBACKS, REG_CQ_OVERFLOWS
  };
  logic [31:0] values[$];
  reg_read_list(LOOP_ENGINE, addresses, values);
  $display("tb: %s: TIMEOUTS %0d, RETX_PACKETS %0d, QP_ERRORS %0d, RETX_FALLBACKS %0d, CQ_OVERFLOWS %0d",
           what, values[0], values[1], values[2], values[3], values[4]);
  check(values[4] == 0, $sformatf("%s: CQ_OVERFLOWS %0d, expected 0", what, values[4]));
  $display("tb: %s: link sent %0d frames (%0d data, %0d again), dropped %0d, delivered %0d", what,
           tb_link_count(LOOP_ENGINE, LINK_SENT), tb_link_count(LOOP_ENGINE, LINK_DATA_SENT),
           tb_link_count(LOOP_ENGINE, LINK_RETX_FRAMES), tb_link_count(LOOP_ENGINE, LINK_DROPPED),
           tb_link_count(LOOP_ENGINE, LINK_DELIVERED));
endtask

// What every QP still owes, one line a QP
task automatic loop_outstanding(input string what);
  foreach (qps[i]) begin
    int e = qps[i].engine;
    int qpn = qps[i].qpn;
    $display(
        "tb: %s: QP 0x%04h expects %0d send and %0d receive completions, model next PSN 0x%06h epsn 0x%06h, %0d request frames sent to its peer, error %0d",
        what, qpn, tb_qp_outstanding(e, qpn, 0), tb_qp_outstanding(e, qpn, 1), tb_model_next_psn(
        e, qpn), tb_model_epsn(e, qpn), tb_link_qp_frames(LOOP_ENGINE, qps[i].peer_qpn),
        tb_model_error(e, qpn));
  end
endtask

// End the test when nothing completes for a bound of cycles while completions are expected
task automatic loop_watchdog();
  int last = -1;
  longint changed = cycle;
  while (!loop_traffic_done) begin
    int now;
    wait_cycles(1000);
    now = tb_outstanding(LOOP_ENGINE);
    if (now != last || now == 0) begin
      last = now;
      changed = cycle;
    end else if (cycle - changed >= loop_quiet_cycles) begin
      fail($sformatf(
           "no completion for %0d cycles at cycle %0d with %0d completions still expected, last transmit beat at cycle %0d",
           cycle - changed,
           cycle,
           now,
           loop_last_frame
           ));
      loop_counters("stopped");
      loop_outstanding("stopped");
      tb_outstanding_report(LOOP_ENGINE);
      finish_test();
    end
  end
endtask

// Memory answering in 100 to 400 cycles with gaps on every channel, and the transmit stops
task automatic loop_impair(input int drop_per_mille);
  int ready_pct = LOOP_READY_PCT;
  int stall_pct = LOOP_MEMORY_STALL_PCT;
  void'($value$plusargs("loop_drop=%d", drop_per_mille));
  void'($value$plusargs("loop_ready=%d", ready_pct));
  void'($value$plusargs("loop_stall=%d", stall_pct));
  g_engine[LOOP_ENGINE].u_mem.read_latency  = LOOP_MEMORY_MIN;
  g_engine[LOOP_ENGINE].u_mem.read_spread   = LOOP_MEMORY_MAX - LOOP_MEMORY_MIN;
  g_engine[LOOP_ENGINE].u_mem.write_latency = LOOP_MEMORY_MIN;
  g_engine[LOOP_ENGINE].u_mem.write_spread  = LOOP_MEMORY_MAX - LOOP_MEMORY_MIN;
  set_stall(LOOP_ENGINE, stall_pct);
  tb_link_seed(LOOP_ENGINE, int'($urandom));
  tb_link_config(LOOP_ENGINE, drop_per_mille, 0, 0, 0, 0, 0, 0, ready_pct, 10, 0, 40);
  tb_link_stops(LOOP_ENGINE, LOOP_STOP_RATE, LOOP_STOP_MIN, LOOP_STOP_MAX);
endtask

task automatic loop_calm();
  tb_link_config(LOOP_ENGINE, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  tb_link_stops(LOOP_ENGINE, 0, 0, 0);
  set_stall(LOOP_ENGINE, 0);
endtask

// Data region of the looped engine with the rights its WQEs need
task automatic loop_region(input longint bytes);
  int rights = RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE | (loop_reads ? RIGHT_ALL : 0);
  region_base[LOOP_ENGINE] = VA_BASE + 64'h0100_0000_0000 * LOOP_ENGINE + 64'h0020_0000_0000;
  region_end[LOOP_ENGINE]  = region_base[LOOP_ENGINE] + bytes;
  data_next[LOOP_ENGINE]   = region_base[LOOP_ENGINE];
  region(LOOP_ENGINE, DATA_REGION, rights, region_base[LOOP_ENGINE], bytes, data_key[LOOP_ENGINE]);
endtask

// One WQE of a random kind from QP qpn to its peer, READs and atomics among them when asked
task automatic loop_post(input int qpn, input int peer_qpn, input int mtu, input int max_len);
  int len = loop_length(mtu, max_len);
  int kind = int'($urandom % (loop_reads ? 7 : 4));
  longint slot;
  case (kind)
    0: post_send_recv(LOOP_ENGINE, qpn, peer_qpn, len, WQE_SEND, RING_NONE);
    1: post_send_recv(LOOP_ENGINE, qpn, peer_qpn, len, WQE_SEND_IMM, RING_NONE);
    2: post_write(LOOP_ENGINE, qpn, len, WQE_WRITE, RING_NONE);
    3: post_write(LOOP_ENGINE, qpn, len, WQE_WRITE_IMM, RING_NONE);
    4: post_read(LOOP_ENGINE, qpn, len, -1, -1, RING_NONE);
    5: begin
      slot = atomic_slot(LOOP_ENGINE);
      post_atomic(LOOP_ENGINE, qpn, WQE_FETCH_ADD, slot, 0, {$urandom, $urandom}, RING_NONE);
    end
    default: begin
      slot = atomic_slot(LOOP_ENGINE);
      post_atomic(LOOP_ENGINE, qpn, WQE_CMP_SWAP, slot, $urandom % 2 ? tb_model_value(
                  LOOP_ENGINE, data_key[LOOP_ENGINE], slot) : 0, {$urandom, $urandom}, RING_NONE);
    end
  endcase
endtask

// WRITE and SEND WQEs both ways on pairs of QPs of one engine, under memory gaps and stops
task automatic loopback_traffic(input int drop_per_mille, input int pairs = 0, input bit reads = 0);
  int rounds = sized(16, 6);
  int burst = 6;
  int max_len = 9000;
  int mtu_code[$];
  logic [31:0] value;
  if (pairs == 0) pairs = sized(8, 3);
  void'($value$plusargs("loop_pairs=%d", pairs));
  void'($value$plusargs("loop_rounds=%d", rounds));
  void'($value$plusargs("loop_max_len=%d", max_len));
  void'($value$plusargs("loop_quiet=%d", loop_quiet_cycles));
  loop_reads = reads || $test$plusargs("loop_reads");

  reset_both();
  check_pool_registers();
  loop_back_engine(LOOP_ENGINE);
  setup_engines();
  loop_region(64'(pairs) * 64'(rounds) * 64'(burst) * 64'(4 * (max_len + 128)) + 64'h0001_0000);
  for (int pair = 0; pair < pairs; pair++) begin
    mtu_code.push_back(pair % 3);
    connect(LOOP_ENGINE, loop_qpn(pair), loop_peer_qpn(pair),
            (pair % 4 == 3 ? QP_IPV6 : 0) | (loop_reads ? QP_READ_ATOMIC : 0), mtu_code[pair], -1,
            -1, 7, -1, LOOP_TIMEOUT_TICKS);
  end
  loop_impair(drop_per_mille);
  engine_enable(LOOP_ENGINE);

  $display(
      "tb: %0d QP pairs looped back on engine %0d, %0d rounds of %0d WQEs each way, %0d per mille lost",
      pairs, LOOP_ENGINE, rounds, burst, drop_per_mille);
  loop_traffic_done = 1'b0;
  fork
    loop_watchdog();
  join_none
  for (int round = 0; round < rounds; round++) begin
    for (int pair = 0; pair < pairs; pair++) begin
      for (int side = 0; side < 2; side++) begin
        int qpn = side == 0 ? loop_qpn(pair) : loop_peer_qpn(pair);
        int peer_qpn = side == 0 ? loop_peer_qpn(pair) : loop_qpn(pair);

        // Keep the peer's receive ring from wrapping over WQEs it still holds
        while (tb_qp_outstanding(LOOP_ENGINE, qpn, 0) > LOOP_OPEN_WQES) wait_cycles(100);
        for (int i = 0; i < burst; i++)
        loop_post(qpn, peer_qpn, mtu_bytes(mtu_code[pair]), max_len);
        ring_sq(LOOP_ENGINE, qpn);
      end
    end
    wait_cycles(int'($urandom % 2000));
    loop_consume_cq();
  end
  while (tb_outstanding(LOOP_ENGINE) != 0) begin
    wait_cycles(100);
    if (tb_cq_written(LOOP_ENGINE, CQN) - loop_cq_consumed >= LOOP_CQ_CONSUME) loop_consume_cq();
  end
  loop_traffic_done = 1'b1;
  $display("tb: every WQE complete at cycle %0d", cycle);
  loop_counters("traffic done");

  // Check that no QP went to error
  loop_calm();
  reg_read(LOOP_ENGINE, REG_QP_ERRORS, value);
  check(value == 0, $sformatf("QP_ERRORS %0d after the traffic, expected 0", value));
  foreach (qps[i]) begin
    check(tb_model_error(qps[i].engine, qps[i].qpn) == 0, $sformatf(
          "QP 0x%04h not in error at the end", qps[i].qpn));
  end

  // Check the pools, counters, memory and lines of the looped engine
  quiesce();
  check_pools_full("after the loop-back traffic");
  final_checks_engine(LOOP_ENGINE);
endtask

task automatic test_loopback_pairs();
  loopback_traffic(0);
endtask
`TB_REGISTER_TEST(loopback_pairs)

task automatic test_loopback_pairs_loss();
  loopback_traffic(20);
endtask
`TB_REGISTER_TEST(loopback_pairs_loss)

// Sixteen pairs post more receive WQEs than the shared receive WQE buffer holds
task automatic test_loopback_many_pairs();
  loopback_traffic(0, 16, 1);
endtask
`TB_REGISTER_TEST(loopback_many_pairs)
