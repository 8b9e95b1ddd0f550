// Responder execute checker

module gdr_rsp_exec_chk
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input gdr_pa_exec_t   ctx_rspseq_exec,
    input gdr_rsp_t       rspseq_ctx_rsp_next,
    input logic           head_refused_ahead,
    input logic           head_invalid,
    input logic           head_access_fail,
    input logic           head_borrow,
    input logic           head_accept,
    input logic           psn_in_order,
    input logic           psn_behind,
    input logic           read_fail,
    input logic           err_push,
    input logic           mark,
    input logic           commit,
    input logic           ack_push,
    input gdr_ack_req_t   ack_req,
    input gdr_place_req_t place_req
);

  logic checks_off;
  logic refusal_nak;
  logic new_refusal;
  logic unused_bits;

  assign checks_off = !rst_n;
  assign unused_bits = ^{ctx_rspseq_exec, rspseq_ctx_rsp_next, ack_req, place_req};
  assign refusal_nak = ack_push && ((ack_req.syndrome == SYN_NAK_ACCESS) ||
      (ack_req.syndrome == SYN_NAK_INVALID));
  assign new_refusal = (head_invalid || head_access_fail) && !psn_behind;

  // A request refused for steps 3 to 5 or 9 is always the one at ePSN
  refusal_at_epsn :
  assert property (@(posedge clk) disable iff (checks_off)
      new_refusal |-> psn_in_order && (ctx_rspseq_exec.op.rx.psn == ctx_rspseq_exec.rsp.epsn));

  refusal_nak_names_epsn :
  assert property (@(posedge clk) disable iff (checks_off)
      new_refusal && refusal_nak |-> ack_req.nak_psn == ctx_rspseq_exec.rsp.epsn);

  // A refusal ahead of ePSN leaves no trace in the QP
  refused_ahead_no_error :
  assert property (@(posedge clk) disable iff (checks_off)
      head_refused_ahead && !read_fail |-> !err_push && (rspseq_ctx_rsp_next.error ==
      ctx_rspseq_exec.rsp.error));

  refused_ahead_no_nak :
  assert property (@(posedge clk) disable iff (checks_off)
      head_refused_ahead && !read_fail |-> !refusal_nak);

  refused_ahead_no_bitmap :
  assert property (@(posedge clk) disable iff (checks_off)
      head_refused_ahead |-> !head_borrow && !head_accept && !mark && !commit &&
      (rspseq_ctx_rsp_next.bitmap_valid == ctx_rspseq_exec.rsp.bitmap_valid) &&
      (rspseq_ctx_rsp_next.bitmap == ctx_rspseq_exec.rsp.bitmap));

  refused_ahead_not_placed :
  assert property (@(posedge clk) disable iff (checks_off)
      head_refused_ahead |-> place_req.kind == PL_DROP);

  refused_ahead_epsn_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      head_refused_ahead |-> rspseq_ctx_rsp_next.epsn == ctx_rspseq_exec.rsp.epsn);

  // Refusals reached
  refused_ahead_alone :
  cover property (@(posedge clk) disable iff (checks_off)
      head_refused_ahead && !ctx_rspseq_exec.rsp.bitmap_valid);

  refused_ahead_held :
  cover property (@(posedge clk) disable iff (checks_off)
      head_refused_ahead && ctx_rspseq_exec.rsp.bitmap_valid);

endmodule

bind gdr_rsp_exec gdr_rsp_exec_chk u_gdr_rsp_exec_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctx_rspseq_exec      (ctx_rspseq_exec),
    .rspseq_ctx_rsp_next  (rspseq_ctx_rsp_next),
    .head_refused_ahead   (head_refused_ahead),
    .head_invalid         (head_invalid),
    .head_access_fail     (head_access_fail),
    .head_borrow          (head_borrow),
    .head_accept          (head_accept),
    .psn_in_order         (psn_in_order),
    .psn_behind           (psn_behind),
    .read_fail            (read_fail),
    .err_push             (err_push),
    .mark                 (mark),
    .commit               (commit),
    .ack_push             (ack_push),
    .ack_req              (ack_req),
    .place_req            (place_req)
);
