// Round-robin arbiter testbench

module tb_rr_arb;

  localparam int N = 5;
  localparam int INDEX_WIDTH = $clog2(N);
  localparam int CYCLES = 50_000;
  localparam int SEED = 32'h0a4b_0005;

  logic                     clk;
  logic                     rst_n;
  longint                   cycle;
  logic   [          N-1:0] req;
  logic                     grant_en;
  logic                     grant_valid;
  logic   [          N-1:0] grant;
  logic   [INDEX_WIDTH-1:0] grant_index;

  int                       passed;
  int                       failed;
  int                       next_first;
  int                       wins        [N];

  tb_clock #(
      .NAME           ("tb_rr_arb"),
      .WATCHDOG_CYCLES(2 * CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  gdr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .grant_en   (grant_en),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("tb_rr_arb: FAIL %s at cycle %0d", what, cycle);
    end
  endtask

  // Expected winner: first requester at or after the one past the last accepted grant
  function automatic int expected_winner(logic [N-1:0] requests, int first);
    for (int offset = 0; offset < N; offset++) begin
      if (requests[(first+offset)%N]) return (first + offset) % N;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int winner = expected_winner(req, next_first);
      check(grant_valid == (req != '0), "grant valid");
      if (winner >= 0) begin
        check(grant == N'(1) << winner, "grant vector");
        check(int'(grant_index) == winner, "grant index");
        if (grant_en) begin
          next_first = (winner + 1) % N;
          wins[winner]++;
        end
      end else begin
        check(grant == '0, "no grant without a request");
      end
    end
  end

  // Drive requests and accepts between edges
  task automatic drive(int request_percent, int accept_percent);
    @(negedge clk);
    for (int i = 0; i < N; i++) req[i] = ($urandom_range(99) < request_percent);
    grant_en = ($urandom_range(99) < accept_percent);
  endtask

  initial begin
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    next_first = 0;
    req = '0;
    grant_en = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_rr_arb: random requests and accepts");
    repeat (CYCLES / 2) drive(40, 70);

    // Every requester held high: each must win in turn
    $display("tb_rr_arb: all requesting");
    drive(100, 100);
    wins = '{default: 0};
    repeat (N * 100) drive(100, 100);
    foreach (wins[i]) check(wins[i] == 100, $sformatf("requester %0d won %0d of 100", i, wins[i]));

    // Reset under traffic, then request in the first cycle after it
    $display("tb_rr_arb: reset");
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    next_first = 0;
    repeat (CYCLES / 2) drive(20, 50);

    $display("tb_rr_arb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rr_arb: failed");
    $finish;
  end

endmodule
