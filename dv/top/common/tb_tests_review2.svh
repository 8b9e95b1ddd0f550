// Second design review tests of the two-engine testbench

// RNR wait of a SEND behind a READ whose responses still arrive during the wait
task automatic test_rnr_read();
  localparam int QP = 16'h00E1;
  localparam int PEER = 16'h01E1;
  localparam int FIRST_PSN = 24'h000E00;
  localparam int SEND_PSN = FIRST_PSN + 1;
  localparam int READ_BYTES = 64 * 1024;
  localparam int SHORT_TIMEOUT = 16;
  localparam int RNR_LIMIT = 7;
  localparam int RNR_DELAY = 150;
  longint nak_cycle;
  longint responses_at_nak;
  longint responses_after;
  int waited = 0;
  reset_both();
  setup_read_engines();
  connect(0, QP, PEER, QP_READ_ATOMIC, 0, FIRST_PSN, -1, 7, -1, SHORT_TIMEOUT);
  tb_qp_rnr(0, QP, RNR_LIMIT, RNR_DELAY);
  engine_enable(0);
  engine_enable(1);
  stream_on = 1'b1;

  $display("tb: READ of %0d bytes, then a SEND with no receive WQE, RNR delay %0d ticks",
           READ_BYTES, RNR_DELAY);
  post_read(0, QP, READ_BYTES, -1, -1, RING_NONE);
  post_send(0, QP, 200);
  while (naks_seen(
      SYNDROME_RNR, SEND_PSN
  ) == 0 && waited < 60000) begin
    wait_cycles(10);
    waited += 10;
  end
  nak_cycle = cycle;
  responses_at_nak = tb_read_count(0, SEEN_READ_RESPONSES);
  check(naks_seen(SYNDROME_RNR, SEND_PSN) != 0, $sformatf(
        "RNR NAK for the SEND at PSN 0x%06h", SEND_PSN));

  // Post the receive WQE at once, so the first resend after the wait is accepted
  post_recv(1, PEER, 300);
  wait_step("SEND behind the READ", 200000);
  responses_after = tb_read_count(0, SEEN_READ_RESPONSES) - responses_at_nak;
  $display("tb: RNR NAK seen at cycle %0d, %0d READ responses arrived after it", nak_cycle,
           responses_after);
  check(responses_after > 0, $sformatf(
        "READ responses still arrive during the RNR wait (%0d after the NAK)", responses_after));
  check_rnr_waits(SEND_PSN, RNR_DELAY);
  stream_on = 1'b0;
  final_checks();
endtask
`TB_REGISTER_TEST(rnr_read)

// Atomics followed by a WRITE of the same word on one QP, unfenced and fenced
task automatic test_atomic_write();
  localparam int QP = 16'h00E2;
  localparam int PEER = 16'h01E2;
  localparam int PAIRS = 8;
  longint slots[$];
  int differ;
  reset_both();
  setup_read_engines();
  connect(0, QP, PEER, QP_READ_ATOMIC, 0);
  engine_enable(0);
  engine_enable(1);

  for (int fenced = 0; fenced < 2; fenced++) begin
    $display("tb: %0d fetch-and-adds, each followed by a %s WRITE of its word", PAIRS,
             fenced ? "fenced" : "unfenced");
    slots.delete();
    for (int i = 0; i < PAIRS; i++) begin
      longint slot = atomic_slot(1);
      slots.push_back(slot);
      post_atomic(0, QP, WQE_FETCH_ADD, slot, 0, 64'h0000_0001_0000_0001 * (i + 1), RING_NONE);
      post_write(0, QP, 8, WQE_WRITE, RING_NONE, -1, slot, fenced ? WQE_FENCE : 0);
    end
    ring_sq(0, QP);
    wait_step(fenced ? "fenced WRITEs behind atomics" : "unfenced WRITEs behind atomics");
    quiesce();

    // Count the words the WRITE did not leave in place
    differ = 0;
    foreach (slots[i]) begin
      if (mem_value(1, slots[i]) != tb_model_value(1, data_key[1], slots[i])) begin
        $display("tb: word 0x%016h holds 0x%016h, expected the WRITE's 0x%016h", slots[i],
                 mem_value(1, slots[i]), tb_model_value(1, data_key[1], slots[i]));
        differ++;
      end
    end
    check(differ == 0, $sformatf(
          "%s WRITEs left in place after their atomics: %0d of %0d differ",
          fenced ? "fenced" : "unfenced",
          differ,
          PAIRS
          ));
  end
  final_checks();
endtask
`TB_REGISTER_TEST(atomic_write)

