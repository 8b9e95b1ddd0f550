// Transmit front end checker

module gdr_sched_tx_front_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic buf_tx_job_valid,
    input logic new_q_in_ready,
    input logic work_push,
    input logic work_q_in_ready,
    input logic xlate_load,
    input logic wait_q_in_ready,
    input logic mpt_sched_xlate_rsp_valid,
    input logic rsp_q_in_ready,
    input logic [5:0] wait_count,
    input logic [5:0] rsp_count,
    input logic wait_pop,
    input logic wait_valid,
    input logic rsp_valid,
    input logic front_fill_rec_valid,
    input logic fill_front_rec_space,
    input logic front_fill_piece_valid,
    input logic fill_front_piece_space,
    input logic front_fill_fast_valid,
    input logic fill_front_fast_ready,
    input logic l1_valid,
    input logic fill_front_empty
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Every queue push is covered by a credit
  credits :
  assert property (@(posedge clk) disable iff (checks_off)
      (!buf_tx_job_valid || new_q_in_ready) && (!work_push || work_q_in_ready) &&
      (!xlate_load || wait_q_in_ready) && (!mpt_sched_xlate_rsp_valid || rsp_q_in_ready) &&
      (!front_fill_rec_valid || fill_front_rec_space) &&
      (!front_fill_piece_valid || fill_front_piece_space));

  // Translations answer only requests in flight, in order
  responses_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      mpt_sched_xlate_rsp_valid |-> wait_count > rsp_count);

  pair_popped :
  assert property (@(posedge clk) disable iff (checks_off) wait_pop |-> wait_valid && rsp_valid);

  // The fast path never passes an older packet
  fast_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      front_fill_fast_valid && fill_front_fast_ready |-> !l1_valid && fill_front_empty);

  fast_seen :
  cover property (@(posedge clk) disable iff (checks_off)
      front_fill_fast_valid && fill_front_fast_ready);

endmodule

bind gdr_sched_tx_front gdr_sched_tx_front_chk u_gdr_sched_tx_front_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .buf_tx_job_valid         (buf_tx_job_valid),
    .new_q_in_ready           (new_q_in_ready),
    .work_push                (l1_advance && (pieces_s1 != 2'd0)),
    .work_q_in_ready          (work_q_in_ready),
    .xlate_load               (xlate_load),
    .wait_q_in_ready          (wait_q_in_ready),
    .mpt_sched_xlate_rsp_valid(mpt_sched_xlate_rsp_valid),
    .rsp_q_in_ready           (rsp_q_in_ready),
    .wait_count               (6'(wait_count)),
    .rsp_count                (6'(rsp_count)),
    .wait_pop                 (wait_pop),
    .wait_valid               (wait_valid),
    .rsp_valid                (rsp_valid),
    .front_fill_rec_valid     (front_fill_rec_valid),
    .fill_front_rec_space     (fill_front_rec_space),
    .front_fill_piece_valid   (front_fill_piece_valid),
    .fill_front_piece_space   (fill_front_piece_space),
    .front_fill_fast_valid    (front_fill_fast_valid),
    .fill_front_fast_ready    (fill_front_fast_ready),
    .l1_valid                 (l1_valid),
    .fill_front_empty         (fill_front_empty)
);
