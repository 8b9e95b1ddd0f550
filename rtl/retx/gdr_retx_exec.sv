// Retransmission execute stage

module gdr_retx_exec
  import gdr_pkg::*;
  import gdr_retx_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         ctx_exec_b_valid,
    input  gdr_pb_exec_t ctx_exec_b,
    output gdr_req_t     retx_ctx_req_next,

    input logic [TICK_W-1:0] regs_tick_count,

    // Holes of earlier rounds are still on their way to the locator
    input logic holes_exec_busy,

    // Bitmap pool
    input  logic             pool_exec_available,
    input  logic [BMP_W-1:0] pool_exec_handle,
    output logic             exec_pool_take,
    output logic             exec_pool_release,
    output logic [BMP_W-1:0] exec_pool_release_handle,

    // SACK ranges of this ACK that reach into the window
    output logic [SACK_RANGES-1:0] exec_marks_valid,

    // Work for the stages after the execute stage, registered
    output logic       exec_post_valid,
    output post_t      exec_post,
    output bitmap_op_t exec_bitmap,

    // Confirm tag, beside the bitmap work
    output logic [gdr_sched_pkg::CONFIRM_TAG_W-1:0] exec_confirm_tag,

    // Timer wheel request, registered
    output logic       exec_timer_valid,
    output timer_req_t exec_timer,

    // Error event to pipeline A, registered
    output logic       exec_err_valid,
    output gdr_pa_op_t exec_err,

    // READ and atomic responses and QP errors for the request table, registered
    output logic                   exec_resp_valid,
    output ort_event_t             exec_resp,
    output logic                   exec_kill_valid,
    output logic                   exec_kill_keep,
    output logic       [QPN_W-1:0] exec_kill_qpn,

    // Open READ and atomic requests of this QP, and requests to send again by range
    output ort_probe_t     exec_probe,
    input  ort_probe_hit_t probe_exec_hit,
    output logic           exec_lookup_valid,
    output ort_lookup_t    exec_lookup,
    // Cells of the other received events, freed through placement, registered
    output logic           exec_drop_valid,
    output gdr_place_req_t exec_drop,

    // Counter pulses, registered
    output logic exec_stat_ack_rx,
    output logic exec_stat_nak_rx,
    output logic exec_stat_cnp_rx,
    output logic exec_stat_stale,
    output logic exec_stat_drop_state,
    output logic exec_stat_fallback,
    output logic exec_stat_timeout,
    output logic exec_stat_retry_err,
    output logic exec_stat_qp_error
);

  localparam int unsigned TAG_LSB = gdr_sched_pkg::CONFIRM_TAG_LSB;
  localparam int unsigned SPAN_W = WINDOW_W + 1;
  localparam int unsigned TAG_W = gdr_sched_pkg::CONFIRM_TAG_W;
  localparam int unsigned TICK_HALF = TICK_W - 1;

  if (PROBE_PSNS != WALK_PSNS) begin : g_bad_probe
    $error("gdr_retx_exec: the probe must cover every PSN the walker passes");
  end

  gdr_pb_op_t                op;
  gdr_req_t                  req;
  gdr_cfg_t                  cfg;
  gdr_ext_ack_t              ack;
  logic                      is_rx;
  logic                      is_retx;
  logic                      is_confirm;
  logic                      is_timer;
  logic                      is_error;
  logic                      is_rdreq;
  logic                      is_db;
  logic                      is_release;
  logic                      mine;
  logic                      live;
  logic         [TICK_W-1:0] new_deadline;
  logic                      unused_fields;

  assign op = ctx_exec_b.op;
  assign req = ctx_exec_b.req;
  assign cfg = ctx_exec_b.cfg;
  assign ack = op.rx.ext.ack;
  assign is_rx = ctx_exec_b_valid && (op.kind == PB_RX);
  assign is_retx = ctx_exec_b_valid && (op.kind == PB_RETX);
  assign is_confirm = ctx_exec_b_valid && (op.kind == PB_CONFIRM);
  assign is_timer = ctx_exec_b_valid && (op.kind == PB_TIMER);
  assign is_error = ctx_exec_b_valid && (op.kind == PB_ERROR);
  assign is_rdreq = ctx_exec_b_valid && (op.kind == PB_RDREQ);
  assign is_db = ctx_exec_b_valid && (op.kind == PB_SQ_DB);
  assign is_release = ctx_exec_b_valid && (op.kind == PB_RELEASE);
  assign mine = is_rx || is_retx || is_confirm || is_timer || is_error || is_rdreq;
  assign live = !req.error && (cfg.state == QPS_READY);
  assign new_deadline = regs_tick_count + TICK_W'(cfg.timeout_ticks);

  assign unused_fields = ^ack.pad;

  // ---------------------------------------------------------------------
  // Received ACK, NAK or CNP
  // ---------------------------------------------------------------------

  logic             rx_whole;
  logic             rx_ack;
  logic             rx_cnp;
  logic             rx_resp;
  logic             rx_drop;
  logic             syn_known;
  logic [PSN_W-1:0] cum_next;
  logic             ack_forward;
  logic             ack_beyond;
  logic             ack_ok;
  logic             ack_move;
  logic             resp_move;
  logic             resp_good;
  logic             resp_progress;
  logic [PSN_W-1:0] acked_new;
  logic             round_active;
  logic             go_back_now;
  logic             sack_fallback;
  logic             seq_goback;
  logic             ack_round;
  logic             nak_error;
  logic [      7:0] nak_status;

  assign rx_whole = (op.rx.kind == RXE_FULL) && op.rx.crc_ok && op.rx.mac_ok;
  assign rx_ack = is_rx && rx_whole && (op.rx.opcode == OP_ACK);
  assign rx_cnp = is_rx && rx_whole && (op.rx.opcode == OP_CNP);
  assign rx_resp = is_rx && ((op.rx.opcode == OP_READ_RESP) || (op.rx.opcode == OP_ATOMIC_RESP));
  assign syn_known = (ack.syndrome <= SYN_NAK_SEL);

  // Free the cells of every event but a response, whose cells the request table frees, once
  // per packet
  assign rx_drop = is_rx && !rx_resp && (op.rx.kind != RXE_TAIL);

  // Take the cumulative PSN when it lies between the acknowledged and the next PSN
  assign cum_next = rx_resp ? op.rx.psn + 1'b1 : ack.cum_psn + 1'b1;
  assign ack_forward = gdr_psn_before(req.acked_psn, cum_next);
  assign ack_beyond = gdr_psn_before(req.next_psn, cum_next);
  assign ack_ok = rx_ack && live && syn_known && !ack_beyond;

  // A whole response acknowledges its request's PSN and every one before it,
  // so a lost ACK never leaves a READ that has its data to time out. The
  // request stays open in the table until its response is complete. While a
  // bitmap is held only ACKs move the acknowledged PSN, because they also
  // clear the marks it passes.
  assign resp_good = rx_resp && live && (op.rx.kind != RXE_HEAD) && op.rx.crc_ok &&
      op.rx.mac_ok;
  assign resp_move = resp_good && !req.bitmap_valid && ack_forward && !ack_beyond;
  assign ack_move = (ack_ok && ack_forward) || resp_move;

  // A whole response of the request at the oldest PSN is progress, while the walker waits
  // at its READ, so it also clears the retry count
  assign resp_progress = resp_good && (op.rx.psn == req.oldest_psn);
  assign acked_new = ack_move ? cum_next : req.acked_psn;

  assign nak_error = ack_ok && ((ack.syndrome == SYN_NAK_ACCESS) ||
      (ack.syndrome == SYN_NAK_INVALID));
  assign nak_status = (ack.syndrome == SYN_NAK_ACCESS) ? CQS_REMOTE_ACCESS : CQS_REMOTE_INVALID;

  // ---------------------------------------------------------------------
  // Receiver-not-ready wait
  // ---------------------------------------------------------------------

  logic       rnr_inside;
  logic       rnr_passed;
  logic       rnr_hold;
  logic       rnr_try;
  logic [7:0] rnr_count_base;
  logic       rnr_error;
  logic       rnr_start;
  logic       rnr_waiting;

  // Take an RNR NAK for a PSN still unacknowledged and already sent
  assign rnr_inside = (ack_move ? !gdr_psn_before(
      ack.nak_psn, cum_next
  ) : !gdr_psn_before(
      ack.nak_psn, req.acked_psn
  )) && gdr_psn_before(
      ack.nak_psn, req.next_psn
  );

  // End the wait early once the refused PSN is acknowledged
  assign rnr_passed = ack_move && gdr_psn_before(req.rnr_psn, cum_next);
  assign rnr_hold = req.rnr_wait && !rnr_passed;

  // Count the waits since the acknowledged PSN last moved
  assign rnr_try = ack_ok && (ack.syndrome == SYN_NAK_RNR) && rnr_inside && !rnr_hold;
  assign rnr_count_base = ack_move ? '0 : req.rnr_count;
  assign rnr_error = rnr_try && (rnr_count_base >= cfg.rnr_retry_limit);
  assign rnr_start = rnr_try && !rnr_error;
  assign rnr_waiting = rnr_hold || rnr_start;

  // Error causes
  logic                              own_error;
  logic [            7:0]            own_status;
  logic                              pb_error_new;
  logic [            7:0]            pb_error_status;
  logic                              modify_error;
  logic                              modify_found;
  logic                              enter_error;

  // ---------------------------------------------------------------------
  // SACK ranges. Every compare below sets an ACK field against one context
  // field, or against the ACK's own cumulative PSN, so all of them run in
  // parallel and only selects follow the move of the acknowledged PSN.
  // ---------------------------------------------------------------------

  logic [SACK_RANGES-1:0]            range_listed;
  logic [SACK_RANGES-1:0][PSN_W-1:0] range_end;
  logic [SACK_RANGES-1:0]            start_before_next;
  logic [SACK_RANGES-1:0]            end_after_acked;
  logic [SACK_RANGES-1:0]            end_after_cum;
  logic [SACK_RANGES-1:0]            end_beyond_next;
  logic [SACK_RANGES-1:0]            end_after_sack_end;
  logic [SACK_RANGES-1:0]            end_after_round_end;
  logic [SACK_RANGES-1:0]            end_after_nak;
  logic [SACK_RANGES-1:0]            range_inside;
  logic [SACK_RANGES-1:0]            range_top;
  logic                              span_open;
  logic                              marks_shown;
  logic [      PSN_W-1:0]            marks_end;
  logic                              top_after_sack_end;
  logic                              top_after_round_end;
  logic                              top_after_nak;

  always_comb begin
    for (int k = 0; k < SACK_RANGES; k++) begin
      range_listed[k] = (ack.sack_count >= 8'(SACK_RANGES - k));
      range_end[k] = ack.sack[k].start + PSN_W'(ack.sack[k].len_m1) + 1'b1;
      start_before_next[k] = gdr_psn_before(ack.sack[k].start, req.next_psn);
      end_after_acked[k] = gdr_psn_before(req.acked_psn, range_end[k]);
      end_after_cum[k] = gdr_psn_before(cum_next, range_end[k]);
      end_beyond_next[k] = gdr_psn_before(req.next_psn, range_end[k]);
      end_after_sack_end[k] = gdr_psn_before(req.sack_end, range_end[k]);
      end_after_round_end[k] = gdr_psn_before(req.round_end, range_end[k]);
      end_after_nak[k] = gdr_psn_before(ack.nak_psn, range_end[k]);
    end
  end

  // Keep the ranges that overlap the span from the acknowledged to the next PSN
  assign span_open = ack_move ? gdr_psn_before(
      cum_next, req.next_psn
  ) : gdr_psn_before(
      req.acked_psn, req.next_psn
  );

  always_comb begin
    for (int k = 0; k < SACK_RANGES; k++) begin
      range_inside[k] = range_listed[k] && start_before_next[k] && span_open &&
          (ack_move ? end_after_cum[k] : end_after_acked[k]);
    end
  end

  assign marks_shown = ack_ok && !nak_error && !rnr_error && (range_inside != '0);
  assign exec_marks_valid = marks_shown ? range_inside : '0;

  // Pick the highest range inside, which comes last on the wire
  always_comb begin
    range_top = '0;
    for (int k = SACK_RANGES - 1; k >= 0; k--) begin
      if (range_inside[k]) range_top = SACK_RANGES'(1) << k;
    end
    marks_end = '0;
    for (int k = 0; k < SACK_RANGES; k++) begin
      if (range_top[k]) marks_end = end_beyond_next[k] ? req.next_psn : range_end[k];
    end
  end

  assign top_after_sack_end = |(range_top & end_after_sack_end);
  assign top_after_round_end = |(range_top & end_after_round_end);
  assign top_after_nak = |(range_top & end_after_nak);

  // ---------------------------------------------------------------------
  // Bitmap borrow, growth and return
  // ---------------------------------------------------------------------

  logic             borrow;
  logic             no_bitmap;
  logic             held_after;
  logic             sack_end_grows;
  logic [PSN_W-1:0] sack_end_next;
  logic             sack_end_reached;
  logic             release_ack;
  logic             release_dead;
  logic             bitmap_release;
  logic             bitmap_write;

  assign borrow = marks_shown && !req.bitmap_valid && pool_exec_available;
  assign no_bitmap = marks_shown && !req.bitmap_valid && !pool_exec_available;
  assign held_after = req.bitmap_valid || borrow;

  // The highest mark moves to the top range's end, clipped to the next PSN
  assign sack_end_grows = marks_shown && (borrow || (top_after_sack_end && gdr_psn_before(
      req.sack_end, req.next_psn
  )));
  assign sack_end_next = sack_end_grows ? marks_end : req.sack_end;

  // Return the bitmap once the acknowledged PSN reaches the highest mark. An ACK that shows
  // marks always leaves one above the acknowledged PSN.
  assign sack_end_reached = ack_move ? !gdr_psn_before(
      cum_next, req.sack_end
  ) : !gdr_psn_before(
      req.acked_psn, req.sack_end
  );
  assign release_ack = ack_ok && req.bitmap_valid && !marks_shown && sack_end_reached;
  assign release_dead = req.bitmap_valid && ((mine && (!live || enter_error)) || is_release);
  assign bitmap_release = release_ack || release_dead;

  // Merge the marks, and clear the positions the acknowledged PSN has passed
  assign bitmap_write = ack_ok && held_after && !bitmap_release && (marks_shown || ack_move);

  assign exec_pool_take = borrow;

  // ---------------------------------------------------------------------
  // Recovery rounds
  // ---------------------------------------------------------------------

  logic             round_end_inside;
  logic [PSN_W-1:0] round_end_live;
  logic             round_end_below_marks;
  logic             hole_round;
  logic             sel_inside;
  logic             nak_below_marks;
  logic             nak_below_round_end;
  logic             sel_covered;
  logic             sel_repeat;
  logic             sel_job;
  logic             sel_queued;
  logic             sel_stale;

  // Go back on a sequence NAK when no round runs, and once per cumulative PSN on SACK
  // ranges that find the pool empty
  assign round_active = (req.cursor != req.round_end);
  assign go_back_now = !ack_move && req.go_back;
  assign sack_fallback = no_bitmap && !go_back_now && !rnr_waiting;
  assign seq_goback = ack_ok && (ack.syndrome == SYN_NAK_SEQ) && !round_active && !rnr_waiting;
  assign ack_round = sack_fallback || seq_goback;

  // Trust an idle round's end only inside the window, so a stale one never hides a hole. The
  // zeroed end of a fresh line is no round at all, and it lies inside a window that spans the
  // PSN wrap.
  assign round_end_inside = req.round_valid && (ack_move ? gdr_psn_before(
      cum_next, req.round_end
  ) : gdr_psn_before(
      req.acked_psn, req.round_end
  )) && !gdr_psn_before(
      req.next_psn, req.round_end
  );
  assign round_end_live = round_end_inside ? req.round_end : acked_new;

  // Search the holes between the last round's end and the highest mark at once
  assign round_end_below_marks = sack_end_grows ? (top_after_round_end && gdr_psn_before(
      req.round_end, req.next_psn
  )) : gdr_psn_before(
      req.round_end, req.sack_end
  );
  assign hole_round = marks_shown && held_after && !round_active && !rnr_waiting &&
      (!round_end_inside || round_end_below_marks);

  // Resend a selectively NAKed PSN that no round covers, and not twice for one NAK
  assign sel_inside = ack_ok && (ack.syndrome == SYN_NAK_SEL) && (ack_move ? !gdr_psn_before(
      ack.nak_psn, cum_next
  ) : !gdr_psn_before(
      ack.nak_psn, req.acked_psn
  )) && gdr_psn_before(
      ack.nak_psn, req.next_psn
  );
  assign nak_below_marks = sack_end_grows ? (top_after_nak && gdr_psn_before(
      ack.nak_psn, req.next_psn
  )) : gdr_psn_before(
      ack.nak_psn, req.sack_end
  );
  assign nak_below_round_end = gdr_psn_before(ack.nak_psn, req.round_end);
  assign sel_covered = ack_round || (hole_round && nak_below_marks) ||
      ((round_active || round_end_inside) && nak_below_round_end);
  assign sel_repeat = req.sel_valid && (req.sel_psn == ack.nak_psn) && !ack_round;
  assign sel_job = sel_inside && !sel_covered && !sel_repeat && !rnr_waiting;

  // Queue the resend behind the holes of an earlier round while they are still being sent. A
  // single job would pass them, and a refused message end resent ahead of the hole before it
  // is refused again and waits for the timeout. An open READ or atomic is looked up instead.
  assign sel_queued = sel_job && !hole_round && holes_exec_busy && !probe_exec_hit.job;
  assign sel_stale = req.sel_valid && (ack_move ? gdr_psn_before(
      req.sel_psn, cum_next
  ) : gdr_psn_before(
      req.sel_psn, req.acked_psn
  ));

  // ---------------------------------------------------------------------
  // Retransmission turn
  // ---------------------------------------------------------------------

  logic             retx_turn;
  logic             cursor_skip;
  logic             retx_job;
  logic [PSN_W-1:0] retx_psn;
  logic [PSN_W-1:0] cursor_step;
  logic [PSN_W-1:0] cursor_after;
  logic             round_after;

  // Skip the cursor over PSNs acknowledged since the round began
  assign retx_turn = is_retx && live && round_active;
  assign cursor_skip = gdr_psn_before(req.cursor, req.acked_psn);
  assign retx_psn = cursor_skip ? req.acked_psn : req.cursor;
  assign cursor_step = cursor_skip ? req.acked_psn + 1'b1 : req.cursor + 1'b1;
  assign retx_job = retx_turn && (!cursor_skip || gdr_psn_before(req.acked_psn, req.round_end));
  assign cursor_after = retx_job ? cursor_step : req.round_end;
  assign round_after = retx_job && (cursor_step != req.round_end);

  // ---------------------------------------------------------------------
  // Confirm
  // ---------------------------------------------------------------------

  logic [PSN_W-1:0] confirm_psn;
  logic             confirm_keep;

  assign confirm_psn = op.aux[PSN_W-1:0];
  assign confirm_keep = live && !gdr_psn_before(
      confirm_psn, req.acked_psn
  ) && gdr_psn_before(
      confirm_psn, req.next_psn
  );

  // ---------------------------------------------------------------------
  // Timer expiry, the only place that frees or re-inserts an entry
  // ---------------------------------------------------------------------

  logic [ TMR_W-1:0] timer_handle;
  logic              timer_own;
  logic              timer_idle;
  logic [TICK_W-1:0] deadline_left;
  logic              deadline_moved;
  logic              retry_out;
  logic              timer_free;
  logic              timer_reinsert;
  logic              timer_timeout;
  logic              timer_retry_err;
  logic              timer_due;
  logic              timer_rnr_end;

  assign timer_handle = op.aux[TMR_W-1:0];
  assign timer_own = req.timer_valid && (req.timer[TMR_W-1:0] == timer_handle);
  assign timer_idle = !live || ((req.acked_psn == req.next_psn) && !probe_exec_hit.any);
  assign deadline_left = req.deadline - regs_tick_count;
  assign deadline_moved = (deadline_left != '0) && !deadline_left[TICK_HALF];
  assign retry_out = (req.retry_count >= cfg.retry_limit);
  assign timer_reinsert = is_timer && timer_own && !timer_idle && deadline_moved;
  assign timer_due = is_timer && timer_own && !timer_idle && !deadline_moved;
  assign timer_timeout = timer_due && !req.rnr_wait && !retry_out;
  assign timer_retry_err = timer_due && !req.rnr_wait && retry_out;
  assign timer_rnr_end = timer_due && req.rnr_wait;
  assign timer_free = is_timer && !timer_reinsert && !timer_timeout && !timer_rnr_end;

  // ---------------------------------------------------------------------
  // READ and atomic requests. The table is probed with this QP's oldest
  // unacknowledged PSN. A job for an open request asks the table for its
  // missing ranges instead, and so does a timeout that finds one.
  // ---------------------------------------------------------------------

  logic             rdreq_fail;
  logic [      7:0] rdreq_status;
  logic             job_lookup;
  logic             timeout_lookup;
  logic             rdreq_kill;
  logic [PSN_W-1:0] timeout_psn;
  logic [PSN_W-1:0] error_psn;

  assign exec_probe.qpn = op.qpn;
  assign exec_probe.base = req.oldest_psn;
  assign exec_probe.job = is_retx ? retx_psn : ack.nak_psn;
  assign exec_probe.acked = acked_new;

  // Kill the open requests of a QP that entered the error state, and of one
  // that a MODIFY took out of READY, on its next operation here. The flush run
  // of a QP in error takes the held requests itself.
  assign rdreq_kill = enter_error || (mine && !live && (probe_exec_hit.any || probe_exec_hit.held));

  assign rdreq_status = op.aux[RETIRE_STATUS_LSB+:8];
  assign rdreq_fail = is_rdreq && live && (rdreq_status != CQS_OK);
  assign job_lookup = (retx_job || sel_job) && probe_exec_hit.job;

  always_comb begin
    timeout_psn = req.oldest_psn;
    for (int k = PROBE_PSNS - 1; k >= 0; k--) begin
      if (probe_exec_hit.block[k]) timeout_psn = req.oldest_psn + PSN_W'(k);
    end
  end

  // An open request at or above acked_psn is resent by the timeout's round,
  // which looks it up in turn
  assign timeout_lookup = timer_timeout && (probe_exec_hit.block != '0) && gdr_psn_before(
      timeout_psn, req.acked_psn
  );

  // ---------------------------------------------------------------------
  // Error state
  // ---------------------------------------------------------------------

  assign own_error = nak_error || rnr_error || timer_retry_err || rdreq_fail;
  assign own_status = nak_error ? nak_status : rnr_error ? CQS_RNR_EXCEEDED :
      rdreq_fail ? rdreq_status : CQS_RETRY_EXCEEDED;
  assign pb_error_new = is_error && !req.error;
  assign pb_error_status = op.aux[ERR_AUX_SEND_SIDE] ? op.aux[ERR_AUX_STATUS_W-1:0] : CQS_FLUSHED;

  // Enter the error state on the first operation after a MODIFY to ERROR, which flushes
  assign modify_error = mine && (cfg.state == QPS_ERROR) && !req.error;

  // Count a MODIFY to ERROR and tell pipeline A, unless pipeline A found it first
  assign modify_found = modify_error && !is_error;
  assign enter_error = own_error || pb_error_new || modify_error;

  // Flush the WQEs that a doorbell adds behind the error run. The producer index is taken on
  // the scheduler's rule, so each WQE is in exactly one run.
  gdr_sched_pkg::sq_db_aux_t db_aux;
  logic                      db_flush;
  logic                      unused_db_fields;

  assign db_aux = gdr_sched_pkg::sq_db_aux_t'(op.aux);
  assign unused_db_fields = ^{db_aux.rsvd, db_aux.inline_valid, db_aux.entry, db_aux.opcode,
      db_aux.inline_len};
  assign db_flush = is_db && req.error && !db_aux.poke && (cfg.state != QPS_RESET) &&
      gdr_sched_pkg::producer_newer(
      db_aux.producer, req.sq_producer
  );

  // ---------------------------------------------------------------------
  // Completion walker: the oldest PSN follows the acknowledged PSN by up to WALK_PSNS PSNs
  // an operation and stops after each message start it crosses, which completes the WQE
  // before it. Only single ring bits are read here, the counts are made after the stage.
  // ---------------------------------------------------------------------

  logic               walk_en;
  logic [  PSN_W-1:0] walk_gap;
  logic [  PSN_W-1:0] next_gap;
  logic [  PSN_W-1:0] walk_psn;
  logic               walk_cross;
  logic               walk_at_next;
  logic               walk_done;
  logic               walk_pending;
  logic               walk_blocked;
  logic               head_sent;
  logic [WALK_PSNS:1] ring_bit;

  assign walk_en   = (is_rx || is_retx || is_confirm || is_timer || is_rdreq) && live && !own_error;
  assign walk_gap  = req.acked_psn - req.oldest_psn;
  assign next_gap  = req.next_psn - req.oldest_psn;
  assign head_sent = (req.oldest_wqe != req.sq_send);

  // Ring bit of oldest_psn + j, read through a ring rotated by the constant j
  always_comb begin
    for (int j = 1; j <= WALK_PSNS; j++) begin
      logic [WINDOW-1:0] rotated;
      rotated = WINDOW'({req.start_ring, req.start_ring} >> j);
      ring_bit[j] = rotated[req.oldest_psn[WINDOW_W-1:0]];
    end
  end

  always_comb begin
    logic stopped;
    stopped = 1'b0;
    walk_psn = req.oldest_psn;
    walk_cross = 1'b0;
    walk_at_next = (next_gap == '0);
    walk_done = (walk_gap == '0);
    walk_blocked = 1'b0;
    for (int j = 1; j <= WALK_PSNS; j++) begin
      // Stay at an open READ or atomic until the table retires it
      if (!stopped && (walk_gap >= PSN_W'(j)) && probe_exec_hit.block[j-1]) begin
        walk_blocked = 1'b1;
        stopped = 1'b1;
      end
      if (!stopped && (walk_gap >= PSN_W'(j))) begin
        walk_psn = req.oldest_psn + PSN_W'(j);
        walk_at_next = (next_gap == PSN_W'(j));
        walk_done = (walk_gap == PSN_W'(j));
        if (walk_at_next ? head_sent : ring_bit[j]) begin
          walk_cross = 1'b1;
          stopped = 1'b1;
        end
      end
    end
  end

  // The retirement of the open request walks on, so a blocked walker waits
  assign walk_pending = ack_move || (!walk_done && !walk_blocked);

  // ---------------------------------------------------------------------
  // Next REQ
  // ---------------------------------------------------------------------

  always_comb begin
    retx_ctx_req_next = req;

    if (ack_move) begin
      retx_ctx_req_next.acked_psn = cum_next;
      retx_ctx_req_next.rnr_count = '0;
      if (!rnr_waiting) retx_ctx_req_next.deadline = new_deadline;
    end

    // Responses of a long READ keep its timer from expiring
    if (rx_resp && live && !rnr_waiting) retx_ctx_req_next.deadline = new_deadline;
    if (ack_ok) retx_ctx_req_next.go_back = sack_fallback || go_back_now;

    // Bitmap
    if (borrow) begin
      retx_ctx_req_next.bitmap_valid = 1'b1;
      retx_ctx_req_next.bitmap = pool_exec_handle;
    end
    if (held_after) retx_ctx_req_next.sack_end = sack_end_next;
    if (bitmap_release) retx_ctx_req_next.bitmap_valid = 1'b0;

    // Rounds
    if (ack_ok && !round_active) begin
      retx_ctx_req_next.cursor = round_end_live;
      retx_ctx_req_next.round_end = round_end_live;
      retx_ctx_req_next.round_valid = 1'b1;
    end
    if (hole_round) begin
      retx_ctx_req_next.cursor = sack_end_next;
      retx_ctx_req_next.round_end = sack_end_next;
      retx_ctx_req_next.round_valid = 1'b1;
    end
    if (ack_round) begin
      retx_ctx_req_next.cursor = acked_new;
      retx_ctx_req_next.round_end = req.next_psn;
      retx_ctx_req_next.round_valid = 1'b1;
      retx_ctx_req_next.sel_valid = 1'b0;
    end
    if (sel_stale) retx_ctx_req_next.sel_valid = 1'b0;
    if (sel_job) begin
      retx_ctx_req_next.sel_valid = 1'b1;
      retx_ctx_req_next.sel_psn   = ack.nak_psn;
    end

    if (retx_turn) retx_ctx_req_next.cursor = cursor_after;

    // Stop the running round and wait out the RNR delay
    if (rnr_passed) retx_ctx_req_next.rnr_wait = 1'b0;
    if (rnr_start) begin
      retx_ctx_req_next.rnr_count = rnr_count_base + 1'b1;
      retx_ctx_req_next.rnr_wait = 1'b1;
      retx_ctx_req_next.rnr_psn = ack.nak_psn;
      retx_ctx_req_next.deadline = regs_tick_count + TICK_W'(cfg.rnr_delay);
      retx_ctx_req_next.cursor = retx_ctx_req_next.round_end;
    end

    // Clear the retry count when the oldest PSN moves or its READ receives data
    if (walk_en && (walk_psn != req.oldest_psn)) retx_ctx_req_next.retry_count = '0;
    if (resp_progress) retx_ctx_req_next.retry_count = '0;

    if (timer_free && timer_own) begin
      retx_ctx_req_next.timer_valid = 1'b0;
      retx_ctx_req_next.rnr_wait = 1'b0;
    end
    // Go back from the oldest PSN on a timeout, and from the refused PSN after an RNR wait
    if (timer_timeout || timer_rnr_end) begin
      retx_ctx_req_next.cursor = timer_rnr_end ? req.rnr_psn : req.oldest_psn;
      retx_ctx_req_next.round_end = req.next_psn;
      retx_ctx_req_next.round_valid = 1'b1;
      retx_ctx_req_next.sel_valid = 1'b0;
      retx_ctx_req_next.deadline = new_deadline;
    end
    if (timer_timeout) retx_ctx_req_next.retry_count = req.retry_count + 1'b1;
    if (timer_rnr_end) retx_ctx_req_next.rnr_wait = 1'b0;

    if (walk_en) begin
      retx_ctx_req_next.oldest_psn = walk_psn;
      if (walk_cross) begin
        retx_ctx_req_next.oldest_wqe   = req.oldest_wqe + 1'b1;
        retx_ctx_req_next.oldest_start = walk_psn;
      end
      if (walk_at_next) retx_ctx_req_next.outstanding = 1'b0;
      retx_ctx_req_next.retx_active = ack_round || timer_timeout || timer_rnr_end ||
          (retx_turn ? round_after : (round_active && !rnr_start)) || walk_pending;
    end

    // Charge every retransmission one MTU at its confirm, where cursor steps, selective resends
    // and holes all pass once, and leave each CNP for the rate limiter
    if (is_confirm && confirm_keep) begin
      retx_ctx_req_next = gdr_rate_pkg::gdr_rate_charge(retx_ctx_req_next, '0, 1'b0,
                                                        gdr_mtu_bytes(cfg.mtu));
    end
    if (rx_cnp && live) begin
      retx_ctx_req_next = gdr_rate_pkg::gdr_rate_cnp(retx_ctx_req_next, regs_tick_count);
    end

    if (mine && !live) begin
      retx_ctx_req_next.retx_active = 1'b0;
      retx_ctx_req_next.rnr_wait = 1'b0;
    end
    if (release_dead) retx_ctx_req_next.bitmap_valid = 1'b0;
    if (enter_error) begin
      retx_ctx_req_next.error = 1'b1;
      retx_ctx_req_next.retx_active = 1'b0;
      retx_ctx_req_next.rnr_wait = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Work after the execute stage
  // ---------------------------------------------------------------------

  logic       post_job;
  logic       post_run;
  logic       post_any;
  post_t      post_d;
  bitmap_op_t bitmap_d;

  // WQEs complete OK up to the first open READ or atomic, and only the
  // walker knows it exactly, so the flush counts from the walker then. A
  // failed request takes the failure itself.
  always_comb begin
    error_psn = probe_exec_hit.below ? req.oldest_psn : acked_new;
    if (rdreq_fail && gdr_psn_before(op.aux[PSN_W-1:0], error_psn)) error_psn = op.aux[PSN_W-1:0];
  end

  assign post_job = (retx_job || (sel_job && !sel_queued)) && !probe_exec_hit.job;
  assign post_run = (walk_en && walk_cross) || (enter_error && (req.oldest_wqe != req.sq_producer)) ||
      db_flush;
  assign post_any = post_job || post_run || bitmap_write || hole_round || sel_queued ||
      is_confirm;

  always_comb begin
    post_d = '0;
    post_d.carry.job = post_job;
    post_d.carry.run = post_run;
    post_d.carry.flush = enter_error;
    post_d.carry.psn = enter_error ? error_psn : retx_job ? retx_psn : ack.nak_psn;
    post_d.start_ring = req.start_ring;
    post_d.carry.oldest_psn = req.oldest_psn;
    post_d.carry.oldest_start = req.oldest_start;
    post_d.carry.oldest_wqe = req.oldest_wqe;
    post_d.carry.acked_psn = enter_error ? error_psn : acked_new;
    post_d.carry.next_psn = req.next_psn;
    post_d.carry.sq_send = req.sq_send;
    post_d.carry.run_end = enter_error ? req.sq_producer : req.oldest_wqe + 1'b1;
    post_d.carry.fail_status = own_error ? own_status : pb_error_new ? pb_error_status :
        CQS_FLUSHED;
    post_d.carry.mtu_shift = mtu_shift_of(cfg.mtu);
    post_d.carry.qpn = op.qpn;
    post_d.carry.slot = ctx_exec_b.slot;
    post_d.carry.cqn = cfg.sq_cqn;
    post_d.carry.peer = gdr_peer_from_cfg(cfg);
    post_d.carry.pd = cfg.pd;
    post_d.carry.sq_base = cfg.sq_base;
    post_d.carry.sq_log_size = cfg.sq_log_size;

    // A run with nothing acknowledged past its first WQE flushes every entry
    if (db_flush) begin
      post_d.carry.flush = 1'b1;
      post_d.carry.oldest_wqe = req.sq_producer;
      post_d.carry.sq_send = req.sq_producer;
      post_d.carry.acked_psn = req.next_psn;
      post_d.carry.run_end = db_aux.producer;
      post_d.carry.fail_status = CQS_FLUSHED;
    end
  end

  always_comb begin
    bitmap_d = '0;
    bitmap_d.write = bitmap_write;
    bitmap_d.fresh = borrow;
    bitmap_d.held = held_after && !bitmap_release;
    bitmap_d.handle = borrow ? pool_exec_handle : req.bitmap[BMP_W-1:0];
    bitmap_d.window_start = acked_new;
    bitmap_d.window_len = SPAN_W'(req.next_psn - acked_new);
    bitmap_d.range_valid = range_inside;
    bitmap_d.ranges = ack.sack;
    bitmap_d.search = hole_round || sel_queued;
    bitmap_d.search_start = sel_queued ? ack.nak_psn : round_end_live;
    bitmap_d.search_len = sel_queued ? SPAN_W'(1) : SPAN_W'(sack_end_next - round_end_live);
    bitmap_d.confirm = is_confirm;
    bitmap_d.confirm_keep = confirm_keep;
    bitmap_d.confirm_psn = confirm_psn;
    if (is_confirm) bitmap_d.held = req.bitmap_valid;
  end

  // Register the results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_post_valid <= 1'b0;
      exec_pool_release <= 1'b0;
      exec_timer_valid <= 1'b0;
      exec_err_valid <= 1'b0;
      exec_resp_valid <= 1'b0;
      exec_kill_valid <= 1'b0;
      exec_kill_keep <= 1'b0;
      exec_lookup_valid <= 1'b0;
      exec_drop_valid <= 1'b0;
      exec_stat_ack_rx <= 1'b0;
      exec_stat_nak_rx <= 1'b0;
      exec_stat_cnp_rx <= 1'b0;
      exec_stat_stale <= 1'b0;
      exec_stat_drop_state <= 1'b0;
      exec_stat_fallback <= 1'b0;
      exec_stat_timeout <= 1'b0;
      exec_stat_retry_err <= 1'b0;
      exec_stat_qp_error <= 1'b0;
    end else begin
      exec_post_valid <= post_any;
      exec_pool_release <= bitmap_release;
      exec_timer_valid <= timer_free || timer_reinsert || timer_timeout || timer_rnr_end;
      exec_err_valid <= own_error || modify_found;
      exec_resp_valid <= rx_resp;
      exec_kill_valid <= rdreq_kill;
      exec_kill_keep <= rdreq_kill && (enter_error || req.error);
      exec_lookup_valid <= job_lookup || timeout_lookup;
      exec_drop_valid <= rx_drop;
      exec_stat_ack_rx <= ack_ok && (ack.syndrome == SYN_ACK);
      exec_stat_nak_rx <= ack_ok && (ack.syndrome != SYN_ACK);
      exec_stat_cnp_rx <= rx_cnp && live;
      exec_stat_stale <= is_rx && live && !rx_cnp && !ack_ok && !rx_resp;
      exec_stat_drop_state <= is_rx && !live;
      exec_stat_fallback <= sack_fallback;
      exec_stat_timeout <= timer_timeout || timer_retry_err;
      exec_stat_retry_err <= timer_retry_err;
      exec_stat_qp_error <= own_error || modify_found;
    end
  end

  always_ff @(posedge clk) begin
    if (post_any) begin
      exec_post   <= post_d;
      exec_bitmap <= bitmap_d;
    end
    if (is_confirm) exec_confirm_tag <= op.aux[TAG_LSB+:TAG_W];
    if (bitmap_release) exec_pool_release_handle <= req.bitmap[BMP_W-1:0];
    if (is_timer) begin
      exec_timer.insert <= timer_reinsert || timer_timeout || timer_rnr_end;
      exec_timer.handle <= timer_handle;
      exec_timer.qpn <= op.qpn;
      exec_timer.deadline <= (timer_timeout || timer_rnr_end) ? new_deadline : req.deadline;
    end
    if (rx_resp) begin
      exec_resp.kind <= op.rx.kind;
      exec_resp.live <= live;
      exec_resp.qpn <= op.qpn;
      exec_resp.psn <= op.rx.psn;
      exec_resp.opcode <= op.rx.opcode;
      exec_resp.tag <= (op.rx.opcode == OP_READ_RESP) ? op.rx.ext.read_resp.tag :
          op.rx.ext.atomic_resp.tag;
      exec_resp.offset <= (op.rx.opcode == OP_READ_RESP) ? op.rx.ext.read_resp.offset : '0;
      exec_resp.head_cell <= op.rx.head_cell;
      exec_resp.pay_offset <= op.rx.pay_offset;
      exec_resp.pay_len <= op.rx.pay_len;
      exec_resp.good <= op.rx.crc_ok && op.rx.mac_ok;
      exec_resp.orig <= op.rx.ext.atomic_resp.orig;
    end
    if (rdreq_kill) exec_kill_qpn <= op.qpn;
    if (job_lookup || timeout_lookup) begin
      exec_lookup.qpn <= op.qpn;
      exec_lookup.psn <= job_lookup ? exec_probe.job : timeout_psn;
    end
    if (rx_drop) begin
      exec_drop <= '0;
      exec_drop.kind <= PL_DROP;
      exec_drop.qpn <= op.qpn;
      exec_drop.head_cell <= op.rx.head_cell;
      exec_drop.pay_offset <= op.rx.pay_offset;
      exec_drop.pay_len <= op.rx.pay_len;
    end
    if (own_error || modify_error) begin
      exec_err <= '0;
      exec_err.kind <= PA_ERROR;
      exec_err.qpn <= op.qpn;
      exec_err.aux <= AUX_W'({1'b1, own_error ? own_status : 8'(CQS_FLUSHED)});
    end
  end

endmodule
