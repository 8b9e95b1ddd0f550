// Responder bitmap tracking checker

module gdr_rsp_track_chk
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   seq_track_borrow,
    input logic                   track_seq_handle_valid,
    input logic       [BMP_W-1:0] track_seq_handle,
    input logic                   free_push,
    input logic                   free_in_ready,
    input logic       [BMP_W-1:0] free_handle,
    input logic                   map_write,
    input logic                   post_valid_s1,
    input logic                   track_ctx_advance_valid,
    input logic                   track_ctx_advance_ready,
    input gdr_pa_op_t             track_ctx_advance,
    input logic                   advance_push,
    input logic                   advance_in_ready
);

  logic               checks_off;
  logic [BITMAPS-1:0] lent_q;

  assign checks_off = !rst_n;

  // Bitmaps lent out, from the borrows and returns seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lent_q <= '0;
    end else begin
      if (free_push) lent_q[free_handle] <= 1'b0;
      if (seq_track_borrow) lent_q[track_seq_handle] <= 1'b1;
    end
  end

  // A borrow takes a handle that is free
  borrow_free :
  assert property (@(posedge clk) disable iff (checks_off)
      seq_track_borrow |-> track_seq_handle_valid && !lent_q[track_seq_handle]);

  // Only a lent bitmap comes back, and the free list has room for it
  return_lent :
  assert property (@(posedge clk) disable iff (checks_off) free_push |-> lent_q[free_handle]);

  free_room :
  assert property (@(posedge clk) disable iff (checks_off) free_push |-> free_in_ready);

  // The bitmap RAM is written only by an operation in the first stage
  write_in_stage :
  assert property (@(posedge clk) disable iff (checks_off) map_write |-> post_valid_s1);

  // Follow-up operations hold until taken and are never pushed into a full queue
  advance_held :
  assert property (@(posedge clk) disable iff (checks_off)
      track_ctx_advance_valid && !track_ctx_advance_ready |=>
      track_ctx_advance_valid && $stable(
      track_ctx_advance
  ));

  advance_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      track_ctx_advance_valid |-> track_ctx_advance.kind == PA_ADVANCE);

  advance_room :
  assert property (@(posedge clk) disable iff (checks_off) advance_push |-> advance_in_ready);

  // Interesting cases reached
  pool_empty :
  cover property (@(posedge clk) disable iff (checks_off) !track_seq_handle_valid);

  advance_backpressure :
  cover property (@(posedge clk) disable iff (checks_off)
      track_ctx_advance_valid && !track_ctx_advance_ready);

endmodule

bind gdr_rsp_track gdr_rsp_track_chk u_gdr_rsp_track_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .seq_track_borrow       (seq_track_borrow),
    .track_seq_handle_valid (track_seq_handle_valid),
    .track_seq_handle       (track_seq_handle),
    .free_push              (free_push),
    .free_in_ready          (free_in_ready),
    .free_handle            (post_s1.handle),
    .map_write              (map_write),
    .post_valid_s1          (post_valid_s1),
    .track_ctx_advance_valid(track_ctx_advance_valid),
    .track_ctx_advance_ready(track_ctx_advance_ready),
    .track_ctx_advance      (track_ctx_advance),
    .advance_push           (advance_push),
    .advance_in_ready       (advance_in_ready)
);