localparam logic [15:0] REG_CACHE_EVICTIONS = 16'h01C0;

// Whether a responder line in host memory holds a record of the PSN without its result
function automatic bit record_pending(input int e, input int qpn, input int psn);
  for (int k = 0; k < 4; k++) begin
    longint flags = tb_qp_field(e, qpn, 267 + 12 * k, 1);
    if (tb_qp_field(e, qpn, 264 + 12 * k, 3) == longint'(psn & 24'hFFFFFF) && flags[0] && !flags[1])
      return 1;
  end
  return 0;
endfunction

// Atomics whose responder line is evicted, then destroyed, while they wait for their memory
// write, each with its response lost
task automatic test_atomic_evict();
  localparam int QP = 16'h00F1;
  localparam int PEER = 16'h0131;
  localparam int FILLERS = 8;
  localparam int EVICT_ROUNDS = 3;
  localparam int WRITE_LATENCY = 2500;
  localparam int FILL_INTERVAL = 200;
  longint slot;
  int seen_rounds = 0;
  reset_both();
  setup_read_engines();

  // Filler QPs share the responder set of PEER
  connect(0, QP, PEER, QP_READ_ATOMIC, 0);
  for (int i = 0; i < FILLERS; i++) connect(0, QP + 1 + i, PEER + 16'h0100 * (i + 1), 0, 0);
  engine_enable(0);
  engine_enable(1);
  slot = atomic_slot(1);

  for (int round = 0; round <= EVICT_ROUNDS; round++) begin
    bit destroy = round == EVICT_ROUNDS;
    bit seen = 0;
    int psn = int'(tb_model_next_psn(0, QP));
    longint sent = tb_read_count(0, SEEN_ATOMICS);
    int waited = 0;
    logic [31:0] duplicates;
    logic [31:0] duplicates_after;
    logic [31:0] evictions;
    logic [31:0] evictions_after;
    $display("tb: round %0d, responder line of QP 0x%04h %s while the atomic at PSN 0x%06h waits for its write",
             round, PEER, destroy ? "destroyed" : "evicted", psn);
    reg_read(1, REG_RX_DUPLICATES, duplicates);
    reg_read(1, REG_CACHE_EVICTIONS, evictions);

    // Hold the atomic's write response, and lose its atomic response
    set_write_latency(1, WRITE_LATENCY);
    impair(1, OP_ATOMIC_RESP, 0);
    post_atomic(0, QP, round % 2 ? WQE_CMP_SWAP : WQE_FETCH_ADD, slot,
                tb_model_value(1, data_key[1], slot), 64'h1000 + round);
    wait_seen(0, SEEN_ATOMICS, sent + 1, 20000);

    if (destroy) begin
      wait_cycles(MEMORY_LATENCY);
      qp_command(1, PEER, QP_DESTROY);
      seen = record_pending(1, PEER, psn);
    end else begin
      // Keep the set turning over until the atomic's write response is due
      while (waited < WRITE_LATENCY + 2 * MEMORY_LATENCY) begin
        if (waited % FILL_INTERVAL == 0) post_write(0, QP + 1 + (waited / FILL_INTERVAL) % FILLERS, 64);
        if (record_pending(1, PEER, psn)) seen = 1;
        wait_cycles(10);
        waited += 10;
      end
    end
    set_write_latency(1, MEMORY_LATENCY);
    check(seen, $sformatf(
          "round %0d: line written back with the record of PSN 0x%06h valid and not done", round, psn));
    if (seen) seen_rounds++;

    wait_step($sformatf("atomic of round %0d", round));
    settle();
    reg_read(1, REG_RX_DUPLICATES, duplicates_after);
    reg_read(1, REG_CACHE_EVICTIONS, evictions_after);
    $display("tb: round %0d: %0d evictions at engine 1, %0d duplicates counted", round,
             evictions_after - evictions, duplicates_after - duplicates);
    check(duplicates_after != duplicates, $sformatf(
          "round %0d: resent atomic counted as a duplicate at the responder", round));
  end
  $display("tb: %0d of %0d rounds met the atomic on AXI with the line out of the cache",
           seen_rounds, EVICT_ROUNDS + 1);
  final_checks();
endtask
`TB_REGISTER_TEST(atomic_evict)

// Four QPs of one requester cache set stream WRITEs, and a fifth QP of the set posts one
task automatic test_ready_set_pin();
  localparam int BUSY = 4;
  localparam int STREAM = 24;
  localparam int FIFTH = 16'h0E05;
  localparam int FIFTH_PEER = 16'h010A;
  localparam int LIMIT = 400000;
  longint target;
  longint landed_cycle = -1;
  longint streams_cycle = -1;
  int waited = 0;
  reset_both();
  setup_engines();
  for (int i = 0; i < BUSY; i++) connect(0, 16'h0A05 + 16'h0100 * i, 16'h0106 + i, 0, 2);
  connect(0, FIFTH, FIFTH_PEER, 0, 2);
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d QPs of set 0x05 stream %0d WRITEs of 4 KB each", BUSY, STREAM);
  for (int n = 0; n < STREAM; n++) begin
    for (int i = 0; i < BUSY; i++) begin
      post_write(0, 16'h0A05 + 16'h0100 * i, 4096, WQE_WRITE, n % 8 == 7 ? RING_SQ : RING_NONE);
    end
  end
  wait_cycles(2000);

  // The fifth QP's doorbell misses in a set whose ways the streams hold
  $display("tb: QP 0x%04h of the same set posts one WRITE at cycle %0d", FIFTH, cycle);
  target = buffer(1, 256);
  post_write(0, FIFTH, 256, WQE_WRITE, RING_SQ, -1, target);
  while (tb_outstanding(0) + tb_outstanding(1) != 0 && waited < LIMIT) begin
    wait_cycles(50);
    waited += 50;
    if (landed_cycle < 0 && model_mismatches(1, target, 256) == 0) landed_cycle = cycle;
  end
  streams_cycle = cycle;
  wait_step("streams and the fifth QP's WRITE");
  $display("tb: the fifth QP's WRITE landed at cycle %0d, every completion written by cycle %0d",
           landed_cycle, streams_cycle);
  check(landed_cycle >= 0 && landed_cycle + 2000 < streams_cycle, $sformatf(
        "WRITE of QP 0x%04h placed while the four streams still ran (at %0d, streams done at %0d)",
        FIFTH, landed_cycle, streams_cycle));
  final_checks();
endtask
`TB_REGISTER_TEST(ready_set_pin)

`ifdef TB_WITH_RATE
// Go-back of a rate-limited QP at 4 KB MTU, each packet sent again charged one MTU
task automatic test_rate_goback();
  localparam int QP = 16'h00E3;
  localparam int PEER = 16'h01E3;
  localparam int MTU_4K = 2;
  localparam int MTU_BYTES = 4096;
  localparam int FIRST = 64;
  localparam int LATER = 32;
  localparam int GOBACK_TIMEOUT = 256;
  localparam int LIMIT = 400000;
  rate_params_t p = '{cut: 64, step: 0, period: 20, max_rate: 8192, burst: 4096};
  longint rate = rate_after(p, 0);
  longint start_cycle;
  longint start_bytes;
  longint last_cycle;
  longint last_bytes;
  longint upper;
  int ticks;
  int waited = 0;
  logic [31:0] counted;
  logic [31:0] value;
  logic [31:0] timeouts;
  logic [31:0] retransmitted;
  reset_both();
  setup_engines();
  rate_registers(0, p);

  // Keep the first CNP interval after reset short, so the marked WRITE draws its CNP
  reg_write(1, REG_CNP_INTERVAL, 4);
  connect(0, QP, PEER, 0, MTU_4K, -1, -1, 7, -1, GOBACK_TIMEOUT);
  engine_enable(0);
  engine_enable(1);

  // Cut the QP once, with no recovery step
  $display("tb: one CNP cuts QP 0x%04h to %0d bytes a tick", QP, rate);
  reg_read(0, REG_CNP_RX, counted);
  tb_link_ecn_next(0, PEER, 1);
  post_write(0, QP, MTU_BYTES);
  wait_step("WRITE marked CE");
  tb_link_ecn_next(0, PEER, 0);
  quiesce();
  reg_read(0, REG_CNP_RX, value);
  check(value == counted + 1, $sformatf("one CNP counted (%0d)", value - counted));

  // Hold every ACK so that the timeout sends all of them again
  $display("tb: %0d WRITEs of 4 KB with their ACKs held until the go-back has been sent", FIRST);
  tb_link_hold_acks(1, QP, int'(tb_model_next_psn(0, QP)));
  reg_read(0, REG_TIMEOUTS, timeouts);
  reg_read(0, REG_RETX_PACKETS, retransmitted);
  for (int i = 0; i < FIRST; i++)
    post_write(0, QP, MTU_BYTES, WQE_WRITE, i % 16 == 15 ? RING_SQ : RING_NONE);
  do begin
    wait_cycles(16);
    waited += 16;
    reg_read(0, REG_TIMEOUTS, value);
  end while (value == timeouts && waited < LIMIT);
  check(value != timeouts, $sformatf("timeout with the ACKs held within %0d cycles", LIMIT));
  start_cycle = cycle;
  start_bytes = tb_link_qp_bytes(0, PEER);

  // New WRITEs behind the go-back
  for (int i = 0; i < LATER; i++)
    post_write(0, QP, MTU_BYTES, WQE_WRITE, i == LATER - 1 ? RING_SQ : RING_NONE);
  do begin
    wait_cycles(16);
    waited += 16;
    reg_read(0, REG_RETX_PACKETS, value);
  end while (value - retransmitted < FIRST && waited < LIMIT);
  check(value - retransmitted >= FIRST, $sformatf(
        "%0d packets sent again after the timeout, expected %0d", value - retransmitted, FIRST));
  $display("tb: go-back sent at cycle %0d, ACKs released", cycle);
  tb_link_release(1, cycle + 10);

  // Note the last frame of the QP until every completion is written
  last_cycle = cycle;
  last_bytes = tb_link_qp_bytes(0, PEER);
  while (tb_outstanding(0) + tb_outstanding(1) != 0 && waited < LIMIT) begin
    wait_cycles(4);
    waited += 4;
    if (tb_link_qp_bytes(0, PEER) != last_bytes) begin
      last_bytes = tb_link_qp_bytes(0, PEER);
      last_cycle = cycle;
    end
  end
  wait_step("go-back and later WRITEs");

  // Bucket bound over the ticks from the timeout to the last frame
  ticks = int'((last_cycle - start_cycle + TICK_CYCLES - 1) / TICK_CYCLES);
  upper = p.burst + rate * (ticks + 2) + MTU_BYTES;
  $display("tb: %0d bytes in %0d ticks after the timeout at %0d bytes a tick (at most %0d)",
           last_bytes - start_bytes, ticks, rate, upper);
  check(last_bytes - start_bytes >= longint'(FIRST + LATER) * MTU_BYTES, $sformatf(
        "go-back and new WRITEs all on the link after the timeout (%0d bytes)",
        last_bytes - start_bytes));
  check(last_bytes - start_bytes <= upper, $sformatf(
        "go-back and new WRITEs within the bucket bound: %0d bytes in %0d ticks, at most %0d",
        last_bytes - start_bytes, ticks, upper));
  final_checks();
endtask
`TB_REGISTER_TEST(rate_goback)
`endif

`ifdef TB_WITH_CTX
// SEND parked behind its receive WQE read while its line is evicted, and the fill for the
// returned WQE fails; the QP is then written again and brought back by MODIFY
task automatic test_recv_fill_fail();
  localparam int QP = 16'h00C7;
  localparam int PEER = 16'h0147;
  localparam int FILLERS = 6;
  localparam int FIRST_PSN = 24'h000700;
  localparam int RETRY_LIMIT = 2;
  localparam int SEND_DELAY = 1500;
  localparam int OP_SEND_ONLY = 'h04;
  longint sent_frames;
  longint sent_cycle;
  logic [31:0] rnr_drops;
  logic [31:0] rnr_drops_after;
  logic [31:0] value;
  reset_both();
  setup_engines();

  // Fillers on engine 1 share the responder set of PEER
  connect(0, QP, PEER, 0, 0, FIRST_PSN, FIRST_PSN, RETRY_LIMIT);
  for (int i = 0; i < FILLERS; i++) connect(1, PEER + 16'h0100 * (i + 1), 16'h00D0 + i, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: SEND to QP 0x%04h arrives while its receive WQE is read, then its line is evicted",
           PEER);
  qp_command(0, QP, QP_LOAD);
  qp_command(1, PEER, QP_LOAD);
  fail_next_fill(1, PEER);
  reg_read(1, REG_RX_DROP_RNR, rnr_drops);
  for (int i = 0; i < FILLERS; i++) post_write(1, PEER + 16'h0100 * (i + 1), 64, WQE_WRITE, RING_NONE);

  // Hold the SEND on the link so it lands just after the receive doorbell
  impair(0, OP_SEND_ONLY, 0, LINK_DELAY, SEND_DELAY);
  sent_frames = tb_link_qp_frames(0, PEER);
  post_send(0, QP, 256);
  while (tb_link_qp_frames(0, PEER) == sent_frames && cycle < 200000) wait_cycles(1);
  sent_cycle = cycle;
  while (cycle < sent_cycle + SEND_DELAY - 40) wait_cycles(1);
  post_recv(1, PEER, 400);
  $display("tb: receive doorbell at cycle %0d, SEND due at about %0d", cycle,
           sent_cycle + SEND_DELAY + 40);

  // Evict the line once the SEND waits in its lane, before the WQE returns
  while (cycle < sent_cycle + SEND_DELAY + 120) wait_cycles(1);
  for (int i = 0; i < FILLERS; i++) ring_sq(1, PEER + 16'h0100 * (i + 1));
  wait_step("SEND parked on a line whose fill fails", 200000);
  settle();

  reg_read(1, REG_RX_DROP_RNR, rnr_drops_after);
  check(rnr_drops_after == rnr_drops, $sformatf(
        "SEND waited for its receive WQE and drew no RNR NAK (RX_DROP_RNR +%0d)",
        rnr_drops_after - rnr_drops));
  reg_read(1, REG_CTX_ERR_STATUS, value);
  check(value[0], $sformatf("fill of QP 0x%04h failed (CTX_ERR_STATUS 0x%0h)", PEER, value[1:0]));
  reg_read(1, REG_CTX_ERR_QPN, value);
  check(value[15:0] == 16'(PEER), $sformatf("CTX_ERR_QPN 0x%04h, expected 0x%04h", value[15:0], PEER));

  // Bring the pair back as software does, and send again
  $display("tb: both lines written again, MODIFY, then SENDs to QP 0x%04h", PEER);
  reg_write(1, REG_CTX_ERR_STATUS, CTX_ERR_VALID);
  reg_write(1, REG_STATUS, STATUS_DMA_ERROR);
  qp_command(0, QP, QP_DESTROY);
  tb_qp(0, QP, PEER, QP_REMOTE_WRITE, 0, RETRY_LIMIT, TIMEOUT_TICKS, PD, CQN, CQN, 10, 6,
        FIRST_PSN, FIRST_PSN, 1);
  tb_qp(1, PEER, QP, QP_REMOTE_WRITE, 0, RETRY_LIMIT, TIMEOUT_TICKS, PD, CQN, CQN, 10, 6,
        FIRST_PSN, FIRST_PSN, 1);
  sq_producer[0][QP] = 0;
  rq_producer[1][PEER] = 0;
  send_ssn[0].delete(QP);
  rq_written[1].delete(PEER);
  qp_command(1, PEER, QP_MODIFY);
  for (int i = 0; i < 4; i++) post_send_recv(0, QP, PEER, 300 + 100 * i);
  post_write(1, PEER, 200);
  wait_step("SENDs after MODIFY", 200000);
  final_checks();
endtask
`TB_REGISTER_TEST(recv_fill_fail)
`endif
