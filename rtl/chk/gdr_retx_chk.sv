// Retransmission unit checker

module gdr_retx_chk
  import gdr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ctx_exec_b_valid,
    input gdr_pb_exec_t                ctx_exec_b,
    input gdr_req_t                    retx_ctx_req_next,
    input logic                        retx_ctx_exec_ready,
    input logic                        retx_sched_job_valid,
    input logic                        retx_sched_job_ready,
    input gdr_tx_job_t                 retx_sched_job,
    input logic                        retx_sched_confirm_valid,
    input logic                        sched_retx_err_valid,
    input logic                        sched_retx_err_ready,
    input gdr_err_event_t              sched_retx_err,
    input logic                        retx_ctx_err_valid,
    input logic                        retx_ctx_err_ready,
    input gdr_pa_op_t                  retx_ctx_err,
    input logic                        retx_timer_insert_valid,
    input logic                        retx_timer_insert_ready,
    input logic           [ TMR_W-1:0] retx_timer_insert_handle,
    input logic           [TICK_W-1:0] retx_timer_insert_deadline,
    input logic                        retx_timer_free_valid,
    input logic                        retx_timer_free_ready,
    input logic           [ TMR_W-1:0] retx_timer_free_handle,
    input logic                        retx_cpl_req_valid,
    input logic                        retx_cpl_req_ready,
    input gdr_cpl_req_t                retx_cpl_req,
    input logic                        locate_job_valid,
    input logic                        job_in_ready,
    input logic                        locate_run_valid,
    input logic                        run_in_ready,
    input logic                        exec_timer_valid,
    input logic                        timer_in_ready,
    input logic                        err_push,
    input logic                        err_in_ready,
    input logic                        cpl_push,
    input logic                        cpl_in_ready
);

  logic     checks_off;
  logic     mine;
  gdr_req_t req;
  logic     unused_bits;

  assign checks_off = !rst_n;
  assign req = ctx_exec_b.req;
  assign mine = ctx_exec_b_valid && (ctx_exec_b.op.kind inside {PB_RX, PB_RETX, PB_CONFIRM,
      PB_TIMER, PB_ERROR});
  assign unused_bits = ^{ctx_exec_b, retx_ctx_req_next, req};

  // Output handshakes hold until taken
  job_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_sched_job_valid && !retx_sched_job_ready |=>
      retx_sched_job_valid && $stable(
      retx_sched_job
  ));

  err_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_ctx_err_valid && !retx_ctx_err_ready |=> retx_ctx_err_valid && $stable(
      retx_ctx_err
  ));

  insert_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_timer_insert_valid && !retx_timer_insert_ready |=> retx_timer_insert_valid &&
      $stable(
      retx_timer_insert_handle
  ) && $stable(
      retx_timer_insert_deadline
  ));

  free_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_timer_free_valid && !retx_timer_free_ready |=> retx_timer_free_valid &&
      $stable(
      retx_timer_free_handle
  ));

  cpl_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_cpl_req_valid && !retx_cpl_req_ready |=> retx_cpl_req_valid && $stable(
      retx_cpl_req
  ));

  // The scheduler holds its error events
  sched_err_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_retx_err_valid && !sched_retx_err_ready |=> sched_retx_err_valid &&
      $stable(
      sched_retx_err
  ));

  // Queues always have room for what the execute stage and the locator push
  job_room :
  assert property (@(posedge clk) disable iff (checks_off) locate_job_valid |-> job_in_ready);

  run_room :
  assert property (@(posedge clk) disable iff (checks_off) locate_run_valid |-> run_in_ready);

  timer_room :
  assert property (@(posedge clk) disable iff (checks_off) exec_timer_valid |-> timer_in_ready);

  err_room :
  assert property (@(posedge clk) disable iff (checks_off) err_push |-> err_in_ready);

  cpl_room :
  assert property (@(posedge clk) disable iff (checks_off) cpl_push |-> cpl_in_ready);

  // One timer request at most per expiry, and a confirm verdict per confirm
  timer_from_expiry :
  assert property (@(posedge clk) disable iff (checks_off) exec_timer_valid |-> $past(
      ctx_exec_b_valid && (ctx_exec_b.op.kind == PB_TIMER)
  ));

  confirm_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_exec_b_valid && (ctx_exec_b.op.kind == PB_CONFIRM) |=> retx_sched_confirm_valid);

  // Requester state never moves back, and the walker stays behind the acknowledged PSN
  acked_forward :
  assert property (@(posedge clk) disable iff (checks_off) mine |-> !gdr_psn_before(
      retx_ctx_req_next.acked_psn, req.acked_psn
  ));

  oldest_forward :
  assert property (@(posedge clk) disable iff (checks_off) mine |-> !gdr_psn_before(
      retx_ctx_req_next.oldest_psn, req.oldest_psn
  ));

  oldest_behind_acked :
  assert property (@(posedge clk) disable iff (checks_off) mine && !gdr_psn_before(
      req.acked_psn, req.oldest_psn
  ) |-> !gdr_psn_before(
      retx_ctx_req_next.acked_psn, retx_ctx_req_next.oldest_psn
  ));

  acked_behind_next :
  assert property (@(posedge clk) disable iff (checks_off) mine && !gdr_psn_before(
      req.next_psn, req.acked_psn
  ) |-> !gdr_psn_before(
      retx_ctx_req_next.next_psn, retx_ctx_req_next.acked_psn
  ));

  // Sends are not this unit's operations
  send_fields_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      mine |-> (retx_ctx_req_next.next_psn == req.next_psn) &&
      (retx_ctx_req_next.sq_send == req.sq_send) &&
      (retx_ctx_req_next.start_ring == req.start_ring));

  error_sticky :
  assert property (@(posedge clk) disable iff (checks_off)
      mine && req.error |-> retx_ctx_req_next.error && !retx_ctx_req_next.retx_active);

  // Only an expiry frees or re-inserts a timer entry, so only it clears timer_valid
  timer_valid_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      mine && (ctx_exec_b.op.kind != PB_TIMER) |->
      (retx_ctx_req_next.timer_valid == req.timer_valid) &&
      (retx_ctx_req_next.timer == req.timer));

  // Interesting cases reached
  psn_wraps :
  cover property (@(posedge clk) disable iff (checks_off)
      mine && (retx_ctx_req_next.acked_psn < req.acked_psn));

  exec_stalled :
  cover property (@(posedge clk) disable iff (checks_off) !retx_ctx_exec_ready);

