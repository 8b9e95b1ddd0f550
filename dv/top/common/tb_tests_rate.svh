// Rate limiting tests of the two-engine testbench

localparam logic [15:0] REG_CNP_INTERVAL = 16'h0058;
localparam logic [15:0] REG_RL_CUT = 16'h0060;
localparam logic [15:0] REG_RL_STEP = 16'h0064;
localparam logic [15:0] REG_RL_PERIOD = 16'h0068;
localparam logic [15:0] REG_RL_MAX_RATE = 16'h006C;
localparam logic [15:0] REG_RL_BURST = 16'h0070;
localparam logic [15:0] REG_CNP_TX = 16'h01A0;
localparam logic [15:0] REG_CNP_RX = 16'h01AC;
localparam int REQ_RATE_OFFSET = 176;
localparam int RATE_MTU = 1024;

typedef struct {
  int cut;
  int step;
  int period;
  int max_rate;
  int burst;
} rate_params_t;

// Expected rate of a QP cut once from unlimited, k recovery periods after its CNP; 0 is
// unlimited
function automatic longint rate_after(input rate_params_t p, input int k);
  longint rate = (longint'(p.max_rate) * p.cut) / 256;
  if (rate < 1) rate = 1;
  rate += longint'(k) * p.step;
  return (rate >= p.max_rate) ? 0 : rate;
endfunction

localparam string RATE_REGISTER_NAMES[5] = '{
    "RL_CUT",
    "RL_STEP",
    "RL_PERIOD",
    "RL_MAX_RATE",
    "RL_BURST"
};

// Limiter registers in the order of rate_params_t
function automatic void rate_addresses(output logic [15:0] addresses[$]);
  addresses = {REG_RL_CUT, REG_RL_STEP, REG_RL_PERIOD, REG_RL_MAX_RATE, REG_RL_BURST};
endfunction

// Read the limiter registers into a parameter set
task automatic rate_read(input int e, output rate_params_t p);
  logic [15:0] addresses[$];
  logic [31:0] values[$];
  rate_addresses(addresses);
  reg_read_list(e, addresses, values);
  p = '{cut: int'(values[0]), step: int'(values[1]), period: int'(values[2]),
        max_rate: int'(values[3]), burst: int'(values[4])};
endtask

// Write the limiter registers and read each one back
task automatic rate_registers(input int e, input rate_params_t p);
  logic [15:0] addresses[$];
  logic [31:0] written[$] = {
    32'(p.cut), 32'(p.step), 32'(p.period), 32'(p.max_rate), 32'(p.burst)
  };
  logic [31:0] values[$];
  rate_addresses(addresses);
  reg_write_list(e, addresses, written);
  reg_read_list(e, addresses, values);
  foreach (values[i]) begin
    check(values[i] == written[i], $sformatf("engine %0d %s reads %0d", e, RATE_REGISTER_NAMES[i],
                                             values[i]));
  end
endtask

// Mark CE on the next request to one peer QP alone, wait until the requester counts the CNP it
// draws, and return the cycle it was counted. One marked frame draws exactly one CNP, whatever
// the CNP interval.
task automatic cut_once(input int peer_qpn, output longint cnp_cycle);
  localparam int CNP_LIMIT = 200000;
  logic [31:0] counted;
  logic [31:0] sent_before;
  logic [31:0] sent;
  logic [31:0] value;
  longint marked = tb_link_count(0, LINK_MARKED);
  int waited = 0;
  reg_read(0, REG_CNP_RX, counted);
  reg_read(1, REG_CNP_TX, sent_before);
  tb_link_ecn_next(0, peer_qpn, 1);
  do begin
    wait_cycles(8);
    waited += 8;
    reg_read(0, REG_CNP_RX, value);
  end while (value == counted && waited < CNP_LIMIT);
  cnp_cycle = cycle;
  tb_link_ecn_next(0, peer_qpn, 0);
  reg_read(1, REG_CNP_TX, sent);
  check(tb_link_count(0, LINK_MARKED) - marked == 1, $sformatf(
        "one request to QP 0x%0h marked CE (%0d)", peer_qpn, tb_link_count(0, LINK_MARKED) - marked));
  check(value == counted + 1 && sent == sent_before + 1, $sformatf(
        "exactly one CNP for QP 0x%0h within %0d cycles (%0d sent, %0d counted)", peer_qpn,
        CNP_LIMIT, sent - sent_before, value - counted));
  $display("tb: CNP for QP 0x%0h counted at cycle %0d", peer_qpn, cnp_cycle);
endtask

// Payload bytes of the packets engine 0 starts, by QP. The limit applies where a packet
// starts, and the transmit queue can still hold packets started before a cut.
longint started_bytes[int];

always @(posedge clk) begin
  int     qpn;
  longint pay_len;
  if (g_engine[0].u_dut.u_send_sched.exec_job_valid) begin
    qpn = int'(g_engine[0].u_dut.u_send_sched.exec_job.job.qpn);
    pay_len = longint'(g_engine[0].u_dut.u_send_sched.exec_job.job.pay_len);
    started_bytes[qpn] = (started_bytes.exists(qpn) ? started_bytes[qpn] : 0) + pay_len;
  end
