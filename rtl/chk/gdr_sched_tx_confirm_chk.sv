// Retransmission confirm checker

module gdr_sched_tx_confirm_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     confirm_push,
    input logic                     confirm_q_in_ready,
    input logic                     retx_push,
    input logic [              3:0] retx_count,
    input logic                     head_drop,
    input logic                     head_stale,
    input logic                     discard_s1,
    input logic                     fill_confirm_turn,
    input logic                     sched_framer_retx_valid,
    input logic [ CONFIRM_TAGS-1:0] tag_busy,
    input logic                     retx_sched_confirm_valid,
    input logic [CONFIRM_TAG_W-1:0] retx_sched_confirm_tag
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Every queue push is covered by a credit
  credits :
  assert property (@(posedge clk) disable iff (checks_off)
      (!confirm_push || confirm_q_in_ready) && (!retx_push || (retx_count < 4'(CONFIRM_TAGS))));

  // The head leaves or is dropped only in its turn of the release order
  release_in_turn :
  assert property (@(posedge clk) disable iff (checks_off)
      (sched_framer_retx_valid || head_drop) |-> fill_confirm_turn);

  // A retransmission acknowledged while it waits is never offered
  stale_held :
  assert property (@(posedge clk) disable iff (checks_off) sched_framer_retx_valid |-> !head_stale);

  stale_dropped :
  cover property (@(posedge clk) disable iff (checks_off) head_drop);

  // Confirms answer parked packets
  confirm_parked :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_sched_confirm_valid |-> tag_busy[retx_sched_confirm_tag[$clog2(
      CONFIRM_TAGS
  )-1:0]] && (retx_sched_confirm_tag < CONFIRM_TAG_W'(CONFIRM_TAGS)));

  discard_seen :
  cover property (@(posedge clk) disable iff (checks_off) discard_s1);

endmodule

bind gdr_sched_tx_confirm gdr_sched_tx_confirm_chk u_gdr_sched_tx_confirm_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .confirm_push            (confirm_push),
    .confirm_q_in_ready      (confirm_q_in_ready),
    .retx_push               (retx_push),
    .retx_count              (retx_count),
    .head_drop               (head_drop),
    .head_stale              (head_stale),
    .discard_s1              (answer_s1 && drop_s1),
    .fill_confirm_turn       (fill_confirm_turn),
    .sched_framer_retx_valid (sched_framer_retx_valid),
    .tag_busy                (tag_busy),
    .retx_sched_confirm_valid(retx_sched_confirm_valid),
    .retx_sched_confirm_tag  (retx_sched_confirm_tag)
);
