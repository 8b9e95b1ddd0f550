// Transmit fill checker

module gdr_sched_tx_fill_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            beat,
    input logic            piece_valid,
    input logic            first_beat,
    input logic            flush_pending,
    input logic            sched_txbuf_alloc_ready,
    input logic            txbuf_sched_alloc_valid,
    input logic            fill_write,
    input logic            fast_take,
    input logic            inline_take,
    input logic [    12:0] reserved_total,
    input logic [CELL_W:0] txbuf_sched_free_count,
    input logic            front_fill_rec_valid,
    input logic            rec_q_in_ready,
    input logic            front_fill_piece_valid,
    input logic            piece_q_in_ready,
    input logic            front_fill_inline_valid,
    input logic            inline_q_in_ready,
    input logic            new_push,
    input logic            new_q_in_ready,
    input logic            err_push,
    input logic            err_q_in_ready,
    input logic            free_push,
    input logic            confirm_free_hold,
    input logic            free_q_in_ready,
    input logic            rec_pop,
    input logic            complete,
    input logic            release_push,
    input logic            release_q_in_ready,
    input logic            release_valid,
    input logic            release_retx,
    input logic            new_q_pop,
    input logic            confirm_release
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Beats come only for reads in flight, and a partial last cell never meets a cell write
  beat_expected :
  assert property (@(posedge clk) disable iff (checks_off) beat |-> piece_valid);

  flush_alone :
  assert property (@(posedge clk) disable iff (checks_off) flush_pending && beat |-> first_beat);

  // One cell write a cycle, always into a free cell
  one_write :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {fill_write, fast_take, inline_take}
  ));

  alloc_available :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_txbuf_alloc_ready |-> txbuf_sched_alloc_valid);

  reserve_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      reserved_total <= 13'(txbuf_sched_free_count));

  // Every queue push is covered by a credit
  credits :
  assert property (@(posedge clk) disable iff (checks_off)
      (!front_fill_rec_valid || rec_q_in_ready) && (!front_fill_piece_valid || piece_q_in_ready) &&
      (!front_fill_inline_valid || inline_q_in_ready) &&
      (!(new_push || fast_take) || new_q_in_ready) && (!err_push || err_q_in_ready) &&
      (!(free_push || confirm_free_hold) || free_q_in_ready));

  // One chain enters the free queue a cycle
  free_one :
  assert property (@(posedge clk) disable iff (checks_off) !(free_push && confirm_free_hold));

  // Descriptors leave in the order their records retired
  release_room :
  assert property (@(posedge clk) disable iff (checks_off) release_push |-> release_q_in_ready);

  release_new_turn :
  assert property (@(posedge clk) disable iff (checks_off)
      new_q_pop |-> release_valid && !release_retx);

  release_retx_turn :
  assert property (@(posedge clk) disable iff (checks_off)
      confirm_release |-> release_valid && release_retx);

  // Records retire in order and only once whole
  retire_complete :
  assert property (@(posedge clk) disable iff (checks_off) rec_pop |-> complete);

endmodule

bind gdr_sched_tx_fill gdr_sched_tx_fill_chk u_gdr_sched_tx_fill_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .beat                   (beat),
    .piece_valid            (piece_valid),
    .first_beat             (first_beat),
    .flush_pending          (flush_pending),
    .sched_txbuf_alloc_ready(sched_txbuf_alloc_ready),
    .txbuf_sched_alloc_valid(txbuf_sched_alloc_valid),
    .fill_write             (fill_write),
    .fast_take              (fast_take),
    .inline_take            (inline_take),
    .reserved_total         (reserved_total),
    .txbuf_sched_free_count (txbuf_sched_free_count),
    .front_fill_rec_valid   (front_fill_rec_valid),
    .rec_q_in_ready         (rec_q_in_ready),
    .front_fill_piece_valid (front_fill_piece_valid),
    .piece_q_in_ready       (piece_q_in_ready),
    .front_fill_inline_valid(front_fill_inline_valid),
    .inline_q_in_ready      (inline_q_in_ready),
    .new_push               (new_push),
    .new_q_in_ready         (new_q_in_ready),
    .err_push               (err_push),
    .err_q_in_ready         (err_q_in_ready),
    .free_push              (free_push),
    .confirm_free_hold      (confirm_free_hold),
    .free_q_in_ready        (free_q_in_ready),
    .rec_pop                (rec_pop),
    .complete               (complete),
    .release_push           (release_push),
    .release_q_in_ready     (release_q_in_ready),
    .release_valid          (release_valid),
    .release_retx           (release_retx),
    .new_q_pop              (new_q_pop),
    .confirm_release        (confirm_release)
);
