// Completion request hold checker

module gdr_cpl_hold_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             open,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             held_q
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Ready only while open and empty
  ready_when_empty :
  assert property (@(posedge clk) disable iff (checks_off) in_ready == (open && !held_q));

  // Every accepted request leaves at once or is held
  accepted_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      in_valid && in_ready && !out_ready |=> held_q && out_valid && out_data == $past(
      in_data
  ));

  // Handshake stability
  in_held_until_accepted :
  assert property (@(posedge clk) disable iff (checks_off)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  out_held_until_taken :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // A request waits in the hold
  hold_seen :
  cover property (@(posedge clk) disable iff (checks_off) held_q && out_ready);

endmodule

bind gdr_cpl_hold gdr_cpl_hold_chk #(
    .WIDTH($bits(T))
) u_gdr_cpl_hold_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .open     (open),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .held_q   (held_q)
);
