// Retransmission recovery decisions

module gdr_retx_recover
  import gdr_pkg::*;
  import gdr_retx_pkg::*;
  import gdr_read_req_pkg::*;
(
    // Operation in the execute stage, decoded there
    input logic       exec_is_rx,
    input logic       exec_is_retx,
    input logic       exec_is_timer,
    input logic       exec_live,
    input logic       exec_failed,
    input gdr_pb_op_t exec_op,
    input gdr_req_t   exec_req,
    input gdr_cfg_t   exec_cfg,

    input logic [TICK_W-1:0] regs_tick_count,

    // Holes of earlier rounds are still on their way to the locator
    input logic holes_exec_busy,

    // Room for a turn's job below the job queue's soft limit
    input logic jobs_exec_room,

    // A lookup of the request table has ranges still to issue
    input logic lookups_exec_busy,

    // A bitmap is free in the pool
    input logic pool_exec_available,

    // Open READ and atomic requests of this QP, of which only the job and any bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ort_probe_hit_t probe_exec_hit,
    /* verilator lint_on UNUSEDSIGNAL */

    output recover_t recover_exec_verdict
);

  localparam int unsigned TICK_HALF = TICK_W - 1;

  // Only the requester fields of the context and the ACK fields of the event are read here
  /* verilator lint_off UNUSEDSIGNAL */
  gdr_pb_op_t   op;
  gdr_req_t     req;
  gdr_cfg_t     cfg;
  gdr_ext_ack_t ack;
  /* verilator lint_on UNUSEDSIGNAL */

  assign op  = exec_op;
  assign req = exec_req;
  assign cfg = exec_cfg;
  assign ack = exec_op.rx.ext.ack;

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
  assign rx_ack = exec_is_rx && rx_whole && (op.rx.opcode == OP_ACK);
  assign rx_cnp = exec_is_rx && rx_whole && (op.rx.opcode == OP_CNP);
  assign rx_resp = exec_is_rx && ((op.rx.opcode == OP_READ_RESP) || (op.rx.opcode == OP_ATOMIC_RESP));
  assign syn_known = (ack.syndrome <= SYN_NAK_SEL);

  // Free the cells of every event but a response, whose cells the request table frees, once
  // per packet
  assign rx_drop = exec_is_rx && !rx_resp && (op.rx.kind != RXE_TAIL);

  // Take the cumulative PSN when it lies between the acknowledged and the next PSN
  assign cum_next = rx_resp ? op.rx.psn + 1'b1 : ack.cum_psn + 1'b1;
  assign ack_forward = gdr_psn_before(req.acked_psn, cum_next);
  assign ack_beyond = gdr_psn_before(req.next_psn, cum_next);
  assign ack_ok = rx_ack && exec_live && syn_known && !ack_beyond;

  // A whole response acknowledges its request's PSN and every one before it,
  // so a lost ACK never leaves a READ that has its data to time out. The
  // request stays open in the table until its response is complete. While a
  // bitmap is held only ACKs move the acknowledged PSN, because they also
  // clear the marks it passes.
  assign resp_good = rx_resp && exec_live && (op.rx.kind != RXE_HEAD) && op.rx.crc_ok && op.rx.mac_ok;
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
  logic [PSN_W-1:0] nak_offset;
  logic             sel_near;
  logic             note_hit;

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
  // Start the round whatever the search queue holds, because the ready of a received event
  // kept a place there for it at issue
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
  // A PSN less than NOTES above acked_psn finds its own note, which holds only PSNs from
  // acked_psn on, so the test needs no window mask. Further up only sel_psn is kept.
  assign nak_offset = ack.nak_psn - req.acked_psn;
  assign sel_near = (nak_offset < PSN_W'(NOTES));
  assign note_hit = sel_near && req.sel_notes[ack.nak_psn[NOTES_W-1:0]];
  assign sel_repeat = ((req.sel_valid && (req.sel_psn == ack.nak_psn)) || note_hit) && !ack_round;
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

  // Clear the notes of the PSNs that the acknowledged PSN passes. Position i holds the PSN
  // acked_psn + note_gap[i], and it is passed when that offset is at most the last PSN
  // acknowledged, so the compares wait only for one subtraction.
  logic [PSN_W-1:0]                 cum_last;
  logic [PSN_W-1:0]                 last_offset;
  logic                             notes_all_passed;
  logic [NOTES-1:0][NOTES_W-1:0]    note_gap;
  logic [NOTES-1:0]                 notes_kept;

  assign cum_last = rx_resp ? op.rx.psn : ack.cum_psn;
  assign last_offset = cum_last - req.acked_psn;
  assign notes_all_passed = (last_offset >= PSN_W'(NOTES));

  always_comb begin
    for (int i = 0; i < NOTES; i++) begin
      note_gap[i] = NOTES_W'(i) - req.acked_psn[NOTES_W-1:0];
      notes_kept[i] = req.sel_notes[i] && !(ack_move && (notes_all_passed ||
          (note_gap[i] <= last_offset[NOTES_W-1:0])));
    end
  end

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

  // Decline a turn while the job queue is past its soft limit. The cursor stays and the QP
  // keeps retx_active, so a later turn takes the PSN. A full job queue would hold pipeline B's
  // ready low, and ACKs would wait behind the scheduler's WQE reads. Decline it also while a
  // lookup of the QP still has ranges to issue, so a READ or atomic sent again by the table is
  // made before the round's next job.
  assign retx_turn = exec_is_retx && exec_live && round_active && jobs_exec_room &&
      !lookups_exec_busy;

  // Skip the cursor over PSNs acknowledged since the round began
  assign cursor_skip = gdr_psn_before(req.cursor, req.acked_psn);
  assign retx_psn = cursor_skip ? req.acked_psn : req.cursor;
  assign cursor_step = cursor_skip ? req.acked_psn + 1'b1 : req.cursor + 1'b1;
  assign retx_job = retx_turn && (!cursor_skip || gdr_psn_before(req.acked_psn, req.round_end));
  assign cursor_after = retx_job ? cursor_step : req.round_end;
  assign round_after = retx_job && (cursor_step != req.round_end);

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
  logic              timer_park;
  logic              timer_timeout;
  logic              timer_retry_err;
  logic              timer_due;
  logic              timer_rnr_end;

  assign timer_handle = op.aux[TMR_W-1:0];
  assign timer_own = req.timer_valid && (req.timer[TMR_W-1:0] == timer_handle);
  assign timer_idle = !exec_live || ((req.acked_psn == req.next_psn) && !probe_exec_hit.any);
  assign deadline_left = req.deadline - regs_tick_count;
  assign deadline_moved = (deadline_left != '0) && !deadline_left[TICK_HALF];
  assign retry_out = (req.retry_count >= cfg.retry_limit);
  assign timer_reinsert = exec_is_timer && timer_own && !timer_idle && deadline_moved;
  assign timer_due = exec_is_timer && timer_own && !timer_idle && !deadline_moved;
  assign timer_timeout = timer_due && !req.rnr_wait && !retry_out;
  assign timer_retry_err = timer_due && !req.rnr_wait && retry_out;
  assign timer_rnr_end = timer_due && req.rnr_wait;

  // Put the entry of a failed line back on the wheel, because the line in host memory still
  // names it and a MODIFY that reads the line back resumes the QP with it
  assign timer_park = exec_is_timer && exec_failed;
  assign timer_free = exec_is_timer && !timer_reinsert && !timer_timeout && !timer_rnr_end &&
      !timer_park;

  // Pass the decisions to the rest of the execute stage
  assign recover_exec_verdict.rx_cnp = rx_cnp;
  assign recover_exec_verdict.rx_resp = rx_resp;
  assign recover_exec_verdict.rx_drop = rx_drop;
  assign recover_exec_verdict.ack_ok = ack_ok;
  assign recover_exec_verdict.ack_move = ack_move;
  assign recover_exec_verdict.cum_next = cum_next;
  assign recover_exec_verdict.acked_new = acked_new;
  assign recover_exec_verdict.resp_progress = resp_progress;
  assign recover_exec_verdict.nak_error = nak_error;
  assign recover_exec_verdict.nak_status = nak_status;
  assign recover_exec_verdict.rnr_passed = rnr_passed;
  assign recover_exec_verdict.rnr_error = rnr_error;
  assign recover_exec_verdict.rnr_start = rnr_start;
  assign recover_exec_verdict.rnr_waiting = rnr_waiting;
  assign recover_exec_verdict.rnr_count_base = rnr_count_base;
  assign recover_exec_verdict.marks_shown = marks_shown;
  assign recover_exec_verdict.range_inside = range_inside;
  assign recover_exec_verdict.borrow = borrow;
  assign recover_exec_verdict.held_after = held_after;
  assign recover_exec_verdict.sack_end_next = sack_end_next;
  assign recover_exec_verdict.release_ack = release_ack;
  assign recover_exec_verdict.round_active = round_active;
  assign recover_exec_verdict.go_back_now = go_back_now;
  assign recover_exec_verdict.sack_fallback = sack_fallback;
  assign recover_exec_verdict.ack_round = ack_round;
  assign recover_exec_verdict.round_end_live = round_end_live;
  assign recover_exec_verdict.hole_round = hole_round;
  assign recover_exec_verdict.sel_job = sel_job;
  assign recover_exec_verdict.sel_queued = sel_queued;
  assign recover_exec_verdict.sel_stale = sel_stale;
  assign recover_exec_verdict.sel_near = sel_near;
  assign recover_exec_verdict.notes_kept = notes_kept;
  assign recover_exec_verdict.retx_turn = retx_turn;
  assign recover_exec_verdict.retx_job = retx_job;
  assign recover_exec_verdict.retx_psn = retx_psn;
  assign recover_exec_verdict.cursor_after = cursor_after;
  assign recover_exec_verdict.round_after = round_after;
  assign recover_exec_verdict.timer_handle = timer_handle;
  assign recover_exec_verdict.timer_own = timer_own;
  assign recover_exec_verdict.timer_free = timer_free;
  assign recover_exec_verdict.timer_reinsert = timer_reinsert;
  assign recover_exec_verdict.timer_park = timer_park;
  assign recover_exec_verdict.timer_timeout = timer_timeout;
  assign recover_exec_verdict.timer_retry_err = timer_retry_err;
  assign recover_exec_verdict.timer_rnr_end = timer_rnr_end;

endmodule
