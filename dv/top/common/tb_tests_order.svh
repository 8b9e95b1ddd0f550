// Transmit order tests of the two-engine testbench

localparam int ORDER_WQES = 30;
localparam int ORDER_TIMEOUT = 80;
localparam int ORDER_REQUEST_LOSS = 100;
localparam int ORDER_ANSWER_LOSS = 30;
localparam int ORDER_LINK_DELAY = 40;

// Post the WQE mix of one QP: a 3-packet WRITE, a one-packet READ and a fetch-and-add in turn
task automatic post_order_mix(input int qpn);
  for (int n = 0; n < ORDER_WQES; n++) begin
    case (n % 3)
      0: post_write(0, qpn, 2049 + int'($urandom % 1023), WQE_WRITE, RING_NONE);
      1: post_read(0, qpn, 1 + int'($urandom % 1024), -1, -1, RING_NONE);
      default: post_atomic(0, qpn, WQE_FETCH_ADD, atomic_slot(1), 0, longint'($urandom), RING_NONE);
    endcase
  end
endtask

// Random go-back runs: each run is one QP of the mix above, with 10% of requests and 3% of
// answers lost and a peer that has no SACK ranges and sends a sequence NAK at each epsn
task automatic test_retx_order_random();
  int runs = sized(8, 3);
  logic [31:0] naks;
  logic [31:0] timeouts;
  logic [31:0] naks_after;
  logic [31:0] timeouts_after;
  reset_both();
  setup_read_engines();
  data_region(longint'(runs) * ORDER_WQES * 4096);
  engine_enable(0);
  engine_enable(1);
  tb_link_ack_mode(1, ACKS_ONE_NAK);

  for (int run = 0; run < runs; run++) begin
    int qpn = 16'h0E31 + 16'h0101 * run;
    int peer = 16'h2E31 + 16'h0101 * run;
    int first = int'($urandom & PSN_MASK);
    string what = $sformatf("run %0d, QP 0x%04h", run, qpn);

    // Set up the run's QP and its losses
    connect(0, qpn, peer, QP_READ_ATOMIC, MTU_1K, first, -1, 7, -1, ORDER_TIMEOUT);
    tb_link_trace(0, peer);
    tb_link_config(0, ORDER_REQUEST_LOSS, 0, 0, 0, 0, 0, 0, 100, 0, 0, ORDER_LINK_DELAY);
    tb_link_config(1, ORDER_ANSWER_LOSS, 0, 0, 0, 0, 0, 0, 100, 0, 0, ORDER_LINK_DELAY);
    reg_read(0, REG_NAK_RX, naks);
    reg_read(0, REG_TIMEOUTS, timeouts);
    $display("tb: %s: %0d mixed WQEs from PSN 0x%06h, 10%% of requests and 3%% of answers lost",
             what, ORDER_WQES, first);

    // Run the mix, then stop the losses so that the QP drains
    post_order_mix(qpn);
    ring_sq(0, qpn);
    wait_progress($sformatf("%s under loss", what), 60000, 400000);
    for (int d = 0; d < ENGINES; d++) begin
      tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, ORDER_LINK_DELAY);
    end
    settle();

    // Check the wire order against the rounds the engine took
    reg_read(0, REG_NAK_RX, naks_after);
    reg_read(0, REG_TIMEOUTS, timeouts_after);
    $display("tb: %s: %0d NAKs taken, %0d timeouts", what, naks_after - naks,
             timeouts_after - timeouts);
    check(tb_link_trace_count(0) >= ORDER_WQES, $sformatf(
          "%s: %0d requests traced, at least one per WQE", what, tb_link_trace_count(0)));
    check_wire_order(what, first, int'(naks_after - naks) + int'(timeouts_after - timeouts));
  end
  tb_link_ack_mode(1, ACKS_KEPT);
  final_checks();
endtask
`TB_REGISTER_TEST(retx_order_random)
