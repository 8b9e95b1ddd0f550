// FIFO checker

module gdr_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic push;
  logic pop;
  logic checks_off;

  // Disable through a local net, so Verilator does not see rst_n used as
  // both an asynchronous and a synchronous reset
  assign checks_off = !rst_n;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Occupancy bounds
  count_in_range :
  assert property (@(posedge clk) disable iff (checks_off) count <= COUNT_WIDTH'(DEPTH));

  no_overflow :
  assert property (@(posedge clk) disable iff (checks_off) push |-> count < COUNT_WIDTH'(DEPTH));

  no_underflow :
  assert property (@(posedge clk) disable iff (checks_off) out_valid |-> count != '0);

  count_tracks_transfers :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> count == $past(
      count
  ) + COUNT_WIDTH'($past(
      push
  )) - COUNT_WIDTH'($past(
      pop
  )));

  // Handshake stability
  in_held_until_accepted :
  assert property (@(posedge clk) disable iff (checks_off)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  out_held_until_accepted :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // Full and empty reached
  full_seen :
  cover property (@(posedge clk) disable iff (checks_off) count == COUNT_WIDTH'(DEPTH));

endmodule

bind gdr_fifo gdr_fifo_chk #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
) u_gdr_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
