// Retransmission unit checker

module gdr_retx_chk
  import gdr_pkg::*;
  import gdr_retx_pkg::*;
#(
    parameter  int HOLE_DEPTH   = 16,
    localparam int HOLE_COUNT_W = $clog2(HOLE_DEPTH + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              ctx_exec_b_valid,
    input gdr_pb_exec_t                      ctx_exec_b,
    input gdr_req_t                          retx_ctx_req_next,
    input logic                              retx_ctx_exec_ready,
    input logic                              retx_ctx_client_ready,
    input logic                              retx_ctx_run_ready,
    input logic                              exec_err_valid,
    input logic                              retx_sched_job_valid,
    input logic                              retx_sched_job_ready,
    input gdr_tx_job_t                       retx_sched_job,
    input logic                              retx_sched_confirm_valid,
    input logic                              sched_retx_err_valid,
    input logic                              sched_retx_err_ready,
    input gdr_err_event_t                    sched_retx_err,
    input logic                              retx_ctx_err_valid,
    input logic                              retx_ctx_err_ready,
    input gdr_pa_op_t                        retx_ctx_err,
    input logic                              retx_timer_insert_valid,
    input logic                              retx_timer_insert_ready,
    input logic           [       TMR_W-1:0] retx_timer_insert_handle,
    input logic           [      TICK_W-1:0] retx_timer_insert_deadline,
    input logic                              retx_timer_free_valid,
    input logic                              retx_timer_free_ready,
    input logic           [       TMR_W-1:0] retx_timer_free_handle,
    input logic                              retx_cpl_req_valid,
    input logic                              retx_cpl_req_ready,
    input gdr_cpl_req_t                      retx_cpl_req,
    input logic                              locate_job_valid,
    input logic                              job_in_ready,
    input logic                              lookup_push,
    input logic                              hole_lookup,
    input logic                              bitmap_lookup_valid,
    input logic                              lookup_in_ready,
    input logic                              locate_run_valid,
    input logic                              run_in_ready,
    input logic                              exec_timer_valid,
    input logic                              timer_in_ready,
    input logic                              err_push,
    input logic                              err_in_ready,
    input logic                              cpl_push,
    input logic                              cpl_in_ready,
    input logic                              bitmap_post_valid,
    input logic                              holes_post_valid,
    input logic                              bitmap_search_valid,
    input logic           [HOLE_COUNT_W-1:0] holes_count,
    input logic                              pool_available,
    input logic                              pool_take,
    input logic                              pool_release,
    input logic           [         BMP_W:0] pool_free_count,
    input logic                              retx_place_drop_valid,
    input logic                              retx_place_drop_ready,
    input gdr_place_req_t                    retx_place_drop,
    input logic                              bitmap_valid_s2,
    input logic           [       QPN_W-1:0] bitmap_qpn_s2,
    input logic                              bitmap_held_s2,
    input logic           [       PSN_W-1:0] bitmap_window_start_s2,
    input logic                              bitmap_resend_test_s2,
    input logic           [       PSN_W-1:0] bitmap_resend_psn_s2,
    input logic                              bitmap_resend_clear_s2,
    input logic           [      WINDOW-1:0] bitmap_word_s2,
    input logic                              bitmap_resend_drop_s2,
    input logic                              bitmap_resend_near_s2,
    input logic                              bitmap_fresh_s2
);

  logic     checks_off;
  logic     mine;
  gdr_req_t req;
  logic     unused_bits;

  assign checks_off = !rst_n;
  assign req = ctx_exec_b.req;
  assign mine = ctx_exec_b_valid && (ctx_exec_b.op.kind inside {PB_RX, PB_RETX, PB_CONFIRM,
      PB_TIMER, PB_ERROR, PB_RDREQ});
  assign unused_bits = ^{ctx_exec_b, retx_ctx_req_next, req};

  // Output handshakes hold until taken
  job_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_sched_job_valid && !retx_sched_job_ready |=>
      retx_sched_job_valid && $stable(
      retx_sched_job
  ));

  drop_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_place_drop_valid && !retx_place_drop_ready |=> retx_place_drop_valid && $stable(
      retx_place_drop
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

  lookup_room :
  assert property (@(posedge clk) disable iff (checks_off) lookup_push |-> lookup_in_ready);

  run_room :
  assert property (@(posedge clk) disable iff (checks_off) locate_run_valid |-> run_in_ready);

  timer_room :
  assert property (@(posedge clk) disable iff (checks_off) exec_timer_valid |-> timer_in_ready);

  err_room :
  assert property (@(posedge clk) disable iff (checks_off) err_push |-> err_in_ready);

  // A hole's lookup never meets one from the bitmap stages, so neither is lost
  hole_lookup_alone :
  assert property (@(posedge clk) disable iff (checks_off) hole_lookup |-> !bitmap_lookup_valid);

  // A job and a lookup never reach the transmit order in one cycle, so each takes its own number
  order_push_alone :
  assert property (@(posedge clk) disable iff (checks_off) lookup_push |-> !locate_job_valid);

  cpl_room :
  assert property (@(posedge clk) disable iff (checks_off) cpl_push |-> cpl_in_ready);

  // One timer request at most per expiry, and a confirm verdict per confirm
  timer_from_expiry :
  assert property (@(posedge clk) disable iff (checks_off) exec_timer_valid |-> $past(
      ctx_exec_b_valid && (ctx_exec_b.op.kind == PB_TIMER)
  ));

  confirm_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_exec_b_valid && (ctx_exec_b.op.kind == PB_CONFIRM) |-> ##3 retx_sched_confirm_valid);

  // The expander only fills locator slots the bitmap stages leave free
  locate_one_source :
  assert property (@(posedge clk) disable iff (checks_off)
      !(bitmap_post_valid && holes_post_valid));

  search_room :
  assert property (@(posedge clk) disable iff (checks_off)
      bitmap_search_valid |-> (32'(holes_count) < HOLE_DEPTH));

  // A bitmap is taken only from a pool that has one, and never more than the pool holds
  pool_take_available :
  assert property (@(posedge clk) disable iff (checks_off) pool_take |-> pool_available);

  pool_bounded :
  assert property (@(posedge clk) disable iff (checks_off) 32'(pool_free_count) <= BITMAPS);

  borrow_from_pool :
  assert property (@(posedge clk) disable iff (checks_off)
      mine && !req.bitmap_valid && retx_ctx_req_next.bitmap_valid |-> pool_take);

  release_held :
  assert property (@(posedge clk) disable iff (checks_off)
      mine && req.bitmap_valid && !retx_ctx_req_next.bitmap_valid |=> pool_release);

  // A held bitmap covers marks no higher than the next PSN
  marks_below_next :
  assert property (@(posedge clk) disable iff (checks_off)
      mine && retx_ctx_req_next.bitmap_valid |-> !gdr_psn_before(
      retx_ctx_req_next.next_psn, retx_ctx_req_next.sack_end
  ));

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

  // Nothing is sent again while the QP waits after an RNR NAK, and a wait ends with an error
  rnr_wait_quiet :
  assert property (@(posedge clk) disable iff (checks_off)
      mine && retx_ctx_req_next.rnr_wait |->
      (retx_ctx_req_next.cursor == retx_ctx_req_next.round_end) &&
      !retx_ctx_req_next.error);

  rnr_count_limited :
  assert property (@(posedge clk) disable iff (checks_off)
      mine && (retx_ctx_req_next.rnr_count != req.rnr_count) |->
      (retx_ctx_req_next.rnr_count <= ctx_exec_b.cfg.rnr_retry_limit));

  // Interesting cases reached
  rnr_wait_started :
  cover property (@(posedge clk) disable iff (checks_off)
      mine && !req.rnr_wait && retx_ctx_req_next.rnr_wait);

  rnr_wait_ended :
  cover property (@(posedge clk) disable iff (checks_off)
      mine && (ctx_exec_b.op.kind == PB_TIMER) && req.rnr_wait && !retx_ctx_req_next.rnr_wait);

  psn_wraps :
  cover property (@(posedge clk) disable iff (checks_off)
      mine && (retx_ctx_req_next.acked_psn < req.acked_psn));

  exec_stalled :
  cover property (@(posedge clk) disable iff (checks_off) !retx_ctx_exec_ready);

  // The parser's ready adds the job and search queues to the clients' one
  parser_ready_within_client :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_ctx_exec_ready |-> retx_ctx_client_ready);

  // The clients' ready adds the other queues to the completion-run one
  client_ready_within_run :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_ctx_client_ready |-> retx_ctx_run_ready);

  // Error events, releases and doorbells never write the error queue
  run_kinds_no_error :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_exec_b_valid && (ctx_exec_b.op.kind inside {PB_ERROR, PB_RELEASE, PB_SQ_DB}) |=>
      !exec_err_valid);

  // Shadow of the selective resends per QP and PSN, in the bitmap stage that keeps or drops them
  typedef struct packed {
    int unsigned round;
    int unsigned lease;
    logic        tracked;
    logic        near_acked;
  } resend_note_t;

  int unsigned                    round_of   [logic [QPN_W-1:0]];
  int unsigned                    lease_of   [logic [QPN_W-1:0]];
  resend_note_t                   resent_note[logic [QPN_W+PSN_W-1:0]];
  logic                           resend_made;
  logic         [QPN_W+PSN_W-1:0] resend_key;
  logic                           resend_twice;
  logic         [      QPN_W-1:0] twice_qpn;
  logic         [      PSN_W-1:0] twice_psn;

  assign resend_made = bitmap_valid_s2 && bitmap_resend_test_s2 &&
      !bitmap_word_s2[bitmap_resend_psn_s2[WINDOW_W-1:0]] && !bitmap_resend_drop_s2;
  assign resend_key = {bitmap_qpn_s2, bitmap_resend_psn_s2};

  // Count the timeout and go-back rounds of each QP, and note each resend with its round. The
  // shadow tables are dynamic arrays, which take only blocking writes.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    int unsigned round;
    int unsigned lease;
    round = round_of.exists(bitmap_qpn_s2) ? round_of[bitmap_qpn_s2] : 0;
    lease = lease_of.exists(bitmap_qpn_s2) ? lease_of[bitmap_qpn_s2] : 0;
    resend_twice <= 1'b0;
    if (bitmap_valid_s2 && bitmap_resend_clear_s2) round_of[bitmap_qpn_s2] = round + 1;

    // Count the bitmaps each QP borrows, since a new one starts with no resend noted
    if (bitmap_valid_s2 && bitmap_fresh_s2) begin
      lease = lease + 1;
      lease_of[bitmap_qpn_s2] = lease;
    end

    // Start afresh for a QP out of READY, whose number may be used again
    if (mine && (req.error || (ctx_exec_b.cfg.state != QPS_READY))) begin
      round_of[ctx_exec_b.op.qpn] = (round_of.exists(ctx_exec_b.op.qpn) ?
          round_of[ctx_exec_b.op.qpn] : 0) + 1;
    end
    if (resend_made) begin
      // A resend noted near acked_psn stays noted in the context line, and one noted in a
      // bitmap stays noted while the QP keeps that bitmap
      if (resent_note.exists(resend_key) && (resent_note[resend_key].round == round) &&
          (resent_note[resend_key].near_acked || (resent_note[resend_key].tracked &&
          bitmap_held_s2 && (resent_note[resend_key].lease == lease))) &&
          !gdr_psn_before(bitmap_resend_psn_s2, bitmap_window_start_s2)) begin
        resend_twice <= 1'b1;
      end
      resent_note[resend_key] = '{round: round, lease: lease, tracked: bitmap_held_s2,
                                  near_acked: bitmap_resend_near_s2};
      twice_qpn <= bitmap_qpn_s2;
      twice_psn <= bitmap_resend_psn_s2;
    end
  end
  /* verilator lint_on BLKSEQ */

  // A PSN is resent for a selective NAK at most once per round when it lies near acked_psn, or
  // while the QP keeps the bitmap that noted it
  sel_resend_once :
  assert property (@(posedge clk) disable iff (checks_off) !resend_twice)
  else $error("gdr_retx_chk: QP %0d resent PSN 0x%06x twice for selective NAKs in one round",
              twice_qpn, twice_psn);

  errors_past_clients :
  cover property (@(posedge clk) disable iff (checks_off)
      retx_ctx_run_ready && !retx_ctx_client_ready);

  clients_past_parser :
  cover property (@(posedge clk) disable iff (checks_off)
      retx_ctx_client_ready && !retx_ctx_exec_ready);

  pool_empty :
  cover property (@(posedge clk) disable iff (checks_off) !pool_available);

  hole_search :
  cover property (@(posedge clk) disable iff (checks_off) bitmap_search_valid);

  holes_back_to_back :
  cover property (@(posedge clk) disable iff (checks_off) holes_post_valid ##1 holes_post_valid);

endmodule

bind gdr_retx gdr_retx_chk #(
    .HOLE_DEPTH(HOLE_DEPTH)
) u_gdr_retx_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctx_exec_b_valid          (ctx_exec_b_valid),
    .ctx_exec_b                (ctx_exec_b),
    .retx_ctx_req_next         (retx_ctx_req_next),
    .retx_ctx_exec_ready       (retx_ctx_exec_ready),
    .retx_ctx_client_ready     (retx_ctx_client_ready),
    .retx_ctx_run_ready        (retx_ctx_run_ready),
    .exec_err_valid            (exec_err_valid),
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
    .lookup_push               (lookup_push),
    .hole_lookup               (hole_lookup),
    .bitmap_lookup_valid       (bitmap_lookup_valid),
    .lookup_in_ready           (lookup_in_ready),
    .locate_run_valid          (locate_run_valid),
    .run_in_ready              (run_in_ready),
    .exec_timer_valid          (exec_timer_valid),
    .timer_in_ready            (timer_in_ready),
    .err_push                  (err_push),
    .err_in_ready              (err_in_ready),
    .cpl_push                  (cpl_push),
    .cpl_in_ready              (cpl_in_ready),
    .bitmap_post_valid         (bitmap_post_valid),
    .holes_post_valid          (holes_post_valid),
    .bitmap_search_valid       (bitmap_search_valid),
    .holes_count               (holes_count),
    .pool_available            (pool_available),
    .pool_take                 (pool_take),
    .pool_release              (pool_release),
    .pool_free_count           (pool_free_count),
    .retx_place_drop_valid     (retx_place_drop_valid),
    .retx_place_drop_ready     (retx_place_drop_ready),
    .retx_place_drop           (retx_place_drop),
    .bitmap_valid_s2           (u_bitmap.valid_s2),
    .bitmap_qpn_s2             (u_bitmap.post_s2.carry.qpn),
    .bitmap_held_s2            (u_bitmap.op_s2.held),
    .bitmap_window_start_s2    (u_bitmap.op_s2.window_start),
    .bitmap_resend_test_s2     (u_bitmap.op_s2.resend_test),
    .bitmap_resend_psn_s2      (u_bitmap.op_s2.resend_psn),
    .bitmap_resend_clear_s2    (u_bitmap.op_s2.resend_clear),
    .bitmap_word_s2            (u_bitmap.word_s2),
    .bitmap_resend_drop_s2     (u_bitmap.resend_drop_s2),
    .bitmap_resend_near_s2     (u_bitmap.op_s2.resend_near),
    .bitmap_fresh_s2           (u_bitmap.op_s2.fresh)
);
