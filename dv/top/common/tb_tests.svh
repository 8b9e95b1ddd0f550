// Tests of the two-engine testbench

function automatic int mtu_bytes(input int code);
  return 1024 << code;
endfunction

// Lengths around the MTU of one QP
task automatic mtu_sweep(input int e, input int qpn, input int mtu);
  int lengths[$] = '{1, mtu - 1, mtu, mtu + 1, 2 * mtu + 7, 3 * mtu};
  foreach (lengths[i]) post_write(e, qpn, lengths[i]);
  post_write(e, qpn, mtu + 33, WQE_WRITE_IMM);
endtask

task automatic test_write_basic();
  int pair_flags[4] = '{0, QP_IPV6 | QP_VLAN, QP_VLAN, QP_IPV6};
  int inline_lengths[4] = '{1, 7, 16, 32};
  int msi_before;
  reset_both();
  setup_engines();

  // One pair per MTU and framing, one PSN next to the wrap
  for (int pair = 0; pair < 4; pair++) begin
    connect(0, 16'h0011 + pair, 16'h0101 + pair, pair_flags[pair], pair < 3 ? pair : 2,
            pair == 0 ? 24'hFFFFFC : -1);
  end
  engine_enable(0);
  engine_enable(1);
  db_read(0, 2);

  $display("tb: MTU sweep, IPv4 and IPv6, with and without VLAN");
  for (int pair = 0; pair < 4; pair++)
    mtu_sweep(0, 16'h0011 + pair, mtu_bytes(pair < 3 ? pair : 2));
  wait_complete("MTU sweep");

  $display("tb: inline WRITEs");
  foreach (inline_lengths[i]) post_write(0, 16'h0011, inline_lengths[i], WQE_WRITE, RING_INLINE);
  wait_complete("inline WRITEs");

  $display("tb: back-to-back messages under one doorbell, and the reverse direction");
  for (int i = 0; i < 48; i++)
    post_write(0, 16'h0012, 1 + int'($urandom % 5000), WQE_WRITE, RING_NONE);
  ring_sq(0, 16'h0012);
  for (int i = 0; i < 16; i++)
    post_write(1, 16'h0103, 1 + int'($urandom % 9000), i % 4 == 3 ? WQE_WRITE_IMM : WQE_WRITE);
  wait_complete("back-to-back messages");

  $display("tb: armed CQ raises one MSI");
  begin
    logic [511:0] record = '0;
    msi_before   = tb_msi_seen(0, VECTOR);
    record[15:0] = 16'(tb_cq_written(0, CQN));
    record[16]   = 1'b1;
    db_ring(0, DB_CQ, CQN, record);
    post_write(0, 16'h0011, 100);
    wait_complete("armed completion");
    quiesce();
    check(tb_msi_seen(0, VECTOR) == msi_before + 1, $sformatf(
          "one MSI for one arm (seen %0d)", tb_msi_seen(0, VECTOR) - msi_before));
  end
  final_checks();
endtask
`TB_REGISTER_TEST(write_basic)

task automatic test_write_stress();
  int mtu_code[4] = '{0, 1, 2, 1};
  reset_both();
  setup_engines();
  for (int pair = 0; pair < 4; pair++) begin
    connect(pair % 2, 16'h0200 + pair, 16'h0300 + pair, pair == 1 ? QP_IPV6 : 0, mtu_code[pair]);
  end

  // Canary region behind the window: forged frames aim at it
  for (int e = 0; e < ENGINES; e++) begin
    int key;
    longint va = VA_BASE + 64'h0100_0000_0000 * e + 64'h0080_0000_0000;
    region(e, CANARY_REGION, RIGHT_REMOTE_WRITE, va, 64'h4000, key);
    tb_link_canary(e, key, va + 64);
  end

  // Impairments on a fixed seed in both directions
  for (int d = 0; d < ENGINES; d++) begin
    tb_link_config(d, 8, 8, 20, 10, 5, 10, 5, 70, 20, 0, 40);
    set_stall(d, 25);
  end
  engine_enable(0);
  engine_enable(1);

  $display("tb: traffic on four QPs with drops, duplicates, reordering, corruption and stalls");
  // Size the traffic so each engine's sources and targets fit in its data region
  for (int round = 0; round < sized(4, 2); round++) begin
    for (int pair = 0; pair < 4; pair++) begin
      for (int i = 0; i < 6; i++) begin
        post_write(pair % 2, 16'h0200 + pair, 1 + int'($urandom % 8000),
                   i == 5 ? WQE_WRITE_IMM : WQE_WRITE, i == 5 ? RING_SQ : RING_NONE);
      end
    end
    wait_cycles(2000);
  end
  wait_complete("stress traffic", 2000000);
  $display("tb: link dropped %0d and %0d, corrupted %0d and %0d, forged %0d and %0d frames",
           tb_link_count(0, 2), tb_link_count(1, 2), tb_link_count(0, 4), tb_link_count(1, 4),
           tb_link_count(0, 7), tb_link_count(1, 7));
  for (int d = 0; d < ENGINES; d++) begin
    tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
    set_stall(d, 0);
  end
  final_checks();
endtask
`TB_REGISTER_TEST(write_stress)

task automatic test_write_protection();
  int key;
  reset_both();
  setup_engines();
  connect(0, 16'h0041, 16'h0141, 0, 0);
  connect(0, 16'h0042, 16'h0142, QP_IPV6, 1);
  connect(0, 16'h0043, 16'h0143, 0, 0, -1, -1, 7, 0);
  engine_enable(0);
  engine_enable(1);

  // Receive WQEs the responder must flush
  ring_rq(1, 16'h0141, 2);

  $display("tb: WRITE with a bad rkey between two good ones");
  post_write(0, 16'h0041, 300);
  post_write(0, 16'h0041, 300, WQE_WRITE, RING_SQ, data_key[1] ^ 32'h0000_0400);
  post_write(0, 16'h0041, 300);

  $display("tb: WRITE whose second packet leaves the region");
  post_write(0, 16'h0042, 64);
  post_write(0, 16'h0042, 3000, WQE_WRITE, RING_SQ, -1, region_end[1] - 2048 - 5);

  $display("tb: WRITE to a QP without the remote-write right");
  post_write(0, 16'h0043, 100);
  wait_complete("protection errors", 300000);

  $display("tb: WQE posted on the responder after its error is flushed");
  post_write(1, 16'h0141, 50);
  wait_complete("flushed WQE");
  foreach (qps[i]) qps[i].expect_error = 1;

  begin
    logic [31:0] value;
    quiesce();
    reg_read(1, REG_RX_ACCESS_ERRORS, value);
    check(value == 3, $sformatf("responder RX_ACCESS_ERRORS %0d, expected 3", value));
    reg_read(1, REG_NAK_TX, value);
    check(value == 3, $sformatf("responder NAK_TX %0d, expected 3", value));
    for (int e = 0; e < ENGINES; e++) begin
      reg_read(e, REG_QP_ERRORS, value);
      check(value == 3, $sformatf("engine %0d QP_ERRORS %0d, expected 3", e, value));
    end
  end
  final_checks();
endtask
`TB_REGISTER_TEST(write_protection)

task automatic test_latency();
  localparam int SAMPLE_LIMIT = 5000;
  int inline_seen [$];
  int receive_seen[$];
  int waited;
  reset_both();
  setup_engines(533);
  connect(0, 16'h0021, 16'h0121, 0, 0);
  engine_enable(0);
  engine_enable(1);

  // Warm the contexts of both QPs
  post_write(0, 16'h0021, 64);
  wait_complete("warm-up");
  quiesce();

  for (int sample = 0; sample < 8; sample ++) begin
    longint rx_before = g_link[0].u_link.rx_last_cycle;
    longint doorbell;
    longint first_tx;
    longint rx_last;
    post_write(0, 16'h0021, 8 + 3 * sample, WQE_WRITE, RING_INLINE);
    doorbell = db_last_cycle(0);
    waited = 0;
    while (g_link[0].u_link.tx_first_cycle <= doorbell && waited < SAMPLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    first_tx = g_link[0].u_link.tx_first_cycle;
    while (g_link[0].u_link.rx_last_cycle == rx_before && waited < SAMPLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    rx_last = g_link[0].u_link.rx_last_cycle;
    while (g_link[1].u_link.tx_first_cycle <= rx_last && waited < SAMPLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < SAMPLE_LIMIT, $sformatf(
          "sample %0d: WRITE sent, delivered and acknowledged within %0d cycles", sample,
          SAMPLE_LIMIT));
    inline_seen.push_back(int'(first_tx - doorbell));
    receive_seen.push_back(int'(g_link[1].u_link.tx_first_cycle - rx_last));
    $display("tb: sample %0d: inline send latency %0d cycles, receive latency %0d cycles", sample,
             inline_seen[sample], receive_seen[sample]);
    check(inline_seen[sample] == INLINE_SEND_LATENCY && inline_seen[sample] <= INLINE_SEND_TARGET,
          $sformatf(
          "inline send latency %0d, derived %0d, target at most %0d",
          inline_seen[sample],
          INLINE_SEND_LATENCY,
          INLINE_SEND_TARGET
          ));
    check(receive_seen[sample] == RECEIVE_LATENCY && receive_seen[sample] <= RECEIVE_TARGET,
          $sformatf(
          "receive latency %0d, derived %0d, target at most %0d",
          receive_seen[sample],
          RECEIVE_LATENCY,
          RECEIVE_TARGET
          ));
    wait_complete("latency sample");
    quiesce();
  end
  final_checks();
endtask
`TB_REGISTER_TEST(latency)

task automatic test_parked_packets();
  localparam int QPS = 32;
  logic [31:0] pool_drops;
  logic [31:0] miss_drops;
  reset_both();
  setup_engines();

  // Responder QPs share one cache set, so they keep missing and evicting
  for (int i = 0; i < QPS; i++) connect(0, 16'h0400 + i, 256 * (i + 1) + 7, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: small WRITEs to %0d uncached QPs at once", QPS);
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < QPS; i++) begin
      for (int j = 0; j < 5; j++)
      post_write(0, 16'h0400 + i, 16 + int'($urandom % 200), WQE_WRITE, RING_NONE);
      post_write(0, 16'h0400 + i, 1500, WQE_WRITE_IMM, RING_SQ);
    end
  end
  wait_complete("parked traffic", 2000000);
  reg_read(1, REG_CACHE_DROP_POOL, pool_drops);
  reg_read(1, REG_CACHE_DROP_MISS, miss_drops);
  $display("tb: responder dropped %0d packets for a full pool, %0d for busy miss entries",
           pool_drops, miss_drops);
  check(pool_drops + miss_drops != 0, "the pending pool or the miss entries were held full");
  final_checks();
endtask
`TB_REGISTER_TEST(parked_packets)

task automatic test_reset_traffic();
  logic [31:0] status;
  logic [31:0] ack_time;
  longint released;
  reset_both();
  setup_engines();
  for (int pair = 0; pair < 4; pair++) begin
    connect(pair % 2, 16'h0501 + pair, 16'h0601 + pair, 0, pair % 3, -1, -1, 2);
  end
  engine_enable(0);
  engine_enable(1);

  $display("tb: traffic both ways, then engine 0 reset alone in the middle of it");
  for (int pair = 0; pair < 4; pair++) begin
    for (int i = 0; i < 12; i++)
    post_write(pair % 2, 16'h0501 + pair, 1 + int'($urandom % 6000), WQE_WRITE, RING_NONE);
    ring_sq(pair % 2, 16'h0501 + pair);
  end
  wait_cycles(6000 + int'($urandom % 2000));

  // Cut everything engine 0 had in progress
  foreach (qps[i]) begin
    tb_lenient(qps[i].engine, qps[i].qpn);
    qps[i].strict = 0;
  end
  #3;
  rst_n[0] = 1'b0;
  tb_link_engine_reset(0);
  tb_engine_reset(0);
  wait_cycles(5);
  tb_link_inject_foreign(1, 0);

  // Retire engine 0's old QPs so late packets find them in RESET
  foreach (qps[i]) if (qps[i].engine == 0) tb_qp_state(0, qps[i].qpn, 0);

  $display("tb: an access on every port in the first cycle after reset");
  @(posedge clk);
  rst_n[0] <= 1'b1;
  released = cycle;
  g_engine[0].u_host.first_cycle_access(status, ack_time);
  check(status[0], $sformatf("first register read after reset returns INIT_DONE (0x%0h)", status));
  check(ack_time == 5, $sformatf("first register write after reset applied (ACK_TIME %0d)", ack_time
        ));
  check(cycle - released <= INIT_DONE_LIMIT + 200, $sformatf(
        "first accesses served %0d cycles after release", cycle - released));
  check(!rx_tready[0], "rx_axis_tready low until CONTROL.ENABLE");
  engine_start(0);

  // Reload engine 0 and run new traffic on new QPs
  region_base[0] = VA_BASE + 64'h0040_0000_0000;
  region_end[0]  = region_base[0] + REGION_BYTES;
  data_next[0]   = region_base[0];
  region(0, DATA_REGION, RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE, region_base[0], REGION_BYTES,
         data_key[0]);
  completion_queue(0, CQN, 12, VECTOR);
  for (int pair = 0; pair < 2; pair++) connect(pair, 16'h0701 + pair, 16'h0801 + pair, 0, 1);
  engine_enable(0);
  $display("tb: traffic again after reloading");
  for (int pair = 0; pair < 2; pair++) begin
    for (int i = 0; i < 10; i++)
    post_write(pair, 16'h0701 + pair, 1 + int'($urandom % 5000),
               i == 9 ? WQE_WRITE_IMM : WQE_WRITE);
  end
  wait_complete("traffic after reset", 1000000);

  // Let engine 1's QPs that still wait for engine 0 reach their retry limit
  wait_cycles(20000);
  final_checks(0);
  begin
    logic [31:0] value;
    reg_read(0, REG_RX_DROP_BASE + 16'(4 * DROP_DST_MAC), value);
    check(value >= 1, $sformatf("frame presented at release counted as a MAC drop (%0d)", value));
  end
endtask
`TB_REGISTER_TEST(reset_traffic)
