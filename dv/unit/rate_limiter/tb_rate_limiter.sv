// Rate limiter testbench

module tb_rate_limiter;
  import gdr_pkg::*;
  import gdr_rate_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int SETTLE_CYCLES = LIMIT_STAGES + 12;
  localparam int TICK_CYCLES = 160;
  localparam longint TOKENS_MAX = 64'h7FFF_FFFF;

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME           ("tb_rate_limiter"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // DUT ports
  logic            [TICK_W-1:0] tick;
  logic            [       7:0] rl_cut;
  logic            [      31:0] rl_step;
  logic            [       4:0] rl_period;
  logic            [      31:0] rl_max_rate;
  logic            [      31:0] rl_burst;
  logic                         wb_valid;
  logic            [SLOT_W-1:0] wb_slot;
  logic            [ QPN_W-1:0] wb_qpn;
  gdr_req_t                     wb_req;
  logic                         grant_rd_en;
  logic            [SLOT_W-1:0] grant_rd_slot;
  gdr_rate_grant_t              grant;
  logic                         release_valid;
  logic            [SLOT_W-1:0] release_slot;

  gdr_rate_limiter u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_tick_count         (tick),
      .regs_rl_cut             (rl_cut),
      .regs_rl_step            (rl_step),
      .regs_rl_period          (rl_period),
      .regs_rl_max_rate        (rl_max_rate),
      .regs_rl_burst           (rl_burst),
      .ctx_rate_wb_valid       (wb_valid),
      .ctx_rate_wb_slot        (wb_slot),
      .ctx_rate_wb_qpn         (wb_qpn),
      .ctx_rate_wb_req         (wb_req),
      .sched_rate_grant_rd_en  (grant_rd_en),
      .sched_rate_grant_rd_slot(grant_rd_slot),
      .rate_sched_grant        (grant),
      .rate_sched_release_valid(release_valid),
      .rate_sched_release_slot (release_slot)
  );

  // Expected bucket after a computation, from the rules of the specification
  typedef struct {
    bit     open;
    bit     recovered;
    longint level;
    longint rate;
    longint rate_time;
    longint refill_rate;
  } expect_t;

  int     passed;
  int     failed;
  longint releases[int];
  longint release_tick[int];

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_rate_limiter: FAIL %s", what);
    end
  endfunction

  // Bucket of a limited QP brought to tick now
  function automatic expect_t model(gdr_req_t req, longint now);
    expect_t e;
    longint  base;
    longint  level0;
    longint  burst;
    longint  elapsed;
    longint  since;
    longint  periods;
    longint  grown;
    burst = (rl_burst > TOKENS_MAX) ? TOKENS_MAX : longint'(rl_burst);
    base = (req.rate == 0) ? longint'(rl_max_rate) : longint'(req.rate);
    level0 = (req.rate == 0) ? burst : longint'($signed(req.tokens)) - longint'(req.charge);
    elapsed = (now - longint'(req.refill_time)) & 64'hFFFF_FFFF;
    since = (now - longint'(req.rate_time)) & 64'hFFFF_FFFF;
    e.recovered = 1'b0;
    if (req.rate_cut) begin
      e.rate = (base * longint'(rl_cut)) / 256;
      if (e.rate < 1) e.rate = 1;
      e.rate_time = req.rate_time;
      e.refill_rate = e.rate;
    end else begin
      periods = since >> rl_period;
      grown = base + periods * longint'(rl_step);
      e.rate_time = (longint'(req.rate_time) + (periods << rl_period)) & 64'hFFFF_FFFF;
      e.refill_rate = base;
      if (grown >= longint'(rl_max_rate)) begin
        e.recovered = 1'b1;
        e.rate = 0;
      end else begin
        e.rate = grown;
      end
    end
    e.level = level0 + elapsed * e.refill_rate;
    if (e.level > burst) e.level = burst;
    e.open = e.recovered || (e.level > 0);
    return e;
  endfunction

  // Releases seen, with their tick
  always @(posedge clk) begin
    if (rst_n && release_valid) begin
      releases[int'(release_slot)] = releases[int'(release_slot)] + 1;
      release_tick[int'(release_slot)] = longint'(tick);
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic advance_tick();
    @(negedge clk);
    tick = tick + 1'b1;
    idle(TICK_CYCLES);
  endtask

  // Drive on the falling edge, away from the edge the DUT samples
  task automatic write_back(int slot, int qpn, gdr_req_t req);
    @(negedge clk);
    wb_valid = 1'b1;
    wb_slot = SLOT_W'(slot);
    wb_qpn = QPN_W'(qpn);
    wb_req = req;
    @(negedge clk);
    wb_valid = 1'b0;
  endtask

  task automatic read_grant(int slot, output gdr_rate_grant_t value);
    @(negedge clk);
    grant_rd_en = 1'b1;
    grant_rd_slot = SLOT_W'(slot);
    @(negedge clk);
    grant_rd_en = 1'b0;
    value = grant;
  endtask

  function automatic gdr_req_t random_req(bit allow_unlimited);
    gdr_req_t req;
    req = '0;
    unique case ($urandom_range(3))
      0: req.rate = allow_unlimited ? 0 : 1;
      1: req.rate = $urandom_range(64, 1);
      2: req.rate = $urandom_range(30000, 100);
      default: req.rate = $urandom;
    endcase
    req.rate_cut = (req.rate == 0) ? 1'b1 : 1'($urandom_range(1));
    req.tokens = 32'($signed($urandom_range(40000)) - 20000);
    req.charge = 16'($urandom_range(4096));
    req.refill_time = tick - 32'($urandom_range(300));
    req.rate_time = tick - 32'($urandom_range(3000));
    req.rate_seq = 8'($urandom);
    return req;
  endfunction

  // Random buckets, one at a time: grant fields and the release
  task automatic test_grants(int count);
    gdr_rate_grant_t got;
    expect_t         e;
    gdr_req_t        req;
    int              slot;
    int              qpn;
    longint          earlier;
    longint          released;
    $display("tb_rate_limiter: %0d random buckets", count);
    for (int n = 0; n < count; n++) begin
      if ((n % 50) == 0) begin
        @(negedge clk);
        rl_cut = 8'($urandom_range(255));
        rl_step = (n % 100 == 0) ? 0 : $urandom_range(2000);
        rl_period = 5'($urandom_range(10));
        rl_max_rate = $urandom_range(40000, 100);
        rl_burst = $urandom_range(50000);
        tick = $urandom;
      end
      req = random_req(1'b1);
      slot = $urandom_range(SLOTS - 1);
      qpn = $urandom_range(65535);
      earlier = releases.exists(slot) ? releases[slot] : 0;
      e = model(req, longint'(tick));
      write_back(slot, qpn, req);
      idle(SETTLE_CYCLES);
      read_grant(slot, got);
      check(got.valid && (got.qpn == QPN_W'(qpn)) && (got.seq == req.rate_seq) &&
            (got.stamp == tick), $sformatf("grant identity of slot %0d", slot));
      check(got.open == e.open, $sformatf("open %0d, expected %0d (rate %0d cut %0d)", got.open,
                                          e.open, req.rate, req.rate_cut));
      check(longint'(got.rate) == e.rate, $sformatf(
            "rate %0d, expected %0d (rate %0d cut %0d factor %0d)", got.rate, e.rate, req.rate,
            req.rate_cut, rl_cut));
      check(longint'(got.rate_time) == e.rate_time, $sformatf(
            "rate time %0d, expected %0d", got.rate_time, e.rate_time));
      check(longint'($signed(got.tokens)) == e.level, $sformatf(
            "level %0d, expected %0d", $signed(got.tokens), e.level));
      // A slot still on the wheel from an earlier bucket may be released once more when
      // its deadline comes
      released = (releases.exists(slot) ? releases[slot] : 0) - earlier;
      check(e.open ? (released >= 1) : (released == 0), $sformatf(
            "%0d releases of slot %0d, open %0d at cycle %0d", released, slot, e.open, cycle));
    end
  endtask

  // Closed buckets on several slots at once, each released at the first tick its level is
  // above 0
  task automatic test_pacing(int rounds, int width);
    gdr_req_t req      [int];
    longint   due      [int];
    longint   start;
    int       slot;
    $display("tb_rate_limiter: pacing, %0d rounds of %0d slots", rounds, width);
    @(negedge clk);
    rl_step = 0;
    rl_period = 5'd4;
    rl_max_rate = 32'hFFFF_FFF0;
    rl_burst = 20000;
    for (int r = 0; r < rounds; r++) begin
      req.delete();
      due.delete();
      start = longint'(tick);
      for (int i = 0; i < width; i++) begin
        do slot = $urandom_range(SLOTS - 1); while (req.exists(slot));
        req[slot] = '0;
        req[slot].rate = (i % 3 == 0) ? $urandom_range(8, 1) : $urandom_range(3000, 9);
        req[slot].tokens = 32'(-$signed($urandom_range(
            (req[slot].rate * 50 > 9000) ? 9000 : req[slot].rate * 50)));
        req[slot].charge = 16'($urandom_range(req[slot].rate * 8));
        req[slot].refill_time = tick;
        req[slot].rate_time = tick;
        req[slot].rate_seq = 8'(r);
        // First tick with a level above 0
        due[slot] = start;
        while (model(req[slot], due[slot]).level <= 0) due[slot]++;
        release_tick.delete(slot);
        write_back(slot, slot, req[slot]);
      end
      while (longint'(tick) < start + 80) advance_tick();
      foreach (req[s]) begin
        check(release_tick.exists(s) && (release_tick[s] == due[s]), $sformatf(
              "slot %0d released %0d ticks on, due %0d ticks on (rate %0d)", s,
              release_tick.exists(s) ? release_tick[s] - start : -1, due[s] - start, req[s].rate));
      end
    end
  endtask

  // A limited QP sends a new packet on a fresh grant, then resends the holes of a recovery
  // round. Each resend adds one MTU at its confirm, and the slot is released at the first
  // tick at which the level left by every charge is above 0.
  task automatic test_holes(int rounds);
    localparam int SLOT = 300;
    localparam int QPN = 16'h0300;
    localparam int MTU = 1024;
    gdr_rate_grant_t got;
    gdr_req_t        req;
    expect_t         e;
    longint          start;
    longint          due;
    longint          earlier;
    int              holes;
    $display("tb_rate_limiter: resent holes charged beside new packets, %0d rounds", rounds);
    @(negedge clk);
    rl_step = 0;
    rl_period = 5'd4;
    rl_max_rate = 32'hFFFF_FFF0;
    rl_burst = 20000;
    for (int r = 0; r < rounds; r++) begin
      holes = 1 + (r % 8);
      start = longint'(tick);
      req = '0;
      req.rate = $urandom_range(400, 60);
      req.tokens = 32'($urandom_range(3000, 1));
      req.refill_time = tick;
      req.rate_time = tick;
      req.rate_seq = 8'(r);
      write_back(SLOT, QPN, req);
      idle(SETTLE_CYCLES);
      read_grant(SLOT, got);
      check(got.open, $sformatf("round %0d: slot open before its packets", r));

      // Send one new packet on the grant, then resend each hole
      req = gdr_rate_charge(req, got, gdr_rate_fresh(req, got, QPN), PLEN_W'(4096));
      write_back(SLOT, QPN, req);
      for (int h = 0; h < holes; h++) begin
        req = gdr_rate_charge(req, '0, 1'b0, PLEN_W'(MTU));
        write_back(SLOT, QPN, req);
      end
      check(longint'(req.charge) == 4096 + longint'(holes) * MTU, $sformatf(
            "round %0d: charge %0d after a packet and %0d resends", r, req.charge, holes));

      // Compare the level and find the tick the slot is due
      idle(SETTLE_CYCLES);
      read_grant(SLOT, got);
      e = model(req, longint'(tick));
      check(longint'($signed(got.tokens)) == e.level, $sformatf(
            "round %0d: level %0d, expected %0d with %0d resends", r, $signed(got.tokens),
            e.level, holes));
      due = start;
      while (model(req, due).level <= 0) due++;
      earlier = releases.exists(SLOT) ? releases[SLOT] : 0;
      release_tick.delete(SLOT);
      while (longint'(tick) < due + 2) advance_tick();
      check(release_tick.exists(SLOT) && (release_tick[SLOT] == due), $sformatf(
            "round %0d: released %0d ticks on, due %0d ticks on (%0d resends, rate %0d)", r,
            release_tick.exists(SLOT) ? release_tick[SLOT] - start : -1, due - start, holes,
            req.rate));
      check(releases[SLOT] == earlier + 1, $sformatf(
            "round %0d: %0d releases after the charges", r, releases[SLOT] - earlier));
    end
  endtask

  // A later write-back of a slot decides, so only one release follows a burst of them
  task automatic test_younger();
    gdr_req_t req;
    longint   earlier;
    $display("tb_rate_limiter: back-to-back write-backs of one slot");
    @(negedge clk);
    rl_burst = 20000;
    req = '0;
    req.rate = 100;
    req.tokens = 500;
    req.refill_time = tick;
    req.rate_time = tick;
    earlier = releases.exists(7) ? releases[7] : 0;
    for (int i = 0; i < 4; i++) write_back(7, 7, req);
    idle(SETTLE_CYCLES);
    check(releases[7] == earlier + 1, $sformatf("%0d releases for 4 write-backs",
                                               releases[7] - earlier));
  endtask

  // Reset while slots wait on the wheel, then a first write-back right after reset
  task automatic test_reset();
    gdr_req_t req;
    $display("tb_rate_limiter: reset with slots on the wheel");
    req = '0;
    req.rate = 10;
    req.tokens = 32'(-200);
    req.refill_time = tick;
    req.rate_time = tick;
    for (int s = 100; s < 110; s++) write_back(s, s, req);
    advance_tick();
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    releases.delete();
    req.tokens = 32'd50;
    write_back(200, 200, req);
    repeat (40) advance_tick();
    check(releases.num() == 1 && releases.exists(200), $sformatf(
          "%0d slots released after reset", releases.num()));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    tick = '0;
    rl_cut = 8'd128;
    rl_step = 32'd512;
    rl_period = 5'd6;
    rl_max_rate = 32'd25000;
    rl_burst = 32'd16384;
    wb_valid = 1'b0;
    wb_slot = '0;
    wb_qpn = '0;
    wb_req = '0;
    grant_rd_en = 1'b0;
    grant_rd_slot = '0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    test_grants(3000);

    // Start the wheel again at tick 0, since the bucket test jumps the tick at random
    @(negedge clk);
    rst_n = 1'b0;
    tick = '0;
    idle(2);
    @(negedge clk);
    rst_n = 1'b1;
    releases.delete();
    release_tick.delete();
    test_pacing(12, 24);
    test_holes(16);
    test_younger();
    test_reset();

    $display("tb_rate_limiter: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
