// Pipeline stop tests

localparam int LOOPS_STATUS_REMOTE_ACCESS = 3;
localparam int LOOPS_STATUS_RETRY = 4;
localparam int LOOPS_ERROR_REGION = 13;
localparam longint LOOPS_ERROR_OFFSET = 64'h00B0_0000_0000;
localparam longint LOOPS_PAGE_BYTES = 64'd4096;
localparam longint LOOPS_REGION_BYTES = 64'h0080_0000;
localparam int LOOPS_TIMEOUT_TICKS = 200;
localparam int LOOPS_STOP_RATE = 60;
localparam int LOOPS_STOP_MIN = 100;
localparam int LOOPS_STOP_MAX = 1500;

// A QP with packets outstanding must send again within its timeout, and a stopped transmit port
// must start again within its longest stop, so no run may stay silent past this bound
localparam int LOOPS_QUIET_LIMIT = 4 * LOOPS_TIMEOUT_TICKS * TICK_CYCLES + 10 * LOOPS_STOP_MAX;

longint loops_last_beat;

always @(posedge clk) begin
  if ((tx_tvalid[0] && tx_tready[0]) || (tx_tvalid[1] && tx_tready[1])) loops_last_beat = cycle;
end

function automatic int loops_written();
  return tb_cq_written(0, CQN) + tb_cq_written(1, CQN);
endfunction

// Report both engines' recovery counters and the ports
task automatic loops_report(input string what);
  logic [15:0] addresses[$] = {REG_TIMEOUTS, REG_RETX_PACKETS, REG_QP_ERRORS, REG_ACK_TX,
                               REG_NAK_TX};
  logic [31:0] values[$];
  for (int e = 0; e < ENGINES; e++) begin
    reg_read_list(e, addresses, values);
    $display(
        "tb: %s: engine %0d TIMEOUTS %0d RETX_PACKETS %0d QP_ERRORS %0d ACK_TX %0d NAK_TX %0d, transmit valid %0b ready %0b, receive valid %0b ready %0b",
        what, e, values[0], values[1], values[2], values[3], values[4], tx_tvalid[e],
        tx_tready[e], rx_tvalid[e], rx_tready[e]);
  end
endtask

// Wait for every completion the model expects. A run with no transmitted beat and no completion
// for the quiet bound has stopped for good, so it fails and ends the test.
task automatic loops_wait(input string what, input int quiet = LOOPS_QUIET_LIMIT,
                          input int limit = 1500000);
  longint start = cycle;
  longint moved = cycle;
  int written = loops_written();
  while (tb_outstanding(0) + tb_outstanding(1) != 0 && cycle - moved < quiet &&
         cycle - start < limit) begin
    wait_cycles(100);
    if (loops_written() != written) begin
      written = loops_written();
      moved   = cycle;
    end
    if (loops_last_beat > moved) moved = loops_last_beat;
  end
  if (tb_outstanding(0) + tb_outstanding(1) == 0) begin
    $display("tb: %s complete at cycle %0d", what, cycle);
    return;
  end
  if (cycle - moved >= quiet) begin
    fail($sformatf(
         "%s: stopped for good, %0d completions still expected at cycle %0d with no transmitted beat and no completion since cycle %0d",
         what, tb_outstanding(0) + tb_outstanding(1), cycle, moved));
  end else begin
    fail($sformatf("%s: %0d completions still expected after %0d cycles of progress", what,
                   tb_outstanding(0) + tb_outstanding(1), limit));
  end
  loops_report(what);
  tb_outstanding_report(0);
  tb_outstanding_report(1);
  finish_test();
endtask

task automatic loops_memory(input int e, input int read_min, input int read_max,
                            input int write_min, input int write_max);
  if (e == 0) begin
    g_engine[0].u_mem.read_latency  = read_min;
    g_engine[0].u_mem.read_spread   = read_max - read_min;
    g_engine[0].u_mem.write_latency = write_min;
    g_engine[0].u_mem.write_spread  = write_max - write_min;
  end else begin
    g_engine[1].u_mem.read_latency  = read_min;
    g_engine[1].u_mem.read_spread   = read_max - read_min;
    g_engine[1].u_mem.write_latency = write_min;
    g_engine[1].u_mem.write_spread  = write_max - write_min;
  end