endmodule

bind gdr_retx gdr_retx_chk u_gdr_retx_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctx_exec_b_valid          (ctx_exec_b_valid),
    .ctx_exec_b                (ctx_exec_b),
    .retx_ctx_req_next         (retx_ctx_req_next),
    .retx_ctx_exec_ready       (retx_ctx_exec_ready),
    .retx_sched_job_valid      (retx_sched_job_valid),
    .retx_sched_job_ready      (retx_sched_job_ready),
    .retx_sched_job            (retx_sched_job),
    .retx_sched_confirm_valid  (retx_sched_confirm_valid),
    .sched_retx_err_valid      (sched_retx_err_valid),
    .sched_retx_err_ready      (sched_retx_err_ready),
    .sched_retx_err            (sched_retx_err),
    .retx_ctx_err_valid        (retx_ctx_err_valid),
    .retx_ctx_err_ready        (retx_ctx_err_ready),
    .retx_ctx_err              (retx_ctx_err),
    .retx_timer_insert_valid   (retx_timer_insert_valid),
    .retx_timer_insert_ready   (retx_timer_insert_ready),
    .retx_timer_insert_handle  (retx_timer_insert_handle),
    .retx_timer_insert_deadline(retx_timer_insert_deadline),
    .retx_timer_free_valid     (retx_timer_free_valid),
    .retx_timer_free_ready     (retx_timer_free_ready),
    .retx_timer_free_handle    (retx_timer_free_handle),
    .retx_cpl_req_valid        (retx_cpl_req_valid),
    .retx_cpl_req_ready        (retx_cpl_req_ready),
    .retx_cpl_req              (retx_cpl_req),
    .locate_job_valid          (locate_job_valid),
    .job_in_ready              (job_in_ready),
    .locate_run_valid          (locate_run_valid),
    .run_in_ready              (run_in_ready),
    .exec_timer_valid          (exec_timer_valid),
    .timer_in_ready            (timer_in_ready),
    .err_push                  (err_push),
    .err_in_ready              (err_in_ready),
    .cpl_push                  (cpl_push),
    .cpl_in_ready              (cpl_in_ready)
);
