// Pool release and receive completion tests

// Cycles from the last beat of a WRITE with immediate to AWVALID of its completion entry, with
// host memory answering every write within RECEIVE_WRITE_LATENCY cycles
localparam int RECEIVE_COMPLETION_BOUND = 256;
localparam int RECEIVE_WRITE_LATENCY = 64;
localparam int CQ_ENTRY_BYTES = 64;
localparam int CQ_LOG_SIZE = 12;

// Drop the bench's entries of a pair before its lines are written again
task automatic forget_pair(input int e, input int qpn, input int peer_qpn);
  for (int i = qps.size() - 1; i >= 0; i--) begin
    if ((qps[i].engine == e && qps[i].qpn == qpn) ||
        (qps[i].engine == 1 - e && qps[i].qpn == peer_qpn)) begin
      qps.delete(i);
    end
  end
  send_ssn[e].delete(qpn);
  rq_written[1-e].delete(peer_qpn);
endtask

// Keep only the order of a cut pair's completions, and let its targets hold any value
task automatic loosen_pair(input int e, input int qpn, input int peer_qpn);
  tb_lenient(e, qpn);
  tb_lenient(1 - e, peer_qpn);
  foreach (qps[i]) begin
    if ((qps[i].engine == e && qps[i].qpn == qpn) ||
        (qps[i].engine == 1 - e && qps[i].qpn == peer_qpn)) begin
      qps[i].strict = 0;
    end
  end
endtask

