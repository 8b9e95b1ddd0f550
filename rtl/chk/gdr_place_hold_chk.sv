// Request hold checker

module gdr_place_hold_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             hold_valid
);

  logic checks_off;

  assign checks_off = !rst_n;

  // The input opens exactly when the hold is empty, after the first edge
  ready_from_hold :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      rst_n
  ) |-> in_ready == !hold_valid);

  // A held request is offered before any new one, unchanged until taken
  held_offered :
  assert property (@(posedge clk) disable iff (checks_off) hold_valid |-> out_valid);

  out_held_until_taken :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // Nothing is lost: an input taken while the output waits is held
  input_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      in_valid && in_ready && !out_ready |=> hold_valid && $past(
      in_data
  ) == out_data);

  hold_used :
  cover property (@(posedge clk) disable iff (checks_off) hold_valid && out_ready);

endmodule

bind gdr_place_hold gdr_place_hold_chk #(
    .WIDTH($bits(T))
) u_gdr_place_hold_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .hold_valid(hold_valid)
);
