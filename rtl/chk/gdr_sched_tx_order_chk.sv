// Transmit order checker

module gdr_sched_tx_order_chk #(
    parameter int NEW_DEPTH = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             exec_order_new_valid,
    input logic                             front_order_new_take,
    input logic                             front_order_read_take,
    input logic                             order_front_read_first,
    input logic                             order_front_new_held,
    input logic                             new_in_ready,
    input logic                             new_valid,
    input logic                             retx_live,
    input logic                             retx_held,
    input logic                             rereq_live,
    input logic                             order_rereq_retx_first,
    input logic                             order_rereq_range_first,
    input logic [$clog2(NEW_DEPTH + 1)-1:0] new_count
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Every new packet finds room for its mark and is taken with it
  new_room :
  assert property (@(posedge clk) disable iff (checks_off) exec_order_new_valid |-> new_in_ready);

  new_taken_live :
  assert property (@(posedge clk) disable iff (checks_off) front_order_new_take |-> new_valid);

  // Marks of new packets stay within half the sequence space
  new_window :
  assert property (@(posedge clk) disable iff (checks_off) 32'(new_count) <= 32'(NEW_DEPTH));

  // A head alone at the merge goes first, unless a held place of its QP is older
  lone_retx_first :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_live && !retx_held && !rereq_live |-> order_rereq_retx_first);

  held_retx_waits :
  assert property (@(posedge clk) disable iff (checks_off) retx_held |-> !order_rereq_retx_first);

  lone_range_first :
  assert property (@(posedge clk) disable iff (checks_off)
      rereq_live && !retx_live |-> order_rereq_range_first);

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
    .NEW_DEPTH(NEW_DEPTH)
) u_gdr_sched_tx_order_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .exec_order_new_valid   (exec_order_new_valid),
    .front_order_new_take   (front_order_new_take),
    .front_order_read_take  (front_order_read_take),
    .order_front_read_first (order_front_read_first),
    .order_front_new_held   (order_front_new_held),
    .new_in_ready           (new_in_ready),
    .new_valid              (new_valid),
    .retx_live              (retx_live),
    .retx_held              (retx_held),
    .rereq_live             (rereq_live),
    .order_rereq_retx_first (order_rereq_retx_first),
    .order_rereq_range_first(order_rereq_range_first),
    .new_count              (new_count)
);
