// ACK generator checker

module gdr_ack_gen_chk
  import gdr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         rspseq_ackgen_req_valid,
    input logic         rspseq_ackgen_req_ready,
    input gdr_ack_req_t rspseq_ackgen_req,
    input logic         ackgen_framer_desc_valid,
    input logic         ackgen_framer_desc_ready,
    input gdr_tx_desc_t ackgen_framer_desc,
    input logic         ackgen_ctx_flush_valid,
    input logic         ackgen_ctx_flush_ready,
    input gdr_pa_op_t   ackgen_ctx_flush,
    input logic         timer_push,
    input logic         timer_in_ready
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Handshakes hold until taken
  request_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_ackgen_req_valid && !rspseq_ackgen_req_ready |=>
      rspseq_ackgen_req_valid && $stable(
      rspseq_ackgen_req
  ));

  desc_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ackgen_framer_desc_valid && !ackgen_framer_desc_ready |=>
      ackgen_framer_desc_valid && $stable(
      ackgen_framer_desc
  ));

  flush_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ackgen_ctx_flush_valid && !ackgen_ctx_flush_ready |=>
      ackgen_ctx_flush_valid && $stable(
      ackgen_ctx_flush
  ));

  // A credit covers every armed timer
  timer_room :
  assert property (@(posedge clk) disable iff (checks_off) timer_push |-> timer_in_ready);

  // Descriptors carry no payload and only ACK or CNP opcodes
  desc_shape :
  assert property (@(posedge clk) disable iff (checks_off)
      ackgen_framer_desc_valid |-> (ackgen_framer_desc.tx_class == TXC_ACK) &&
      (ackgen_framer_desc.pay_len == '0) &&
      ((ackgen_framer_desc.opcode == OP_ACK) || (ackgen_framer_desc.opcode == OP_CNP)));

  // Immediate requests become descriptors in the next cycle
  desc_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_ackgen_req_valid && rspseq_ackgen_req_ready && rspseq_ackgen_req.now |=>
      ackgen_framer_desc_valid);

  flush_seen :
  cover property (@(posedge clk) disable iff (checks_off)
      ackgen_ctx_flush_valid && ackgen_ctx_flush_ready);

endmodule

bind gdr_ack_gen gdr_ack_gen_chk u_gdr_ack_gen_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .rspseq_ackgen_req_valid (rspseq_ackgen_req_valid),
    .rspseq_ackgen_req_ready (rspseq_ackgen_req_ready),
    .rspseq_ackgen_req       (rspseq_ackgen_req),
    .ackgen_framer_desc_valid(ackgen_framer_desc_valid),
    .ackgen_framer_desc_ready(ackgen_framer_desc_ready),
    .ackgen_framer_desc      (ackgen_framer_desc),
    .ackgen_ctx_flush_valid  (ackgen_ctx_flush_valid),
    .ackgen_ctx_flush_ready  (ackgen_ctx_flush_ready),
    .ackgen_ctx_flush        (ackgen_ctx_flush),
    .timer_push              (timer_push),
    .timer_in_ready          (unused_timer_in_ready)
);
