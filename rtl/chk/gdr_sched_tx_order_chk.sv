// Transmit order checker

module gdr_sched_tx_order_chk
  import gdr_pkg::*;
#(
    parameter int RETX_DEPTH  = 32,
    parameter int REREQ_DEPTH = 4,
    parameter int READ_DEPTH  = 8,
    parameter int NEW_DEPTH   = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             retx_order_push_valid,
    input logic                             exec_order_rereq_valid,
    input logic                             exec_order_new_valid,
    input logic                             rereq_order_retx_take,
    input logic                             rereq_order_range_take,
    input logic                             front_order_new_take,
    input logic                             front_order_read_take,
    input logic                             order_front_read_first,
    input logic                             order_front_new_held,
    input logic                             read_push,
    input logic                             read_pop,
    input logic [           RETX_DEPTH-1:0] retx_live,
    input logic [   $clog2(RETX_DEPTH)-1:0] retx_head,
    input logic [   $clog2(RETX_DEPTH)-1:0] retx_tail,
    input logic [          REREQ_DEPTH-1:0] rereq_live,
    input logic [  $clog2(REREQ_DEPTH)-1:0] rereq_head,
    input logic [  $clog2(REREQ_DEPTH)-1:0] rereq_tail,
    input logic [           READ_DEPTH-1:0] read_live,
    input logic [   $clog2(READ_DEPTH)-1:0] read_head,
    input logic [   $clog2(READ_DEPTH)-1:0] read_tail,
    input logic                             new_in_ready,
    input logic                             new_valid,
    input logic [$clog2(NEW_DEPTH + 1)-1:0] new_count
);

  localparam int SEQ_HALF = 128;

  logic checks_off;
  int   marks_live;

  assign checks_off = !rst_n;
  assign marks_live = $countones(
      retx_live
  ) + $countones(
      rereq_live
  ) + $countones(
      read_live
  ) + int'(new_count);

  // Every mark queue has room for its push and holds the mark it pops
  retx_room :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_order_push_valid |-> !retx_live[retx_tail]);

  retx_taken_live :
  assert property (@(posedge clk) disable iff (checks_off)
      rereq_order_retx_take |-> retx_live[retx_head]);

  rereq_room :
  assert property (@(posedge clk) disable iff (checks_off)
      exec_order_rereq_valid |-> !rereq_live[rereq_tail]);

  rereq_taken_live :
  assert property (@(posedge clk) disable iff (checks_off)
      rereq_order_range_take |-> rereq_live[rereq_head]);

  read_room :
  assert property (@(posedge clk) disable iff (checks_off) read_push |-> !read_live[read_tail]);

  read_popped_live :
  assert property (@(posedge clk) disable iff (checks_off) read_pop |-> read_live[read_head]);

  new_room :
  assert property (@(posedge clk) disable iff (checks_off) exec_order_new_valid |-> new_in_ready);

  new_taken_live :
  assert property (@(posedge clk) disable iff (checks_off) front_order_new_take |-> new_valid);

  // Sequence numbers compare within half their range
  seq_window :
  assert property (@(posedge clk) disable iff (checks_off) marks_live < SEQ_HALF);

  // The front takes jobs only in their order
  read_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      front_order_read_take |-> order_front_read_first);

  new_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      front_order_new_take |-> !order_front_new_held);

  new_held_seen :
  cover property (@(posedge clk) disable iff (checks_off) new_valid && order_front_new_held);

endmodule

bind gdr_sched_tx_order gdr_sched_tx_order_chk #(
    .RETX_DEPTH (RETX_DEPTH),
    .REREQ_DEPTH(REREQ_DEPTH),
    .READ_DEPTH (READ_DEPTH),
    .NEW_DEPTH  (NEW_DEPTH)
) u_gdr_sched_tx_order_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .retx_order_push_valid (retx_order_push_valid),
    .exec_order_rereq_valid(exec_order_rereq_valid),
    .exec_order_new_valid  (exec_order_new_valid),
    .rereq_order_retx_take (rereq_order_retx_take),
    .rereq_order_range_take(rereq_order_range_take),
    .front_order_new_take  (front_order_new_take),
    .front_order_read_take (front_order_read_take),
    .order_front_read_first(order_front_read_first),
    .order_front_new_held  (order_front_new_held),
    .read_push             (read_push),
    .read_pop              (read_pop),
    .retx_live             (retx_live),
    .retx_head             (retx_head),
    .retx_tail             (retx_tail),
    .rereq_live            (rereq_live),
    .rereq_head            (rereq_head),
    .rereq_tail            (rereq_tail),
    .read_live             (read_live),
    .read_head             (read_head),
    .read_tail             (read_tail),
    .new_in_ready          (new_in_ready),
    .new_valid             (new_valid),
    .new_count             (new_count)
);
