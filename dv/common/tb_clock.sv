// Testbench clock, cycle count and watchdog

module tb_clock #(
    parameter string NAME = "tb",
    parameter int WATCHDOG_CYCLES = 1_000_000
) (
    output logic   clk,
    output longint cycle
);

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #5 clk = !clk;
  end

  // Fail a bench that hangs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) $fatal(1, "%s: watchdog at cycle %0d", NAME, cycle);
  end

endmodule
