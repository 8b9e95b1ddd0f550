// Stall, full-rate and reset sequence for valid/ready benches

module tb_stream_sequence #(
    parameter string NAME = "tb",
    parameter int LANES = 1,
    parameter int SEED = 1,
    parameter int DRAIN_CYCLES = 16
) (
    output logic clk,
    output logic rst_n,
    output int   valid_percent,
    output int   ready_percent,
    input  int   passed       [LANES],
    input  int   failed       [LANES],
    input  int   transfers    [LANES]
);

  longint cycle;
  int     rate_passed;
  int     rate_failed;

  tb_clock #(
      .NAME           (NAME),
      .WATCHDOG_CYCLES(100_000)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  task automatic phase(string name, int valid, int ready, int cycles);
    $display("%s: %s, valid %0d%%, ready %0d%%, %0d cycles", NAME, name, valid, ready, cycles);
    valid_percent = valid;
    ready_percent = ready;
    repeat (cycles) @(posedge clk);
  endtask

  // Expect one transfer a cycle on every lane once the pipe is primed
  task automatic full_rate(int cycles);
    int start_count[LANES];
    phase("full rate", 100, 100, 8);
    start_count = transfers;
    phase("full rate measured", 100, 100, cycles);
    for (int lane = 0; lane < LANES; lane++) begin
      if (transfers[lane] - start_count[lane] == cycles) begin
        rate_passed++;
      end else begin
        rate_failed++;
        $display("%s: FAIL lane %0d moved %0d words in %0d cycles", NAME, lane,
                 transfers[lane] - start_count[lane], cycles);
      end
    end
  endtask

  initial begin
    int total_passed;
    int total_failed;

    void'($urandom(SEED));
    rate_passed = 0;
    rate_failed = 0;
    valid_percent = 0;
    ready_percent = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    phase("random stalls", 50, 50, 4000);
    full_rate(2000);
    phase("slow consumer", 90, 15, 3000);
    phase("slow producer", 20, 90, 2000);

    // Reset under traffic, then send in the first cycle after it
    phase("before reset", 70, 70, 500);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    phase("after reset", 100, 60, 1000);
    full_rate(1000);
    phase("empty out", 0, 100, DRAIN_CYCLES);

    total_passed = rate_passed;
    total_failed = rate_failed;
    for (int lane = 0; lane < LANES; lane++) begin
      total_passed += passed[lane];
      total_failed += failed[lane];
    end
    $display("%s: %0d passed, %0d failed", NAME, total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "%s: failed", NAME);
    $finish;
  end

endmodule