// Rounds of DESTROY and MODIFY with a hole open on every pair, then a round without holes
task automatic run_destroy_holes(input int pairs, input int rounds);
  localparam int RECEIVES = 3;
  localparam int PACKETS = 4;
  localparam int QP_BASE = 16'h5000;
  localparam int PEER_BASE = 16'h5100;
  localparam int RESET_STATE = 0;
  localparam int ERROR_STATE = 2;
  reset_both();
  check_pool_registers();
  setup_engines();
  engine_enable(0);
  engine_enable(1);

  for (int round = 0; round <= rounds; round++) begin
    int holes[$];
    int peers[$];
    bit last = round == rounds;

    // Write every line again, as software does to reuse a QP. The last round posts only the
    // receive WQE its SEND takes, so no fetched WQE is left in the buffer at the end.
    for (int i = 0; i < pairs; i++) begin
      forget_pair(0, QP_BASE + i, PEER_BASE + i);
      connect(0, QP_BASE + i, PEER_BASE + i, 0, 0);
      for (int j = 0; j < (last ? 1 : RECEIVES); j++) begin
        post_recv(1, PEER_BASE + i, 200, j + 1 == (last ? 1 : RECEIVES));
      end
    end
    wait_cycles(2 * MEMORY_LATENCY);

    if (last) begin
      $display("tb: round %0d: %0d pairs without holes, after %0d rounds of DESTROY with holes",
               round, pairs, rounds);
    end else begin
      $display("tb: round %0d: %0d pairs, every copy of each first PSN dropped", round, pairs);
      for (int i = 0; i < pairs; i++) begin
        holes.push_back(tb_model_next_psn(0, QP_BASE + i));
        peers.push_back(PEER_BASE + i);
        tb_link_drop_psn(0, PEER_BASE + i, holes[i], -1);
      end
    end

    // Hole, then a message end of each kind and a plain WRITE behind it
    for (int i = 0; i < pairs; i++) begin
      post_write(0, QP_BASE + i, 1 + int'($urandom % 200), WQE_WRITE, RING_NONE);
      post_write(0, QP_BASE + i, 1 + int'($urandom % 200), WQE_WRITE_IMM, RING_NONE);
      post_send(0, QP_BASE + i, 1 + int'($urandom % 200), WQE_SEND_IMM, RING_NONE);
      post_write(0, QP_BASE + i, 1 + int'($urandom % 200), WQE_WRITE, RING_NONE);
      ring_sq(0, QP_BASE + i);
    end
    if (last) break;
    wait_holes(0, peers, holes, PACKETS);
    wait_cycles(2000);

    // Even rounds destroy both sides in READY first, odd rounds move them to ERROR first
    if (round % 2 == 0) begin
      $display("tb: round %0d: DESTROY with holes open in READY, then MODIFY to RESET", round);
      for (int i = 0; i < pairs; i++) begin
        qp_command(0, QP_BASE + i, QP_DESTROY);
        qp_command(1, PEER_BASE + i, QP_DESTROY);
      end
      for (int i = 0; i < pairs; i++) begin
        loosen_pair(0, QP_BASE + i, PEER_BASE + i);
        modify_state(0, QP_BASE + i, RESET_STATE);
        modify_state(1, PEER_BASE + i, RESET_STATE);
      end
    end else begin
      $display("tb: round %0d: MODIFY to ERROR with holes open", round);
      for (int i = 0; i < pairs; i++) begin
        loosen_pair(0, QP_BASE + i, PEER_BASE + i);
        modify_state(0, QP_BASE + i, ERROR_STATE);
        modify_state(1, PEER_BASE + i, ERROR_STATE);
      end
    end

    // Let every frame in flight arrive and every timer entry expire before the lines go
    quiesce();
    wait_cycles((TIMEOUT_TICKS + 8) * TICK_CYCLES);
    quiesce();
    $display("tb: round %0d: DESTROY both sides", round);
    for (int i = 0; i < pairs; i++) begin
      qp_command(0, QP_BASE + i, QP_DESTROY);
      qp_command(1, PEER_BASE + i, QP_DESTROY);
    end
    tb_link_drop_clear(0);

    // Check the pools, since no QP of either engine is in READY here
    check_pools_full($sformatf("round %0d, after DESTROY of every pair", round));
  end
  wait_complete("pairs written again");
  quiesce();
  check_pools_full("after DESTROY with holes");
  final_checks();
endtask

task automatic test_destroy_holes();
  run_destroy_holes(sized(16, 8), sized(6, 2));
endtask
`TB_REGISTER_TEST(destroy_holes)

// Three rounds with holes reach the third, a DESTROY in READY after a round in ERROR, in CI
task automatic test_destroy_holes_rounds();
  run_destroy_holes(16, sized(8, 3));
endtask
`TB_REGISTER_TEST(destroy_holes_rounds)

// Arrival of each request at engine 1 and the first AWVALID cycle of each completion entry it
// writes, while armed. An entry is one beat, so a burst of several entries counts each.
bit burst_armed;
longint burst_arrivals[$];
longint burst_completions[$];
bit burst_address_waiting;
longint burst_address_cycle;

always @(posedge clk) begin
  if (burst_armed) begin
    if (rx_tvalid[1] && rx_tready[1] && rx_tlast[1]) burst_arrivals.push_back(cycle);
    if (g_engine[1].dma_awvalid && !burst_address_waiting) burst_address_cycle = cycle;
    burst_address_waiting = g_engine[1].dma_awvalid && !g_engine[1].dma_awready;
    if (g_engine[1].dma_awvalid && g_engine[1].dma_awready &&
        longint'(g_engine[1].dma_awaddr) >= cq_base[1] &&
        longint'(g_engine[1].dma_awaddr) < cq_base[1] + (longint'(CQ_ENTRY_BYTES) << CQ_LOG_SIZE)) begin
      for (int beat = 0; beat <= int'(g_engine[1].dma_awlen); beat++) begin
        burst_completions.push_back(burst_address_cycle);
      end
    end
  end else begin
    burst_address_waiting = 1'b0;
  end
end

task automatic test_write_imm_burst();
  localparam int BURST_FULL = 256;
  localparam int BURST_CI = 64;
  localparam int QP = 16'h0E41;
  localparam int PEER = 16'h0F41;
  localparam int LENGTH = 64;
  localparam int SILENCE = 20000;
  int burst = $test$plusargs("ci") ? BURST_CI : BURST_FULL;
  longint worst = 0;
  int late = 0;
  reset_both();
  check_pool_registers();
  setup_engines();
  for (int e = 0; e < ENGINES; e++) set_write_latency(e, RECEIVE_WRITE_LATENCY);
  connect(0, QP, PEER, 0, 0);
  engine_enable(0);
  engine_enable(1);

  // Warm both contexts, since a context miss reads host memory, which the bound leaves out
  post_write(0, QP, LENGTH);
  wait_complete("warm-up");
  quiesce();

  $display("tb: %0d WRITEs with immediate of %0d bytes on one QP under one doorbell, then silence",
           burst, LENGTH);
  burst_armed = 1'b1;
  for (int i = 0; i < burst; i++) post_write(0, QP, LENGTH, WQE_WRITE_IMM, RING_NONE);
  ring_sq(0, QP);

  // Nothing else reaches engine 1, so its completions pair with its arrivals in order
  begin
    int waited = 0;
    while (burst_completions.size() < burst && waited < SILENCE + burst * 100) begin
      wait_cycles(100);
      waited += 100;
    end
  end
  burst_armed = 1'b0;
  $display("tb: %0d arrivals and %0d completions seen", burst_arrivals.size(),
           burst_completions.size());
  check(burst_arrivals.size() == burst && burst_completions.size() == burst, $sformatf(
        "%0d WRITEs with immediate arrived once each and completed (%0d arrivals, %0d entries)",
        burst, burst_arrivals.size(), burst_completions.size()));
  foreach (burst_completions[i]) begin
    if (i < burst_arrivals.size()) begin
      longint latency = burst_completions[i] - burst_arrivals[i];
      if (latency > worst) worst = latency;
      if (latency > RECEIVE_COMPLETION_BOUND) late++;
    end
  end
  $display("tb: worst last beat to completion entry AWVALID %0d cycles, bound %0d, %0d late",
           worst, RECEIVE_COMPLETION_BOUND, late);
  check(late == 0, $sformatf(
        "every receive completion entry's AWVALID within %0d cycles of its packet's last beat (%0d late, worst %0d)",
        RECEIVE_COMPLETION_BOUND, late, worst));
  wait_complete("WRITE with immediate burst");
  check_pools_full("after the burst");
  final_checks();
endtask
`TB_REGISTER_TEST(write_imm_burst)
