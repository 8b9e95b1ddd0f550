// QP command tests

// Engine 1 memory while the QPs are cut, slow enough that READs, atomics and receive WQE reads
// are still waiting for it at the commands
localparam int INFLIGHT_LATENCY = 2000;
localparam int INFLIGHT_PAIRS = 4;
localparam int INFLIGHT_QP_BASE = 16'h5201;
localparam int INFLIGHT_PEER_BASE = 16'h5301;
localparam int INFLIGHT_RECEIVES = 4;

typedef enum int {
  PAIR_READ,
  PAIR_ATOMIC,
  PAIR_PARKED,
  PAIR_FETCHED
} inflight_pair_e;

function automatic int inflight_qp(input inflight_pair_e pair);
  return INFLIGHT_QP_BASE + int'(pair);
endfunction

function automatic int inflight_peer(input inflight_pair_e pair);
  return INFLIGHT_PEER_BASE + int'(pair);
endfunction

// Write the lines of every pair again and load both contexts with a small WRITE
task automatic inflight_connect(input string what);
  for (int pair = 0; pair < INFLIGHT_PAIRS; pair++) begin
    forget_pair(0, inflight_qp(inflight_pair_e'(pair)), inflight_peer(inflight_pair_e'(pair)));
    connect(0, inflight_qp(inflight_pair_e'(pair)), inflight_peer(inflight_pair_e'(pair)),
            QP_READ_ATOMIC, 0);
  end
  for (int pair = 0; pair < INFLIGHT_PAIRS; pair++) begin
    post_write(0, inflight_qp(inflight_pair_e'(pair)), 64);
    post_write(1, inflight_peer(inflight_pair_e'(pair)), 64);
  end
  wait_complete(what);
  quiesce();
endtask

// Leave READs, atomics, parked SENDs and fetched receive WQEs at the responder
task automatic inflight_load(input int round);
  // Fetch receive WQEs that no SEND will take
  for (int i = 0; i < INFLIGHT_RECEIVES; i++) begin
    post_recv(1, inflight_peer(PAIR_FETCHED), 300, i + 1 == INFLIGHT_RECEIVES);
  end
  wait_cycles(2 * MEMORY_LATENCY);

  set_read_latency(1, INFLIGHT_LATENCY);
  set_write_latency(1, INFLIGHT_LATENCY);

  // Queue READs and atomics behind the slow memory
  for (int i = 0; i < 4; i++) post_read(0, inflight_qp(PAIR_READ), 4096, -1, -1, RING_NONE);
  ring_sq(0, inflight_qp(PAIR_READ));
  for (int i = 0; i < 2; i++) begin
    post_atomic(0, inflight_qp(PAIR_ATOMIC), i % 2 ? WQE_CMP_SWAP : WQE_FETCH_ADD,
                atomic_slot(1), 0, 64'h100 + round, RING_NONE);
  end
  ring_sq(0, inflight_qp(PAIR_ATOMIC));

  // Park SENDs behind receive WQEs that are still being read
  for (int i = 0; i < 3; i++) begin
    post_send_recv(0, inflight_qp(PAIR_PARKED), inflight_peer(PAIR_PARKED), 100 + 50 * i,
                   WQE_SEND, RING_NONE);
  end
  ring_sq(0, inflight_qp(PAIR_PARKED));
  wait_cycles(MEMORY_LATENCY);
endtask

task automatic inflight_command_all(input int command);
  for (int pair = 0; pair < INFLIGHT_PAIRS; pair++) begin
    qp_command(0, inflight_qp(inflight_pair_e'(pair)), command);
    qp_command(1, inflight_peer(inflight_pair_e'(pair)), command);
  end
endtask

task automatic inflight_reset_all();
  localparam int RESET_STATE = 0;
  for (int pair = 0; pair < INFLIGHT_PAIRS; pair++) begin
    loosen_pair(0, inflight_qp(inflight_pair_e'(pair)), inflight_peer(inflight_pair_e'(pair)));
    modify_state(0, inflight_qp(inflight_pair_e'(pair)), RESET_STATE);
    modify_state(1, inflight_peer(inflight_pair_e'(pair)), RESET_STATE);
  end
endtask

task automatic test_destroy_inflight();
  int rounds = sized(6, 2);
  logic [15:0] counters[$] = {REG_RETX_PACKETS, REG_TIMEOUTS, REG_RX_DUPLICATES};
  logic [31:0] start_counts[ENGINES][$];
  logic [31:0] end_counts[ENGINES][$];
  reset_both();
  check_pool_registers();
  setup_read_engines();
  engine_enable(0);
  engine_enable(1);

  for (int round = 0; round < rounds; round++) begin
    inflight_connect($sformatf("round %0d, contexts loaded", round));
    $display("tb: round %0d: READs, atomics and parked SENDs wait for engine 1 memory (%0d cycles)",
             round, INFLIGHT_LATENCY);
    inflight_load(round);

    // Even rounds destroy in READY first, odd rounds reset first
    if (round % 2 == 0) begin
      $display("tb: round %0d: DESTROY in READY with work in flight, then MODIFY to RESET", round);
      inflight_command_all(QP_DESTROY);
      inflight_reset_all();
    end else begin
      $display("tb: round %0d: MODIFY to RESET with work in flight", round);
      inflight_reset_all();
    end
    set_read_latency(1, MEMORY_LATENCY);
    set_write_latency(1, MEMORY_LATENCY);

    // Let the late responses arrive and every timer entry expire before the lines go
    quiesce();
    wait_cycles((TIMEOUT_TICKS + 8) * TICK_CYCLES);
    quiesce();
    $display("tb: round %0d: DESTROY both sides", round);
    inflight_command_all(QP_DESTROY);
    check_pools_full($sformatf("round %0d, after DESTROY of the reset pairs", round));
  end

  // Reuse the same QPNs, and expect them to run as if new
  $display("tb: the same QPNs written again, one of each operation on every pair");
  inflight_connect("reused pairs, contexts loaded");
  for (int e = 0; e < ENGINES; e++) reg_read_list(e, counters, start_counts[e]);
  for (int pair = 0; pair < INFLIGHT_PAIRS; pair++) begin
    int qpn = inflight_qp(inflight_pair_e'(pair));
    int peer = inflight_peer(inflight_pair_e'(pair));
    post_read(0, qpn, 3000, -1, -1, RING_NONE);
    post_atomic(0, qpn, WQE_FETCH_ADD, atomic_slot(1), 0, 64'h55, RING_NONE);
    post_send_recv(0, qpn, peer, 400, WQE_SEND_IMM, RING_NONE);
    post_write(0, qpn, 2000, WQE_WRITE_IMM, RING_NONE);
    ring_sq(0, qpn);
    post_send_recv(1, peer, qpn, 300, WQE_SEND, RING_SQ);
  end
  wait_complete("reused pairs");
  quiesce();

  // Check that nothing of the old QPs was sent again, timed out or taken as a duplicate
  for (int e = 0; e < ENGINES; e++) begin
    reg_read_list(e, counters, end_counts[e]);
    check(end_counts[e][0] == start_counts[e][0] && end_counts[e][1] == start_counts[e][1] &&
          end_counts[e][2] == start_counts[e][2], $sformatf(
          "engine %0d reused pairs run clean (RETX_PACKETS +%0d, TIMEOUTS +%0d, RX_DUPLICATES +%0d)",
          e, end_counts[e][0] - start_counts[e][0], end_counts[e][1] - start_counts[e][1],
          end_counts[e][2] - start_counts[e][2]));
  end
  check_pools_full("after the reused pairs");
  final_checks();
endtask
`TB_REGISTER_TEST(destroy_inflight)
