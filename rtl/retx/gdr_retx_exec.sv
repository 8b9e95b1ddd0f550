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
    input  logic         ctx_exec_b_failed,
    output gdr_req_t     retx_ctx_req_next,

    input logic [TICK_W-1:0] regs_tick_count,

    // Holes of earlier rounds are still on their way to the locator
    input logic holes_exec_busy,

    // Room for a turn's job below the job queue's soft limit
    input logic jobs_exec_room,

    // A lookup of the request table has ranges still to issue
    input logic lookups_exec_busy,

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

    // Open READ and atomic requests of this QP
    output ort_probe_t     exec_probe,
    input  ort_probe_hit_t probe_exec_hit,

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
  logic                      failed;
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
  assign failed = ctx_exec_b_valid && ctx_exec_b_failed;
  assign new_deadline = regs_tick_count + TICK_W'(cfg.timeout_ticks);

  assign unused_fields = ^{ack.pad, ack.cum_psn, ack.sack_count};

  // Received events, rounds and timer expiries
  recover_t verdict;

  gdr_retx_recover u_recover (
      .exec_is_rx          (is_rx),
      .exec_is_retx        (is_retx),
      .exec_is_timer       (is_timer),
      .exec_live           (live),
      .exec_failed         (failed),
      .exec_op             (op),
      .exec_req            (req),
      .exec_cfg            (cfg),
      .regs_tick_count     (regs_tick_count),
      .holes_exec_busy     (holes_exec_busy),
      .jobs_exec_room      (jobs_exec_room),
      .lookups_exec_busy   (lookups_exec_busy),
      .pool_exec_available (pool_exec_available),
      .probe_exec_hit      (probe_exec_hit),
      .recover_exec_verdict(verdict)
  );

  assign exec_marks_valid = verdict.marks_shown ? verdict.range_inside : '0;

  // Error causes
  logic             own_error;
  logic [      7:0] own_status;
  logic             pb_error_new;
  logic [      7:0] pb_error_status;
  logic             modify_error;
  logic             modify_found;
  logic             enter_error;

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
  // READ and atomic requests. The table is probed with this QP's oldest
  // unacknowledged PSN. A job for an open request asks the table for its
  // missing ranges instead. A timeout that finds open requests below the
  // acknowledged PSN asks the table to sweep them all, because its round
  // resends nothing there. The lookup passes the bitmap stages like a job, so
  // a marked request is not sent again.
  // ---------------------------------------------------------------------

  logic             rdreq_fail;
  logic [      7:0] rdreq_status;
  logic             job_lookup;
  logic             timeout_lookup;
  logic             post_lookup;
  logic             rdreq_kill;
  logic [PSN_W-1:0] timeout_psn;
  logic [PSN_W-1:0] error_psn;

  assign exec_probe.live = ctx_exec_b_valid && !failed && live;
  assign exec_probe.qpn = op.qpn;
  assign exec_probe.base = req.oldest_psn;
  assign exec_probe.job = is_retx ? verdict.retx_psn : ack.nak_psn;
  assign exec_probe.acked = verdict.acked_new;

  // Kill the open requests of a QP that entered the error state, and of one
  // that a MODIFY took out of READY, on its next operation here. The flush run
  // of a QP in error takes the held requests itself. A failed line reads RESET,
  // but the line in host memory still names the requests, so they stay.
  assign rdreq_kill = !failed && (enter_error || (mine && !live && (probe_exec_hit.any ||
      probe_exec_hit.held)));

  assign rdreq_status = op.aux[RETIRE_STATUS_LSB+:8];
  assign rdreq_fail = is_rdreq && live && (rdreq_status != CQS_OK);
  assign job_lookup = (verdict.retx_job || verdict.sel_job) && probe_exec_hit.job;

  always_comb begin
    timeout_psn = req.oldest_psn;
    for (int k = PROBE_PSNS - 1; k >= 0; k--) begin
      if (probe_exec_hit.block[k]) timeout_psn = req.oldest_psn + PSN_W'(k);
    end
  end

  // Sweep from the first open request below acked_psn. An open request at or
  // above acked_psn is resent by the timeout's round, which looks it up in turn.
  assign timeout_lookup = verdict.timer_timeout && probe_exec_hit.below;
  assign post_lookup = job_lookup || timeout_lookup;

  // ---------------------------------------------------------------------
  // Error state
  // ---------------------------------------------------------------------

  assign own_error = verdict.nak_error || verdict.rnr_error || verdict.timer_retry_err ||
      rdreq_fail;
  assign own_status = verdict.nak_error ? verdict.nak_status :
      verdict.rnr_error ? CQS_RNR_EXCEEDED :
      rdreq_fail ? rdreq_status : CQS_RETRY_EXCEEDED;
  assign pb_error_new = is_error && !req.error;
  assign pb_error_status = op.aux[ERR_AUX_SEND_SIDE] ? op.aux[ERR_AUX_STATUS_W-1:0] : CQS_FLUSHED;

  // Enter the error state on the first operation after a MODIFY to ERROR, which flushes
  assign modify_error = mine && (cfg.state == QPS_ERROR) && !req.error;

  // Count a MODIFY to ERROR and tell pipeline A, unless pipeline A found it first
  assign modify_found = modify_error && !is_error;
  assign enter_error = own_error || pb_error_new || modify_error;

  // Return the bitmap of a QP that leaves READY or enters error
  logic release_dead;
  logic bitmap_release;
  logic bitmap_write;
  logic round_start;
  logic resend_note;
  logic resend_clear;

  assign release_dead = req.bitmap_valid && ((mine && (!live || enter_error)) || is_release);
  assign bitmap_release = verdict.release_ack || release_dead;

  // Merge the marks, and clear the positions the acknowledged PSN has passed
  assign bitmap_write = verdict.ack_ok && verdict.held_after && !bitmap_release &&
      (verdict.marks_shown || verdict.ack_move);

  // Note each selective resend in the bitmap, and forget them all when a timeout or go-back
  // round starts. The context line notes the PSNs near acked_psn as well, so a QP without a
  // bitmap, or one that returns it and borrows another in the round, still finds them.
  assign round_start = verdict.ack_round || verdict.timer_timeout || verdict.timer_rnr_end;
  assign resend_note = verdict.sel_job && verdict.held_after && !bitmap_release;
  assign resend_clear = round_start && verdict.held_after && !bitmap_release;

  assign exec_pool_take = verdict.borrow;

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
  assign walk_pending = verdict.ack_move || (!walk_done && !walk_blocked);

  // ---------------------------------------------------------------------
  // Next REQ
  // ---------------------------------------------------------------------

  always_comb begin
    retx_ctx_req_next = req;

    if (verdict.ack_move) begin
      retx_ctx_req_next.acked_psn = verdict.cum_next;
      retx_ctx_req_next.rnr_count = '0;
      if (!verdict.rnr_waiting) retx_ctx_req_next.deadline = new_deadline;
    end

    // Responses of a long READ keep its timer from expiring
    if (verdict.rx_resp && live && !verdict.rnr_waiting) retx_ctx_req_next.deadline = new_deadline;
    if (verdict.ack_ok) retx_ctx_req_next.go_back = verdict.sack_fallback || verdict.go_back_now;

    // Bitmap
    if (verdict.borrow) begin
      retx_ctx_req_next.bitmap_valid = 1'b1;
      retx_ctx_req_next.bitmap = pool_exec_handle;
    end
    if (verdict.held_after) retx_ctx_req_next.sack_end = verdict.sack_end_next;
    if (bitmap_release) retx_ctx_req_next.bitmap_valid = 1'b0;

    // Rounds
    if (verdict.ack_ok && !verdict.round_active) begin
      retx_ctx_req_next.cursor = verdict.round_end_live;
      retx_ctx_req_next.round_end = verdict.round_end_live;
      retx_ctx_req_next.round_valid = 1'b1;
    end
    if (verdict.hole_round) begin
      retx_ctx_req_next.cursor = verdict.sack_end_next;
      retx_ctx_req_next.round_end = verdict.sack_end_next;
      retx_ctx_req_next.round_valid = 1'b1;
    end
    if (verdict.ack_round) begin
      retx_ctx_req_next.cursor = verdict.acked_new;
      retx_ctx_req_next.round_end = req.next_psn;
      retx_ctx_req_next.round_valid = 1'b1;
      retx_ctx_req_next.sel_valid = 1'b0;
    end
    if (verdict.sel_stale) retx_ctx_req_next.sel_valid = 1'b0;
    if (verdict.sel_job) begin
      retx_ctx_req_next.sel_valid = 1'b1;
      retx_ctx_req_next.sel_psn   = ack.nak_psn;
    end

    // Selective resend notes
    if (verdict.ack_move) retx_ctx_req_next.sel_notes = verdict.notes_kept;
    if (verdict.sel_job && verdict.sel_near) begin
      retx_ctx_req_next.sel_notes[ack.nak_psn[NOTES_W-1:0]] = 1'b1;
    end
    if (round_start) retx_ctx_req_next.sel_notes = '0;

    if (verdict.retx_turn) retx_ctx_req_next.cursor = verdict.cursor_after;

    // Stop the running round and wait out the RNR delay
    if (verdict.rnr_passed) retx_ctx_req_next.rnr_wait = 1'b0;
    if (verdict.rnr_start) begin
      retx_ctx_req_next.rnr_count = verdict.rnr_count_base + 1'b1;
      retx_ctx_req_next.rnr_wait = 1'b1;
      retx_ctx_req_next.rnr_psn = ack.nak_psn;
      retx_ctx_req_next.deadline = regs_tick_count + TICK_W'(cfg.rnr_delay);
      retx_ctx_req_next.cursor = retx_ctx_req_next.round_end;
    end

    // Clear the retry count when the oldest PSN moves or its READ receives data
    if (walk_en && (walk_psn != req.oldest_psn)) retx_ctx_req_next.retry_count = '0;
    if (verdict.resp_progress) retx_ctx_req_next.retry_count = '0;

    if (verdict.timer_free && verdict.timer_own) begin
      retx_ctx_req_next.timer_valid = 1'b0;
      retx_ctx_req_next.rnr_wait = 1'b0;
    end
    // Go back from the oldest PSN on a timeout, and from the refused PSN after an RNR wait
    if (verdict.timer_timeout || verdict.timer_rnr_end) begin
      retx_ctx_req_next.cursor = verdict.timer_rnr_end ? req.rnr_psn : req.oldest_psn;
      retx_ctx_req_next.round_end = req.next_psn;
      retx_ctx_req_next.round_valid = 1'b1;
      retx_ctx_req_next.sel_valid = 1'b0;
      retx_ctx_req_next.deadline = new_deadline;
    end
    if (verdict.timer_timeout) retx_ctx_req_next.retry_count = req.retry_count + 1'b1;
    if (verdict.timer_rnr_end) retx_ctx_req_next.rnr_wait = 1'b0;

    if (walk_en) begin
      retx_ctx_req_next.oldest_psn = walk_psn;
      if (walk_cross) begin
        retx_ctx_req_next.oldest_wqe   = req.oldest_wqe + 1'b1;
        retx_ctx_req_next.oldest_start = walk_psn;
      end
      if (walk_at_next) retx_ctx_req_next.outstanding = 1'b0;
      retx_ctx_req_next.retx_active = verdict.ack_round || verdict.timer_timeout ||
          verdict.timer_rnr_end || walk_pending || (verdict.retx_turn ? verdict.round_after :
          (verdict.round_active && !verdict.rnr_start));
    end

    // Charge every retransmission one MTU at its confirm, where cursor steps, selective resends
    // and holes all pass once, and leave each CNP for the rate limiter
    if (is_confirm && confirm_keep) begin
      retx_ctx_req_next =
          gdr_rate_pkg::gdr_rate_charge(retx_ctx_req_next, '0, 1'b0, gdr_mtu_bytes(cfg.mtu));
    end
    if (verdict.rx_cnp && live) begin
      retx_ctx_req_next = gdr_rate_pkg::gdr_rate_cnp(retx_ctx_req_next, regs_tick_count);
    end

    if (mine && !live) begin
      retx_ctx_req_next.retx_active = 1'b0;
      retx_ctx_req_next.rnr_wait = 1'b0;
    end
    if (release_dead) retx_ctx_req_next.bitmap_valid = 1'b0;
    if (enter_error || (mine && !live)) retx_ctx_req_next.sel_notes = '0;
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

  // WQEs complete OK up to the first open READ or atomic. The flush counts from the first
  // one the probe shows past the walker, or from the walker when it shows none. A failed
  // request takes the failure itself.
  always_comb begin
    error_psn = probe_exec_hit.below ? timeout_psn : verdict.acked_new;
    if (rdreq_fail && gdr_psn_before(op.aux[PSN_W-1:0], error_psn)) error_psn = op.aux[PSN_W-1:0];
  end

  assign post_job = (verdict.retx_job || (verdict.sel_job && !verdict.sel_queued)) &&
      !probe_exec_hit.job;
  assign post_run = (walk_en && walk_cross) ||
      (enter_error && (req.oldest_wqe != req.sq_producer)) ||
      db_flush;
  assign post_any = post_job || post_lookup || post_run || bitmap_write || round_start ||
      verdict.hole_round || verdict.sel_queued || is_confirm;

  always_comb begin
    post_d = '0;
    post_d.carry.job = post_job;
    post_d.carry.lookup = post_lookup;
    post_d.carry.sweep = timeout_lookup;
    post_d.carry.run = post_run;
    post_d.carry.flush = enter_error;
    post_d.carry.psn = enter_error ? error_psn : timeout_lookup ? timeout_psn :
        verdict.retx_job ? verdict.retx_psn : ack.nak_psn;
    post_d.start_ring = req.start_ring;
    post_d.carry.oldest_psn = req.oldest_psn;
    post_d.carry.send_oldest = retx_ctx_req_next.oldest_psn;
    post_d.carry.oldest_start = req.oldest_start;
    post_d.carry.oldest_wqe = req.oldest_wqe;
    post_d.carry.acked_psn = enter_error ? error_psn : verdict.acked_new;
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
    bitmap_d.write = bitmap_write || resend_note || resend_clear;
    bitmap_d.fresh = verdict.borrow;
    bitmap_d.held = verdict.held_after && !bitmap_release;
    bitmap_d.handle = verdict.borrow ? pool_exec_handle : req.bitmap[BMP_W-1:0];
    bitmap_d.window_start = verdict.acked_new;
    bitmap_d.window_len = SPAN_W'(req.next_psn - verdict.acked_new);
    bitmap_d.range_valid = verdict.marks_shown ? verdict.range_inside : '0;
    bitmap_d.ranges = ack.sack;
    bitmap_d.search = verdict.hole_round || verdict.sel_queued;
    bitmap_d.search_start = verdict.sel_queued ? ack.nak_psn : verdict.round_end_live;
    bitmap_d.search_len = verdict.sel_queued ? SPAN_W'(1) :
        SPAN_W'(verdict.sack_end_next - verdict.round_end_live);
    bitmap_d.confirm = is_confirm;
    bitmap_d.confirm_keep = confirm_keep;
    bitmap_d.confirm_psn = confirm_psn;
    bitmap_d.resend_test = verdict.sel_job;
    bitmap_d.resend_psn = ack.nak_psn;
    bitmap_d.resend_clear = round_start;
    bitmap_d.resend_near = verdict.sel_near;
    if (is_confirm) bitmap_d.held = req.bitmap_valid;
  end

  // Deadline of the timer request: kept, set again, or one turn of the wheel for a failed line
  logic [TICK_W-1:0] timer_deadline;

  always_comb begin
    timer_deadline = req.deadline;
    if (verdict.timer_timeout || verdict.timer_rnr_end) timer_deadline = new_deadline;
    if (verdict.timer_park) timer_deadline = regs_tick_count + TICK_W'(FAILED_TIMER_TICKS);
  end

  // Count a packet of a QP that is not live once, at its HEAD. A FULL with a bad CRC or MAC
  // status leaves no trace.
  logic drop_state_head;

  assign drop_state_head = is_rx && !live && ((op.rx.kind == RXE_HEAD) ||
      ((op.rx.kind == RXE_FULL) && op.rx.crc_ok && op.rx.mac_ok));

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
      exec_timer_valid <= verdict.timer_free || verdict.timer_reinsert || verdict.timer_timeout ||
          verdict.timer_rnr_end || verdict.timer_park;
      exec_err_valid <= own_error || modify_found;
      exec_resp_valid <= verdict.rx_resp;
      exec_kill_valid <= rdreq_kill;
      exec_kill_keep <= rdreq_kill && (enter_error || req.error);
      exec_drop_valid <= verdict.rx_drop;
      exec_stat_ack_rx <= verdict.ack_ok && (ack.syndrome == SYN_ACK);
      exec_stat_nak_rx <= verdict.ack_ok && (ack.syndrome != SYN_ACK);
      exec_stat_cnp_rx <= verdict.rx_cnp && live;
      exec_stat_stale <= is_rx && live && !verdict.rx_cnp && !verdict.ack_ok && !verdict.rx_resp;
      exec_stat_drop_state <= drop_state_head;
      exec_stat_fallback <= verdict.sack_fallback;
      exec_stat_timeout <= verdict.timer_timeout || verdict.timer_retry_err;
      exec_stat_retry_err <= verdict.timer_retry_err;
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
      exec_timer.insert <= verdict.timer_reinsert || verdict.timer_timeout ||
          verdict.timer_rnr_end || verdict.timer_park;
      exec_timer.handle <= verdict.timer_handle;
      exec_timer.qpn <= op.qpn;
      exec_timer.deadline <= timer_deadline;
    end
    if (verdict.rx_resp) begin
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
    if (verdict.rx_drop) begin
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