endtask

// Hold back an engine's transmit port in 40% of cycles and in stops
task automatic loops_slow_transmit(input int e);
  tb_link_seed(e, int'($urandom));
  tb_link_config(e, 0, 0, 0, 0, 0, 0, 0, 60, 0, 0, 40);
  tb_link_stops(e, LOOPS_STOP_RATE, LOOPS_STOP_MIN, LOOPS_STOP_MAX);
endtask

task automatic loops_plain_links();
  for (int d = 0; d < ENGINES; d++) begin
    tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
    tb_link_stops(d, 0, 0, 0);
  end
endtask

task automatic loops_ring(input int e, input int qpns[$]);
  foreach (qpns[i]) ring_sq(e, qpns[i]);
endtask

task automatic loops_check_errors(input int e, input int expected);
  logic [31:0] value;
  reg_read(e, REG_QP_ERRORS, value);
  check(value == 32'(expected), $sformatf("engine %0d QP_ERRORS %0d, expected %0d", e, value,
                                          expected));
endtask

localparam int LOOPS_GOOD_QPN = 16'h6000;
localparam int LOOPS_BAD_QPN = 16'h6800;
localparam int LOOPS_PEER_OFFSET = 16'h0400;

// Map one page a failing QP on engine 1 and mark the pages' physical range to answer SLVERR
task automatic loops_error_pages(input int pages, output int key, output longint va);
  longint low = -1;
  longint high = -1;
  bit [255:0] words;
  longint table_base;
  va  = VA_BASE + 64'h0100_0000_0000 + LOOPS_ERROR_OFFSET;
  key = tb_region(1, LOOPS_ERROR_REGION, PD, RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE, va,
                  LOOPS_PAGE_BYTES * pages, 0, words);
  table_write(1, 0, LOOPS_ERROR_REGION, words, 8);
  table_base = longint'(words[255:192]);
  for (int page = 0; page < pages; page++) begin
    bit [511:0] data;
    longint pa;
    tb_mem_read(1, table_base + 8 * page, data);
    pa = longint'(data[63:0]) & ~longint'(LOOPS_PAGE_BYTES - 1);
    if (low < 0 || pa < low) low = pa;
    if (pa > high) high = pa;
  end
  check(high - low == LOOPS_PAGE_BYTES * (pages - 1), $sformatf(
        "failing pages at 0x%0h to 0x%0h lie in one physical range", low, high));
  tb_mem_error_range(1, low, LOOPS_PAGE_BYTES * pages);
endtask

