// Transmit order tests of the two-engine testbench

localparam int ORDER_WQES = 30;
localparam int ORDER_TIMEOUT = 80;
localparam int ORDER_REQUEST_LOSS = 100;
localparam int ORDER_ANSWER_LOSS = 30;
localparam int ORDER_LINK_DELAY = 40;

// Post the WQE mix of one QP: a 3-packet WRITE, a one-packet READ and a fetch-and-add in turn
task automatic post_order_mix(input int qpn);
  for (int n = 0; n < ORDER_WQES; n++) begin
    case (n % 3)
      0: post_write(0, qpn, 2049 + int'($urandom % 1023), WQE_WRITE, RING_NONE);
      1: post_read(0, qpn, 1 + int'($urandom % 1024), -1, -1, RING_NONE);
      default: post_atomic(0, qpn, WQE_FETCH_ADD, atomic_slot(1), 0, longint'($urandom), RING_NONE);
    endcase
  end
endtask

// Random go-back runs: each run is one QP of the mix above, with 10% of requests and 3% of
// answers lost and a peer that has no SACK ranges and sends a sequence NAK at each epsn
task automatic test_retx_order_random();
  int runs = sized(8, 3);
  logic [31:0] naks;
  logic [31:0] timeouts;
  logic [31:0] naks_after;
  logic [31:0] timeouts_after;
  reset_both();
  setup_read_engines();
  data_region(longint'(runs) * ORDER_WQES * 4096);
  engine_enable(0);
  engine_enable(1);
  tb_link_ack_mode(1, ACKS_ONE_NAK);

  for (int run = 0; run < runs; run++) begin
    int qpn = 16'h0E31 + 16'h0101 * run;
    int peer = 16'h2E31 + 16'h0101 * run;
    int first = int'($urandom & PSN_MASK);
    string what = $sformatf("run %0d, QP 0x%04h", run, qpn);

    // Set up the run's QP and its losses
    connect(0, qpn, peer, QP_READ_ATOMIC, MTU_1K, first, -1, 7, -1, ORDER_TIMEOUT);
    tb_link_trace(0, peer);
    tb_link_config(0, ORDER_REQUEST_LOSS, 0, 0, 0, 0, 0, 0, 100, 0, 0, ORDER_LINK_DELAY);
    tb_link_config(1, ORDER_ANSWER_LOSS, 0, 0, 0, 0, 0, 0, 100, 0, 0, ORDER_LINK_DELAY);
    reg_read(0, REG_NAK_RX, naks);
    reg_read(0, REG_TIMEOUTS, timeouts);
    $display("tb: %s: %0d mixed WQEs from PSN 0x%06h, 10%% of requests and 3%% of answers lost",
             what, ORDER_WQES, first);

    // Run the mix, then stop the losses so that the QP drains
    post_order_mix(qpn);
    ring_sq(0, qpn);
    wait_progress($sformatf("%s under loss", what), 60000, 400000);
    for (int d = 0; d < ENGINES; d++) begin
      tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, ORDER_LINK_DELAY);
    end
    settle();

    // Check the wire order against the rounds the engine took
    reg_read(0, REG_NAK_RX, naks_after);
    reg_read(0, REG_TIMEOUTS, timeouts_after);
    $display("tb: %s: %0d NAKs taken, %0d timeouts", what, naks_after - naks,
             timeouts_after - timeouts);
    check(tb_link_trace_count(0) >= ORDER_WQES, $sformatf(
          "%s: %0d requests traced, at least one per WQE", what, tb_link_trace_count(0)));
    check_wire_order(what, first, int'(naks_after - naks) + int'(timeouts_after - timeouts));
  end
  tb_link_ack_mode(1, ACKS_KEPT);
  final_checks();
endtask
`TB_REGISTER_TEST(retx_order_random)

localparam int LATE_MEMORY_MIN = 300;
localparam int LATE_MEMORY_MAX = 1000;
localparam int LATE_TIMEOUT = 512;

// Post WRITEs of one to three packets with READs and atomics between them
task automatic post_late_mix(input int qpn, input int wqes);
  for (int n = 0; n < wqes; n++) begin
    case (n % 4)
      0: post_write(0, qpn, 1 + int'($urandom % 3072), WQE_WRITE, RING_NONE);
      1: post_read(0, qpn, 1 + int'($urandom % 2048), -1, -1, RING_NONE);
      2: post_write(0, qpn, 1 + int'($urandom % 1024), WQE_WRITE, RING_NONE);
      default: begin
        if (n % 8 == 3) begin
          post_atomic(0, qpn, WQE_FETCH_ADD, atomic_slot(1), 0, longint'($urandom), RING_NONE);
        end else begin
          post_atomic(0, qpn, WQE_CMP_SWAP, atomic_slot(1), 0, longint'($urandom), RING_NONE);
        end
      end
    endcase
  end
endtask

// First copies of READs and atomics between WRITEs whose payload comes from slow host memory,
// with nothing lost
task automatic test_order_late_payload();
  int count = sized(8, 3);
  int wqes = sized(64, 32);
  int qpns[$];
  int firsts[$];
  logic [31:0] start_values[3];
  logic [31:0] end_values[3];
  int moved[3];
  logic [15:0] counters[$] = {REG_RETX_PACKETS, REG_TIMEOUTS, REG_NAK_RX};
  reset_both();
  setup_read_engines();
  data_region(longint'(count) * wqes * 4096);
  for (int i = 0; i < count; i++) begin
    int first = int'($urandom & PSN_MASK);
    connect(0, 16'h0E71 + 16'h0101 * i, 16'h2E71 + 16'h0101 * i, QP_READ_ATOMIC, MTU_1K, first, -1,
            7, -1, LATE_TIMEOUT);
    qpns.push_back(16'h0E71 + 16'h0101 * i);
    firsts.push_back(first);
  end
  tb_link_trace(0, 16'h2E71);
  engine_enable(0);
  engine_enable(1);

  // Slow down every read of the requester's host memory
  g_engine[0].u_mem.read_latency = LATE_MEMORY_MIN;
  g_engine[0].u_mem.read_spread  = LATE_MEMORY_MAX - LATE_MEMORY_MIN;
  foreach (counters[i]) reg_read(0, counters[i], start_values[i]);
  $display(
      "tb: %0d QPs post %0d WQEs each, WRITEs with READs and atomics between, memory reads of engine 0 take %0d to %0d cycles",
      count, wqes, LATE_MEMORY_MIN, LATE_MEMORY_MAX);

  // Run the mix on every QP at once
  foreach (qpns[i]) post_late_mix(qpns[i], wqes);
  ring_all(0, qpns, 20000);
  wait_progress("mix behind slow payload reads", 40000, sized(2000000, 600000));
  settle();

  // Check the traced QP's wire order and that nothing was sent again
  check_wire_order($sformatf("QP 0x%04h", qpns[0]), firsts[0], 0);
  foreach (counters[i]) begin
    reg_read(0, counters[i], end_values[i]);
    moved[i] = int'(end_values[i] - start_values[i]);
  end
  $display("tb: engine 0 RETX_PACKETS +%0d, TIMEOUTS +%0d, NAK_RX +%0d, link frames sent again %0d",
           moved[0], moved[1], moved[2], tb_link_count(0, LINK_RETX_FRAMES));
  check(moved[0] == 0 && moved[1] == 0 && moved[2] == 0 && tb_link_count(0, LINK_RETX_FRAMES) == 0,
        $sformatf(
        "nothing lost, so no NAK, timeout or resend (RETX_PACKETS +%0d, TIMEOUTS +%0d, NAK_RX +%0d, frames sent again %0d)",
        moved[0],
        moved[1],
        moved[2],
        tb_link_count(
            0, LINK_RETX_FRAMES
        )
        ));
  g_engine[0].u_mem.read_latency = MEMORY_LATENCY;
  g_engine[0].u_mem.read_spread  = 0;
  final_checks();
endtask
`TB_REGISTER_TEST(order_late_payload)

localparam int SET_ACK_SET = 8'h3C;
localparam int SET_ACK_TIMEOUT = 256;
localparam int LINK_RESENDS_EXEMPT = 35;
localparam int LINK_RESENDS_LATE = 36;

// QPs of one cache set on an engine looped back to itself, each the peer of another of the set,
// with every QP posting WRITEs and rung back to back
task automatic test_loopback_set_acks();
  int pairs = sized(12, 6);
  int rounds = sized(8, 3);
  int qpns[$];
  logic [15:0] counters[$] = {REG_RETX_PACKETS, REG_TIMEOUTS, REG_CACHE_DROP_MISS};
  logic [31:0] values[$];
  reset_both();
  loop_back[0] = 1'b1;
  tb_link_loopback(0, 1);
  setup_engines();
  set_read_latency(0, 8);
  set_qpns(2 * pairs, SET_ACK_SET, qpns);
  for (int i = 0; i < pairs; i++) begin
    connect(0, qpns[i], qpns[pairs+i], 0, MTU_1K, -1, -1, 7, -1, SET_ACK_TIMEOUT, 4);
  end
  engine_enable(0);

  for (int round = 0; round < rounds; round++) begin
    $display("tb: round %0d: %0d QPs of set 0x%02h, paired among themselves, post one WRITE each",
             round, qpns.size(), SET_ACK_SET);
    foreach (qpns[i]) post_write(0, qpns[i], 1 + int'($urandom % 3000), WQE_WRITE, RING_NONE);
    ring_all(0, qpns, 20000);
    wait_progress($sformatf("round %0d of one-set WRITEs in loopback", round), 30000, 200000);
  end
  quiesce();

  // Check that no ACK was lost to the cache, so no covered PSN went out again
  reg_read_list(0, counters, values);
  $display(
      "tb: engine 0 RETX_PACKETS %0d, TIMEOUTS %0d, CACHE_DROP_MISS %0d, link frames sent again %0d, covered PSNs sent again %0d (%0d exempt from Rule RX-1)",
      values[0], values[1], values[2], tb_link_count(0, LINK_RETX_FRAMES), tb_link_count(
      0, LINK_RESENDS_LATE), tb_link_count(0, LINK_RESENDS_EXEMPT));

  // Count exempt resends too, because a held request delays an ACK by far less than the timeout
  check(tb_link_count(0, LINK_RESENDS_LATE) == 0, $sformatf(
        "no PSN sent again after an ACK covered it (%0d such resends, %0d exempt from Rule RX-1, TIMEOUTS %0d, CACHE_DROP_MISS %0d)",
        tb_link_count(
            0, LINK_RESENDS_LATE
        ),
        tb_link_count(
            0, LINK_RESENDS_EXEMPT
        ),
        values[1],
        values[2]
        ));
  set_read_latency(0, MEMORY_LATENCY);
  final_checks_engine(0);
endtask
`TB_REGISTER_TEST(loopback_set_acks)
