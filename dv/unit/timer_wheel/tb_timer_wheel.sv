// Timer wheel testbench

module tb_timer_wheel;
  import gdr_pkg::*;

  localparam int ENTRIES = 2 ** TMR_W;
  localparam int SPAN = 256;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  // Tick change to the first expiry of its slot valid: the slot head is
  // read, then the entry, then the expiry FIFO shows it
  localparam int EXPIRY_LATENCY = 3;

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME           ("tb_timer_wheel"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // DUT ports
  logic       [TICK_W-1:0] tick;
  logic                    offer_valid;
  logic       [ TMR_W-1:0] offer_handle;
  logic                    take;
  logic       [ QPN_W-1:0] take_qpn;
  logic       [TICK_W-1:0] take_deadline;
  logic                    insert_valid;
  logic                    insert_ready;
  logic       [ TMR_W-1:0] insert_handle;
  logic       [ QPN_W-1:0] insert_qpn;
  logic       [TICK_W-1:0] insert_deadline;
  logic                    free_valid;
  logic                    free_ready;
  logic       [ TMR_W-1:0] free_handle;
  logic                    op_valid;
  logic                    op_ready;
  gdr_pb_op_t              op;
  logic       [   TMR_W:0] pool_count;
  logic                    init_done;

  gdr_timer_wheel u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_tick_count           (tick),
      .timer_sched_alloc_valid   (offer_valid),
      .timer_sched_alloc_handle  (offer_handle),
      .sched_timer_alloc_valid   (take),
      .sched_timer_alloc_qpn     (take_qpn),
      .sched_timer_alloc_deadline(take_deadline),
      .retx_timer_insert_valid   (insert_valid),
      .retx_timer_insert_ready   (insert_ready),
      .retx_timer_insert_handle  (insert_handle),
      .retx_timer_insert_qpn     (insert_qpn),
      .retx_timer_insert_deadline(insert_deadline),
      .retx_timer_free_valid     (free_valid),
      .retx_timer_free_ready     (free_ready),
      .retx_timer_free_handle    (free_handle),
      .timer_ctx_op_valid        (op_valid),
      .timer_ctx_op_ready        (op_ready),
      .timer_ctx_op              (op),
      .timer_pool_count          (pool_count),
      .timer_init_done           (init_done)
  );

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
      if (failed > 20) $fatal(1, "tb_timer_wheel: too many failures");
    end
  endfunction

  // ---------------------------------------------------------------------
  // Reference model of every entry
  // ---------------------------------------------------------------------

  typedef enum int {
    E_FREE,
    E_QUEUED,
    E_EXPIRED
  } entry_state_e;

  entry_state_e              state          [ENTRIES];
  logic         [ QPN_W-1:0] model_qpn      [ENTRIES];
  logic         [TICK_W-1:0] model_deadline [ENTRIES];
  longint                    expect_min     [ENTRIES];
  longint                    expect_max     [ENTRIES];
  longint                    expect_floor   [ENTRIES];
  int                        rounds_left    [ENTRIES];
  int                        held;
  int                        queued;
  int                        expiries;
  int                        direct_answers;
  bit                        exact;

  // Expected expiry tick for an insert seen at tick now, allowing the
  // wheel one tick either side of now at the moment it links the entry.
  // A wheel that lags the tick count (fast ticks, stalled expiries) steps
  // a deadline more than a span past its own tick, so there only the
  // insertion tick bounds the expiry.
  function automatic void expect_window(int handle, logic [TICK_W-1:0] deadline,
                                        logic [TICK_W-1:0] now);
    longint lo;
    longint hi;
    logic [TICK_W-1:0] ahead;
    ahead = deadline - now;
    if (exact && ahead >= 2 && ahead <= TICK_W'(SPAN - 1))
      expect_floor[handle] = longint'(deadline);
    else expect_floor[handle] = longint'(now);
    lo = 64'h7fff_ffff_ffff_ffff;
    hi = -1;
    for (int skew = -1; skew <= 1; skew++) begin
      logic [TICK_W-1:0] wheel;
      logic [TICK_W-1:0] diff;
      longint at;
      wheel = now + TICK_W'(skew);
      diff  = deadline - wheel;
      if (diff == 0 || diff[TICK_W-1]) at = longint'(wheel) + 1;
      else if (diff <= TICK_W'(SPAN)) at = longint'(wheel) + longint'(diff);
      else at = longint'(wheel) + SPAN;
      if (at < lo) lo = at;
      if (at > hi) hi = at;
    end
    expect_min[handle] = lo;
    expect_max[handle] = hi;
  endfunction

  // ---------------------------------------------------------------------
  // Tick source
  // ---------------------------------------------------------------------

  int tick_period;
  int tick_phase;
  longint tick_changed_at;
  logic ticking;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_phase <= 0;
      tick <= '0;
    end else if (!ticking) begin
      tick_phase <= 0;
    end else if (tick_phase + 1 >= tick_period) begin
      tick_phase <= 0;
      tick <= tick + 1'b1;
      tick_changed_at <= cycle + 1;
    end else begin
      tick_phase <= tick_phase + 1;
    end
  end

  // ---------------------------------------------------------------------
  // Handshakes seen at each rising edge; the model and the drivers run on
  // the falling edge, so nothing the bench drives races the DUT
  // ---------------------------------------------------------------------

  logic                    seen_op;
  gdr_pb_op_t              seen_op_data;
  logic                    seen_take;
  logic       [ TMR_W-1:0] seen_take_handle;
  logic       [ QPN_W-1:0] seen_take_qpn;
  logic       [TICK_W-1:0] seen_take_deadline;
  logic                    seen_free;
  logic       [ TMR_W-1:0] seen_free_handle;
  logic                    seen_insert;
  logic       [TICK_W-1:0] seen_tick;

  always @(posedge clk) begin
    seen_op <= rst_n && op_valid && op_ready;
    seen_op_data <= op;
    seen_take <= rst_n && take;
    seen_take_handle <= offer_handle;
    seen_take_qpn <= take_qpn;
    seen_take_deadline <= take_deadline;
    seen_free <= rst_n && free_valid && free_ready;
    seen_free_handle <= free_handle;
    seen_insert <= rst_n && insert_valid && insert_ready;
    seen_tick <= tick;
  end

  // ---------------------------------------------------------------------
  // Execute model: takes expiries, then frees or re-inserts each one
  // ---------------------------------------------------------------------

  typedef struct {
    bit                is_free;
    bit                consume;
    int                handle;
    logic [QPN_W-1:0]  qpn;
    logic [TICK_W-1:0] deadline;
    longint            due;
  } action_t;

  action_t free_q[$];
  action_t insert_q[$];
  action_t direct;
  logic    direct_shown;
  logic    free_from_queue;
  logic    insert_from_queue;

  int ready_percent;
  int exec_delay_max;
  int deadline_lo;
  int deadline_hi;

  function automatic bit tick_before(logic [TICK_W-1:0] a, logic [TICK_W-1:0] b);
    logic [TICK_W-1:0] d;
    d = b - a;
    return (d != 0) && !d[TICK_W-1];
  endfunction

  // Early expiries of a far deadline go back with the same deadline; due
  // ones start another round or are freed
  function automatic action_t decide(int handle, logic [QPN_W-1:0] qpn);
    action_t action;
    action.handle = handle;
    action.qpn = qpn;
    action.due = cycle;
    action.deadline = model_deadline[handle];
    action.consume = 1'b0;
    action.is_free = 1'b0;
    if (tick_before(tick, model_deadline[handle])) begin
      action.is_free = 1'b0;
    end else if (rounds_left[handle] > 0) begin
      action.consume = 1'b1;
      action.deadline = tick + TICK_W'(deadline_lo +
                                        int'($urandom % (deadline_hi - deadline_lo + 1)));
    end else begin
      action.is_free = 1'b1;
    end
    return action;
  endfunction

  function automatic void model_free(int handle);
    check(state[handle] == E_EXPIRED, $sformatf("free of expired entry %0d", handle));
    state[handle] = E_FREE;
    held--;
  endfunction

  function automatic void model_insert(action_t action);
    int handle;
    handle = action.handle;
    check(state[handle] == E_EXPIRED, $sformatf("re-insert of expired entry %0d", handle));
    if (action.consume) rounds_left[handle]--;
    state[handle] = E_QUEUED;
    model_deadline[handle] = action.deadline;
    expect_window(handle, action.deadline, seen_tick);
    queued++;
  endfunction

  function automatic void queue_action(action_t action);
    if (action.is_free) free_q.push_back(action);
    else insert_q.push_back(action);
  endfunction

  // ---------------------------------------------------------------------
  // Allocation, as the send execute stage does it
  // ---------------------------------------------------------------------

  int alloc_budget;
  int alloc_percent;
  int alloc_lo;
  int alloc_hi;
  int alloc_rounds;
  logic [TICK_W-1:0] last_deadline;

  // ---------------------------------------------------------------------
  // Falling edge: model, checks and drivers
  // ---------------------------------------------------------------------

  always @(negedge clk) begin
    if (!rst_n) begin
      op_ready = 1'b0;
      take = 1'b0;
      free_valid = 1'b0;
      insert_valid = 1'b0;
      direct_shown = 1'b0;
    end else begin
      // Expiry taken
      if (seen_op) begin
        int h;
        action_t action;
        h = int'(seen_op_data.aux[TMR_W-1:0]);
        expiries++;
        check(seen_op_data.kind == PB_TIMER, "expiry kind is PB_TIMER");
        check(state[h] == E_QUEUED, $sformatf("expiry of entry %0d that is queued", h));
        check(seen_op_data.qpn == model_qpn[h], $sformatf("expiry of entry %0d carries its QPN", h
              ));
        check(longint'(seen_tick) >= expect_floor[h], $sformatf(
              "entry %0d not early: tick %0d, deadline %0d", h, seen_tick, expect_floor[h]));
        if (exact) begin
          check(longint'(seen_tick) >= expect_min[h], $sformatf(
                "entry %0d on time: tick %0d, earliest %0d", h, seen_tick, expect_min[h]));
          check(longint'(seen_tick) <= expect_max[h], $sformatf(
                "entry %0d on time: tick %0d, latest %0d", h, seen_tick, expect_max[h]));
        end
        state[h] = E_EXPIRED;
        queued--;
        if (direct_shown) begin
          // Answered in the same cycle; queue it if the port was busy
          if (direct.is_free ? !(seen_free && !free_from_queue) :
                               !(seen_insert && !insert_from_queue)) begin
            action = direct;
            action.due = cycle;
            queue_action(action);
          end
        end else begin
          action = decide(h, seen_op_data.qpn);
          action.due = cycle + 1 + longint'($urandom % (exec_delay_max + 1));
          queue_action(action);
        end
      end

      // Frees and inserts taken
      if (seen_free) begin
        if (free_from_queue) begin
          model_free(free_q[0].handle);
          void'(free_q.pop_front());
        end else begin
          model_free(direct.handle);
          direct_answers++;
        end
      end
      if (seen_insert) begin
        if (insert_from_queue) begin
          model_insert(insert_q[0]);
          void'(insert_q.pop_front());
        end else begin
          model_insert(direct);
          direct_answers++;
        end
      end

      // Entry taken
      if (seen_take) begin
        int h;
        h = int'(seen_take_handle);
        check(state[h] == E_FREE, $sformatf("offered entry %0d is free", h));
        state[h] = E_QUEUED;
        model_qpn[h] = seen_take_qpn;
        model_deadline[h] = seen_take_deadline;
        rounds_left[h] = alloc_rounds;
        expect_window(h, seen_take_deadline, seen_tick);
        last_deadline = seen_take_deadline;
        held++;
        queued++;
        alloc_budget--;
      end

      // Drive the next cycle
      op_ready = ($urandom % 100) < ready_percent;
      direct_shown = 1'b0;
      free_from_queue = 1'b0;
      insert_from_queue = 1'b0;
      free_valid = 1'b0;
      insert_valid = 1'b0;
      if (free_q.size() != 0 && free_q[0].due <= cycle) begin
        free_valid = 1'b1;
        free_handle = TMR_W'(free_q[0].handle);
        free_from_queue = 1'b1;
      end
      if (insert_q.size() != 0 && insert_q[0].due <= cycle) begin
        insert_valid = 1'b1;
        insert_handle = TMR_W'(insert_q[0].handle);
        insert_qpn = insert_q[0].qpn;
        insert_deadline = insert_q[0].deadline;
        insert_from_queue = 1'b1;
      end
      if (op_valid && op_ready && exec_delay_max == 0) begin
        direct = decide(int'(op.aux[TMR_W-1:0]), op.qpn);
        if (direct.is_free && free_q.size() == 0) begin
          direct_shown = 1'b1;
          free_valid   = 1'b1;
          free_handle  = TMR_W'(direct.handle);
        end
        if (!direct.is_free && insert_q.size() == 0) begin
          direct_shown = 1'b1;
          insert_valid = 1'b1;
          insert_handle = TMR_W'(direct.handle);
          insert_qpn = direct.qpn;
          insert_deadline = direct.deadline;
        end
      end
      take = offer_valid && (alloc_budget > 0) && (($urandom % 100) < alloc_percent);
      take_qpn = QPN_W'($urandom);
      take_deadline = tick + TICK_W'(alloc_lo + int'($urandom % (alloc_hi - alloc_lo + 1)));
    end
  end

  // ---------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while ((held != 0 || free_q.size() != 0 || insert_q.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(held == 0, $sformatf("every entry freed (held %0d)", held));
  endtask

  // One traffic setting: tick period, expiry-port ready percentage, longest
  // execute delay (0 answers in the cycle of the expiry), exact tick checks,
  // re-insert rounds per entry, re-insert and first deadline ranges in
  // ticks from now, and the takes to make at a percentage of cycles
  typedef struct {
    int period;
    int ready;
    int delay;
    bit exact;
    int rounds;
    int again_lo;
    int again_hi;
    int first_lo;
    int first_hi;
    int percent;
    int takes;
  } traffic_t;

  task automatic start_traffic(traffic_t t);
    tick_period = t.period;
    ready_percent = t.ready;
    exec_delay_max = t.delay;
    exact = t.exact;
    alloc_rounds = t.rounds;
    deadline_lo = t.again_lo;
    deadline_hi = t.again_hi;
    alloc_lo = t.first_lo;
    alloc_hi = t.first_hi;
    alloc_percent = t.percent;
    alloc_budget = t.takes;
  endtask

  // Let every take happen and every entry come back to the pool
  task automatic finish_traffic(int limit);
    while (alloc_budget != 0) @(posedge clk);
    wait_idle(limit);
    check(pool_count == ENTRIES, "pool count back to its reset value");
  endtask

  // Reset the DUT and the model, so a test starts with the wheel on the
  // tick count
  task automatic restart();
    rst_n   <= 1'b0;
    ticking <= 1'b0;
    @(posedge clk);
    free_q.delete();
    insert_q.delete();
    for (int h = 0; h < ENTRIES; h++) state[h] = E_FREE;
    held = 0;
    queued = 0;
    alloc_budget = 0;
    wait_cycles(3);
    check(pool_count == ENTRIES, "pool count at its reset value in reset");
    check(!offer_valid && !insert_ready && !free_ready && !op_valid, "quiet in reset");
    rst_n   <= 1'b1;
    ticking <= 1'b1;
  endtask

  // One entry, exact latency from the tick change
  task automatic directed_latency();
    longint seen;
    logic [TICK_W-1:0] target;
    $display("tb_timer_wheel: single entry latency");
    start_traffic('{64, 100, 2, 1'b1, 0, 3, 3, 5, 5, 100, 1});
    while (alloc_budget != 0) @(posedge clk);
    @(posedge clk);
    target = last_deadline;
    while (tick != target) @(posedge clk);
    seen = -1;
    while (seen < 0) begin
      @(negedge clk);
      if (op_valid) seen = cycle;
    end
    check(seen - tick_changed_at == longint'(EXPIRY_LATENCY), $sformatf(
          "expiry %0d cycles after the tick change, expected %0d",
          seen - tick_changed_at,
          EXPIRY_LATENCY
          ));
    finish_traffic(2000);
  endtask

  // Many deadlines, in and beyond the span and already passed
  task automatic many_deadlines();
    $display("tb_timer_wheel: many deadlines, exact ticks");
    start_traffic('{48, 100, 3, 1'b1, 1, -3, 300, -4, 700, 30, 400});
    finish_traffic(2_000_000);
  endtask

  // Same-cycle answers: the free or insert arrives in the cycle its expiry
  // is taken, while the walk of that slot goes on
  task automatic same_cycle();
    $display("tb_timer_wheel: same-cycle free and re-insert");
    start_traffic('{100, 100, 0, 1'b1, 2, -2, 20, 2, 6, 100, 60});
    finish_traffic(200_000);
  endtask

  // Fast ticks and a stalled expiry port: the wheel lags and nothing is lost
  task automatic backpressure();
    $display("tb_timer_wheel: backpressure and fast ticks");
    start_traffic('{1, 20, 8, 1'b0, 3, -5, 400, -5, 600, 50, 500});
    while (alloc_budget != 0) @(posedge clk);
    ready_percent = 0;
    wait_cycles(3000);
    ready_percent = 60;
    finish_traffic(1_000_000);
  endtask

  // Every entry taken, then freed and taken again from the free list
  task automatic exhaustion();
    int stalled;
    $display("tb_timer_wheel: pool exhaustion");
    restart();
    start_traffic('{64, 100, 4, 1'b0, 0, 1, 1, 300, 320, 100, ENTRIES + 10});
    while (held != ENTRIES) @(posedge clk);
    wait_cycles(4);
    check(pool_count == 0, "pool count 0 with every entry held");
    check(!offer_valid, "no entry offered from an empty pool");
    check(alloc_budget == 10, "no take from an empty pool");
    stalled = 0;
    while (alloc_budget != 0) begin
      @(posedge clk);
      stalled++;
    end
    $display("tb_timer_wheel: takes resumed after %0d cycles", stalled);
    finish_traffic(2_000_000);
    $display("tb_timer_wheel: takes from the free list");
    start_traffic('{8, 80, 5, 1'b0, 1, -3, 300, 2, 200, 70, 300});
    finish_traffic(1_000_000);
  endtask

  // Reset in mid-traffic, then takes from the first cycle after it
  task automatic reset_mid_traffic();
    $display("tb_timer_wheel: reset in mid-traffic");
    start_traffic('{4, 70, 3, 1'b0, 2, -3, 300, 2, 400, 60, 200});
    wait_cycles(700);
    restart();
    start_traffic('{4, 70, 3, 1'b0, 1, -3, 300, 2, 50, 100, 50});
    finish_traffic(200_000);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    ticking = 1'b0;
    tick_changed_at = 0;
    alloc_budget = 0;
    alloc_percent = 0;
    alloc_lo = 1;
    alloc_hi = 1;
    alloc_rounds = 0;
    held = 0;
    queued = 0;
    expiries = 0;
    direct_answers = 0;
    for (int h = 0; h < ENTRIES; h++) begin
      state[h] = E_FREE;
      rounds_left[h] = 0;
      model_deadline[h] = '0;
      model_qpn[h] = '0;
    end
    start_traffic('{64, 100, 2, 1'b1, 0, 1, 1, 1, 1, 0, 0});
    wait_cycles(5);
    rst_n   = 1'b1;
    ticking = 1'b1;
    while (!init_done) @(posedge clk);
    check(pool_count == ENTRIES, "pool count at its reset value");

    directed_latency();
    many_deadlines();
    same_cycle();
    backpressure();
    exhaustion();
    reset_mid_traffic();

    $display("tb_timer_wheel: %0d expiries taken, %0d answered in the same cycle", expiries,
             direct_answers);
    check(direct_answers > 0, "same-cycle answers exercised");
    $display("tb_timer_wheel: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_timer_wheel: failures");
    $finish;
  end

endmodule