// Send the failing WRITEs of one wave, each behind a good WRITE of its QP
task automatic loops_error_wave(input int round, input int wave, input int key, input longint va);
  for (int i = 0; i < wave; i++) begin
    int q = round * wave + i;
    int qpn = LOOPS_BAD_QPN + q;
    int len = 1 + int'($urandom % 3000);
    longint page_va = va + LOOPS_PAGE_BYTES * q;
    longint target = page_va + longint'($urandom % (LOOPS_PAGE_BYTES - len));
    post_write(0, qpn, 1 + int'($urandom % 500), WQE_WRITE, RING_NONE);
    post_write(0, qpn, len, WQE_WRITE, RING_SQ, key, target);

    // The model places every WRITE, so give it the error the responder finds. A responder
    // whose ACK queue is full sends no NAK, and the requester then reaches its retry limit.
    tb_read_cut(0, qpn, LOOPS_STATUS_REMOTE_ACCESS, 1);
    tb_read_cut(0, qpn, LOOPS_STATUS_RETRY, 1);
    tb_qp_fail(1, qpn + LOOPS_PEER_OFFSET);
    tb_read_loosen(1, key, page_va, LOOPS_PAGE_BYTES);
  end
endtask

task automatic loops_connect_bad(input int bad);
  for (int i = 0; i < bad; i++) begin
    connect(0, LOOPS_BAD_QPN + i, LOOPS_BAD_QPN + LOOPS_PEER_OFFSET + i, 0, i % 3, -1, -1, 7, -1,
            LOOPS_TIMEOUT_TICKS);
  end
endtask

// Give both data regions every right, for READs and atomics
task automatic loops_setup_all_rights();
  setup_engines(TICK_CYCLES, LOOPS_REGION_BYTES);
  for (int e = 0; e < ENGINES; e++) begin
    region(e, DATA_REGION, RIGHT_ALL, region_base[e], LOOPS_REGION_BYTES, data_key[e]);
  end
endtask

// Responder QPs of engine 1 take WRITEs while its host memory answers the writes of some QPs
// with SLVERR, its memory answers late and its transmit port holds back the ACKs of many QPs
task automatic test_dma_error_storm();
  int good = sized(128, 48);
  int rounds = sized(8, 4);
  int wave = sized(4, 3);
  int bad = rounds * wave;
  int good_qpns[$];
  int error_key;
  longint error_va;
  reset_both();
  check_pool_registers();
  setup_engines(TICK_CYCLES, LOOPS_REGION_BYTES);
  loops_error_pages(bad, error_key, error_va);

  for (int i = 0; i < good; i++) begin
    connect(0, LOOPS_GOOD_QPN + i, LOOPS_GOOD_QPN + LOOPS_PEER_OFFSET + i,
            i % 4 == 3 ? QP_IPV6 : 0, i % 3, -1, -1, 7, -1, LOOPS_TIMEOUT_TICKS);
    good_qpns.push_back(LOOPS_GOOD_QPN + i);
  end
  loops_connect_bad(bad);
  engine_enable(0);
  engine_enable(1);
  loops_memory(1, MEMORY_LATENCY, MEMORY_LATENCY, 300, 900);
  loops_slow_transmit(1);

  for (int round = 0; round < rounds; round++) begin
    $display(
        "tb: round %0d: %0d QPs post two WRITEs each and %0d QPs WRITE into pages that answer SLVERR, at cycle %0d",
        round, good, wave, cycle);

    // Post the traffic of every good QP, then ring them back to back
    foreach (good_qpns[i]) begin
      post_write(0, good_qpns[i], 1 + int'($urandom % 256), WQE_WRITE, RING_NONE);
      post_write(0, good_qpns[i], 1 + int'($urandom % 2000), WQE_WRITE, RING_NONE);
    end
    loops_ring(0, good_qpns);

    loops_error_wave(round, wave, error_key, error_va);
    loops_wait($sformatf("round %0d of WRITEs with DMA write errors", round));
  end
  loops_report("after the rounds");
  loops_plain_links();
  loops_memory(1, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY);

  // Check that exactly the failing QPs went to error at both ends
  quiesce();
  loops_check_errors(0, bad);
  loops_check_errors(1, bad);
  check_pools_full("after the DMA write errors");
  final_checks();
endtask
`TB_REGISTER_TEST(dma_error_storm)

// Many requester QPs take RNR NAKs together while the responder's transmit port is slow, and the
// receive WQEs are posted only once every QP has been refused
localparam int LOOPS_RNR_QPN = 16'h7000;
localparam int LOOPS_RNR_DELAY = 64;
localparam int LOOPS_RNR_LIMIT = 7;

task automatic test_rnr_storm();
  int count = sized(96, 32);
  int sends = 2;
  int rounds = sized(4, 2);
  int qpns[$];
  logic [31:0] naks_before;
  logic [31:0] naks;
  reset_both();
  check_pool_registers();
  setup_engines(TICK_CYCLES, LOOPS_REGION_BYTES);
  for (int i = 0; i < count; i++) begin
    connect(0, LOOPS_RNR_QPN + i, LOOPS_RNR_QPN + LOOPS_PEER_OFFSET + i, 0, i % 3, -1, -1, 7,
            -1, LOOPS_TIMEOUT_TICKS);
    tb_qp_rnr(0, LOOPS_RNR_QPN + i, LOOPS_RNR_LIMIT, LOOPS_RNR_DELAY);
    qpns.push_back(LOOPS_RNR_QPN + i);
  end
  engine_enable(0);
  engine_enable(1);
  loops_slow_transmit(1);

  for (int round = 0; round < rounds; round++) begin
    int waited = 0;
    $display("tb: round %0d: %0d QPs send %0d SENDs each to empty receive queues at cycle %0d",
             round, count, sends, cycle);
    reg_read(1, REG_NAK_TX, naks_before);
    foreach (qpns[i]) begin
      for (int n = 0; n < sends; n++) post_send(0, qpns[i], 1 + int'($urandom % 3000), WQE_SEND,
                                                RING_NONE);
    end
    loops_ring(0, qpns);

    // Wait for one refusal a QP, then post the receive WQEs
    do begin
      wait_cycles(200);
      waited += 200;
      reg_read(1, REG_NAK_TX, naks);
    end while (naks - naks_before < 32'(count) && waited < 12000);
    $display("tb: engine 1 sent %0d NAKs in %0d cycles", naks - naks_before, waited);
    check(naks - naks_before >= 32'(count), $sformatf(
          "round %0d: engine 1 refused the SENDs with %0d NAKs, at least %0d expected", round,
          naks - naks_before, count));
    foreach (qpns[i]) begin
      for (int n = 0; n < sends; n++) post_recv(1, qpns[i] + LOOPS_PEER_OFFSET, 3200, 0);
      ring_recv(1, qpns[i] + LOOPS_PEER_OFFSET);
    end
    loops_wait($sformatf("round %0d of refused SENDs", round));
  end
  loops_report("after the rounds");
  loops_plain_links();
  loops_check_errors(0, 0);
  loops_check_errors(1, 0);
  check_pools_full("after the refused SENDs");
  final_checks();
endtask
`TB_REGISTER_TEST(rnr_storm)

// READs of many QPs while the responder's host answers every read late and with gaps
localparam int LOOPS_READ_QPN = 16'h7800;
localparam int LOOPS_READ_TIMEOUT_TICKS = 1000;

task automatic test_read_slow_host();
  int count = sized(48, 16);
  int reads = sized(8, 4);
  int qpns[$];
  reset_both();
  check_pool_registers();
  setup_read_engines();

  // Widen the data regions, since buffers are never reused
  for (int e = 0; e < ENGINES; e++) begin
    region_end[e] = region_base[e] + LOOPS_REGION_BYTES;
    data_next[e]  = region_base[e];
    region(e, DATA_REGION, RIGHT_ALL, region_base[e], LOOPS_REGION_BYTES, data_key[e]);
  end
  for (int i = 0; i < count; i++) begin
    connect(0, LOOPS_READ_QPN + i, LOOPS_READ_QPN + LOOPS_PEER_OFFSET + i, QP_READ_ATOMIC, i % 3,
            -1, -1, 7, -1, LOOPS_READ_TIMEOUT_TICKS);
    qpns.push_back(LOOPS_READ_QPN + i);
  end
  engine_enable(0);
  engine_enable(1);
  loops_memory(1, 1500, 3000, MEMORY_LATENCY, MEMORY_LATENCY);
  set_stall(1, 30);
  loops_slow_transmit(0);

  $display("tb: %0d QPs post %0d READs each, the responder's host answering in 1,500 to 3,000 cycles",
           count, reads);
  for (int n = 0; n < reads; n++) begin
    foreach (qpns[i]) begin
      if (n % 2 == 1) post_write(0, qpns[i], 1 + int'($urandom % 1000), WQE_WRITE, RING_NONE);
      post_read(0, qpns[i], 1 + int'($urandom % 6000), -1, -1, RING_NONE);
    end
  end
  loops_ring(0, qpns);
  loops_wait("READs from a slow host", LOOPS_QUIET_LIMIT * 4, 1800000);
  loops_report("after the READs");
  loops_plain_links();
  set_stall(1, 0);
  loops_memory(1, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY);
  loops_check_errors(0, 0);
  loops_check_errors(1, 0);
  check_pools_full("after the READs");
  final_checks();
endtask
`TB_REGISTER_TEST(read_slow_host)

// Six QPs of every cache set rung back to back, so that every set has more QPs waiting than ways
localparam int LOOPS_SET_QPS = 6;
localparam int LOOPS_SET_PEER_QPN = 16'h8000;

task automatic test_doorbell_set_storm();
  int sets = 256;
  int rounds = sized(3, 1);
  int qpns[$];
  for (int set = 0; set < sets; set++) begin
    for (int k = 0; k < LOOPS_SET_QPS; k++) qpns.push_back(((k + 1) << 8) | (set * 256 / sets));
  end
  reset_both();
  check_pool_registers();
  setup_engines(TICK_CYCLES, LOOPS_REGION_BYTES);
  foreach (qpns[i]) begin
    connect(0, qpns[i], LOOPS_SET_PEER_QPN + i, 0, i % 3, -1, -1, 7, -1, LOOPS_TIMEOUT_TICKS);
  end
  engine_enable(0);
  engine_enable(1);
  loops_slow_transmit(1);

  for (int round = 0; round < rounds; round++) begin
    $display("tb: round %0d: %0d QPs in %0d cache sets, %0d a set, ring one WRITE each", round,
             qpns.size(), sets, LOOPS_SET_QPS);
    foreach (qpns[i]) post_write(0, qpns[i], 1 + int'($urandom % 2000), WQE_WRITE, RING_NONE);
    loops_ring(0, qpns);
    loops_wait($sformatf("round %0d of doorbells on every set", round));
  end
  loops_report("after the doorbells");
  loops_plain_links();
  loops_check_errors(0, 0);
  loops_check_errors(1, 0);
  final_checks();
endtask
`TB_REGISTER_TEST(doorbell_set_storm)

// DMA write errors on engine 1 while READs and atomics of other QPs fill its READ response table,
// its host answers DMA reads late and its transmit port holds back ACKs and responses
task automatic test_write_error_reads();
  int readers = sized(48, 16);
  int writers = sized(64, 24);
  int rounds = sized(4, 3);
  int wave = sized(4, 3);
  int reads = 3;
  int bad = rounds * wave;
  int reader_qpns[$];
  int writer_qpns[$];
  int error_key;
  longint error_va;
  reset_both();
  check_pool_registers();
  loops_setup_all_rights();
  loops_error_pages(bad, error_key, error_va);
  for (int i = 0; i < readers; i++) begin
    connect(0, LOOPS_READ_QPN + i, LOOPS_READ_QPN + LOOPS_PEER_OFFSET + i, QP_READ_ATOMIC,
            i % 3, -1, -1, 7, -1, LOOPS_READ_TIMEOUT_TICKS);
    reader_qpns.push_back(LOOPS_READ_QPN + i);
  end
  for (int i = 0; i < writers; i++) begin
    connect(0, LOOPS_GOOD_QPN + i, LOOPS_GOOD_QPN + LOOPS_PEER_OFFSET + i, 0, i % 3, -1, -1, 7,
            -1, LOOPS_TIMEOUT_TICKS);
    writer_qpns.push_back(LOOPS_GOOD_QPN + i);
  end
  loops_connect_bad(bad);
  engine_enable(0);
  engine_enable(1);
  loops_memory(1, 1500, 3000, 300, 900);
  loops_slow_transmit(1);

  for (int round = 0; round < rounds; round++) begin
    $display(
        "tb: round %0d: %0d QPs post %0d READs and atomics each, %0d QPs WRITE, %0d QPs WRITE into pages that answer SLVERR, at cycle %0d",
        round, readers, 2 * reads, writers, wave, cycle);

    // Post READs with responses of up to eight MTUs between atomics
    foreach (reader_qpns[i]) begin
      for (int n = 0; n < reads; n++) begin
        post_read(0, reader_qpns[i], 1 + int'($urandom % 8000), -1, -1, RING_NONE);
        post_atomic(0, reader_qpns[i], n % 2 ? WQE_CMP_SWAP : WQE_FETCH_ADD, atomic_slot(1), 0,
                    longint'($urandom), RING_NONE);
      end
    end

    // Ring the READs first, so the table is full when the failing WRITEs arrive
    loops_ring(0, reader_qpns);
    foreach (writer_qpns[i]) begin
      post_write(0, writer_qpns[i], 1 + int'($urandom % 2000), WQE_WRITE, RING_NONE);
    end
    loops_ring(0, writer_qpns);
    loops_error_wave(round, wave, error_key, error_va);
    loops_wait($sformatf("round %0d of DMA write errors beside READs and atomics", round),
               LOOPS_QUIET_LIMIT * 4, 1800000);
  end
  loops_report("after the rounds");
  loops_plain_links();
  loops_memory(1, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY);

  // Check that exactly the failing QPs went to error at both ends
  quiesce();
  loops_check_errors(0, bad);
  loops_check_errors(1, bad);
  check_pools_full("after the DMA write errors beside READs and atomics");
  final_checks();
endtask
`TB_REGISTER_TEST(write_error_reads)

// DMA write errors on engine 1 while SENDs consume receive WQEs of other QPs, and every QP that
// goes to error, by a write error or by MODIFY, has many receive WQEs left to flush
localparam int LOOPS_SENDER_QPN = 16'h7400;
localparam int LOOPS_MODIFY_QPN = 16'h7C00;
localparam int LOOPS_FLUSH_WQES = 24;
localparam int LOOPS_STATE_ERROR = 2;

task automatic test_write_error_recv();
  int senders = sized(48, 16);
  int sends = sized(4, 3);
  int rounds = sized(6, 3);
  int wave = sized(4, 3);
  int modified = sized(4, 2);
  int bad = rounds * wave;
  int sender_qpns[$];
  int error_key;
  longint error_va;
  reset_both();
  check_pool_registers();
  setup_engines(TICK_CYCLES, LOOPS_REGION_BYTES);
  loops_error_pages(bad, error_key, error_va);
  for (int i = 0; i < senders; i++) begin
    connect(0, LOOPS_SENDER_QPN + i, LOOPS_SENDER_QPN + LOOPS_PEER_OFFSET + i, 0, i % 3, -1, -1,
            7, -1, LOOPS_TIMEOUT_TICKS);
    sender_qpns.push_back(LOOPS_SENDER_QPN + i);
  end
  loops_connect_bad(bad);
  for (int i = 0; i < rounds * modified; i++) begin
    connect(0, LOOPS_MODIFY_QPN + i, LOOPS_MODIFY_QPN + LOOPS_PEER_OFFSET + i, 0, i % 3, -1, -1,
            7, -1, LOOPS_TIMEOUT_TICKS);
  end
  engine_enable(0);
  engine_enable(1);
  loops_memory(1, MEMORY_LATENCY, MEMORY_LATENCY, 300, 900);
  loops_slow_transmit(1);

  for (int round = 0; round < rounds; round++) begin
    $display(
        "tb: round %0d: %0d QPs SEND %0d messages each, %0d QPs with %0d receive WQEs each go to error by DMA write errors and %0d by MODIFY, at cycle %0d",
        round, senders, sends, wave, LOOPS_FLUSH_WQES, modified, cycle);

    // Post the receive WQEs and SENDs of every sending QP
    foreach (sender_qpns[i]) begin
      int peer = sender_qpns[i] + LOOPS_PEER_OFFSET;
      for (int n = 0; n < sends; n++) begin
        int len = 1 + int'($urandom % 3000);
        post_recv(1, peer, len + int'($urandom % 200), 0);
        post_send(0, sender_qpns[i], len, n % 2 ? WQE_SEND_IMM : WQE_SEND, RING_NONE);
      end
      ring_recv(1, peer);
    end

    // Fill the receive queues of the QPs that fail in this round
    for (int i = 0; i < wave; i++) begin
      int peer = LOOPS_BAD_QPN + LOOPS_PEER_OFFSET + round * wave + i;
      for (int n = 0; n < LOOPS_FLUSH_WQES; n++) post_recv(1, peer, 1 + int'($urandom % 3000), 0);
      ring_recv(1, peer);
    end
    for (int i = 0; i < modified; i++) begin
      int peer = LOOPS_MODIFY_QPN + LOOPS_PEER_OFFSET + round * modified + i;
      for (int n = 0; n < LOOPS_FLUSH_WQES; n++) post_recv(1, peer, 1 + int'($urandom % 3000), 0);
      ring_recv(1, peer);
    end

    // Ring the SENDs, then fail QPs by write errors and by MODIFY while they run
    loops_ring(0, sender_qpns);
    loops_error_wave(round, wave, error_key, error_va);
    for (int i = 0; i < modified; i++) begin
      int peer = LOOPS_MODIFY_QPN + LOOPS_PEER_OFFSET + round * modified + i;
      tb_qp_fail(1, peer);
      modify_state(1, peer, LOOPS_STATE_ERROR);
    end
    loops_wait($sformatf("round %0d of DMA write errors beside SENDs and flushes", round));
  end
  loops_report("after the rounds");
  loops_plain_links();
  loops_memory(1, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY);

  // Check that the failing QPs went to error at both ends and the modified ones at engine 1
  quiesce();
  loops_check_errors(0, bad);
  loops_check_errors(1, bad + rounds * modified);
  check_pools_full("after the DMA write errors beside SENDs and flushes");
  final_checks();
endtask
`TB_REGISTER_TEST(write_error_recv)

// Atomics and READs of many QPs at once while engine 1's host answers both reads and writes late,
// so its READ response table fills while atomics wait for their write responses
localparam int LOOPS_ATOMIC_QPN = 16'h5000;

task automatic test_atomic_table_fill();
  int count = sized(64, 24);
  int operations = sized(8, 6);
  int rounds = sized(3, 2);
  int qpns[$];
  reset_both();
  check_pool_registers();
  loops_setup_all_rights();
  for (int i = 0; i < count; i++) begin
    connect(0, LOOPS_ATOMIC_QPN + i, LOOPS_ATOMIC_QPN + LOOPS_PEER_OFFSET + i, QP_READ_ATOMIC,
            i % 3, -1, -1, 7, -1, LOOPS_READ_TIMEOUT_TICKS);
    qpns.push_back(LOOPS_ATOMIC_QPN + i);
  end
  engine_enable(0);
  engine_enable(1);
  loops_memory(1, 1500, 3000, 1500, 3000);
  loops_slow_transmit(1);

  for (int round = 0; round < rounds; round++) begin
    $display(
        "tb: round %0d: %0d QPs post %0d atomics and READs each, the responder's host answering in 1,500 to 3,000 cycles, at cycle %0d",
        round, count, operations, cycle);

    // Post atomics and READs in turn, two atomics for every READ
    foreach (qpns[i]) begin
      for (int n = 0; n < operations; n++) begin
        if (n % 3 == 2) begin
          post_read(0, qpns[i], 1 + int'($urandom % 4000), -1, -1, RING_NONE);
        end else begin
          post_atomic(0, qpns[i], $urandom % 2 ? WQE_CMP_SWAP : WQE_FETCH_ADD, atomic_slot(1), 0,
                      longint'($urandom), RING_NONE);
        end
      end
    end
    loops_ring(0, qpns);
    loops_wait($sformatf("round %0d of atomics and READs from a slow host", round),
               LOOPS_QUIET_LIMIT * 4, 1800000);
  end
  loops_report("after the rounds");
  loops_plain_links();
  loops_memory(1, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY);
  loops_check_errors(0, 0);
  loops_check_errors(1, 0);
  check_pools_full("after the atomics and READs");
  final_checks();
endtask
`TB_REGISTER_TEST(atomic_table_fill)

// Pipeline B under two loads: many QPs of one cache set lose frames with short timeouts while
// doorbells keep arriving, then doorbells on every set while ACKs arrive in bursts
localparam int LOOPS_CROWD_SET = 8'h5A;
localparam int LOOPS_CROWD_FIRST = 32;
localparam int LOOPS_SHORT_TIMEOUT_TICKS = 32;
localparam int LOOPS_DROP_PER_MILLE = 20;

task automatic loops_post_writes(input int e, input int qpns[$], input int count,
                                 input int max_len);
  foreach (qpns[i]) begin
    for (int n = 0; n < count; n++) post_write(e, qpns[i], 1 + int'($urandom % max_len), WQE_WRITE,
                                               RING_NONE);
  end
endtask

task automatic test_set_confirm_storm();
  int crowd = sized(24, 16);
  int crowd_rounds = sized(4, 2);
  int storm_rounds = sized(3, 1);
  int per_set = sized(6, 4);
  int crowd_qpns[$];
  int early_qpns[$];
  int late_qpns[$];
  int peer_qpns[$];
  reset_both();
  check_pool_registers();
  setup_engines(TICK_CYCLES, LOOPS_REGION_BYTES);

  // Give both ends of the crowded pairs the same QPN, so both engines crowd one set
  for (int k = 0; k < crowd; k++) begin
    int qpn = ((LOOPS_CROWD_FIRST + k) << 8) | LOOPS_CROWD_SET;
    connect(0, qpn, qpn, 0, k % 3, -1, -1, 7, -1, LOOPS_SHORT_TIMEOUT_TICKS);
    crowd_qpns.push_back(qpn);
  end
  for (int set = 0; set < 256; set++) begin
    for (int k = 0; k < per_set; k++) begin
      int qpn = ((k + 1) << 8) | set;
      connect(0, qpn, qpn, 0, (set + k) % 3, -1, -1, 7, -1, LOOPS_TIMEOUT_TICKS);
      if (k < per_set / 2) early_qpns.push_back(qpn);
      else late_qpns.push_back(qpn);
      if (k == 0) peer_qpns.push_back(qpn);
    end
  end
  engine_enable(0);
  engine_enable(1);

  // Lose frames both ways, so that timeouts and selective rounds overlap the doorbells
  for (int d = 0; d < ENGINES; d++) begin
    tb_link_seed(d, int'($urandom));
    tb_link_config(d, LOOPS_DROP_PER_MILLE / (d + 1), 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  end
  for (int round = 0; round < crowd_rounds; round++) begin
    $display(
        "tb: round %0d: %0d QPs of cache set 0x%0h WRITE both ways with %0d of 1,000 frames lost and timeouts of %0d ticks, at cycle %0d",
        round, crowd, LOOPS_CROWD_SET, LOOPS_DROP_PER_MILLE, LOOPS_SHORT_TIMEOUT_TICKS, cycle);
    loops_post_writes(0, crowd_qpns, 2, 3000);
    loops_post_writes(1, crowd_qpns, 2, 3000);
    loops_ring(0, crowd_qpns);
    loops_ring(1, crowd_qpns);

    // Ring a second batch while the first is being resent
    wait_cycles(1500);
    loops_post_writes(0, crowd_qpns, 2, 1000);
    loops_ring(0, crowd_qpns);
    loops_wait($sformatf("round %0d of one crowded cache set with losses", round));
  end
  loops_report("after the crowded set");
  loops_plain_links();
  loops_slow_transmit(1);

  for (int round = 0; round < storm_rounds; round++) begin
    $display(
        "tb: round %0d: %0d QPs in each of the 256 cache sets ring one WRITE each in two waves, while engine 1 WRITEs back on %0d QPs, at cycle %0d",
        round, per_set, peer_qpns.size(), cycle);
    loops_post_writes(0, early_qpns, 1, 1000);
    loops_post_writes(0, late_qpns, 1, 1000);
    loops_post_writes(1, peer_qpns, 1, 1000);
    loops_ring(0, early_qpns);
    loops_ring(1, peer_qpns);

    // Ring the second wave while the ACKs of the first arrive
    wait_cycles(1000);
    loops_ring(0, late_qpns);
    loops_wait($sformatf("round %0d of doorbells on every set", round));
  end
  loops_report("after the doorbells");
  loops_plain_links();
  loops_check_errors(0, 0);
  loops_check_errors(1, 0);
  check_pools_full("after the pipeline B storms");
  final_checks();
endtask
`TB_REGISTER_TEST(set_confirm_storm)