end

function automatic longint started(input int qpn);
  return started_bytes.exists(qpn) ? started_bytes[qpn] : 0;
endfunction

// Payload bytes engine 0 starts on one QP between two cycles, or with on_wire the bytes
// that reach the link for the peer QP qpn
task automatic bytes_between(input int qpn, input longint from, input longint to_cycle,
                             output longint bytes, input bit on_wire = 1'b0);
  longint start;
  while (cycle < from) @(posedge clk);
  start = on_wire ? tb_link_qp_bytes(0, qpn) : started(qpn);
  while (cycle < to_cycle) @(posedge clk);
  bytes = (on_wire ? tb_link_qp_bytes(0, qpn) : started(qpn)) - start;
endtask

// Check a window of ticks at a constant rate against the bucket bound, and, where the QP
// has the port to itself, against the rate
function automatic void check_window(input string what, input longint bytes, input longint rate,
                                     input int ticks, input rate_params_t p, input bit lower);
  longint upper = p.burst + rate * (ticks + 2) + RATE_MTU;
  $display("tb: %s: %0d bytes in %0d ticks at %0d bytes a tick (at most %0d)", what, bytes, ticks,
           rate, upper);
  check(bytes <= upper, $sformatf("%s: %0d bytes, at most %0d", what, bytes, upper));
  if (lower) begin
    check(bytes >= rate * (ticks - 2) - RATE_MTU, $sformatf(
          "%s: %0d bytes, at least %0d", what, bytes, rate * (ticks - 2) - RATE_MTU));
  end
endfunction

// Rate of one QP in a line read back after DESTROY
function automatic longint line_rate(input int e, input int qpn);
  return tb_qp_field(e, qpn, REQ_RATE_OFFSET, 4);
endfunction

task automatic check_rate_lines(input int qpns[$], input longint expected[$]);
  foreach (qpns[i]) begin
    check(line_rate(0, qpns[i]) == expected[i], $sformatf(
          "QP 0x%0h leaves rate %0d, expected %0d", qpns[i], line_rate(0, qpns[i]), expected[i]));
  end
endtask

// CE on one QP of four: it falls to RL_CUT / 256 of RL_MAX_RATE and recovers by RL_STEP
// each period, the others are never limited
task automatic test_rate_cnp();
  rate_params_t p = '{cut: 64, step: 64, period: 6, max_rate: 512, burst: 1024};
  int period_ticks = 1 << p.period;
  longint cnp_cycle;
  longint bytes;
  longint others[3];
  reset_both();
  setup_engines();
  reg_write(1, REG_CNP_INTERVAL, 4);
  rate_registers(0, p);
  for (int q = 0; q < 4; q++) connect(0, 16'h0601 + q, 16'h0701 + q, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: backlog on four QPs, CE on the requests to QP 0x0701");
  for (int i = 0; i < 40; i++) post_write(0, 16'h0601, 4096, WQE_WRITE, i % 8 == 7 ? RING_SQ : RING_NONE);
  for (int q = 1; q < 4; q++) begin
    for (int i = 0; i < 20; i++) post_write(0, 16'h0601 + q, 4096, WQE_WRITE, i % 5 == 4 ? RING_SQ : RING_NONE);
  end
  wait_cycles(600);
  cut_once(16'h0701, cnp_cycle);

  $display("tb: rate of QP 0x0601 in each recovery period");
  for (int k = 0; k < 3; k++) begin
    longint from = cnp_cycle + longint'(k * period_ticks + 2) * TICK_CYCLES;
    longint to_cycle = cnp_cycle + longint'((k + 1) * period_ticks - 2) * TICK_CYCLES;
    longint start[3];
    foreach (others[q]) start[q] = 0;
    while (cycle < from) @(posedge clk);
    foreach (others[q]) start[q] = started(16'h0602 + q);
    bytes_between(16'h0601, from, to_cycle, bytes);
    foreach (others[q]) others[q] = started(16'h0602 + q) - start[q];
    check_window($sformatf("period %0d", k), bytes, rate_after(p, k), period_ticks - 4, p, k < 2);
    if (k == 0) begin
      foreach (others[q]) begin
        check(others[q] > bytes, $sformatf(
              "unmarked QP 0x%0h sends %0d bytes while the marked one sends %0d", 16'h0602 + q,
              others[q], bytes));
      end
    end
  end
  wait_step("rate recovery", 1000000);

  // Check that the single marked request drew no second CNP
  begin
    logic [31:0] sent;
    logic [31:0] counted;
    reg_read(1, REG_CNP_TX, sent);
    reg_read(0, REG_CNP_RX, counted);
    check(sent == 1 && counted == 1, $sformatf(
          "one CNP in the whole test (engine 1 sent %0d, engine 0 counted %0d)", sent, counted));
  end
  final_checks();
  check_rate_lines('{16'h0601, 16'h0602, 16'h0603, 16'h0604}, '{0, 0, 0, 0});
endtask
`TB_REGISTER_TEST(rate_cnp)

// A paced QP and a QP at line rate share the port
task automatic test_rate_share();
  rate_params_t p = '{cut: 16, step: 0, period: 10, max_rate: 2048, burst: 1024};
  longint cnp_cycle;
  longint alone;
  longint shared;
  longint paced;
  longint window = 40 * TICK_CYCLES;
  reset_both();
  setup_engines();
  reg_write(1, REG_CNP_INTERVAL, 4);
  rate_registers(0, p);
  connect(0, 16'h0611, 16'h0711, 0, 0);
  connect(0, 16'h0612, 16'h0712, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: QP 0x0612 alone");
  for (int i = 0; i < 30; i++) post_write(0, 16'h0612, 4096, WQE_WRITE, i % 6 == 5 ? RING_SQ : RING_NONE);
  wait_cycles(1000);
  bytes_between(16'h0712, cycle, cycle + window, alone, 1'b1);
  wait_step("QP 0x0612 alone");

  $display("tb: QP 0x0611 paced at %0d bytes a tick beside QP 0x0612", rate_after(p, 0));
  post_write(0, 16'h0611, 4096);
  post_write(0, 16'h0611, 4096);
  cut_once(16'h0711, cnp_cycle);
  for (int i = 0; i < 12; i++) post_write(0, 16'h0611, 4096, WQE_WRITE, i % 4 == 3 ? RING_SQ : RING_NONE);
  for (int i = 0; i < 30; i++) post_write(0, 16'h0612, 4096, WQE_WRITE, i % 6 == 5 ? RING_SQ : RING_NONE);
  wait_cycles(1000);
  fork
    bytes_between(16'h0712, cycle, cycle + window, shared, 1'b1);
    bytes_between(16'h0611, cycle, cycle + window, paced);
  join
  check_window("paced QP 0x0611", paced, rate_after(p, 0), int'(window / TICK_CYCLES), p, 1'b1);
  $display("tb: QP 0x0612 sends %0d bytes alone and %0d beside the paced QP", alone, shared);
  check(shared * 10 >= (alone - paced) * 9, $sformatf(
        "QP 0x0612 loses no more than the paced QP's bytes (%0d of %0d, paced %0d)", shared, alone,
        paced));
  wait_step("paced and line-rate QPs", 2000000);
  final_checks();
endtask
`TB_REGISTER_TEST(rate_share)

// Limiter registers read back, and a change of RL_STEP in mid-traffic
task automatic test_rate_regs();
  rate_params_t p = '{cut: 128, step: 0, period: 3, max_rate: 1024, burst: 1024};
  rate_params_t reset_values = '{cut: 128, step: 512, period: 6, max_rate: 25000, burst: 16384};
  rate_params_t read_back;
  logic [31:0] value;
  longint cnp_cycle;
  longint held;
  longint window = 24 * TICK_CYCLES;
  reset_both();

  $display("tb: reset values of the limiter registers");
  for (int e = 0; e < ENGINES; e++) begin
    rate_read(e, read_back);
    check(read_back.cut == reset_values.cut && read_back.step == reset_values.step &&
          read_back.period == reset_values.period && read_back.max_rate == reset_values.max_rate &&
          read_back.burst == reset_values.burst, $sformatf(
          "engine %0d limiter reset values %0d %0d %0d %0d %0d", e, read_back.cut, read_back.step,
          read_back.period, read_back.max_rate, read_back.burst));
  end
  setup_engines();
  reg_write(1, REG_CNP_INTERVAL, 4);
  rate_registers(0, p);
  connect(0, 16'h0621, 16'h0721, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: QP 0x0621 cut to %0d bytes a tick with no recovery", rate_after(p, 0));
  for (int i = 0; i < 64; i++) post_write(0, 16'h0621, 4096, WQE_WRITE, i % 8 == 7 ? RING_SQ : RING_NONE);
  wait_cycles(600);
  cut_once(16'h0721, cnp_cycle);
  wait_cycles(int'(window));
  bytes_between(16'h0621, cycle, cycle + window, held);
  check_window("without recovery", held, rate_after(p, 0), int'(window / TICK_CYCLES), p, 1'b1);

  $display("tb: RL_STEP raised in mid-traffic, the QP recovers within one period");
  p.step = 2048;
  rate_registers(0, p);
  wait_cycles((2 << p.period) * TICK_CYCLES);
  bytes_between(16'h0621, cycle, cycle + window, held);
  $display("tb: %0d bytes in %0d ticks after recovery", held, window / TICK_CYCLES);
  check(held > p.burst + rate_after(p, 0) * (window / TICK_CYCLES + 2) + RATE_MTU, $sformatf(
        "QP unlimited again after RL_STEP changed (%0d bytes)", held));
  wait_step("register test traffic", 2000000);
  final_checks();
  check_rate_lines('{16'h0621}, '{0});
endtask
`TB_REGISTER_TEST(rate_regs)
