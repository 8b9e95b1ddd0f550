// ACK generator testbench

module tb_ack_gen;
  import gdr_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int REQUESTS = 1500;
  localparam int TIMER_DEPTH = 64;
  localparam int TICK_CYCLES = 4;
  localparam logic [TICK_W-1:0] TICK_START = 32'hFFFF_FC00;
  localparam logic [7:0] SYN_SEQ_NAK = 8'h60;
  localparam logic [7:0] SYN_RNR_NAK = 8'h21;

  typedef struct {
    logic [QPN_W-1:0]  qpn;
    logic [TICK_W-1:0] tick;
  } arm_t;

  typedef struct {
    int ack_time;
    int request_percent;
    int desc_percent;
    int flush_percent;
  } phase_t;

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME           ("tb_ack_gen"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // DUT ports
  logic                      req_valid;
  logic                      req_ready;
  gdr_ack_req_t              req;
  logic                      arm_credit;
  logic                      desc_valid;
  logic                      desc_ready;
  gdr_tx_desc_t              desc;
  logic                      flush_valid;
  logic                      flush_ready;
  gdr_pa_op_t                flush;
  logic         [TICK_W-1:0] ack_time;
  logic         [TICK_W-1:0] tick;
  logic                      ack_sent;
  logic                      nak_sent;
  logic                      cnp_sent;

  gdr_ack_gen #(
      .TIMER_DEPTH(TIMER_DEPTH)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rspseq_ackgen_req_valid (req_valid),
      .rspseq_ackgen_req_ready (req_ready),
      .rspseq_ackgen_req       (req),
      .ackgen_rspseq_arm_credit(arm_credit),
      .ackgen_framer_desc_valid(desc_valid),
      .ackgen_framer_desc_ready(desc_ready),
      .ackgen_framer_desc      (desc),
      .ackgen_ctx_flush_valid  (flush_valid),
      .ackgen_ctx_flush_ready  (flush_ready),
      .ackgen_ctx_flush        (flush),
      .regs_ack_time           (ack_time),
      .regs_tick_count         (tick),
      .ackgen_regs_ack_sent    (ack_sent),
      .ackgen_regs_nak_sent    (nak_sent),
      .ackgen_regs_cnp_sent    (cnp_sent)
  );

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_ack_gen: FAIL at cycle %0d: %s", cycle, what);
      if (failed > 20) $fatal(1, "tb_ack_gen: too many failures");
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Pace of each phase
  phase_t phases[4] = '{'{0, 70, 0, 0}, '{5, 50, 50, 50}, '{20, 90, 20, 5}, '{2, 80, 10, 80}};
  phase_t pace;

  // ---------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------

  gdr_ack_req_t plan[$];
  gdr_ack_req_t desc_expect[$];
  arm_t arm_expect[$];
  int credits = TIMER_DEPTH;
  int acks_expected = 0;
  int naks_expected = 0;
  int cnps_expected = 0;
  int acks_seen = 0;
  int naks_seen = 0;
  int cnps_seen = 0;
  int descs_seen = 0;
  int flushes_seen = 0;
  int credit_low = TIMER_DEPTH;

  // Plan a mix of immediate ACKs, NAKs and CNPs and of coalescing arms
  function automatic gdr_ack_req_t random_request();
    logic [511:0] noise;
    gdr_ack_req_t r;
    int kind;
    noise = {16{$urandom}};
    r = noise[$bits(gdr_ack_req_t)-1:0];
    kind = $urandom_range(0, 99);
    r.now = kind < 55;
    r.opcode = (kind < 10) ? OP_CNP : OP_ACK;
    r.syndrome = (kind < 35) ? SYN_ACK : (kind < 45) ? SYN_SEQ_NAK : (kind < 55) ? SYN_RNR_NAK :
        SYN_ACK;
    if (!r.now) r.opcode = OP_ACK;
    return r;
  endfunction

  // Offer the next request, arms only while a timer credit is held
  always @(posedge clk) begin
    if (rst_n) begin
      if (arm_credit) credits++;
      check(credits <= TIMER_DEPTH, $sformatf("%0d timer credits returned", credits));

      if (req_valid && req_ready) begin
        if (req.now) begin
          desc_expect.push_back(req);
          if (req.opcode == OP_CNP) cnps_expected++;
          else if (req.syndrome == SYN_ACK) acks_expected++;
          else naks_expected++;
        end else begin
          arm_t a;
          a.qpn  = req.qpn;
          a.tick = tick;
          arm_expect.push_back(a);
        end
        void'(plan.pop_front());
      end

      if (!req_valid || req_ready) begin
        req_valid <= 1'b0;
        if (plan.size() != 0 && chance(pace.request_percent) && (plan[0].now || credits > 0)) begin
          req_valid <= 1'b1;
          req <= plan[0];
          if (!plan[0].now) credits--;
          if (credits < credit_low) credit_low = credits;
        end
      end
    end
  end

  // Check descriptors in request order
  always @(posedge clk) begin
    if (rst_n && desc_valid && desc_ready) begin
      if (desc_expect.size() == 0) begin
        check(0, "descriptor with none expected");
      end else begin
        gdr_ack_req_t want;
        want = desc_expect.pop_front();
        check(
            desc.tx_class == TXC_ACK && desc.qpn == want.qpn && desc.opcode == want.opcode &&
                  desc.psn == want.cum_psn && desc.peer == want.peer && desc.pay_len == '0,
            $sformatf(
            "descriptor %0d: QP 0x%0h opcode 0x%0h PSN 0x%0h, expected QP 0x%0h opcode 0x%0h PSN 0x%0h",
            descs_seen,
            desc.qpn,
            desc.opcode,
            desc.psn,
            want.qpn,
            want.opcode,
            want.cum_psn
            ));
        if (want.opcode == OP_ACK) begin
          check(
              desc.ext.ack.syndrome == want.syndrome && desc.ext.ack.cum_psn == want.cum_psn &&
                    desc.ext.ack.sack_count == want.sack_count &&
                    desc.ext.ack.nak_psn == want.nak_psn && desc.ext.ack.sack == want.sack,
              $sformatf("descriptor %0d: ACK extension", descs_seen));
        end
        descs_seen++;
      end
    end
  end

  // Check flushes: arming order, QP, tick, and never before the coalescing time
  always @(posedge clk) begin
    if (rst_n && flush_valid) begin
      if (arm_expect.size() == 0) begin
        check(0, "flush with no arm expected");
      end else begin
        arm_t want;
        logic [TICK_W-1:0] age;
        int due;
        want = arm_expect[0];
        due  = (pace.ack_time == 0) ? 1 : pace.ack_time;
        age  = tick - want.tick;
        check(flush.kind == PA_ACK_FLUSH && flush.qpn == want.qpn && flush.aux == AUX_W'(want.tick),
              $sformatf(
              "flush %0d: kind %0d QP 0x%0h tick 0x%0h, expected QP 0x%0h tick 0x%0h",
              flushes_seen,
              flush.kind,
              flush.qpn,
              flush.aux,
              want.qpn,
              want.tick
              ));
        check(age >= TICK_W'(due), $sformatf(
              "flush %0d of QP 0x%0h after %0d ticks, coalescing time %0d",
              flushes_seen,
              want.qpn,
              age,
              due
              ));
        if (flush_ready) begin
          void'(arm_expect.pop_front());
          flushes_seen++;
        end
      end
    end
  end

  // Count the counter pulses
  always @(posedge clk) begin
    if (rst_n) begin
      if (ack_sent) acks_seen++;
      if (nak_sent) naks_seen++;
      if (cnp_sent) cnps_seen++;
      check(int'(ack_sent) + int'(nak_sent) + int'(cnp_sent) <= 1, "two counter pulses at once");
    end
  end

  // Advance time and the backpressure
  always @(posedge clk) begin
    if (rst_n) begin
      if (cycle % TICK_CYCLES == 0) tick <= tick + 1'b1;
      desc_ready  <= !chance(pace.desc_percent);
      flush_ready <= !chance(pace.flush_percent);
    end
  end

  initial begin
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    desc_ready = 1'b0;
    flush_ready = 1'b0;
    tick = TICK_START;
    pace = phases[0];
    ack_time = TICK_W'(pace.ack_time);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_ack_gen: reset released");

    // Run each phase to the end of its flushes before the coalescing time changes
    foreach (phases[p]) begin
      pace = phases[p];
      ack_time = TICK_W'(pace.ack_time);
      for (int i = 0; i < REQUESTS; i++) plan.push_back(random_request());
      while ((plan.size() != 0 || req_valid || desc_expect.size() != 0 ||
              arm_expect.size() != 0) && cycle < WATCHDOG_CYCLES - 1000) begin
        @(posedge clk);
      end
      repeat (4) @(posedge clk);
      $display("tb_ack_gen: phase %0d done at cycle %0d, tick 0x%0h, %0d descriptors, %0d flushes",
               p, cycle, tick, descs_seen, flushes_seen);
    end

    check(desc_expect.size() == 0, $sformatf("%0d descriptors missing", desc_expect.size()));
    check(arm_expect.size() == 0, $sformatf("%0d flushes missing", arm_expect.size()));
    check(credits == TIMER_DEPTH, $sformatf("%0d of %0d timer credits back", credits, TIMER_DEPTH));
    check(credit_low == 0, $sformatf("timer queue never full (lowest credit %0d)", credit_low));
    check(acks_seen == acks_expected && naks_seen == naks_expected && cnps_seen == cnps_expected,
          $sformatf(
          "counter pulses ACK %0d NAK %0d CNP %0d, expected %0d %0d %0d",
          acks_seen,
          naks_seen,
          cnps_seen,
          acks_expected,
          naks_expected,
          cnps_expected
          ));
    $display("tb_ack_gen: %0d descriptors, %0d flushes, tick 0x%0h", descs_seen, flushes_seen,
             tick);
    $display("tb_ack_gen: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ack_gen: %0d checks failed", failed);
    $finish;
  end

endmodule
