// Design review tests of the two-engine testbench

localparam int QP_RESET = 0;
localparam int QP_READY = 1;
localparam int QP_ERROR = 2;
localparam int CQ_SLOTS = 4096;

// One completion entry as it sits in host memory
typedef struct {
  int opcode;
  int status;
  bit recv;
  int qpn;
  int index;
} cq_entry_t;

function automatic cq_entry_t cq_entry(input int e, input int slot);
  bit [511:0] data;
  cq_entry_t entry;
  tb_mem_read(e, cq_base[e] + 64 * longint'(slot % CQ_SLOTS), data);
  entry.opcode = int'(data[7:0]);
  entry.status = int'(data[15:8]);
  entry.recv   = data[17];
  entry.qpn    = int'(data[63:32]);
  entry.index  = int'(data[79:64]);
  return entry;
endfunction

// Count the entries written for one WQE of one QP and side, by status
function automatic void wqe_entries(input int e, input int qpn, input bit recv, input int index,
                                    output int ok, output int flushed, output int other);
  ok = 0;
  flushed = 0;
  other = 0;
  for (int slot = 0; slot < tb_cq_written(e, CQN); slot++) begin
    cq_entry_t entry = cq_entry(e, slot);
    if (entry.qpn != qpn || entry.recv != recv || entry.index != (index & 16'hFFFF)) continue;
    if (entry.status == 0) ok++;
    else if (entry.status == STATUS_FLUSHED) flushed++;
    else other++;
  end
endfunction

// Wait until a WQE has its entry; status is -1 when none came within the limit
task automatic wait_wqe_entry(input int e, input int qpn, input bit recv, input int index,
                              input int limit, output int status);
  int waited = 0;
  status = -1;
  while (waited < limit) begin
    for (int slot = 0; slot < tb_cq_written(e, CQN); slot++) begin
      cq_entry_t entry = cq_entry(e, slot);
      if (entry.qpn == qpn && entry.recv == recv && entry.index == (index & 16'hFFFF)) begin
        status = entry.status;
        return;
      end
    end
    wait_cycles(200);
    waited += 200;
  end
endtask

// Count the OK requester entries of a QP
function automatic int requester_ok(input int e, input int qpn);
  int count = 0;
  for (int slot = 0; slot < tb_cq_written(e, CQN); slot++) begin
    cq_entry_t entry = cq_entry(e, slot);
    if (entry.qpn == qpn && !entry.recv && entry.status == 0) count++;
  end
  return count;
endfunction

// Write both lines of a pair again for a new connection, as software does out of RESET
task automatic reconnect(input int e, input int qpn, input int peer_qpn, input int flags,
                         input int psn_out, input int psn_in, input int retry_limit = 7);
  tb_qp(e, qpn, peer_qpn, flags | QP_REMOTE_WRITE, 0, retry_limit, TIMEOUT_TICKS, PD, CQN, CQN, 10,
        6, psn_out, psn_in, QP_READY);
  tb_qp(1 - e, peer_qpn, qpn, flags | QP_REMOTE_WRITE, 0, retry_limit, TIMEOUT_TICKS, PD, CQN, CQN,
        10, 6, psn_in, psn_out, QP_READY);
  sq_producer[e][qpn] = 0;
  sq_producer[1-e][peer_qpn] = 0;
  rq_producer[e][qpn] = 0;
  rq_producer[1-e][peer_qpn] = 0;
  send_ssn[e].delete(qpn);
  send_ssn[1-e].delete(peer_qpn);
  rq_written[e].delete(qpn);
  rq_written[1-e].delete(peer_qpn);
endtask

task automatic test_qp_reuse();
  localparam int QP = 16'h0007;
  localparam int PEER = 16'h0107;
  localparam int FIRST_PSN = 4900;
  localparam int PACKETS = 100;
  logic [31:0] duplicates_before;
  logic [31:0] duplicates_after;
  reset_both();
  setup_engines();
  connect(0, QP, PEER, 0, 0, FIRST_PSN, 24'h0A0000);
  engine_enable(0);
  engine_enable(1);

  $display("tb: first connection moves the peer's epsn from %0d to %0d", FIRST_PSN,
           FIRST_PSN + PACKETS);
  post_write(0, QP, PACKETS * 1024);
  post_write(1, PEER, 3000);
  wait_step("first connection");
  quiesce();
  check(tb_model_epsn(1, PEER) == FIRST_PSN + PACKETS, $sformatf(
        "model epsn %0d after the first connection", tb_model_epsn(1, PEER)));

  // Retire both cached QPs to RESET, then write their lines again with the old first PSN
  $display("tb: cached QPs moved to RESET, lines written again and moved to READY");
  modify_state(0, QP, QP_RESET);
  modify_state(1, PEER, QP_RESET);
  quiesce();
  reconnect(0, QP, PEER, 0, FIRST_PSN, 24'h0B0000);
  qp_command(0, QP, QP_MODIFY);
  qp_command(1, PEER, QP_MODIFY);

  $display("tb: second connection WRITEs %0d packets from PSN %0d again", PACKETS, FIRST_PSN);
  reg_read(1, REG_RX_DUPLICATES, duplicates_before);
  post_write(0, QP, PACKETS * 1024);
  post_write(1, PEER, 2000, WQE_WRITE_IMM);
  wait_step("second connection");
  quiesce();
  reg_read(1, REG_RX_DUPLICATES, duplicates_after);
  check(duplicates_after == duplicates_before, $sformatf(
        "no WRITE of the new connection taken as a duplicate (RX_DUPLICATES +%0d)",
        counter_delta(
            duplicates_after, duplicates_before
        )
        ));
  check(tb_mem_compare(1) == 0, "second connection's WRITE placed in the peer's memory");
  final_checks();
endtask
`TB_REGISTER_TEST(qp_reuse)

task automatic test_recv_flush_race();
  localparam int QP = 16'h0032;
  localparam int PEER = 16'h0132;
  localparam int POSTED = 4;
  localparam int ACK_WAIT = 300;
  int ok;
  int flushed;
  int other;
  int waited;
  longint acks;
  reset_both();
  setup_engines();
  connect(0, QP, PEER, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d receive WQEs posted, one SEND", POSTED);
  for (int i = 0; i < POSTED; i++) post_recv(1, PEER, 1000, 0);
  ring_recv(1, PEER);
  wait_cycles(2 * MEMORY_LATENCY);
  acks = tb_link_qp_frames(1, QP);
  post_send(0, QP, 700);

  // Catch the ACK of the commit, before the completion's write responses are back
  waited = 0;
  while (tb_link_qp_frames(0, PEER) == 0 && waited < 20000) begin
    wait_cycles(1);
    waited++;
  end
  check(tb_link_qp_frames(0, PEER) != 0, "SEND delivered to the responder");
  waited = 0;
  while (tb_link_qp_frames(1, QP) == acks && waited < ACK_WAIT) begin
    wait_cycles(1);
    waited++;
  end
  if (tb_link_qp_frames(1, QP) == acks) begin
    $display("tb: no ACK within %0d cycles of the SEND, requester entry left open", ACK_WAIT);
    tb_lenient(0, QP);
    relax(0, QP);
  end

  $display("tb: responder moved to ERROR %0d cycles after the SEND arrived", waited);
  modify_state(1, PEER, QP_ERROR);
  tb_qp_fail(1, PEER);
  wait_cycles(2 * MEMORY_LATENCY);

  $display("tb: receive WQE posted after the error");
  post_recv(1, PEER, 500);
  wait_step("receive flush after a committed SEND", 100000);
  quiesce();

  // Count entries per receive WQE
  for (int index = 0; index <= POSTED; index++) begin
    wqe_entries(1, PEER, 1, index, ok, flushed, other);
    $display("tb: receive WQE %0d: %0d OK, %0d FLUSHED, %0d other", index, ok, flushed, other);
    check(ok + flushed + other == 1, $sformatf(
          "receive WQE %0d has exactly one entry (%0d OK, %0d FLUSHED, %0d other)",
          index,
          ok,
          flushed,
          other
          ));
    check(index != 0 || ok == 1, $sformatf("receive WQE 0 of the committed SEND completed OK (%0d)",
                                           ok));
    check(index == 0 || ok == 0, $sformatf("receive WQE %0d is not OK", index));
  end
  final_checks();
endtask
`TB_REGISTER_TEST(recv_flush_race)

task automatic test_recv_idle_qps();
  localparam int IDLE = 16;
  localparam int POSTED = 4;
  localparam int QP = 16'h0050;
  localparam int PEER = 16'h0150;
  localparam int MESSAGES = 24;
  send_counters_t earlier;
  send_counters_t later;
  reset_both();
  setup_engines();
  for (int i = 0; i < IDLE; i++) connect(0, 16'h0040 + i, 16'h0140 + i, 0, 0);
  connect(0, QP, PEER, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d idle QPs post %0d receive WQEs each", IDLE, POSTED);
  for (int i = 0; i < IDLE; i++) begin
    for (int k = 0; k < POSTED; k++) post_recv(1, 16'h0140 + i, 500, 0);
    ring_recv(1, 16'h0140 + i);
  end
  wait_cycles(4 * MEMORY_LATENCY);

  $display("tb: stream of %0d SENDs on a QP of its own", MESSAGES);
  read_send_counters(1, earlier);
  for (int i = 0; i < MESSAGES; i++) post_send_recv(0, QP, PEER, 1 + int'($urandom % 3000));
  wait_step("SEND stream beside idle receive queues", 300000);
  read_send_counters(1, later);
  report_send_counters("SEND stream", earlier, later);
  final_checks();
endtask
`TB_REGISTER_TEST(recv_idle_qps)

task automatic test_ctx_fill_read();
  localparam int QP = 16'h0003;
  localparam int PEER = 16'h0103;
  localparam int EVICTORS = 7;
  localparam int FIRST_PSN = 24'h000300;
  localparam int RESPONSES = 16;
  localparam int PLACED = 3;
  localparam int LEN = RESPONSES * 1024;
  longint laddr;
  longint raddr;
  int status;
  int waited;
  int mismatches;
  logic [31:0] value;
  reset_both();
  setup_read_engines();
  connect(0, QP, PEER, QP_READ_ATOMIC, 0, FIRST_PSN, FIRST_PSN);

  // Requesters of the same cache set evict the READ's line
  for (int i = 0; i < EVICTORS; i++) connect(0, 16'h0103 + 16'h0100 * i, 16'h0A10 + i, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: READ of %0d responses with all but the first %0d lost", RESPONSES, PLACED);
  for (int nth = PLACED; nth < RESPONSES; nth++) impair(1, OP_READ_RESP, nth);
  laddr = buffer(0, LEN);
  raddr = buffer(1, LEN);
  post_read(0, QP, LEN, laddr, raddr);
  tb_lenient(0, QP);
  relax(0, QP);
  relax(1, PEER);
  wait_seen(0, SEEN_READ_RESPONSES, PLACED, 20000);
  wait_cycles(2 * MEMORY_LATENCY);

  $display("tb: line evicted by %0d other QPs of its set", EVICTORS);
  for (int i = 0; i < EVICTORS; i++) post_write(0, 16'h0103 + 16'h0100 * i, 2000);
  waited = 0;
  while (tb_qp_field(0, QP, 128, 3) == FIRST_PSN && waited < 3000) begin
    wait_cycles(10);
    waited += 10;
  end
  check(tb_qp_field(0, QP, 128, 3) != FIRST_PSN, "READ's line written back before its timer expiry");

  $display("tb: next fill of the line fails");
  tb_mem_error_once(0, tb_qpc_base() + longint'(QP) * 512, 512);
  waited = 0;
  do begin
    wait_cycles(500);
    waited += 500;
    reg_read(0, REG_CTX_ERR_STATUS, value);
  end while (!value[0] && waited < 4 * TIMEOUT_TICKS * TICK_CYCLES);
  check(value[0], "fill of the READ's line failed");
  reg_read(0, REG_CTX_ERR_QPN, value);
  check(value[15:0] == QP, $sformatf("CTX_ERR_QPN 0x%04h names the READ's QP", value[15:0]));
  wait_cycles(2 * TIMEOUT_TICKS * TICK_CYCLES);

  $display("tb: MODIFY brings the line back from host memory");
  reg_write(0, REG_CTX_ERR_STATUS, CTX_ERR_VALID);
  reg_write(0, REG_STATUS, STATUS_DMA_ERROR);
  qp_command(0, QP, QP_MODIFY);
  ring_sq(0, QP);
  settle();
  wait_wqe_entry(0, QP, 0, 0, 200000, status);
  check(status >= 0, "READ completed after MODIFY");
  if (status == 0) begin
    mismatches = 0;
    for (int k = 0; k < LEN; k++) begin
      if (tb_mem_byte(0, data_key[0], laddr + k) != tb_mem_byte(1, data_key[1], raddr + k))
        mismatches++;
    end
    $display("tb: READ completed OK with %0d of %0d bytes different from the source", mismatches,
             LEN);
    check(mismatches == 0, $sformatf("READ completed OK with %0d bytes missing", mismatches));
  end else if (status > 0) begin
    $display("tb: READ completed with status %0d", status);
  end
  wait_step("traffic around the failed fill");
  final_checks();
endtask
`TB_REGISTER_TEST(ctx_fill_read)

// Issue LOAD on a failed line, which ends with QP_CMD_STATUS.ERROR and leaves the line failed
task automatic load_failed_line(input int e, input int qpn);
  logic [31:0] value;
  reg_write(e, REG_QP_CMD, {14'd0, 2'(QP_LOAD), 16'(qpn)});
  poll_busy(e, REG_QP_CMD_STATUS, value);
  check(!value[0] && value[1], $sformatf(
        "engine %0d LOAD of failed QP 0x%04h done with QP_CMD_STATUS.ERROR within %0d polls (0x%0h)",
        e, qpn, COMMAND_POLLS, value));
endtask

task automatic test_ctx_fill_set();
  localparam int FAILED_COUNT = 4;
  localparam int SAME_SET_QP = 16'h0065;
  localparam int SAME_SET_PEER = 16'h0405;
  localparam int OTHER_COUNT = 8;
  localparam int OTHER_WRITES = 4;
  localparam int SAME_SET_PACKETS = 200;
  localparam int RETRY_LIMIT = 2;
  localparam int FILL_LIMIT = 20000;
  int failed_peer[FAILED_COUNT];
  int waited;
  int done;
  logic [31:0] value;
  reset_both();
  setup_engines(TICK_CYCLES, 64'h0010_0000);
  for (int i = 0; i < FAILED_COUNT; i++) begin
    failed_peer[i] = 16'h0005 + 16'h0100 * i;
    connect(0, 16'h0061 + i, failed_peer[i], 0, 0, -1, -1, RETRY_LIMIT);
    relax(1, failed_peer[i]);
  end

  // The same-set requester waits for software, so it gets a long timeout
  connect(0, SAME_SET_QP, SAME_SET_PEER, 0, 0, -1, -1, 7, -1, 2000);
  for (int i = 0; i < OTHER_COUNT; i++) connect(0, 16'h0070 + i, 16'h0170 + i, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: fills of %0d QPs of one cache set fail", FAILED_COUNT);
  for (int i = 0; i < FAILED_COUNT; i++) begin
    logic [31:0] misses_before;
    logic [31:0] misses;
    reg_read(1, REG_CACHE_DROP_MISS, misses_before);
    fail_next_fill(1, failed_peer[i]);
    post_write(0, 16'h0061 + i, 300);

    // Wait for the failed fill before arming the next, because the bench holds one armed range
    waited = 0;
    do begin
      wait_cycles(100);
      waited += 100;
      reg_read(1, REG_CACHE_DROP_MISS, misses);
    end while (misses == misses_before && waited < FILL_LIMIT);
    check(misses - misses_before == 1, $sformatf(
          "WRITE that waited for the failed fill of QP 0x%04h counted in CACHE_DROP_MISS (+%0d within %0d cycles)",
          failed_peer[i], misses - misses_before, FILL_LIMIT));
  end
  reg_read(1, REG_CTX_ERR_STATUS, value);
  check(value[1:0] == (CTX_ERR_VALID | CTX_ERR_MORE), $sformatf(
        "CTX_ERR_STATUS 0x%0h after four failed fills", value[1:0]));
  reg_read(1, REG_CTX_ERR_QPN, value);
  check(value[15:0] == failed_peer[0], $sformatf(
        "CTX_ERR_QPN 0x%04h keeps the first failed QP 0x%04h", value[15:0], failed_peer[0]));
  for (int i = 1; i < FAILED_COUNT; i++) load_failed_line(1, failed_peer[i]);

  $display("tb: %0d-packet WRITE to a healthy QP of the failed set", SAME_SET_PACKETS);
  post_write(0, SAME_SET_QP, SAME_SET_PACKETS * 1024);
  wait_cycles(3000);

  $display("tb: WRITEs to %0d QPs of other sets", OTHER_COUNT);
  for (int i = 0; i < OTHER_COUNT; i++) begin
    for (int k = 0; k < OTHER_WRITES; k++) post_write(0, 16'h0070 + i, 1 + int'($urandom % 3000));
  end
  waited = 0;
  do begin
    wait_cycles(1000);
    waited += 1000;
    done = 0;
    for (int i = 0; i < OTHER_COUNT; i++) done += requester_ok(0, 16'h0070 + i);
  end while (done < OTHER_COUNT * OTHER_WRITES && waited < 150000);
  $display("tb: %0d of %0d WRITEs to other sets completed OK after %0d cycles", done,
           OTHER_COUNT * OTHER_WRITES, waited);
  check(done == OTHER_COUNT * OTHER_WRITES, $sformatf(
        "QPs of other sets keep working beside a set of failed lines (%0d of %0d OK)",
        done,
        OTHER_COUNT * OTHER_WRITES
        ));

  $display("tb: recorded QP 0x%04h written again and brought back by MODIFY", failed_peer[0]);
  reg_write(1, REG_CTX_ERR_STATUS, CTX_ERR_VALID);
  reg_write(1, REG_STATUS, STATUS_DMA_ERROR);
  for (int i = 0; i < FAILED_COUNT; i++) begin
    int status;
    wait_wqe_entry(0, 16'h0061 + i, 0, 0, 100000, status);
    check(status == STATUS_RETRY, $sformatf(
          "WRITE to failed QP 0x%04h ended with the retry limit (status %0d)", failed_peer[i], status
          ));
  end

  // Retire the requester before its line is written again
  qp_command(0, 16'h0061, QP_DESTROY);
  reconnect(0, 16'h0061, failed_peer[0], 0, 24'h001000, 24'h002000, RETRY_LIMIT);
  qp_command(0, 16'h0061, QP_MODIFY);
  qp_command(1, failed_peer[0], QP_MODIFY);
  post_write(0, 16'h0061, 500);
  wait_step("traffic after the recorded line is back", 600000);
  final_checks(0);
endtask
`TB_REGISTER_TEST(ctx_fill_set)

// Post a stream of small WRITEs with immediate on one QP and time it to its last completion
task automatic small_stream(input int qpn, input int messages, input int length,
                            output longint cycles);
  longint start;
  for (int i = 0; i < messages; i++) post_write(0, qpn, length, WQE_WRITE_IMM, RING_NONE);
  start = cycle;
  ring_sq(0, qpn);
  wait_complete("small message stream", 200000);
  cycles = cycle - start;
endtask

task automatic test_small_stream_loss();
  localparam int QP = 16'h0044;
  localparam int PEER = 16'h0144;
  localparam int FIRST_PSN = 24'h004400;
  localparam int MESSAGES = 1000;
  localparam int LENGTH = 32;
  localparam int LOST = 100;
  localparam int ALLOWANCE = 2000;
  longint lossless_cycles;
  longint lossy_cycles;
  logic [31:0] timeouts_before;
  logic [31:0] timeouts_after;
  logic [31:0] naks_before;
  logic [31:0] naks_after;
  reset_both();
  setup_engines();
  large_regions(64'h0010_0000);
  connect(0, QP, PEER, 0, 0, FIRST_PSN);

  // Pace both directions to 200 Gb/s
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 1, 40);
  engine_enable(0);
  engine_enable(1);

  $display("tb: lossless stream of %0d WRITEs with immediate of %0d bytes", MESSAGES, LENGTH);
  small_stream(QP, MESSAGES, LENGTH, lossless_cycles);
  $display("tb: lossless stream took %0d cycles", lossless_cycles);
  quiesce();

  $display("tb: same stream with message %0d lost once", LOST);
  reg_read(0, REG_TIMEOUTS, timeouts_before);
  reg_read(1, REG_NAK_TX, naks_before);
  tb_link_drop_psn(0, PEER, (FIRST_PSN + MESSAGES + LOST) & 24'hFFFFFF, 1);
  small_stream(QP, MESSAGES, LENGTH, lossy_cycles);
  tb_link_drop_clear(0);
  reg_read(0, REG_TIMEOUTS, timeouts_after);
  reg_read(1, REG_NAK_TX, naks_after);

  // Report and check the figures
  $display("tb: lossy stream took %0d cycles, goodput %0.3f of the lossless run, %0d NAKs",
           lossy_cycles, real'(lossless_cycles) / real'(lossy_cycles),
           counter_delta(naks_after, naks_before));
  check(tb_link_count(0, LINK_DROPPED) == 1, $sformatf(
        "exactly one frame lost (%0d)", tb_link_count(0, LINK_DROPPED)));
  check(timeouts_after == timeouts_before, $sformatf(
        "one loss recovered without a timeout (TIMEOUTS +%0d)",
        counter_delta(
            timeouts_after, timeouts_before
        )
        ));
  check(lossy_cycles <= lossless_cycles + ALLOWANCE, $sformatf(
        "lossy stream %0d cycles, at most %0d more than the lossless %0d",
        lossy_cycles,
        ALLOWANCE,
        lossless_cycles
        ));
  final_checks();
endtask
`TB_REGISTER_TEST(small_stream_loss)

task automatic test_rate_evict();
  localparam int QP = 16'h0021;
  localparam int PEER = 16'h0121;
  localparam int EVICTORS = 4;
  localparam int ROUNDS = 12;
  localparam int SHORT_TIMEOUT = 8;
  rate_params_t p = '{cut: 1, step: 0, period: 6, max_rate: 97 * 256, burst: 4096};
  longint cnp_cycle;
  reset_both();
  setup_engines();
  large_regions(64'h0010_0000);
  reg_write(1, REG_CNP_INTERVAL, 4);
  rate_registers(0, p);
  connect(0, QP, PEER, 0, 2, -1, -1, 7, -1, SHORT_TIMEOUT);

  // Requesters of the same cache set
  for (int i = 0; i < EVICTORS; i++) connect(0, 16'h0121 + 16'h0100 * i, 16'h0B21 + i, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: QP 0x%04h cut to %0d bytes a tick by one CNP", QP, rate_after(p, 0));
  for (int i = 0; i < 4; i++) post_write(0, QP, 4096);
  cut_once(PEER, cnp_cycle);

  $display("tb: 4 KB packets wait on the pacing wheel while %0d QPs of the set miss", EVICTORS);
  for (int i = 0; i < 6; i++) post_write(0, QP, 4096);
  for (int round = 0; round < ROUNDS; round++) begin
    for (int i = 0; i < EVICTORS; i++) post_write(0, 16'h0121 + 16'h0100 * i, 1000);
    wait_cycles(700);
  end
  wait_step("limited QP across evictions", 400000);
  final_checks();
endtask
`TB_REGISTER_TEST(rate_evict)
