// Transmit order mark queue checker

module gdr_sched_tx_marks_chk #(
    parameter int DEPTH = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     push,
    input logic                     pop,
    input logic [        DEPTH-1:0] live,
    input logic [$clog2(DEPTH)-1:0] head,
    input logic [$clog2(DEPTH)-1:0] tail
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Every push finds room and every pop takes a queued mark
  room :
  assert property (@(posedge clk) disable iff (checks_off) push |-> !live[tail]);

  popped_live :
  assert property (@(posedge clk) disable iff (checks_off) pop |-> live[head]);

endmodule

bind gdr_sched_tx_marks gdr_sched_tx_marks_chk #(
    .DEPTH(DEPTH)
) u_gdr_sched_tx_marks_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .live (live),
    .head (head),
    .tail (tail)
);
