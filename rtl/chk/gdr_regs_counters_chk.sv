// Statistics counter array checker

module gdr_regs_counters_chk #(
    parameter int COUNTERS = 43,
    parameter int INCR_W = 2,
    parameter int PENDING_W = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [COUNTERS-1:0][   INCR_W-1:0] count_incr,
    input logic [COUNTERS-1:0][PENDING_W-1:0] pending_q,
    input logic                               read_valid,
    input logic                               read_data_valid
);

  localparam int unsigned PENDING_MAX = 2 ** PENDING_W - 1;

  logic checks_off;
  logic pending_overflow;

  assign checks_off = !rst_n;

  // No accumulator wraps before its counter's turn
  always_comb begin
    pending_overflow = 1'b0;
    for (int i = 0; i < COUNTERS; i++) begin
      if (32'(pending_q[i]) + 32'(count_incr[i]) > PENDING_MAX) pending_overflow = 1'b1;
    end
  end

  pending_bounded :
  assert property (@(posedge clk) disable iff (checks_off) !pending_overflow);

  // Every read is answered two cycles later, and only a read is answered
  read_answered :
  assert property (@(posedge clk) disable iff (checks_off) read_data_valid == $past(read_valid, 2));

endmodule

bind gdr_regs_counters gdr_regs_counters_chk #(
    .COUNTERS (COUNTERS),
    .INCR_W   (INCR_W),
    .PENDING_W(PENDING_W)
) u_gdr_regs_counters_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .count_incr     (count_incr),
    .pending_q      (pending_q),
    .read_valid     (read_valid),
    .read_data_valid(read_data_valid)
);
