// Wire order tests of the two-engine testbench

localparam int WIRE_TIMEOUT = 80;
localparam int WIRE_REQUEST_LOSS = 100;
localparam int WIRE_ANSWER_LOSS = 30;
localparam int WIRE_RESENDS_EXEMPT = 35;
localparam int WIRE_RESENDS_LATE = 36;

// Split a traced QP's requests into rounds and check each one. A round opens at a resend when
// none is open or the resend steps back, and a first copy closes it, because a go-back sends
// new PSNs only after its round. Inside a round the PSNs must climb (Requester reactions,
// Sequence NAK), so no PSN leaves twice in one round.
task automatic check_wire_rounds(input string what, input int first_psn, input int starts,
                                 output int rounds, output int most);
  bit sent[int];
  int copies[int];
  bit open = 0;
  int last = 0;
  int next = first_psn;
  int disorder = 0;
  string shown = "";
  rounds = 0;
  most = 0;
  for (int i = 0; i < tb_link_trace_count(0); i++) begin
    int psn = int'(tb_link_trace_field(0, i, TRACE_PSN));
    int relative = (psn - first_psn) & PSN_MASK;

    // Check first copies in PSN order and close the round
    if (!sent.exists(psn)) begin
      sent[psn] = 1;
      copies[psn] = 1;
      if (psn != next) disorder++;
      if (psn != next && disorder <= 4) begin
        $display("tb: %s: first copy of +0x%0h left at cycle %0d while +0x%0h had not", what,
                 relative, tb_link_trace_field(0, i, TRACE_CYCLE), (next - first_psn) & PSN_MASK);
      end
      if (psn_not_after(next, psn)) next = (psn + 1) & PSN_MASK;
      open = 0;
      continue;
    end

    // Open a round at a step back or after first copies
    copies[psn]++;
    if (copies[psn] > most) most = copies[psn];
    if (!open || psn_not_after(psn, last)) begin
      rounds++;
      open = 1;
      if (rounds <= 8) begin
        shown = {shown, $sformatf(" round %0d from +0x%0h at cycle %0d;", rounds, relative,
                                  tb_link_trace_field(0, i, TRACE_CYCLE))};
      end
    end
    last = psn;
  end
  $display("tb: %s: %0d requests on the wire in %0d rounds:%s", what, tb_link_trace_count(0),
           rounds, shown);
  check(disorder == 0, $sformatf(
        "%s: %0d first copies left ahead of a lower PSN not yet sent (Posting work)", what,
        disorder));
  check(rounds <= starts, $sformatf(
        "%s: %0d rounds on the wire with %0d NAKs and timeouts to start them (Requester reactions)",
        what, rounds, starts));
endtask

// One loss of a first copy under a peer that sends one sequence NAK and keeps what arrives out
// of order, so the loss must be recovered by exactly one go-back round. The peer's selective
// NAKs for READs and atomics refused ahead of epsn come on top of that NAK.
task automatic wire_goback_run(input int qpn, input int peer, input int lost, input int delay);
  int first = int'($urandom & PSN_MASK);
  string what = $sformatf("QP 0x%04h, PSN +%0d lost, link delay %0d", qpn, lost, delay);
  int rounds;
  int most;
  logic [31:0] naks;
  logic [31:0] timeouts;
  logic [31:0] naks_after;
  logic [31:0] timeouts_after;
  naks_in_t delivered;

  // Set up the QP and its one loss
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, delay);
  connect(0, qpn, peer, QP_READ_ATOMIC, MTU_1K, first);
  tb_link_trace(0, peer);
  tb_link_drop_psn(0, peer, first + lost, 1);
  reg_read(0, REG_NAK_RX, naks);
  reg_read(0, REG_TIMEOUTS, timeouts);
  delivered = naks_in();
  $display("tb: %s: %0d mixed WQEs from PSN 0x%06h", what, ORDER_WQES, first);

  // Run the mix
  post_order_mix(qpn);
  ring_sq(0, qpn);
  wait_progress(what, 30000, 200000);
  settle();

  // Check one round for the one loss, from the lost PSN
  reg_read(0, REG_NAK_RX, naks_after);
  reg_read(0, REG_TIMEOUTS, timeouts_after);
  $display("tb: %s: NAK_RX +%0d, TIMEOUTS +%0d", what, naks_after - naks,
           timeouts_after - timeouts);
  check(tb_link_drop_count(0, peer, first + lost) == 1, $sformatf("%s: loss taken once", what));
  check_wire_rounds(what, first, int'(naks_after - naks) + int'(timeouts_after - timeouts), rounds,
                    most);
  check_goback_round(what, first, (first + lost) & PSN_MASK);
  check_loss_naks(what, delivered, naks_after - naks, ACKS_FIRST_NAK);
  check(timeouts_after == timeouts && rounds == 1, $sformatf(
        "%s: no timeout and one round for one loss (TIMEOUTS +%0d, %0d rounds)", what,
        timeouts_after - timeouts, rounds));
