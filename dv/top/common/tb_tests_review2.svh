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
