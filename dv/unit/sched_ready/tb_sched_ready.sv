// Ready set testbench

module tb_sched_ready;

  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_rate_pkg::*;

  // Three busy QPs, one limited QP, and a place in the new-job queue every CREDIT_GAP cycles
  localparam int BUSY = 3;
  localparam int CREDIT_GAP = 50;
  localparam int DONE_DELAY = 6;
  localparam int SETTLE_CYCLES = 400;
  localparam int ROUNDS = 20;

  // The ready set's own limits, and how long to watch for a poke after a flush
  localparam int EVICT_LIMIT = 4096;
  localparam int REPOKE_WATCH = 32 + 4 * CREDIT_GAP;

  // A released slot reaches pipeline B within two places of the new-job queue
  localparam int RELEASE_LIMIT = 2 * CREDIT_GAP + 20;

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME           ("tb_sched_ready"),
      .WATCHDOG_CYCLES(400_000)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // DUT ports
  logic                         wb_valid;
  logic            [SLOT_W-1:0] wb_slot;
  logic            [ QPN_W-1:0] wb_qpn;
  gdr_req_t                     wb_req;
  logic                         head_valid;
  logic            [SLOT_W-1:0] head_slot;
  head_t                        head;
  logic                         done_valid;
  logic            [SLOT_W-1:0] done_slot;
  logic                         release_valid;
  logic                         stop_valid;
  logic            [SLOT_W-1:0] stop_slot;
  logic            [SLOT_W-1:0] release_slot;
  logic                         evict_req_valid;
  logic                         evict_req_ready;
  logic            [SLOT_W-1:0] evict_req_slot;
  logic                         flush_valid;
  logic                         flush_ready;
  sq_ev_t                       flush;
  logic                         pin_valid;
  logic            [SLOT_W-1:0] pin_slot;
  logic                         pin_set;
  logic                         grant_rd_en;
  logic            [SLOT_W-1:0] grant_rd_slot;
  logic                         turn_valid;
  logic                         turn_ready;
  turn_t                        turn;
  gdr_rate_grant_t              turn_grant;

  gdr_sched_ready u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctx_sched_wb_valid       (wb_valid),
      .ctx_sched_wb_slot        (wb_slot),
      .ctx_sched_wb_qpn         (wb_qpn),
      .ctx_sched_wb_req         (wb_req),
      .table_ready_valid        (head_valid),
      .table_ready_slot         (head_slot),
      .table_ready_holds        (1'b1),
      .table_ready_head_valid   (1'b1),
      .table_ready_head         (head),
      .table_ready_done_valid   (done_valid),
      .table_ready_done_slot    (done_slot),
      .table_ready_poke_valid   (1'b0),
      .table_ready_poke_slot    ('0),
      .exec_direct_valid        (1'b0),
      .exec_direct_slot         ('0),
      .exec_direct_turn         ('0),
      .exec_retx_done_valid     (1'b0),
      .exec_retx_done_slot      ('0),
      .exec_stop_valid          (stop_valid),
      .exec_stop_slot           (stop_slot),
      .exec_stop                (1'b1),
      .exec_fence_valid         (1'b0),
      .exec_timer_wait_valid    (1'b0),
      .exec_atomic_wait_valid   (1'b0),
      .exec_rd_wait_valid       (1'b0),
      .exec_fence_slot          ('0),
      .exec_db_valid            (1'b0),
      .exec_db_slot             ('0),
      .timer_sched_alloc_valid  (1'b1),
      .rdreq_sched_alloc_valid  (1'b1),
      .sched_rate_grant_rd_en   (grant_rd_en),
      .sched_rate_grant_rd_slot (grant_rd_slot),
      .rate_sched_grant         ('0),
      .rate_sched_release_valid (release_valid),
      .rate_sched_release_slot  (release_slot),
      .buf_table_avail          ('1),
      .fetch_ready_space        (1'b1),
      .ctx_sched_evict_req_valid(evict_req_valid),
      .ctx_sched_evict_req_ready(evict_req_ready),
      .ctx_sched_evict_req_slot (evict_req_slot),
      .ready_flush_valid        (flush_valid),
      .ready_flush_ready        (flush_ready),
      .ready_flush              (flush),
      .ctx_sched_slot_valid     (1'b0),
      .ctx_sched_slot           ('0),
      .sched_ctx_pin_valid      (pin_valid),
      .sched_ctx_pin_slot       (pin_slot),
      .sched_ctx_pin_set        (pin_set),
      .ready_turn_valid         (turn_valid),
      .ready_turn_ready         (turn_ready),
      .ready_turn               (turn),
      .ready_turn_grant         (turn_grant)
  );

  int passed;
  int failed;
  longint credit_at;
  longint taken_at[SLOTS];
  int taken_count[SLOTS];
  longint done_at[$];
  logic [SLOT_W-1:0] done_queue[$];

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_sched_ready: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic logic [SLOT_W-1:0] slot_of(int qp);
    return SLOT_W'(4 + qp);
  endfunction

  function automatic logic [QPN_W-1:0] qpn_of(int qp);
    return QPN_W'(16'h0601 + qp);
  endfunction

  function automatic logic [SLOT_W-1:0] turn_slot(turn_t t);
    send_aux_t aux;
    aux = send_aux_t'(t.aux);
    return aux.slot;
  endfunction

  // Pipeline B's client 0 with the new-job queue full: one turn taken every CREDIT_GAP cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_at <= 0;
    end else if (turn_valid && turn_ready) begin
      credit_at <= cycle;
    end
  end

  assign turn_ready = turn_valid && (cycle >= credit_at + CREDIT_GAP);

  // Each taken turn executes and ends its packet a few cycles later
  always @(posedge clk) begin
    done_valid <= 1'b0;
    if (rst_n && turn_valid && turn_ready) begin
      taken_at[turn_slot(turn)] = cycle;
      taken_count[turn_slot(turn)]++;
      done_queue.push_back(turn_slot(turn));
      done_at.push_back(cycle + DONE_DELAY);
    end
    if (done_at.size() != 0 && cycle >= done_at[0]) begin
      done_valid <= 1'b1;
      done_slot  <= done_queue.pop_front();
      void'(done_at.pop_front());
    end
  end

  // The cache takes every pin and flush at once
  assign flush_ready = 1'b1;

  // Write a REQ that wants a turn, limited or not
  task automatic write_back(int qp, bit limited);
    gdr_req_t req;
    req = '0;
    req.sq_producer = 16'd1;
    req.rate = limited ? 32'd192 : 32'd0;
    wb_valid <= 1'b1;
    wb_slot  <= slot_of(qp);
    wb_qpn   <= qpn_of(qp);
    wb_req   <= req;
    @(posedge clk);
    wb_valid <= 1'b0;
  endtask

  // Land a head WQE for a slot
  task automatic land_head(int qp);
    head_valid <= 1'b1;
    head_slot  <= slot_of(qp);
    head       <= '{entry: ENTRY_W'(qp), index: 8'd0, opcode: '0, len: MLEN_W'(1024)};
    @(posedge clk);
    head_valid <= 1'b0;
  endtask

  task automatic release_slot_of(int qp);
    release_valid <= 1'b1;
    release_slot  <= slot_of(qp);
    @(posedge clk);
    release_valid <= 1'b0;
  endtask

  // A limited QP released while three busy QPs keep the turns waiting for the new-job queue
  task automatic test_release_first();
    int limited;
    int worst;
    limited = BUSY;
    $display("tb_sched_ready: limited QP released beside %0d busy QPs, a place every %0d cycles",
             BUSY, CREDIT_GAP);
    for (int qp = 0; qp <= BUSY; qp++) begin
      land_head(qp);
      write_back(qp, qp == limited);
    end
    repeat (SETTLE_CYCLES) @(posedge clk);
    check(taken_count[slot_of(limited)] == 0, "no turn for the limited QP before its release");
    for (int qp = 0; qp < BUSY; qp++) begin
      check(taken_count[slot_of(qp)] > 0, $sformatf("busy QP %0d takes turns", qp));
    end

    worst = 0;
    // The limiter releases a slot after its packet has ended, since its ten stages follow the
    // write-back of the execute stage
    for (int round = 0; round < ROUNDS; round++) begin
      longint released;
      int count;
      int waited;
      repeat ($urandom_range(DONE_DELAY + 2, CREDIT_GAP)) @(posedge clk);
      count = taken_count[slot_of(limited)];
      released = cycle;
      release_slot_of(limited);
      while (taken_count[slot_of(
          limited
      )] == count && cycle < released + 20 * CREDIT_GAP) begin
        @(posedge clk);
      end
      waited = int'(taken_at[slot_of(limited)] - released);
      if (waited > worst) worst = waited;
      check(taken_count[slot_of(limited)] == count + 1 && waited <= RELEASE_LIMIT, $sformatf(
            "round %0d: limited QP's turn taken %0d cycles after its release, at most %0d",
            round,
            waited,
            RELEASE_LIMIT
            ));

      // Hold the slot out again, as the limiter does after the packet's write-back
      write_back(limited, 1'b1);
      land_head(limited);
    end
    $display("tb_sched_ready: limited QP's turn at most %0d cycles after its release", worst);
  endtask

  // Name a slot on the cache's eviction request until the ready set takes it
  task automatic request_eviction(int qp);
    evict_req_valid <= 1'b1;
    evict_req_slot  <= slot_of(qp);
    do @(posedge clk); while (!evict_req_ready);
    evict_req_valid <= 1'b0;
  endtask

  // A slot the cache waits for sends its one packet ahead of the busy QPs
  task automatic test_evict_first();
    int victim;
    int count;
    int waited;
    longint landed;
    victim = BUSY + 1;
    $display("tb_sched_ready: eviction of a slot whose WQE lands while the busy QPs wait");
    write_back(victim, 1'b0);
    request_eviction(victim);
    repeat (CREDIT_GAP) @(posedge clk);
    count  = taken_count[slot_of(victim)];
    landed = cycle;
    land_head(victim);
    while (!(flush_valid && flush_ready) && cycle < landed + 40 * CREDIT_GAP) @(posedge clk);
    waited = int'(taken_at[slot_of(victim)] - landed);
    check(flush_valid && taken_count[slot_of(victim)] == count + 1, $sformatf(
          "victim sends one packet before its flush (%0d)", taken_count[slot_of(victim)] - count));
    check(waited <= RELEASE_LIMIT, $sformatf(
          "victim's turn taken %0d cycles after its WQE landed, at most %0d", waited, RELEASE_LIMIT
          ));
  endtask

  // Report an operation that finds the QP out of READY
  task automatic report_stopped(int qp);
    stop_valid <= 1'b1;
    stop_slot  <= slot_of(qp);
    @(posedge clk);
    stop_valid <= 1'b0;
  endtask

  // A QP moved to RESET keeps a REQ that wants a turn. Its eviction must not wait for a packet
  // that never comes, and nothing of the QP may follow the flush, since a DESTROY may be
  // removing its line.
  task automatic test_evict_stopped(int stopped_qp, bit stop_while_waiting);
    longint asked;
    longint flushed;
    longint seen_at;
    if (stop_while_waiting) begin
      $display("tb_sched_ready: eviction of a QP that stops while its slot waits for a packet");
    end else begin
      $display("tb_sched_ready: eviction of a stopped QP whose REQ still wants a turn");
    end
    write_back(stopped_qp, 1'b0);
    if (!stop_while_waiting) report_stopped(stopped_qp);
    repeat (CREDIT_GAP) @(posedge clk);

    request_eviction(stopped_qp);
    if (stop_while_waiting) begin
      repeat (CREDIT_GAP) @(posedge clk);
      check(!flush_valid, "live QP without a packet in flight keeps its slot");
      report_stopped(stopped_qp);
    end
    asked = cycle;
    while (!(flush_valid && flush_ready) && cycle < asked + 2 * EVICT_LIMIT) @(posedge clk);
    flushed = cycle;
    check(flush_valid && flushed - asked <= 20, $sformatf(
          "stopped QP flushed %0d cycles after its eviction request or stop, at most 20",
          flushed - asked));
    check(flush.qpn == qpn_of(stopped_qp), "flush names the stopped QP");
    @(posedge clk);

    seen_at = 0;
    while (cycle < flushed + REPOKE_WATCH) begin
      if (u_dut.turn_push && u_dut.turn_q_in.turn.qpn == qpn_of(stopped_qp) && seen_at == 0) begin
        seen_at = cycle;
      end
      @(posedge clk);
    end
    check(seen_at == 0, $sformatf(
          "no turn or poke for the stopped QP after its flush (one queued at cycle %0d)", seen_at));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    wb_valid = 1'b0;
    wb_slot = '0;
    wb_qpn = '0;
    wb_req = '0;
    head_valid = 1'b0;
    head_slot = '0;
    head = '0;
    done_slot = '0;
    release_valid = 1'b0;
    release_slot = '0;
    stop_valid = 1'b0;
    stop_slot = '0;
    evict_req_valid = 1'b0;
    evict_req_slot = '0;
    foreach (taken_count[s]) taken_count[s] = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);

    test_release_first();
    test_evict_first();
    test_evict_stopped(BUSY + 2, 1'b0);
    test_evict_stopped(BUSY + 3, 1'b1);

    $display("tb_sched_ready: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sched_ready: failed");
    $finish;
  end

endmodule