endtask

task automatic test_wire_order_goback();
  int delays[$] = '{40};
  int qpn = 16'h0A71;
  if (!ci_form) delays = '{40, 400};
  reset_both();
  setup_read_engines();
  data_region(longint'(delays.size()) * 6 * ORDER_WQES * 4096);
  engine_enable(0);
  engine_enable(1);
  tb_link_ack_mode(1, ACKS_FIRST_NAK);
  foreach (delays[d]) begin
    for (int lost = 0; lost < 6; lost++) begin
      wire_goback_run(qpn, qpn + 16'h2000, lost, delays[d]);
      qpn += 16'h0101;
    end
  end
  tb_link_ack_mode(1, ACKS_KEPT);
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  final_checks();
endtask
`TB_REGISTER_TEST(wire_order_goback)

// Several QPs of the mix at once under random loss, with a peer that sends a sequence NAK at each
// epsn and no SACK ranges, so that ACKs meet resends queued behind other QPs' frames
task automatic test_wire_order_random();
  int count = sized(16, 4);
  int qpns[$];
  int firsts[$];
  int rounds;
  int most;
  logic [31:0] naks;
  logic [31:0] timeouts;
  logic [31:0] naks_after;
  logic [31:0] timeouts_after;
  reset_both();
  setup_read_engines();
  data_region(longint'(count) * ORDER_WQES * 4096);
  for (int i = 0; i < count; i++) begin
    int first = int'($urandom & PSN_MASK);
    connect(0, 16'h0E91 + 16'h0101 * i, 16'h2E91 + 16'h0101 * i, QP_READ_ATOMIC, MTU_1K, first,
            -1, 7, -1, WIRE_TIMEOUT);
    qpns.push_back(16'h0E91 + 16'h0101 * i);
    firsts.push_back(first);
  end
  tb_link_trace(0, 16'h2E91);
  engine_enable(0);
  engine_enable(1);
  tb_link_ack_mode(1, ACKS_ONE_NAK);
  tb_link_config(0, WIRE_REQUEST_LOSS, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  tb_link_config(1, WIRE_ANSWER_LOSS, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  reg_read(0, REG_NAK_RX, naks);
  reg_read(0, REG_TIMEOUTS, timeouts);
  $display("tb: %0d QPs post %0d mixed WQEs each, 10%% of requests and 3%% of answers lost", count,
           ORDER_WQES);

  // Run the mix on every QP, then stop the losses so that the QPs drain
  foreach (qpns[i]) post_order_mix(qpns[i]);
  ring_all(0, qpns, 20000);
  wait_progress("mixed WQEs under loss", 60000, sized(1200000, 400000));
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  settle();

  // Check the traced QP's rounds and that no covered packet left late (Rule RX-1)
  reg_read(0, REG_NAK_RX, naks_after);
  reg_read(0, REG_TIMEOUTS, timeouts_after);
  $display(
      "tb: engine 0 NAK_RX +%0d, TIMEOUTS +%0d, link frames sent again %0d, covered PSNs sent again %0d (%0d exempt from Rule RX-1)",
      naks_after - naks, timeouts_after - timeouts, tb_link_count(0, LINK_RETX_FRAMES),
      tb_link_count(0, WIRE_RESENDS_LATE), tb_link_count(0, WIRE_RESENDS_EXEMPT));
  check_wire_rounds($sformatf("QP 0x%04h", qpns[0]), firsts[0],
                    int'(naks_after - naks) + int'(timeouts_after - timeouts), rounds, most);
  check(tb_link_count(0, LINK_RETX_FRAMES) > 0, "losses drew resends");
  check(tb_link_count(0, WIRE_RESENDS_LATE) == tb_link_count(0, WIRE_RESENDS_EXEMPT), $sformatf(
        "no packet left more than 64 transmit-idle cycles after an ACK covered it (%0d late, %0d exempt)",
        tb_link_count(0, WIRE_RESENDS_LATE), tb_link_count(0, WIRE_RESENDS_EXEMPT)));
  tb_link_ack_mode(1, ACKS_KEPT);
  final_checks();
endtask
`TB_REGISTER_TEST(wire_order_random)

localparam int STREAM_SET = 8'h4D;

// QPs of one cache set stream 4 KB WRITEs with nothing lost, so every ACK finds its QP among
// the set's ways or waits for a fill, and no PSN may leave again
task automatic test_sched_set_stream_acks();
  int count = sized(12, 8);
  int writes = sized(32, 8);
  int qpns[$];
  logic [15:0] counters[$] = {REG_RETX_PACKETS, REG_TIMEOUTS, REG_CACHE_DROP_MISS};
  logic [31:0] start_values[$];
  logic [31:0] end_values[$];
  reset_both();
  setup_engines();
  data_region(longint'(count) * writes * 4096);
  set_qpns(count, STREAM_SET, qpns);
  foreach (qpns[i]) connect(0, qpns[i], 16'h4000 + 16'h0101 * i, 0, MTU_4K, -1, -1, 7, -1, 256);
  engine_enable(0);
  engine_enable(1);
  reg_read_list(0, counters, start_values);
  $display("tb: %0d QPs of set 0x%02h stream %0d WRITEs of 4 KB each", count, STREAM_SET, writes);

  // Stream every QP at once
  foreach (qpns[i]) begin
    for (int n = 0; n < writes; n++) post_write(0, qpns[i], 4096, WQE_WRITE, RING_NONE);
  end
  ring_all(0, qpns, 20000);
  wait_progress("one-set streams", 40000, sized(2000000, 600000));
  quiesce();

  // Check that every ACK was taken, so nothing left again
  reg_read_list(0, counters, end_values);
  $display(
      "tb: engine 0 RETX_PACKETS +%0d, TIMEOUTS +%0d, CACHE_DROP_MISS +%0d, link frames sent again %0d, covered PSNs sent again %0d (%0d exempt from Rule RX-1)",
      end_values[0] - start_values[0], end_values[1] - start_values[1], end_values[2] - start_values[2],
      tb_link_count(0, LINK_RETX_FRAMES), tb_link_count(0, WIRE_RESENDS_LATE),
      tb_link_count(0, WIRE_RESENDS_EXEMPT));
  check(tb_link_count(0, WIRE_RESENDS_LATE) == tb_link_count(0, WIRE_RESENDS_EXEMPT), $sformatf(
        "no packet left more than 64 transmit-idle cycles after an ACK covered it (%0d late, %0d exempt)",
        tb_link_count(0, WIRE_RESENDS_LATE), tb_link_count(0, WIRE_RESENDS_EXEMPT)));
  check(tb_link_count(0, LINK_RETX_FRAMES) == 0 && end_values[1] == start_values[1], $sformatf(
        "nothing lost, so nothing sent again and no timeout (frames sent again %0d, TIMEOUTS +%0d)",
        tb_link_count(0, LINK_RETX_FRAMES), end_values[1] - start_values[1]));
  final_checks();
endtask
`TB_REGISTER_TEST(sched_set_stream_acks)
