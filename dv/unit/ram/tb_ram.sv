// RAM wrapper testbench

module tb_ram #(
    parameter string NAME = "tb_ram"
);

  localparam int LANES = 5;
  localparam int CYCLES = 40_000;
  localparam int SEED = 32'h0a4a_0001;

  logic   clk;
  longint cycle;
  int     passed[LANES];
  int     failed[LANES];

  tb_clock #(
      .NAME           (NAME),
      .WATCHDOG_CYCLES(CYCLES + 1000)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // Macro tiles with a partial row, byte strobes
  tb_ram_1r1w_lane #(
      .NAME   ({NAME, " 1r1w 200x72"}),
      .DEPTH  (200),
      .WIDTH  (72),
      .BYTE_EN(1'b1)
  ) u_1r1w_200x72 (
      .clk   (clk),
      .passed(passed[0]),
      .failed(failed[0])
  );

  tb_ram_1r1w_lane #(
      .NAME ({NAME, " 1r1w 64x128"}),
      .DEPTH(64),
      .WIDTH(128)
  ) u_1r1w_64x128 (
      .clk   (clk),
      .passed(passed[1]),
      .failed(failed[1])
  );

  // Shallower than the smallest macro
  tb_ram_1r1w_lane #(
      .NAME   ({NAME, " 1r1w 32x256"}),
      .DEPTH  (32),
      .WIDTH  (256),
      .BYTE_EN(1'b1)
  ) u_1r1w_32x256 (
      .clk   (clk),
      .passed(passed[2]),
      .failed(failed[2])
  );

  // Several rows of tiles and a partial row, whole words
  tb_ram_1r1w_lane #(
      .NAME ({NAME, " 1r1w 300x100"}),
      .DEPTH(300),
      .WIDTH(100)
  ) u_1r1w_300x100 (
      .clk   (clk),
      .passed(passed[4]),
      .failed(failed[4])
  );

  // Small enough to stay an array
  tb_ram_1r1w_lane #(
      .NAME ({NAME, " 1r1w 16x8"}),
      .DEPTH(16),
      .WIDTH(8)
  ) u_1r1w_16x8 (
      .clk   (clk),
      .passed(passed[3]),
      .failed(failed[3])
  );

  initial begin
    int total_passed;
    int total_failed;

    void'($urandom(SEED));
    $display("%s: %0d cycles of random traffic on %0d RAMs", NAME, CYCLES, LANES);
    repeat (CYCLES) @(posedge clk);

    total_passed = 0;
    total_failed = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_passed += passed[lane];
      total_failed += failed[lane];
    end
    $display("%s: %0d passed, %0d failed", NAME, total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "%s: failed", NAME);
    $finish;
  end

endmodule
