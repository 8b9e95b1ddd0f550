// Error storm tests of the two-engine testbench

localparam int STORM_RETRY_QPN = 16'h1000;
localparam int STORM_NAK_QPN = 16'h1400;
localparam int STORM_PROTECT_QPN = 16'h1800;
localparam int STORM_MODIFY_QPN = 16'h1C00;
localparam int STORM_TRAFFIC_QPN = 16'h2000;
localparam int STORM_PEER_OFFSET = 16'h4000;
localparam int STORM_TRAFFIC_PAIRS = 8;
localparam int STORM_TRAFFIC_BURST = 4;
localparam int STORM_ERROR_STATE = 2;
localparam longint STORM_REGION_BYTES = 64'h0040_0000;
localparam longint STORM_REGION_RESERVE = 64'h0008_0000;

// Silent peers time out after 4 ticks and give up after one retry
localparam int STORM_RETRY_LIMIT = 1;
localparam int STORM_TIMEOUT_TICKS = 4;

bit storm_traffic_stop;
bit storm_traffic_ended;
int storm_traffic_rounds;

function automatic int storm_peer(input int qpn);
  return qpn + STORM_PEER_OFFSET;
endfunction

// WRITEs both ways on the traffic pairs until the storm is over
task automatic storm_traffic(input int far, input int min_rounds);
  storm_traffic_rounds = 0;
  storm_traffic_ended = 1'b0;
  while (!storm_traffic_stop || storm_traffic_rounds < min_rounds) begin
    // Stop once a data region runs low, because buffer() would then reuse buffers still in flight
    if (region_end[0] - data_next[0] < STORM_REGION_RESERVE ||
        region_end[far] - data_next[far] < STORM_REGION_RESERVE) begin
      $display("tb: traffic stopped after %0d rounds with the data region nearly used",
               storm_traffic_rounds);
      break;
    end

    for (int pair = 0; pair < STORM_TRAFFIC_PAIRS; pair++) begin
      int qpn = STORM_TRAFFIC_QPN + pair;
      for (int i = 0; i < STORM_TRAFFIC_BURST; i++) begin
        post_write(0, qpn, 1 + int'($urandom % 2000),
                   i == STORM_TRAFFIC_BURST - 1 ? WQE_WRITE_IMM : WQE_WRITE, RING_NONE);
        post_write(far, storm_peer(qpn), 1 + int'($urandom % 2000), WQE_WRITE, RING_NONE);
      end
      ring_sq(0, qpn);
      ring_sq(far, storm_peer(qpn));
    end
    storm_traffic_rounds++;
    wait_cycles(1500 + int'($urandom % 1000));
  end
  storm_traffic_ended = 1'b1;
endtask

// Many QPs of engine 0 moved to error together, by both pipelines and by MODIFY. The peers sit
// on engine 1, or on engine 0 itself when its transmit port is looped back.
task automatic error_storm(input bit looped);
  int qps_per_cause = sized(64, 24);
  int min_rounds = sized(24, 8);
  int far;
  int engines;
  int bad_key;
  int expect_errors[ENGINES] = '{0, 0};
  int expect_access[ENGINES] = '{0, 0};
  logic [31:0] qp_errors;
  logic [31:0] access_errors;
  logic [31:0] naks;
  logic [31:0] timeouts;
  logic [31:0] state_drops;
  void'($value$plusargs("storm_qps=%d", qps_per_cause));
  reset_both();
  check_pool_registers();
  if (looped) begin
    loop_back[0] = 1'b1;
    tb_link_loopback(0, 1);
  end
  far = peer_engine(0);
  engines = looped ? 1 : ENGINES;
  setup_engines(TICK_CYCLES, STORM_REGION_BYTES);

  // Connect the pairs of each cause and the traffic pairs
  for (int i = 0; i < qps_per_cause; i++) begin
    connect(0, STORM_RETRY_QPN + i, storm_peer(STORM_RETRY_QPN + i), 0, i % 3, -1, -1,
            STORM_RETRY_LIMIT, -1, STORM_TIMEOUT_TICKS);
    connect(0, STORM_NAK_QPN + i, storm_peer(STORM_NAK_QPN + i), 0, i % 3);
    connect(far, storm_peer(STORM_PROTECT_QPN + i), STORM_PROTECT_QPN + i, 0, i % 3);
    connect(0, STORM_MODIFY_QPN + i, storm_peer(STORM_MODIFY_QPN + i), 0, i % 3, -1, -1,
            STORM_RETRY_LIMIT, -1, STORM_TIMEOUT_TICKS);
  end
  for (int pair = 0; pair < STORM_TRAFFIC_PAIRS; pair++) begin
    connect(0, STORM_TRAFFIC_QPN + pair, storm_peer(STORM_TRAFFIC_QPN + pair),
            pair % 4 == 3 ? QP_IPV6 : 0, pair % 3);
  end
  for (int e = 0; e < engines; e++) engine_enable(e);

  // Count every QP of the storm once on its own engine, and each access NAK where it is found
  expect_errors[0] += 4 * qps_per_cause;
  expect_errors[far] += 4 * qps_per_cause;
  expect_access[0] += qps_per_cause;
  expect_access[far] += qps_per_cause;
  $display("tb: %0d QPs for each of four error causes on engine 0, peers on engine %0d, %0d traffic pairs",
           qps_per_cause, far, STORM_TRAFFIC_PAIRS);

  // Silence the peers of the retry QPs. Their WQEs are flushed only once a packet arrives.
  for (int i = 0; i < qps_per_cause; i++) begin
    int peer = storm_peer(STORM_RETRY_QPN + i);
    tb_qp_fail(far, peer);
    modify_state(far, peer, STORM_ERROR_STATE);
    post_write(far, peer, 64);
  end

  // Post receive WQEs that the errors must flush on engine 0
  for (int i = 0; i < qps_per_cause; i++) begin
    for (int k = 0; k < 2; k++) begin
      post_recv(0, STORM_PROTECT_QPN + i, 256, 0);
      post_recv(0, STORM_MODIFY_QPN + i, 256, 0);
    end
    ring_recv(0, STORM_PROTECT_QPN + i);
    ring_recv(0, STORM_MODIFY_QPN + i);
  end

  // Post the WQEs of every cause, then ring them together
  bad_key = data_key[far] ^ 32'h0000_0400;
  for (int i = 0; i < qps_per_cause; i++) begin
    int requester = storm_peer(STORM_PROTECT_QPN + i);
    post_write(0, STORM_RETRY_QPN + i, 1 + int'($urandom % 500), WQE_WRITE, RING_NONE);
    post_write(0, STORM_RETRY_QPN + i, 1 + int'($urandom % 500), WQE_WRITE, RING_NONE);
    post_write(0, STORM_NAK_QPN + i, 1 + int'($urandom % 500), WQE_WRITE, RING_NONE);
    post_write(0, STORM_NAK_QPN + i, 1 + int'($urandom % 500), WQE_WRITE, RING_NONE, bad_key);
    post_write(0, STORM_NAK_QPN + i, 1 + int'($urandom % 500), WQE_WRITE, RING_NONE);
    post_write(far, requester, 1 + int'($urandom % 500), WQE_WRITE, RING_NONE);

    // Alternate a bad rkey with a WRITE that runs past the end of the region
    if (i % 2 == 0) begin
      post_write(far, requester, 300, WQE_WRITE, RING_NONE, data_key[0] ^ 32'h0000_0400);
    end else begin
      post_write(far, requester, 300, WQE_WRITE, RING_NONE, -1, region_end[0] - 100);
    end
    post_write(far, requester, 1 + int'($urandom % 500), WQE_WRITE_IMM, RING_NONE);
  end

  storm_traffic_stop = 1'b0;
  fork
    storm_traffic(far, min_rounds);
  join_none
  wait_cycles(3000);

  $display("tb: ring the doorbells of every cause at cycle %0d", cycle);
  for (int i = 0; i < qps_per_cause; i++) begin
    ring_sq(0, STORM_RETRY_QPN + i);
    ring_sq(0, STORM_NAK_QPN + i);
    ring_sq(far, storm_peer(STORM_PROTECT_QPN + i));
  end

  // Move the MODIFY QPs to error while the other errors are handled
  $display("tb: MODIFY to ERROR on %0d QPs from cycle %0d", qps_per_cause, cycle);
  for (int i = 0; i < qps_per_cause; i++) begin
    tb_qp_fail(0, STORM_MODIFY_QPN + i);
    modify_state(0, STORM_MODIFY_QPN + i, STORM_ERROR_STATE);
    post_write(0, STORM_MODIFY_QPN + i, 1 + int'($urandom % 500));
  end

  // Send a WRITE to every MODIFY QP, so its flush starts and its peer reaches the retry limit
  for (int i = 0; i < qps_per_cause; i++) post_write(far, storm_peer(STORM_MODIFY_QPN + i), 64);
  $display("tb: MODIFY commands done at cycle %0d", cycle);

  // Stop the traffic once it has run its rounds, and wait for every completion
  storm_traffic_stop = 1'b1;
  wait (storm_traffic_ended);
  wait_step("error storm and traffic", 1000000);
  $display("tb: %0d traffic rounds done", storm_traffic_rounds);
  quiesce();

  // Check the error counters of every engine in use
  for (int e = 0; e < engines; e++) begin
    reg_read(e, REG_QP_ERRORS, qp_errors);
    reg_read(e, REG_RX_ACCESS_ERRORS, access_errors);
    reg_read(e, REG_NAK_TX, naks);
    reg_read(e, REG_TIMEOUTS, timeouts);
    reg_read(e, REG_RX_DROP_QP_STATE, state_drops);
    $display(
        "tb: engine %0d QP_ERRORS %0d, RX_ACCESS_ERRORS %0d, NAK_TX %0d, TIMEOUTS %0d, RX_DROP_QP_STATE %0d",
        e, qp_errors, access_errors, naks, timeouts, state_drops);
    check(qp_errors == 32'(expect_errors[e]), $sformatf(
          "engine %0d QP_ERRORS %0d, expected %0d", e, qp_errors, expect_errors[e]));
    check(access_errors == 32'(expect_access[e]), $sformatf(
          "engine %0d RX_ACCESS_ERRORS %0d, expected %0d", e, access_errors, expect_access[e]));
    check(naks == 32'(expect_access[e]), $sformatf(
          "engine %0d NAK_TX %0d, expected one access NAK for each of %0d QPs", e, naks,
          expect_access[e]));
    if (e == 0) begin
      check(timeouts >= 32'(qps_per_cause * (STORM_RETRY_LIMIT + 1)), $sformatf(
            "engine 0 TIMEOUTS %0d, at least %0d for %0d QPs at a retry limit of %0d", timeouts,
            qps_per_cause * (STORM_RETRY_LIMIT + 1), qps_per_cause, STORM_RETRY_LIMIT));
    end
    if (e == far) begin
      check(state_drops >= 32'(qps_per_cause * (STORM_RETRY_LIMIT + 1)), $sformatf(
            "engine %0d RX_DROP_QP_STATE %0d, at least one packet a round from each silenced QP",
            e, state_drops));
    end
  end

  // Check the model's view of every QP of the storm
  for (int i = 0; i < qps_per_cause; i++) begin
    check(tb_model_error(0, STORM_RETRY_QPN + i) != 0 && tb_model_error(
          0, STORM_NAK_QPN + i) != 0 && tb_model_error(0, STORM_PROTECT_QPN + i) != 0 &&
          tb_model_error(0, STORM_MODIFY_QPN + i) != 0, $sformatf(
          "QPs %0d of every cause in error", i));
  end
  for (int pair = 0; pair < STORM_TRAFFIC_PAIRS; pair++) begin
    check(tb_model_error(0, STORM_TRAFFIC_QPN + pair) == 0, $sformatf(
          "traffic QP 0x%04h not in error", STORM_TRAFFIC_QPN + pair));
  end
  check_pools_full("after the error storm");
  if (!looped) begin
    final_checks();
    return;
  end

  // Check the looped engine alone, since engine 1 has been idle
  final_checks_engine(0);
endtask

task automatic test_error_storm();
  error_storm(0);
endtask
`TB_REGISTER_TEST(error_storm)

task automatic test_error_storm_loopback();
  error_storm(1);
endtask
`TB_REGISTER_TEST(error_storm_loopback)

`ifndef TB_WITH_RESPONDER
import "DPI-C" function void tb_page_invalid(
  input int engine,
  input int key,
  input longint va
);
`endif
import "DPI-C" function void tb_recv_cut(
  input int engine,
  input int qpn
);

localparam int SYNDROME_ACK = 0;
localparam int ACCESS_SYNDROME = 3;
localparam int STATUS_LOCAL_ACCESS_ERROR = 2;
localparam int STATUS_REMOTE_ACCESS_ERROR = 3;
localparam int COMPLETION_SLOTS = 4096;

// ACK-opcode frames that engine 1 sends, with their destination QPN
typedef struct {
  int qpn;
  int syndrome;
  int cum_psn;
  int nak_psn;
} answer_t;

answer_t answers[$];
int answer_beats;
logic [1023:0] answer_head;

always @(posedge clk) begin
  if (tx_tvalid[1] && tx_tready[1]) begin
    if (answer_beats == 0) answer_head = '0;
    if (answer_beats < 2) answer_head[512*answer_beats+:512] = tx_tdata[1];
    answer_beats++;
    if (tx_tlast[1]) begin
      automatic int start = transport_start(answer_head);
      if (frame_field(answer_head, start, 1) == OP_ACK) begin
        answer_t answer;
        answer.qpn = frame_field(answer_head, start + 5, 3);
        answer.syndrome = frame_field(answer_head, start + 16, 1);
        answer.cum_psn = frame_field(answer_head, start + 17, 3);
        answer.nak_psn = frame_field(answer_head, start + 21, 3);
        answers.push_back(answer);
      end
      answer_beats = 0;
    end
  end
end

// Beats engine 1 takes at its receive port while watched, and the cycles of the first and last
bit receive_watch;
longint receive_beats;
longint receive_first_cycle;
longint receive_last_cycle;

always @(posedge clk) begin
  if (receive_watch && rx_tvalid[1] && rx_tready[1]) begin
    if (receive_beats == 0) receive_first_cycle = cycle;
    receive_last_cycle = cycle;
    receive_beats++;
  end
end

function automatic bit psn_covered(input int cum_psn, input int psn);
  return ((cum_psn - psn) & 24'hFFFFFF) < 24'h800000;
endfunction

// Ring the engine alone, for WQEs the model has already been given
task automatic ring_engine(input int e, input int qpn);
  logic [511:0] record = '0;
  record[15:0] = 16'(sq_producer[e][qpn]);
  db_ring(e, DB_SQ, qpn, record);
endtask

// Responder QPs whose WRITEs fail translation together
localparam int FAIL_QPN = 16'h2400;
localparam int FAIL_PEER_QPN = 16'h2600;
localparam int FAIL_REGION = 7;
localparam longint FAIL_REGION_OFFSET = 64'h00A0_0000_0000;
localparam longint FAIL_PAGE_BYTES = 64'd4096;
localparam int FAIL_PAGES = 4;
localparam int FAIL_HOLE_PAGE = 2;
localparam int FAIL_SENT_LIMIT = 20000;
localparam int FAIL_WARM_BYTES = 64;

// WRITEs of a group of QPs into the unmapped page, held at the closed receive port and then let
// in back to back
task automatic recv_fail_group(input int first, input int count, input longint hole_va,
                               input int hole_key);
  int bad_psn[$];
  longint sent_before[$];
  int mark = answers.size();
  int waited = 0;
  bit all_sent = 1'b0;

  // Close the receive port of engine 1 and send the WRITEs
  reg_write(1, REG_CONTROL, 32'd0);
  for (int q = first; q < first + count; q++) begin
    int len = 1 + int'($urandom % 500);
    longint target = hole_va + FAIL_HOLE_PAGE * FAIL_PAGE_BYTES +
        longint'($urandom % (FAIL_PAGE_BYTES - len));
    bad_psn.push_back(tb_model_next_psn(0, FAIL_QPN + q));
    sent_before.push_back(tb_link_qp_frames(0, FAIL_PEER_QPN + q));
    post_write(0, FAIL_QPN + q, len, WQE_WRITE, RING_NONE, hole_key, target);
  end
  for (int q = first; q < first + count; q++) ring_sq(0, FAIL_QPN + q);

  // Wait until every WRITE waits in the link
  while (!all_sent && waited < FAIL_SENT_LIMIT) begin
    wait_cycles(10);
    waited += 10;
    all_sent = 1'b1;
    for (int i = 0; i < count; i++) begin
      if (tb_link_qp_frames(0, FAIL_PEER_QPN + first + i) == sent_before[i]) all_sent = 1'b0;
    end
  end
  check(all_sent, $sformatf("%0d WRITEs into the unmapped page sent within %0d cycles", count,
                            FAIL_SENT_LIMIT));
  wait_cycles(100);

  // Open the port, so the frames arrive back to back
  receive_beats = 0;
  receive_watch = 1'b1;
  engine_enable(1);
  wait_complete($sformatf("%0d WRITEs into the unmapped page", count), 100000);
  quiesce(1000);
  receive_watch = 1'b0;
  $display("tb: %0d WRITEs taken as %0d beats in cycles %0d to %0d", count, receive_beats,
           receive_first_cycle, receive_last_cycle);

  // Check the answers each QP got
  for (int i = 0; i < count; i++) begin
    int qpn = FAIL_QPN + first + i;
    int naks = 0;
    int covering = 0;
    int others = 0;
    for (int k = mark; k < answers.size(); k++) begin
      if (answers[k].qpn != qpn) continue;
      if (answers[k].syndrome == SYNDROME_ACK && psn_covered(answers[k].cum_psn, bad_psn[i])) begin
        covering++;
      end else if (answers[k].syndrome == ACCESS_SYNDROME && answers[k].nak_psn == bad_psn[i] &&
                   answers[k].cum_psn == ((bad_psn[i] - 1) & 24'hFFFFFF)) begin
        naks++;
      end else if (answers[k].syndrome != SYNDROME_ACK) begin
        others++;
      end
    end
    check(naks == 1 && covering == 0 && others == 0, $sformatf(
          "QP 0x%04h: WRITE at PSN 0x%06h drew %0d access NAKs naming it, %0d ACKs covering it and %0d other NAKs, expected one access NAK and nothing else",
          qpn, bad_psn[i], naks, covering, others));
  end
endtask

task automatic test_recv_fail_many();
  int groups[$];
  int total = 0;
  int first = 0;
  longint hole_va = VA_BASE + 64'h0100_0000_0000 + FAIL_REGION_OFFSET;
  int hole_key;
  bit [255:0] words;
  logic [31:0] access_errors;
  logic [31:0] naks;
  if (ci_form) groups = {4, 8};
  else groups = {4, 8, 16, 32};
  foreach (groups[g]) total += groups[g];
  reset_both();
  check_pool_registers();
  setup_engines();

  // Map every page of engine 1's region but one, before any use
  hole_key = tb_region(1, FAIL_REGION, PD, RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE, hole_va,
                       FAIL_PAGE_BYTES * FAIL_PAGES, 0, words);
  tb_page_invalid(1, hole_key, hole_va + FAIL_HOLE_PAGE * FAIL_PAGE_BYTES);
  table_write(1, 0, FAIL_REGION, words, 8);
  for (int q = 0; q < total; q++) connect(0, FAIL_QPN + q, FAIL_PEER_QPN + q, 0, q % 3);
  engine_enable(0);
  engine_enable(1);

  // Load every QP with a WRITE into the first page
  for (int q = 0; q < total; q++) begin
    post_write(0, FAIL_QPN + q, FAIL_WARM_BYTES, WQE_WRITE, RING_SQ, hole_key,
               hole_va + FAIL_WARM_BYTES * q);
  end
  wait_step("WRITEs into the mapped page", 200000);
  quiesce(1000);

  foreach (groups[g]) begin
    $display("tb: %0d QPs WRITE into the unmapped page at cycle %0d", groups[g], cycle);
    recv_fail_group(first, groups[g], hole_va, hole_key);
    first += groups[g];
  end

  // Check the NAK counts and the model's view of every QP
  reg_read(1, REG_RX_ACCESS_ERRORS, access_errors);
  reg_read(1, REG_NAK_TX, naks);
  check(access_errors == 32'(total) && naks == 32'(total), $sformatf(
        "engine 1 RX_ACCESS_ERRORS %0d and NAK_TX %0d, expected %0d each", access_errors, naks,
        total));
  for (int q = 0; q < total; q++) begin
    check(tb_model_error(0, FAIL_QPN + q) != 0 && tb_model_error(1, FAIL_PEER_QPN + q) != 0,
          $sformatf("QP 0x%04h in error at both ends", FAIL_QPN + q));
  end
  check_pools_full("after the failed WRITEs");
  final_checks();
endtask
`TB_REGISTER_TEST(recv_fail_many)

// QPs whose peers never answer reach their retry limit with fenced WQEs fetched, and a later QP
// must still get its turns
localparam int FETCH_QPN = 16'h2800;
localparam int FETCH_PEER_OFFSET = 16'h0400;
localparam int FETCH_ROUND_QPNS = 16'h0040;
localparam int FETCH_QPS = 40;
localparam int FETCH_WQES = 8;
localparam int FETCH_LATE_WQES = 4;
localparam int FETCH_TICK_CYCLES = 16;
localparam int FETCH_TIMEOUT_TICKS = 50;
localparam int FETCH_RETRY_LIMIT = 1;
localparam int FETCH_SQ_LOG = 3;
localparam int FETCH_MAX_BYTES = 200;
localparam int FETCH_LATE_CYCLES = 40000;

task automatic test_sched_error_fetched();
  int rounds = sized(3, 1);
  reset_both();
  setup_engines(FETCH_TICK_CYCLES);
  engine_enable(0);
  engine_enable(1);

  for (int round = 0; round < rounds; round++) begin
    int first = FETCH_QPN + round * FETCH_ROUND_QPNS;
    int late = first + FETCH_QPS;
    longint sent_before;
    longint sent;
    longint rung;
    logic [31:0] errors_before;
    logic [31:0] errors_after;
    reg_read(0, REG_QP_ERRORS, errors_before);

    // Connect the QPs and silence their peers
    for (int i = 0; i < FETCH_QPS; i++) begin
      int peer = first + i + FETCH_PEER_OFFSET;
      connect(0, first + i, peer, 0, 0, -1, -1, FETCH_RETRY_LIMIT, -1, FETCH_TIMEOUT_TICKS,
              FETCH_SQ_LOG);
      tb_qp_fail(1, peer);
      modify_state(1, peer, STORM_ERROR_STATE);
    end

    // Fill every send queue with WRITEs, all fenced behind the first
    for (int i = 0; i < FETCH_QPS; i++) begin
      for (int w = 0; w < FETCH_WQES; w++) begin
        post_write(0, first + i, 1 + int'($urandom % FETCH_MAX_BYTES), WQE_WRITE, RING_NONE, -1,
                   -1, w == 0 ? 0 : WQE_FENCE);
      end
    end
    $display("tb: round %0d: ring %0d QPs of %0d WRITEs each, peers silent, at cycle %0d", round,
             FETCH_QPS, FETCH_WQES, cycle);
    for (int i = 0; i < FETCH_QPS; i++) ring_sq(0, first + i);
    wait_step($sformatf("round %0d: WRITEs of the silenced QPs", round), 200000);
    reg_read(0, REG_QP_ERRORS, errors_after);
    check(errors_after - errors_before == 32'(FETCH_QPS), $sformatf(
          "round %0d: engine 0 QP_ERRORS +%0d, expected +%0d", round, errors_after - errors_before,
          FETCH_QPS));

    // Ring a fresh QP whose peer answers
    connect(0, late, late + FETCH_PEER_OFFSET, 0, 0);
    sent_before = tb_link_qp_frames(0, late + FETCH_PEER_OFFSET);
    for (int w = 0; w < FETCH_LATE_WQES; w++) begin
      post_write(0, late, 1 + int'($urandom % FETCH_MAX_BYTES), WQE_WRITE, RING_NONE);
    end
    rung = cycle;
    ring_sq(0, late);
    $display("tb: round %0d: QP 0x%04h rings %0d WRITEs at cycle %0d", round, late,
             FETCH_LATE_WQES, rung);
    wait_complete($sformatf("round %0d: WRITEs of QP 0x%04h", round, late), FETCH_LATE_CYCLES);
    sent = tb_link_qp_frames(0, late + FETCH_PEER_OFFSET) - sent_before;
    check(sent >= FETCH_LATE_WQES, $sformatf(
          "round %0d: QP 0x%04h sent %0d frames within %0d cycles of its doorbell, expected %0d",
          round, late, sent, cycle - rung, FETCH_LATE_WQES));
    if (tb_outstanding(0) + tb_outstanding(1) != 0) begin
      $display("tb: stopping after round %0d, since the later steps build on it", round);
      finish_test();
    end
  end
  final_checks();
endtask
`TB_REGISTER_TEST(sched_error_fetched)

// Looped-back pairs whose short timeouts send many QPs to their retry limit together. Which QPs
// fail is not known ahead, so the model keeps only the order and the allowed statuses, and the
// test counts the requester entries of every QP in the CQ.
localparam int FETCH_LOOP_QPN = 16'h3000;
localparam int FETCH_LOOP_PEER_OFFSET = 16'h0100;
localparam int FETCH_LOOP_ROUND_QPNS = 16'h0200;
localparam int FETCH_LOOP_PAIRS = 58;
localparam int FETCH_LOOP_WQES = 4;
localparam int FETCH_LOOP_TIMEOUT_TICKS = 4;
localparam int FETCH_LOOP_MAX_BYTES = 2000;
localparam int FETCH_LOOP_QUIET = 40000;
localparam int FETCH_LOOP_LIMIT = 1000000;
localparam int FETCH_LOOP_POLL = 500;
localparam longint FETCH_LOOP_REGION_BYTES = 64'h0080_0000;

int fetch_scanned;
int fetch_requester_entries[int];

// Count the requester entries written since the last scan, and hand them back to the engine
task automatic fetch_scan(input int e);
  int written = tb_cq_written(e, CQN);
  logic [511:0] record = '0;
  if (fetch_scanned == written) return;
  while (fetch_scanned < written) begin
    bit [511:0] entry;
    int qpn;
    tb_mem_read(e, cq_base[e] + 64 * longint'(fetch_scanned % COMPLETION_SLOTS), entry);
    qpn = int'(entry[63:32]);
    if (!entry[17]) begin
      if (!fetch_requester_entries.exists(qpn)) fetch_requester_entries[qpn] = 0;
      fetch_requester_entries[qpn]++;
    end
    fetch_scanned++;
  end
  record[15:0] = 16'(fetch_scanned);
  db_ring(e, DB_CQ, CQN, record);
endtask

function automatic int fetch_entries(input int qpn);
  return fetch_requester_entries.exists(qpn) ? fetch_requester_entries[qpn] : 0;
endfunction

task automatic test_sched_error_fetched_loopback();
  int rounds = sized(3, 1);
  int pairs = FETCH_LOOP_PAIRS;
  void'($value$plusargs("fetch_pairs=%d", pairs));
  reset_both();
  loop_back[0] = 1'b1;
  tb_link_loopback(0, 1);
  setup_engines();
  region_base[0] = VA_BASE + 64'h0040_0000_0000;
  region_end[0]  = region_base[0] + FETCH_LOOP_REGION_BYTES;
  data_next[0]   = region_base[0];
  region(0, DATA_REGION, RIGHT_ALL, region_base[0], FETCH_LOOP_REGION_BYTES, data_key[0]);
  engine_enable(0);
  fetch_scanned = 0;

  for (int round = 0; round < rounds; round++) begin
    int qpns[$];
    int missing = 0;
    int silent = 0;
    int waited = 0;
    int quiet = 0;
    int last_scanned = -1;
    logic [31:0] errors;
    logic [31:0] timeouts;

    // Connect the pairs with a timeout far below the wait for a turn
    for (int pair = 0; pair < pairs; pair++) begin
      int qpn = FETCH_LOOP_QPN + round * FETCH_LOOP_ROUND_QPNS + pair;
      connect(0, qpn, qpn + FETCH_LOOP_PEER_OFFSET, QP_READ_ATOMIC, pair % 3, -1, -1,
              FETCH_RETRY_LIMIT, -1, FETCH_LOOP_TIMEOUT_TICKS);
      qpns.push_back(qpn);
      qpns.push_back(qpn + FETCH_LOOP_PEER_OFFSET);
    end

    // Post a WRITE, a SEND, a READ and a WRITE with immediate on every QP, both ways
    foreach (qpns[i]) begin
      int qpn = qpns[i];
      int peer = i % 2 == 0 ? qpns[i+1] : qpns[i-1];
      post_write(0, qpn, 1 + int'($urandom % FETCH_LOOP_MAX_BYTES), WQE_WRITE, RING_NONE);
      post_send_recv(0, qpn, peer, 1 + int'($urandom % FETCH_LOOP_MAX_BYTES), WQE_SEND, RING_NONE);
      post_read(0, qpn, 1 + int'($urandom % FETCH_LOOP_MAX_BYTES), -1, -1, RING_NONE);
      post_write(0, qpn, 1 + int'($urandom % FETCH_LOOP_MAX_BYTES), WQE_WRITE_IMM, RING_NONE);
    end
    foreach (qpns[i]) void'(tb_ring_sq(0, qpns[i], int'(sq_producer[0][qpns[i]])));
    foreach (qpns[i]) tb_lenient(0, qpns[i]);
    foreach (qps[i]) begin
      if (qps[i].qpn - qpns[0] >= 0 && qps[i].qpn - qpns[0] < FETCH_LOOP_ROUND_QPNS) begin
        qps[i].strict = 1'b0;
      end
    end
    $display("tb: round %0d: ring %0d looped-back pairs of %0d WQEs each way at cycle %0d", round,
             pairs, FETCH_LOOP_WQES, cycle);
    foreach (qpns[i]) ring_engine(0, qpns[i]);

    // Wait for every requester entry, or until none has come for a while
    while (waited < FETCH_LOOP_LIMIT && quiet < FETCH_LOOP_QUIET) begin
      int done = 0;
      wait_cycles(FETCH_LOOP_POLL);
      waited += FETCH_LOOP_POLL;
      fetch_scan(0);
      foreach (qpns[i]) if (fetch_entries(qpns[i]) >= FETCH_LOOP_WQES) done++;
      if (done == qpns.size()) break;
      if (fetch_scanned == last_scanned) quiet += FETCH_LOOP_POLL;
      else quiet = 0;
      last_scanned = fetch_scanned;
    end

    // Check every QP's requester entries, and list the QPs that never sent
    reg_read(0, REG_QP_ERRORS, errors);
    reg_read(0, REG_TIMEOUTS, timeouts);
    $display("tb: round %0d: QP_ERRORS %0d, TIMEOUTS %0d, %0d CQ entries at cycle %0d", round,
             errors, timeouts, fetch_scanned, cycle);
    foreach (qpns[i]) begin
      int peer = i % 2 == 0 ? qpns[i+1] : qpns[i-1];
      if (tb_link_qp_frames(0, peer) == 0) silent++;
      if (fetch_entries(qpns[i]) != FETCH_LOOP_WQES) begin
        missing++;
        $display("tb: round %0d: QP 0x%04h has %0d requester entries, %0d frames sent to its peer",
                 round, qpns[i], fetch_entries(qpns[i]), tb_link_qp_frames(0, peer));
      end
    end
    check(missing == 0, $sformatf(
          "round %0d: %0d of %0d QPs without all %0d requester entries (%0d never sent a frame), no entry for %0d cycles",
          round, missing, qpns.size(), FETCH_LOOP_WQES, silent, quiet));
    if (missing != 0) begin
      $display("tb: stopping after round %0d, since the later steps build on it", round);
      finish_test();
    end
    quiesce();
  end
  final_checks_engine(0);
endtask
`TB_REGISTER_TEST(sched_error_fetched_loopback)

// Looped-back pairs with WRITE, SEND and READ traffic both ways, two pairs of three moved to error
// at once by MODIFY, a bad rkey or a bad lkey
localparam int ASSERT_QPN = 16'h3800;
localparam int ASSERT_PEER_OFFSET = 16'h0200;
localparam int ASSERT_DROP_PER_MILLE = 10;
localparam int ASSERT_TIMEOUT_TICKS = 128;
localparam int ASSERT_MAX_BYTES = 6000;
localparam int ASSERT_CAUSE_BYTES = 300;
localparam int ASSERT_MEMORY_MIN = 100;
localparam int ASSERT_MEMORY_MAX = 400;
localparam int ASSERT_STALL_PCT = 30;
localparam longint ASSERT_REGION_BYTES = 64'h0100_0000;

typedef enum int {
  CAUSE_NONE,
  CAUSE_MODIFY,
  CAUSE_RKEY,
  CAUSE_WRITE_LKEY,
  CAUSE_READ_LKEY
} cause_e;

function automatic cause_e assert_cause(input int pair);
  case (pair % 6)
    0, 3: return CAUSE_NONE;
    1, 4: return CAUSE_MODIFY;
    2: return CAUSE_RKEY;
    default: return (pair / 6) % 2 == 0 ? CAUSE_WRITE_LKEY : CAUSE_READ_LKEY;
  endcase
endfunction

function automatic int assert_qpn(input int pair, input int side);
  return ASSERT_QPN + pair + (side == 0 ? 0 : ASSERT_PEER_OFFSET);
endfunction

// WRITE from a local key that names no region
task automatic post_write_lkey(input int qpn, input int len, input int lkey);
  bit [511:0] record;
  int index = int'(sq_producer[0][qpn] & 16'hFFFF);
  void'(tb_wqe(0, qpn, index, WQE_WRITE, 0, len, buffer(0, len), buffer(0, len), data_key[0], lkey,
               int'($urandom), record));
  sq_producer[0][qpn]++;
endtask

// One WRITE, SEND and READ of random length from a QP to its peer, left for a later ring
task automatic assert_burst(input int qpn, input int peer);
  post_write(0, qpn, 1 + int'($urandom % ASSERT_MAX_BYTES), WQE_WRITE, RING_NONE);
  post_send_recv(0, qpn, peer, 1 + int'($urandom % ASSERT_MAX_BYTES), WQE_SEND, RING_NONE);
  post_read(0, qpn, 1 + int'($urandom % ASSERT_MAX_BYTES), -1, -1, RING_NONE);
endtask

// Let the WQEs a QP has open end as the model expects or with one of the statuses an error in
// flight can give them, and its receive entries be FLUSHED
task automatic assert_cut(input int qpn, input int statuses[$]);
  foreach (statuses[i]) tb_read_cut(0, qpn, statuses[i], 1);
  tb_recv_cut(0, qpn);
endtask

task automatic test_error_assert_loopback();
  int pairs = sized(36, 12);
  int bad_key;
  int causes[5] = '{0, 0, 0, 0, 0};
  void'($value$plusargs("assert_pairs=%d", pairs));
  reset_both();
  check_pool_registers();
  loop_back[0] = 1'b1;
  tb_link_loopback(0, 1);
  setup_engines();
  region_base[0] = VA_BASE + 64'h0050_0000_0000;
  region_end[0]  = region_base[0] + ASSERT_REGION_BYTES;
  data_next[0]   = region_base[0];
  region(0, DATA_REGION, RIGHT_ALL, region_base[0], ASSERT_REGION_BYTES, data_key[0]);
  bad_key = data_key[0] ^ 32'h0000_0400;
  for (int pair = 0; pair < pairs; pair++) begin
    connect(0, assert_qpn(pair, 0), assert_qpn(pair, 1), (pair % 4 == 3 ? QP_IPV6 : 0) |
            QP_READ_ATOMIC, pair % 3, -1, -1, 7, -1, ASSERT_TIMEOUT_TICKS);
  end
  engine_enable(0);

  // Slow memory with gaps and a lossy loop, so bitmaps are held and READ responses wait
  g_engine[0].u_mem.read_latency  = ASSERT_MEMORY_MIN;
  g_engine[0].u_mem.read_spread   = ASSERT_MEMORY_MAX - ASSERT_MEMORY_MIN;
  g_engine[0].u_mem.write_latency = ASSERT_MEMORY_MIN;
  g_engine[0].u_mem.write_spread  = ASSERT_MEMORY_MAX - ASSERT_MEMORY_MIN;
  set_stall(0, ASSERT_STALL_PCT);
  tb_link_seed(0, int'($urandom));
  tb_link_config(0, ASSERT_DROP_PER_MILLE, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);

  // Start traffic both ways on every pair
  $display("tb: %0d looped-back pairs, WRITE, SEND and READ both ways from cycle %0d", pairs,
           cycle);
  for (int round = 0; round < 2; round++) begin
    for (int pair = 0; pair < pairs; pair++) begin
      assert_burst(assert_qpn(pair, 0), assert_qpn(pair, 1));
      assert_burst(assert_qpn(pair, 1), assert_qpn(pair, 0));
    end
  end
  for (int pair = 0; pair < pairs; pair++) begin
    ring_sq(0, assert_qpn(pair, 0));
    ring_sq(0, assert_qpn(pair, 1));
  end
  wait_cycles(1500 + int'($urandom % 1000));

  // Post the bad WQEs and decide every outcome in the model before the engine sees any of them
  for (int pair = 0; pair < pairs; pair++) begin
    int qpn = assert_qpn(pair, 0);
    int peer = assert_qpn(pair, 1);
    cause_e cause = assert_cause(pair);
    causes[cause]++;
    case (cause)
      CAUSE_MODIFY: tb_qp_fail(0, qpn);
      CAUSE_RKEY: post_write(0, qpn, ASSERT_CAUSE_BYTES, WQE_WRITE, RING_NONE, bad_key);
      CAUSE_WRITE_LKEY: post_write_lkey(qpn, ASSERT_CAUSE_BYTES, bad_key);
      CAUSE_READ_LKEY: post_read(0, qpn, ASSERT_CAUSE_BYTES, -1, -1, RING_NONE, 0, bad_key);
      default: ;
    endcase
    if (cause == CAUSE_NONE) continue;
    if (cause != CAUSE_MODIFY) void'(tb_ring_sq(0, qpn, int'(sq_producer[0][qpn])));
    case (cause)
      CAUSE_MODIFY: assert_cut(qpn, {STATUS_FLUSHED});
      CAUSE_RKEY: assert_cut(qpn, {STATUS_REMOTE_ACCESS_ERROR, STATUS_FLUSHED});
      default: assert_cut(qpn, {STATUS_LOCAL_ACCESS_ERROR, STATUS_FLUSHED});
    endcase

    // The peer stays in READY when it had nothing open, so its line is not checked
    assert_cut(peer, {STATUS_RETRY, STATUS_FLUSHED, STATUS_REMOTE_ACCESS_ERROR});
    relax(0, peer);
  end

  // Move the pairs to error together
  $display("tb: %0d MODIFY to ERROR, %0d bad rkeys, %0d bad lkeys on WRITEs and %0d on READs from cycle %0d",
           causes[CAUSE_MODIFY], causes[CAUSE_RKEY], causes[CAUSE_WRITE_LKEY],
           causes[CAUSE_READ_LKEY], cycle);
  for (int pair = 0; pair < pairs; pair++) begin
    cause_e cause = assert_cause(pair);
    if (cause != CAUSE_NONE && cause != CAUSE_MODIFY) ring_engine(0, assert_qpn(pair, 0));
  end
  for (int pair = 0; pair < pairs; pair++) begin
    if (assert_cause(pair) == CAUSE_MODIFY) modify_state(0, assert_qpn(pair, 0), STORM_ERROR_STATE);
  end
  $display("tb: errors started by cycle %0d", cycle);

  // Keep the other pairs busy, then wait for every completion
  for (int pair = 0; pair < pairs; pair++) begin
    if (assert_cause(pair) != CAUSE_NONE) continue;
    assert_burst(assert_qpn(pair, 0), assert_qpn(pair, 1));
    assert_burst(assert_qpn(pair, 1), assert_qpn(pair, 0));
    ring_sq(0, assert_qpn(pair, 0));
    ring_sq(0, assert_qpn(pair, 1));
  end
  wait_step("traffic through the error storm", 1000000);

  // Check the pairs, pools, counters, memory and lines
  tb_link_config(0, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  set_stall(0, 0);
  quiesce();
  for (int pair = 0; pair < pairs; pair++) begin
    bit failed = assert_cause(pair) != CAUSE_NONE;
    check((tb_model_error(0, assert_qpn(pair, 0)) != 0) == failed, $sformatf(
          "pair 0x%04h %s error", assert_qpn(pair, 0), failed ? "in" : "not in"));
  end
  check_pools_full("after the error storm");
  final_checks_engine(0);
endtask
`TB_REGISTER_TEST(error_assert_loopback)

// Answers engine 1 sent a QP since mark, sorted by what they say of a PSN
typedef struct {
  int naks;
  int covering;
  int others;
} answer_count_t;

function automatic answer_count_t count_answers(input int mark, input int qpn, input int psn);
  answer_count_t count = '{0, 0, 0};
  for (int k = mark; k < answers.size(); k++) begin
    if (answers[k].qpn != qpn) continue;
    if (answers[k].syndrome == SYNDROME_ACK && psn_covered(answers[k].cum_psn, psn)) begin
      count.covering++;
    end else if (answers[k].syndrome == ACCESS_SYNDROME && answers[k].nak_psn == psn &&
                 answers[k].cum_psn == ((psn - 1) & 24'hFFFFFF)) begin
      count.naks++;
    end else if (answers[k].syndrome != SYNDROME_ACK) begin
      count.others++;
    end
  end
  return count;
endfunction

// Request frames that engine 1 takes while watched, with the cycles of their first and last beats
typedef struct {
  int qpn;
  int psn;
  longint first_cycle;
  longint last_cycle;
} arrival_t;

arrival_t arrivals[$];
bit arrival_watch;
int arrival_beats;
longint arrival_first_cycle;
logic [1023:0] arrival_head;

always @(posedge clk) begin
  if (arrival_watch && rx_tvalid[1] && rx_tready[1]) begin
    if (arrival_beats == 0) begin
      arrival_head = '0;
      arrival_first_cycle = cycle;
    end
    if (arrival_beats < 2) arrival_head[512*arrival_beats+:512] = rx_tdata[1];
    arrival_beats++;
    if (rx_tlast[1]) begin
      automatic int start = transport_start(arrival_head);
      arrival_t arrival;
      arrival.qpn = frame_field(arrival_head, start + 5, 3);
      arrival.psn = frame_field(arrival_head, start + 9, 3);
      arrival.first_cycle = arrival_first_cycle;
      arrival.last_cycle = cycle;
      if (frame_field(arrival_head, start, 1) != OP_ACK) arrivals.push_back(arrival);
      arrival_beats = 0;
    end
  end
end

// Idle receive cycles between two arrivals, zero when the second follows at once
function automatic longint arrival_gap(input int earlier, input int later);
  return arrivals[later].first_cycle - arrivals[earlier].last_cycle - 1;
endfunction

// Frames engine 0 has sent to each of the given QPs so far
function automatic void frames_sent(input int peers[$], output longint sent[$]);
  sent = {};
  foreach (peers[i]) sent.push_back(tb_link_qp_frames(0, peers[i]));
endfunction

// Wait until the given number of new frames for each QP waits in the link
task automatic wait_sent(input int peers[$], input longint sent_before[$], input int frames[$],
                         input string what);
  int waited = 0;
  bit all_sent = 1'b0;
  while (!all_sent && waited < FAIL_SENT_LIMIT) begin
    wait_cycles(10);
    waited += 10;
    all_sent = 1'b1;
    foreach (peers[i]) begin
      if (tb_link_qp_frames(0, peers[i]) - sent_before[i] < longint'(frames[i])) all_sent = 1'b0;
    end
  end
  check(all_sent, $sformatf("%s sent within %0d cycles", what, FAIL_SENT_LIMIT));
  wait_cycles(100);
endtask

// Failing WRITEs of many QPs at the receive port, each followed by a good WRITE of another QP
localparam int BURST_QPN = 16'h4400;
localparam int BURST_PEER_QPN = 16'h4600;
localparam int BURST_GOOD_QPN = 16'h4800;
localparam int BURST_GOOD_PEER_QPN = 16'h4A00;
localparam int BURST_MAX_BYTES = 500;

localparam int BURST_TIMEOUT_TICKS = 256;

// Warm-up target of QP q in the hole region, which skips the unmapped page
function automatic longint burst_warm_va(input longint hole_va, input int q);
  int slots = int'(FAIL_PAGE_BYTES) / FAIL_WARM_BYTES;
  int page = q / slots >= FAIL_HOLE_PAGE ? q / slots + 1 : q / slots;
  return hole_va + FAIL_PAGE_BYTES * page + longint'(FAIL_WARM_BYTES * (q % slots));
endfunction

task automatic recv_burst_group(input int first, input int count, input longint hole_va,
                                input int hole_key);
  int bad_psn[$];
  int good_psn[$];
  int peers[$];
  int frames[$];
  longint sent_before[$];
  int mark = answers.size();
  int arrival_mark = arrivals.size();
  int interleaved = 0;
  longint idle = 0;

  // Post a WRITE into the unmapped page and a good WRITE on the next QP of each pair
  reg_write(1, REG_CONTROL, 32'd0);
  for (int q = first; q < first + count; q++) begin
    int len = 1 + int'($urandom % BURST_MAX_BYTES);
    longint target = hole_va + FAIL_HOLE_PAGE * FAIL_PAGE_BYTES +
        longint'($urandom % (FAIL_PAGE_BYTES - len));
    bad_psn.push_back(tb_model_next_psn(0, BURST_QPN + q));
    good_psn.push_back(tb_model_next_psn(0, BURST_GOOD_QPN + q));
    post_write(0, BURST_QPN + q, len, WQE_WRITE, RING_NONE, hole_key, target);
    post_write(0, BURST_GOOD_QPN + q, 1 + int'($urandom % BURST_MAX_BYTES), WQE_WRITE, RING_NONE);
    peers.push_back(BURST_PEER_QPN + q);
    peers.push_back(BURST_GOOD_PEER_QPN + q);
    frames.push_back(1);
    frames.push_back(1);
  end
  frames_sent(peers, sent_before);

  // Ring the pairs in turn, so the two kinds alternate on the wire
  for (int q = first; q < first + count; q++) begin
    ring_sq(0, BURST_QPN + q);
    ring_sq(0, BURST_GOOD_QPN + q);
  end
  wait_sent(peers, sent_before, frames, $sformatf("%0d failing and %0d good WRITEs", count, count));

  // Open the port, so the frames arrive back to back
  arrival_watch = 1'b1;
  engine_enable(1);
  wait_complete($sformatf("%0d failing WRITEs between good ones", count), 200000);
  quiesce(1000);
  arrival_watch = 1'b0;

  // Count the failing WRITEs that arrived next to a good one, and the idle cycles between frames
  for (int k = arrival_mark; k < arrivals.size(); k++) begin
    bit failing = arrivals[k].qpn - BURST_PEER_QPN >= first &&
        arrivals[k].qpn - BURST_PEER_QPN < first + count;
    if (k > arrival_mark) idle += arrival_gap(k - 1, k);
    if (failing && k + 1 < arrivals.size() && arrivals[k+1].qpn - BURST_GOOD_PEER_QPN >= first &&
        arrivals[k+1].qpn - BURST_GOOD_PEER_QPN < first + count) begin
      interleaved++;
    end
  end
  $display("tb: %0d frames taken, %0d idle cycles between them, %0d failing WRITEs followed by a good one",
           arrivals.size() - arrival_mark, idle, interleaved);
  check(arrivals.size() - arrival_mark >= 2 * count && interleaved >= count / 2, $sformatf(
        "%0d frames arrived with %0d of %0d failing WRITEs followed by a good WRITE, expected %0d frames and at least %0d",
        arrivals.size() - arrival_mark, interleaved, count, 2 * count, count / 2));

  // Check the answers of the failing and of the good QPs
  for (int i = 0; i < count; i++) begin
    int qpn = BURST_QPN + first + i;
    int good = BURST_GOOD_QPN + first + i;
    answer_count_t failed = count_answers(mark, qpn, bad_psn[i]);
    answer_count_t placed = count_answers(mark, good, good_psn[i]);
    check(failed.naks == 1 && failed.covering == 0 && failed.others == 0, $sformatf(
          "QP 0x%04h: WRITE at PSN 0x%06h drew %0d access NAKs naming it, %0d ACKs covering it and %0d other NAKs, expected one access NAK and nothing else",
          qpn, bad_psn[i], failed.naks, failed.covering, failed.others));
    check(placed.covering >= 1 && placed.naks == 0 && placed.others == 0, $sformatf(
          "QP 0x%04h: good WRITE at PSN 0x%06h drew %0d ACKs covering it and %0d NAKs, expected an ACK and no NAK",
          good, good_psn[i], placed.covering, placed.naks + placed.others));
  end
endtask

task automatic test_recv_fail_burst();
  int groups[$];
  int total = 0;
  int first = 0;
  longint hole_va = VA_BASE + 64'h0100_0000_0000 + FAIL_REGION_OFFSET;
  int hole_key;
  bit [255:0] words;
  logic [31:0] access_errors;
  logic [31:0] naks;
  logic [31:0] qp_errors;
  if (ci_form) groups = {16, 64};
  else groups = {16, 64, 64, 16};
  foreach (groups[g]) total += groups[g];
  reset_both();
  check_pool_registers();
  setup_engines();

  // Map every page of engine 1's hole region but one, before any use
  hole_key = tb_region(1, FAIL_REGION, PD, RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE, hole_va,
                       FAIL_PAGE_BYTES * FAIL_PAGES, 0, words);
  tb_page_invalid(1, hole_key, hole_va + FAIL_HOLE_PAGE * FAIL_PAGE_BYTES);
  table_write(1, 0, FAIL_REGION, words, 8);
  for (int q = 0; q < total; q++) begin
    connect(0, BURST_QPN + q, BURST_PEER_QPN + q, 0, q % 3, -1, -1, 7, -1, BURST_TIMEOUT_TICKS);
    connect(0, BURST_GOOD_QPN + q, BURST_GOOD_PEER_QPN + q, 0, q % 3, -1, -1, 7, -1,
            BURST_TIMEOUT_TICKS);
  end
  engine_enable(0);
  engine_enable(1);

  // Load every QP with a WRITE, the failing ones into the first page of the hole region
  for (int q = 0; q < total; q++) begin
    post_write(0, BURST_QPN + q, FAIL_WARM_BYTES, WQE_WRITE, RING_SQ, hole_key,
               burst_warm_va(hole_va, q));
    post_write(0, BURST_GOOD_QPN + q, FAIL_WARM_BYTES);
  end
  wait_step("WRITEs into mapped pages", 200000);
  quiesce(1000);

  foreach (groups[g]) begin
    $display("tb: %0d QPs WRITE into the unmapped page between good WRITEs at cycle %0d",
             groups[g], cycle);
    recv_burst_group(first, groups[g], hole_va, hole_key);
    first += groups[g];
  end

  // Check the counters and the model's view of every QP
  reg_read(1, REG_RX_ACCESS_ERRORS, access_errors);
  reg_read(1, REG_NAK_TX, naks);
  reg_read(1, REG_QP_ERRORS, qp_errors);
  $display("tb: engine 1 RX_ACCESS_ERRORS %0d, NAK_TX %0d, QP_ERRORS %0d", access_errors, naks,
           qp_errors);
  check(access_errors == 32'(total) && naks == 32'(total) && qp_errors == 32'(total), $sformatf(
        "engine 1 RX_ACCESS_ERRORS %0d, NAK_TX %0d and QP_ERRORS %0d, expected %0d each",
        access_errors, naks, qp_errors, total));
  for (int q = 0; q < total; q++) begin
    check(tb_model_error(0, BURST_QPN + q) != 0 && tb_model_error(1, BURST_PEER_QPN + q) != 0,
          $sformatf("QP 0x%04h in error at both ends", BURST_QPN + q));
    check(tb_model_error(0, BURST_GOOD_QPN + q) == 0, $sformatf("QP 0x%04h not in error",
                                                               BURST_GOOD_QPN + q));
  end
  check_pools_full("after the failed WRITEs");
  final_checks();
endtask
`TB_REGISTER_TEST(recv_fail_burst)

// One responder QP takes WRITEs at p, p+1 and p+2 where p+1 fails the region check
localparam int CUM_QPN = 16'h4C00;
localparam int CUM_PEER_QPN = 16'h4E00;
localparam int CUM_MTU_CODE = 0;
localparam int CUM_MTU_BYTES = 1024;
localparam int CUM_BAD_BYTES = 300;
localparam int CUM_MAX_BYTES = 500;

typedef enum int {
  SPACING_BACK_TO_BACK,
  SPACING_IDLE_CYCLE,
  SPACING_NO_THIRD,
  SPACING_MULTI_PACKET
} spacing_e;

localparam string SPACING_NAME[4] = '{
    "back to back", "one idle cycle before p+2", "p+2 absent", "p the last of two packets"
};

// Drop the receive valid of engine 1 for one cycle after the given arrival, from the negative
// edge so that the link sees the gap on the very edge that takes the last beat
int gap_after;
bit gap_armed;

always @(negedge clk) begin
  if (gap_armed) begin
    tb_link_config(0, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
    gap_armed = 1'b0;
  end
  if (gap_after >= 0 && arrival_watch && arrival_beats > 0 && rx_tvalid[1] && rx_tready[1] &&
      rx_tlast[1] && arrivals.size() == gap_after) begin
    tb_link_config(0, 0, 0, 0, 0, 0, 0, 0, 100, 100, 0, 40);
    gap_armed = 1'b1;
    gap_after = -1;
  end
end

task automatic access_nak_case(input int index, input spacing_e spacing, input bit out_of_region);
  int qpn = CUM_QPN + index;
  int peer = CUM_PEER_QPN + index;
  int first_psn;
  int p;
  int packets;
  int peers[$];
  int frames[$];
  longint sent_before[$];
  int mark;
  int arrival_mark;
  int covering = 0;
  int naming = 0;
  int others = 0;
  int bad_cum = -1;
  int mismatches;
  string what;
  what = $sformatf("QP 0x%04h, %s, %s", qpn, SPACING_NAME[spacing],
                   out_of_region ? "out of region" : "bad rkey");
  connect(0, qpn, peer, 0, CUM_MTU_CODE);

  // Warm the QP's line with one good WRITE
  post_write(0, qpn, FAIL_WARM_BYTES);
  wait_step($sformatf("%s: first WRITE", what), 100000);
  quiesce(1000);

  // Post p, the failing p+1 and, unless it is left out, p+2
  reg_write(1, REG_CONTROL, 32'd0);
  first_psn = tb_model_next_psn(0, qpn);
  if (spacing == SPACING_MULTI_PACKET) begin
    post_write(0, qpn, CUM_MTU_BYTES + 1 + int'($urandom % CUM_MAX_BYTES), WQE_WRITE, RING_NONE);
    packets = 2;
  end else begin
    post_write(0, qpn, 1 + int'($urandom % CUM_MAX_BYTES), WQE_WRITE, RING_NONE);
    packets = 1;
  end
  p = (first_psn + packets - 1) & 24'hFFFFFF;
  if (out_of_region) begin
    post_write(0, qpn, CUM_BAD_BYTES, WQE_WRITE, RING_NONE, -1, region_end[1] - 100);
  end else begin
    post_write(0, qpn, CUM_BAD_BYTES, WQE_WRITE, RING_NONE, data_key[1] ^ 32'h0000_0400);
  end
  packets++;
  if (spacing != SPACING_NO_THIRD) begin
    post_write(0, qpn, 1 + int'($urandom % CUM_MAX_BYTES), WQE_WRITE, RING_NONE);
    packets++;
  end
  peers.push_back(peer);
  frames.push_back(packets);
  frames_sent(peers, sent_before);
  ring_sq(0, qpn);
  wait_sent(peers, sent_before, frames, $sformatf("%s: %0d packets", what, packets));

  // Open the port, with one idle cycle ahead of p+2 in that form
  mark = answers.size();
  arrival_mark = arrivals.size();
  gap_after = spacing == SPACING_IDLE_CYCLE ? arrival_mark + packets - 2 : -1;
  arrival_watch = 1'b1;
  engine_enable(1);
  wait_complete(what, 100000);
  quiesce(1000);
  arrival_watch = 1'b0;
  gap_after = -1;

  // Check the spacing the receive port saw
  check(arrivals.size() - arrival_mark == packets, $sformatf(
        "%s: %0d frames arrived, expected %0d", what, arrivals.size() - arrival_mark, packets));
  if (arrivals.size() - arrival_mark == packets) begin
    longint expected_gap;
    for (int k = arrival_mark + 1; k < arrivals.size(); k++) begin
      expected_gap = spacing == SPACING_IDLE_CYCLE && k == arrivals.size() - 1 ? 1 : 0;
      check(arrival_gap(k - 1, k) == expected_gap, $sformatf(
            "%s: %0d idle cycles before PSN 0x%06h, expected %0d", what, arrival_gap(k - 1, k),
            arrivals[k].psn, expected_gap));
    end
    $display("tb: %s: PSNs 0x%06h to 0x%06h taken in cycles %0d to %0d", what,
             arrivals[arrival_mark].psn, arrivals[arrivals.size()-1].psn,
             arrivals[arrival_mark].first_cycle, arrivals[arrivals.size()-1].last_cycle);
  end

  // Check that p is acknowledged and only p+1 is refused
  for (int k = mark; k < answers.size(); k++) begin
    if (answers[k].qpn != qpn) continue;
    if (psn_covered(answers[k].cum_psn, p)) covering++;
    if (answers[k].syndrome == ACCESS_SYNDROME && answers[k].nak_psn == ((p + 1) & 24'hFFFFFF)) begin
      naming++;
      bad_cum = answers[k].cum_psn;
    end else if (answers[k].syndrome != SYNDROME_ACK) begin
      others++;
    end else if (psn_covered(answers[k].cum_psn, p + 1)) begin
      others++;
    end
  end
  $display("tb: %s: %0d answers, %0d covering p 0x%06h, %0d access NAKs naming p+1", what,
           answers.size() - mark, covering, p, naming);
  check(covering >= 1, $sformatf("%s: no ACK or NAK covers p 0x%06h", what, p));
  check(naming == 1 && bad_cum == p, $sformatf(
        "%s: %0d access NAKs name p+1 0x%06h, the last with cum_psn 0x%06h, expected one with cum_psn 0x%06h",
        what, naming, (p + 1) & 24'hFFFFFF, bad_cum, p));
  check(others == 0, $sformatf("%s: %0d other NAKs or ACKs covering p+1", what, others));

  // Compare engine 1's memory with the model, which places p and nothing after it
  mismatches = tb_mem_compare(1);
  check(mismatches == 0, $sformatf("%s: engine 1 memory differs from the model in %0d bytes", what,
                                   mismatches));
  check(tb_model_error(0, qpn) != 0 && tb_model_error(1, peer) != 0, $sformatf(
        "%s: QP in error at both ends", what));
endtask

task automatic test_access_nak_cum();
  int rounds = sized(4, 1);
  int index = 0;
  logic [31:0] access_errors;
  reset_both();
  check_pool_registers();
  setup_engines();
  engine_enable(0);
  engine_enable(1);
  gap_after = -1;
  for (int round = 0; round < rounds; round++) begin
    for (int spacing = 0; spacing < 4; spacing++) begin
      bit out_of_region = (round + spacing) % 2 != 0;
      $display("tb: round %0d: %s at cycle %0d", round, SPACING_NAME[spacing], cycle);
      access_nak_case(index, spacing_e'(spacing), out_of_region);
      index++;
    end
  end
  reg_read(1, REG_RX_ACCESS_ERRORS, access_errors);
  check(access_errors == 32'(index), $sformatf("engine 1 RX_ACCESS_ERRORS %0d, expected %0d",
                                               access_errors, index));
  check_pools_full("after the refused WRITEs");
  final_checks();
endtask
`TB_REGISTER_TEST(access_nak_cum)

// Waves of responder QPs whose WRITEs fail translation in placement, while good WRITEs run both
// ways between the engines
localparam int FLOOD_QPN = 16'h5000;
localparam int FLOOD_PEER_QPN = 16'h5200;
localparam int FLOOD_WAVE_GAP = 1500;
localparam int FLOOD_SILENCE_LIMIT = 10000;
localparam int FLOOD_HELD_LIMIT = 2000;

bit flood_watch;
longint flood_silence[ENGINES];
longint flood_longest_silence[ENGINES];
longint flood_held;
longint flood_longest_held;

always @(posedge clk) begin
  if (flood_watch) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (tx_tvalid[e] && tx_tready[e]) flood_silence[e] = 0;
      else flood_silence[e]++;
      if (flood_silence[e] > flood_longest_silence[e]) flood_longest_silence[e] = flood_silence[e];
    end
    if (rx_tvalid[1] && !rx_tready[1]) flood_held++;
    else flood_held = 0;
    if (flood_held > flood_longest_held) flood_longest_held = flood_held;
  end
end

task automatic test_place_error_flood();
  int waves = sized(4, 2);
  int wave_qps = sized(16, 8);
  int min_rounds = sized(24, 8);
  int total;
  int bad_psn[$];
  int mark;
  longint hole_va = VA_BASE + 64'h0100_0000_0000 + FAIL_REGION_OFFSET;
  int hole_key;
  bit [255:0] words;
  logic [31:0] access_errors;
  logic [31:0] qp_errors[ENGINES];
  void'($value$plusargs("flood_qps=%d", wave_qps));
  total = waves * wave_qps;
  reset_both();
  check_pool_registers();
  setup_engines(TICK_CYCLES, STORM_REGION_BYTES);

  // Map every page of engine 1's hole region but one, before any use
  hole_key = tb_region(1, FAIL_REGION, PD, RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE, hole_va,
                       FAIL_PAGE_BYTES * FAIL_PAGES, 0, words);
  tb_page_invalid(1, hole_key, hole_va + FAIL_HOLE_PAGE * FAIL_PAGE_BYTES);
  table_write(1, 0, FAIL_REGION, words, 8);
  for (int q = 0; q < total; q++) connect(0, FLOOD_QPN + q, FLOOD_PEER_QPN + q, 0, q % 3);
  for (int pair = 0; pair < STORM_TRAFFIC_PAIRS; pair++) begin
    connect(0, STORM_TRAFFIC_QPN + pair, storm_peer(STORM_TRAFFIC_QPN + pair),
            pair % 4 == 3 ? QP_IPV6 : 0, pair % 3);
  end
  engine_enable(0);
  engine_enable(1);

  // Load every failing QP with a WRITE into the first page, and give its responder a receive WQE
  for (int q = 0; q < total; q++) begin
    post_write(0, FLOOD_QPN + q, FAIL_WARM_BYTES, WQE_WRITE, RING_SQ, hole_key,
               burst_warm_va(hole_va, q));
    post_recv(1, FLOOD_PEER_QPN + q, 256, 0);
    ring_recv(1, FLOOD_PEER_QPN + q);
  end
  wait_step("WRITEs into the mapped page", 200000);
  quiesce(1000);

  // Start the traffic both ways, then send the waves of failing WRITEs into it
  mark = answers.size();
  flood_longest_silence = '{0, 0};
  flood_silence = '{0, 0};
  flood_longest_held = 0;
  flood_held = 0;
  storm_traffic_stop = 1'b0;
  fork
    storm_traffic(1, min_rounds);
  join_none
  wait_cycles(2000);
  flood_watch = 1'b1;
  for (int wave = 0; wave < waves; wave++) begin
    $display("tb: wave %0d: %0d QPs WRITE into the unmapped page at cycle %0d", wave, wave_qps,
             cycle);
    for (int i = 0; i < wave_qps; i++) begin
      int q = wave * wave_qps + i;
      int len = 1 + int'($urandom % BURST_MAX_BYTES);
      longint target = hole_va + FAIL_HOLE_PAGE * FAIL_PAGE_BYTES +
          longint'($urandom % (FAIL_PAGE_BYTES - len));
      bad_psn.push_back(tb_model_next_psn(0, FLOOD_QPN + q));
      post_write(0, FLOOD_QPN + q, len, WQE_WRITE, RING_NONE, hole_key, target);
    end
    for (int i = 0; i < wave_qps; i++) ring_sq(0, FLOOD_QPN + wave * wave_qps + i);
    wait_cycles(FLOOD_WAVE_GAP + int'($urandom % FLOOD_WAVE_GAP));
  end

  // Stop the traffic once it has run its rounds, and wait for every completion
  storm_traffic_stop = 1'b1;
  wait (storm_traffic_ended);
  flood_watch = 1'b0;
  wait_step("failing WRITEs and traffic", 1000000);
  $display("tb: %0d traffic rounds done", storm_traffic_rounds);
  quiesce();

  // Check that neither port stopped while the waves ran
  $display("tb: longest transmit silence %0d and %0d cycles, longest held receive beat %0d cycles",
           flood_longest_silence[0], flood_longest_silence[1], flood_longest_held);
  for (int e = 0; e < ENGINES; e++) begin
    check(flood_longest_silence[e] < FLOOD_SILENCE_LIMIT, $sformatf(
          "engine %0d transmit port silent for %0d cycles while traffic ran, at most %0d allowed",
          e, flood_longest_silence[e], FLOOD_SILENCE_LIMIT));
  end
  check(flood_longest_held < FLOOD_HELD_LIMIT, $sformatf(
        "engine 1 receive port held a beat for %0d cycles, at most %0d allowed",
        flood_longest_held, FLOOD_HELD_LIMIT));

  // Check every failing QP's answers and state, and the traffic pairs
  for (int q = 0; q < total; q++) begin
    answer_count_t failed = count_answers(mark, FLOOD_QPN + q, bad_psn[q]);
    check(failed.naks == 1 && failed.covering == 0 && failed.others == 0, $sformatf(
          "QP 0x%04h: WRITE at PSN 0x%06h drew %0d access NAKs naming it, %0d ACKs covering it and %0d other NAKs, expected one access NAK and nothing else",
          FLOOD_QPN + q, bad_psn[q], failed.naks, failed.covering, failed.others));
    check(tb_model_error(0, FLOOD_QPN + q) != 0 && tb_model_error(1, FLOOD_PEER_QPN + q) != 0,
          $sformatf("QP 0x%04h in error at both ends", FLOOD_QPN + q));
  end
  for (int pair = 0; pair < STORM_TRAFFIC_PAIRS; pair++) begin
    check(tb_model_error(0, STORM_TRAFFIC_QPN + pair) == 0, $sformatf(
          "traffic QP 0x%04h not in error", STORM_TRAFFIC_QPN + pair));
  end

  // Check the error counters of both engines
  reg_read(1, REG_RX_ACCESS_ERRORS, access_errors);
  for (int e = 0; e < ENGINES; e++) reg_read(e, REG_QP_ERRORS, qp_errors[e]);
  $display("tb: engine 1 RX_ACCESS_ERRORS %0d, QP_ERRORS %0d and %0d", access_errors,
           qp_errors[0], qp_errors[1]);
  check(access_errors == 32'(total), $sformatf("engine 1 RX_ACCESS_ERRORS %0d, expected %0d",
                                               access_errors, total));
  for (int e = 0; e < ENGINES; e++) begin
    check(qp_errors[e] == 32'(total), $sformatf("engine %0d QP_ERRORS %0d, expected %0d", e,
                                                qp_errors[e], total));
  end
  check_pools_full("after the failing WRITEs");
  final_checks();
endtask
`TB_REGISTER_TEST(place_error_flood)
