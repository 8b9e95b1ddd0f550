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

// Silent peers time out after 4 ticks and give up after one retry
localparam int STORM_RETRY_LIMIT = 1;
localparam int STORM_TIMEOUT_TICKS = 4;

bit storm_traffic_stop;
int storm_traffic_rounds;

function automatic int storm_peer(input int qpn);
  return qpn + STORM_PEER_OFFSET;
endfunction

// WRITEs both ways on the traffic pairs until the storm is over
task automatic storm_traffic(input int far, input int min_rounds);
  storm_traffic_rounds = 0;
  while (!storm_traffic_stop || storm_traffic_rounds < min_rounds) begin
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
  wait (storm_traffic_rounds >= min_rounds);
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
