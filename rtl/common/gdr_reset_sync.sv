// Reset synchronizer

module gdr_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  // The released reset drives asynchronous resets, and some units also read it
  // as data to hold their ready outputs low in reset
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] stage;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[0], 1'b1};
    end
  end

  assign sync_rst_n = stage[1];

endmodule
