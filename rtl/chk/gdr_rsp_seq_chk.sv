// Sequence tracker checker

module gdr_rsp_seq_chk
  import gdr_pkg::*;
  import gdr_recv_pkg::*;
  import gdr_rsp_pkg::*;
#(
    parameter int ARM_CREDITS = 64,
    localparam int CREDIT_W = $clog2(ARM_CREDITS + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              ctx_rspseq_exec_valid,
    input gdr_pa_exec_t                      ctx_rspseq_exec,
    input gdr_rsp_t                          rspseq_ctx_rsp_next,
    input logic                              rspseq_place_req_valid,
    input logic                              rspseq_place_req_ready,
    input gdr_place_req_t                    rspseq_place_req,
    input logic                              rspseq_ackgen_req_valid,
    input logic                              rspseq_ackgen_req_ready,
    input gdr_ack_req_t                      rspseq_ackgen_req,
    input logic                              rspseq_cpl_req_valid,
    input logic                              rspseq_cpl_req_ready,
    input gdr_cpl_req_t                      rspseq_cpl_req,
    input logic                              rspseq_ctx_err_valid,
    input logic                              rspseq_ctx_err_ready,
    input gdr_pb_op_t                        rspseq_ctx_err,
    input logic                              rspseq_ctx_advance_valid,
    input logic                              rspseq_ctx_advance_ready,
    input gdr_pa_op_t                        rspseq_ctx_advance,
    input logic                              track_epsn_valid,
    input logic           [       PSN_W-1:0] track_epsn_psn,
    input logic                              place_push,
    input logic                              place_in_ready,
    input logic                              ack_push,
    input logic                              ack_in_ready,
    input logic                              cnp_push,
    input logic                              cnp_in_ready,
    input logic                              cpl_push,
    input logic                              cpl_in_ready,
    input logic                              err_push,
    input logic                              err_in_ready,
    input logic           [    CREDIT_W-1:0] arm_credits_q,
    input logic                              arm,
    input logic           [  PARK_PTR_W-1:0] park_head,
    input logic           [    TICKET_W-1:0] ticket_issued,
    input logic           [    TICKET_W-1:0] ticket_known,
    input logic                              place_rspseq_fail_valid,
    input logic                              fail_listed,
    input logic                              fail_free,
    input logic           [FAIL_ENTRIES-1:0] fail_valid_q,
    input logic           [FAIL_COUNT_W-1:0] fail_count_q
);

  logic checks_off;
  logic head_event;
  logic rx_replayed;
  logic replay_current;
  logic rx_executes;
  logic unused_bits;
  logic [TICKET_W-1:0] expected_ticket_q;
  logic [TICKET_W-1:0] tickets_unknown;

  assign checks_off = !rst_n;

  // Take the ticket difference at ticket width, so it stays right across the wrap
  assign tickets_unknown = ticket_issued - ticket_known;
  assign unused_bits = ^{ctx_rspseq_exec, rspseq_ctx_rsp_next};
  // Packets that only join their QP's lane, and replays that are no longer
  // the oldest of it, do not execute
  assign rx_replayed = ctx_rspseq_exec.op.aux[PARK_AUX_REPLAY];
  assign replay_current = ctx_rspseq_exec.rsp.park_valid &&
      (ctx_rspseq_exec.op.aux[PARK_AUX_LANE_LSB+:PARK_LANE_W] == ctx_rspseq_exec.rsp.park_lane) &&
      (ctx_rspseq_exec.op.aux[PARK_AUX_ENTRY_LSB+:PARK_PTR_W] == park_head);
  assign rx_executes = rx_replayed ? replay_current : !ctx_rspseq_exec.rsp.park_valid;
  assign head_event = ctx_rspseq_exec_valid && (ctx_rspseq_exec.op.kind == PA_RX) &&
      (ctx_rspseq_exec.op.rx.kind != RXE_TAIL) && rx_executes;

  // Output handshakes hold until taken
  place_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_place_req_valid && !rspseq_place_req_ready |=>
      rspseq_place_req_valid && $stable(
      rspseq_place_req
  ));

  ackgen_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_ackgen_req_valid && !rspseq_ackgen_req_ready |=>
      rspseq_ackgen_req_valid && $stable(
      rspseq_ackgen_req
  ));

  cpl_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_cpl_req_valid && !rspseq_cpl_req_ready |=>
      rspseq_cpl_req_valid && $stable(
      rspseq_cpl_req
  ));

  err_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_ctx_err_valid && !rspseq_ctx_err_ready |=>
      rspseq_ctx_err_valid && $stable(
      rspseq_ctx_err
  ));

  // Exec ready leaves room for every operation in flight
  place_room :
  assert property (@(posedge clk) disable iff (checks_off) place_push |-> place_in_ready);

  ack_room :
  assert property (@(posedge clk) disable iff (checks_off) ack_push |-> ack_in_ready);

  cnp_room :
  assert property (@(posedge clk) disable iff (checks_off) cnp_push |-> cnp_in_ready);

  cpl_room :
  assert property (@(posedge clk) disable iff (checks_off) cpl_push |-> cpl_in_ready);

  err_room :
  assert property (@(posedge clk) disable iff (checks_off) err_push |-> err_in_ready);

  // Operations the cache keeps to itself never reach the exec stage
  no_command :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_exec_valid |-> ctx_rspseq_exec.op.kind != PA_CMD);

  // A HEAD that executes never finds the TAIL of an accepted HEAD still due
  head_after_tail :
  assert property (@(posedge clk) disable iff (checks_off)
      head_event |-> !ctx_rspseq_exec.rsp.head_accepted);

  // ePSN moves by one packet, or by a follow-up over at most a window
  logic [PSN_W-1:0] epsn_move;
  logic             exec_advance;

  assign epsn_move = rspseq_ctx_rsp_next.epsn - ctx_rspseq_exec.rsp.epsn;
  assign exec_advance = ctx_rspseq_exec.op.kind == PA_ADVANCE;

  epsn_step :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_exec_valid && !exec_advance |-> epsn_move <= 24'd1);

  epsn_advance :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_exec_valid && exec_advance |-> epsn_move <= 24'(WINDOW));

  // ePSN never moves while the QP holds a bitmap, except by a follow-up
  epsn_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_exec_valid && !exec_advance && ctx_rspseq_exec.rsp.bitmap_valid |->
      epsn_move == '0);

  // A bitmap is borrowed only by a new packet ahead of ePSN
  borrow_ahead :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_exec_valid && !ctx_rspseq_exec.rsp.bitmap_valid &&
      rspseq_ctx_rsp_next.bitmap_valid |->
      (ctx_rspseq_exec.op.kind == PA_RX) && (ctx_rspseq_exec.op.rx.kind != RXE_TAIL) &&
      (ctx_rspseq_exec.op.rx.psn != ctx_rspseq_exec.rsp.epsn));

  // A QP gives its bitmap back only between packets
  release_between :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_exec_valid && ctx_rspseq_exec.rsp.bitmap_valid &&
      !rspseq_ctx_rsp_next.bitmap_valid |-> !rspseq_ctx_rsp_next.head_accepted);

  // Follow-up operations hold until taken
  advance_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_ctx_advance_valid && !rspseq_ctx_advance_ready |=>
      rspseq_ctx_advance_valid && $stable(
      rspseq_ctx_advance
  ));

  // The error bit is never cleared here
  error_sticky :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_exec_valid && ctx_rspseq_exec.rsp.error |-> rspseq_ctx_rsp_next.error);

  // Timer credits stay within the ACK generator's depth
  credits_bounded :
  assert property (@(posedge clk) disable iff (checks_off) 32'(arm_credits_q) <= ARM_CREDITS);

  arm_has_credit :
  assert property (@(posedge clk) disable iff (checks_off) arm |-> arm_credits_q != '0);

  // The QP and PSN of every ticket not yet translated are still in the table
  ticket_table_fits :
  assert property (@(posedge clk) disable iff (checks_off)
      32'(tickets_unknown) <= TICKET_TABLE);

  // Every failure reported by placement finds its QP listed or an entry free
  failure_listed :
  assert property (@(posedge clk) disable iff (checks_off)
      place_rspseq_fail_valid && !fail_listed |-> fail_free);

  // The list keeps an entry for every ticket not yet known
  failure_room :
  assert property (@(posedge clk) disable iff (checks_off)
      32'(tickets_unknown) + 32'(fail_count_q) + 32'(place_rspseq_fail_valid) <=
      FAIL_ENTRIES);

  failure_count :
  assert property (@(posedge clk) disable iff (checks_off) 32'(fail_count_q) == $countones(
      fail_valid_q
  ));

  // Placement tickets are consecutive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_ticket_q <= '0;
    end else if (rspseq_place_req_valid && rspseq_place_req_ready &&
                 (rspseq_place_req.kind == PL_PLACE)) begin
      expected_ticket_q <= expected_ticket_q + 1'b1;
    end
  end

  ticket_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_place_req_valid && (rspseq_place_req.kind == PL_PLACE) |->
      rspseq_place_req.ticket == expected_ticket_q);

  // Interesting cases reached
  epsn_wraps :
  cover property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_exec_valid && (ctx_rspseq_exec.rsp.epsn == '1) &&
      (rspseq_ctx_rsp_next.epsn == '0));

  long_advance :
  cover property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_exec_valid && exec_advance && (epsn_move > 24'd100));

  epsn_reported :
  cover property (@(posedge clk) disable iff (checks_off)
      track_epsn_valid && (track_epsn_psn == '0));

  sequence_nak_sent :
  cover property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_exec_valid && !ctx_rspseq_exec.rsp.nak_sent && rspseq_ctx_rsp_next.nak_sent);

  credits_exhausted :
  cover property (@(posedge clk) disable iff (checks_off) arm_credits_q == '0);

  failures_beyond_four :
  cover property (@(posedge clk) disable iff (checks_off) fail_count_q > FAIL_COUNT_W'(4));

  ackgen_backpressure :
  cover property (@(posedge clk) disable iff (checks_off)
      rspseq_ackgen_req_valid && !rspseq_ackgen_req_ready);

endmodule

bind gdr_rsp_seq gdr_rsp_seq_chk #(
    .ARM_CREDITS(ARM_CREDITS)
) u_gdr_rsp_seq_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctx_rspseq_exec_valid   (ctx_rspseq_exec_valid),
    .ctx_rspseq_exec         (ctx_rspseq_exec),
    .rspseq_ctx_rsp_next     (rspseq_ctx_rsp_next),
    .rspseq_place_req_valid  (rspseq_place_req_valid),
    .rspseq_place_req_ready  (rspseq_place_req_ready),
    .rspseq_place_req        (rspseq_place_req),
    .rspseq_ackgen_req_valid (rspseq_ackgen_req_valid),
    .rspseq_ackgen_req_ready (rspseq_ackgen_req_ready),
    .rspseq_ackgen_req       (rspseq_ackgen_req),
    .rspseq_cpl_req_valid    (rspseq_cpl_req_valid),
    .rspseq_cpl_req_ready    (rspseq_cpl_req_ready),
    .rspseq_cpl_req          (rspseq_cpl_req),
    .rspseq_ctx_err_valid    (rspseq_ctx_err_valid),
    .rspseq_ctx_err_ready    (rspseq_ctx_err_ready),
    .rspseq_ctx_err          (rspseq_ctx_err),
    .rspseq_ctx_advance_valid(rspseq_ctx_advance_valid),
    .rspseq_ctx_advance_ready(rspseq_ctx_advance_ready),
    .rspseq_ctx_advance      (rspseq_ctx_advance),
    .track_epsn_valid        (track_epsn_valid),
    .track_epsn_psn          (track_epsn_psn),
    .place_push              (place_push),
    .place_in_ready          (place_in_ready),
    .ack_push                (ack_push),
    .ack_in_ready            (ack_in_ready),
    .cnp_push                (cnp_push),
    .cnp_in_ready            (cnp_in_ready),
    .cpl_push                (recv_cpl_push),
    .cpl_in_ready            (cpl_in_ready),
    .err_push                (err_push),
    .err_in_ready            (err_in_ready),
    .arm_credits_q           (arm_credits_q),
    .arm                     (arm),
    .park_head               (park_head),
    .ticket_issued           (u_track.ticket_q),
    .ticket_known            (place_rspseq_known_ticket),
    .place_rspseq_fail_valid (place_rspseq_fail_valid),
    .fail_listed             (fail_listed),
    .fail_free               (fail_free),
    .fail_valid_q            (fail_valid_q),
    .fail_count_q            (fail_count_q)
);
