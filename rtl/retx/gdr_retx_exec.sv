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

    // Work for the stages after the execute stage, registered
    output logic  exec_post_valid,
    output post_t exec_post,

    // Confirm verdict, registered
    output logic                                    exec_confirm_valid,
    output logic [gdr_sched_pkg::CONFIRM_TAG_W-1:0] exec_confirm_tag,
    output logic                                    exec_confirm_keep,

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
    output logic       [QPN_W-1:0] exec_kill_qpn,

    // Counter pulses, registered
    output logic exec_stat_ack_rx,
    output logic exec_stat_nak_rx,
    output logic exec_stat_cnp_rx,
    output logic exec_stat_stale,
    output logic exec_stat_drop_state,
    output logic exec_stat_retx,
    output logic exec_stat_timeout,
    output logic exec_stat_retry_err,
    output logic exec_stat_qp_error
);

  localparam int unsigned TAG_LSB = gdr_sched_pkg::CONFIRM_TAG_LSB;
  localparam int unsigned TAG_W = gdr_sched_pkg::CONFIRM_TAG_W;
  localparam int unsigned TICK_HALF = TICK_W - 1;

  gdr_pb_op_t                op;
  gdr_req_t                  req;
  gdr_cfg_t                  cfg;
  gdr_ext_ack_t              ack;
  logic                      is_rx;
  logic                      is_retx;
  logic                      is_confirm;
  logic                      is_timer;
  logic                      is_error;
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
  assign mine = is_rx || is_retx || is_confirm || is_timer || is_error;
  assign live = !req.error && (cfg.state == QPS_READY);
  assign new_deadline = regs_tick_count + TICK_W'(cfg.timeout_ticks);

  // SACK ranges are marked once the retransmission bitmaps exist
  assign unused_fields = ^{ack.sack, ack.pad};

  // ---------------------------------------------------------------------
  // Received ACK, NAK or CNP
  // ---------------------------------------------------------------------

  logic             rx_whole;
  logic             rx_ack;
  logic             rx_cnp;
  logic             rx_resp;
  logic             syn_known;
  logic [PSN_W-1:0] cum_next;
  logic             ack_forward;
  logic             ack_beyond;
  logic             ack_ok;
  logic             ack_move;
  logic [PSN_W-1:0] acked_new;
  logic             round_active;
  logic             go_back_now;
  logic             sack_fallback;
  logic             seq_goback;
  logic             ack_round;
  logic             sel_job;
  logic             nak_error;
  logic [      7:0] nak_status;

  assign rx_whole = (op.rx.kind == RXE_FULL) && op.rx.crc_ok && op.rx.mac_ok;
  assign rx_ack = is_rx && rx_whole && (op.rx.opcode == OP_ACK);
  assign rx_cnp = is_rx && rx_whole && (op.rx.opcode == OP_CNP);
  assign rx_resp = is_rx && ((op.rx.opcode == OP_READ_RESP) || (op.rx.opcode == OP_ATOMIC_RESP));
  assign syn_known = (ack.syndrome <= SYN_NAK_SEL);

  // Take the cumulative PSN when it lies between the acknowledged and the next PSN
  assign cum_next = ack.cum_psn + 1'b1;
  assign ack_forward = gdr_psn_before(req.acked_psn, cum_next);
  assign ack_beyond = gdr_psn_before(req.next_psn, cum_next);
  assign ack_ok = rx_ack && live && syn_known && !ack_beyond;
  assign ack_move = ack_ok && ack_forward;
  assign acked_new = ack_move ? cum_next : req.acked_psn;

  // Go back on a sequence NAK when no round runs, and once per cumulative PSN on SACK
  // ranges, which this requester cannot mark without a bitmap
  assign round_active = (req.cursor != req.round_end);
  assign go_back_now = !ack_move && req.go_back;
  assign sack_fallback = ack_ok && (ack.syndrome == SYN_ACK) && (ack.sack_count != '0) &&
      !go_back_now;
  assign seq_goback = ack_ok && (ack.syndrome == SYN_NAK_SEQ) && !round_active;
  assign ack_round = sack_fallback || seq_goback;
  assign sel_job = ack_ok && (ack.syndrome == SYN_NAK_SEL) && !gdr_psn_before(
      ack.nak_psn, acked_new
  ) && gdr_psn_before(
      ack.nak_psn, req.next_psn
  );
  assign nak_error = ack_ok && ((ack.syndrome == SYN_NAK_ACCESS) ||
      (ack.syndrome == SYN_NAK_INVALID));
  assign nak_status = (ack.syndrome == SYN_NAK_ACCESS) ? CQS_REMOTE_ACCESS : CQS_REMOTE_INVALID;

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

  assign timer_handle = op.aux[TMR_W-1:0];
  assign timer_own = req.timer_valid && (req.timer[TMR_W-1:0] == timer_handle);
  assign timer_idle = !live || (req.acked_psn == req.next_psn);
  assign deadline_left = req.deadline - regs_tick_count;
  assign deadline_moved = (deadline_left != '0) && !deadline_left[TICK_HALF];
  assign retry_out = (req.retry_count >= cfg.retry_limit);
  assign timer_reinsert = is_timer && timer_own && !timer_idle && deadline_moved;
  assign timer_timeout = is_timer && timer_own && !timer_idle && !deadline_moved && !retry_out;
  assign timer_retry_err = is_timer && timer_own && !timer_idle && !deadline_moved && retry_out;
  assign timer_free = is_timer && !timer_reinsert && !timer_timeout;

  // ---------------------------------------------------------------------
  // Error state
  // ---------------------------------------------------------------------

  logic       own_error;
  logic [7:0] own_status;
  logic       pb_error_new;
  logic [7:0] pb_error_status;
  logic       enter_error;

  assign own_error = nak_error || timer_retry_err;
  assign own_status = nak_error ? nak_status : CQS_RETRY_EXCEEDED;
  assign pb_error_new = is_error && !req.error;
  assign pb_error_status = op.aux[ERR_AUX_SEND_SIDE] ? op.aux[ERR_AUX_STATUS_W-1:0] : CQS_FLUSHED;
  assign enter_error = own_error || pb_error_new;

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
  logic               head_sent;
  logic [WALK_PSNS:1] ring_bit;

  assign walk_en   = (is_rx || is_retx || is_confirm || is_timer) && live && !own_error;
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
    for (int j = 1; j <= WALK_PSNS; j++) begin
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

  assign walk_pending = ack_move || !walk_done;

  // ---------------------------------------------------------------------
  // Next REQ
  // ---------------------------------------------------------------------

  always_comb begin
    retx_ctx_req_next = req;

    if (ack_move) begin
      retx_ctx_req_next.acked_psn = cum_next;
      retx_ctx_req_next.retry_count = '0;
      retx_ctx_req_next.deadline = new_deadline;
    end
    if (ack_ok) retx_ctx_req_next.go_back = sack_fallback || go_back_now;
    if (ack_round) begin
      retx_ctx_req_next.cursor = acked_new;
      retx_ctx_req_next.round_end = req.next_psn;
    end

    if (retx_turn) retx_ctx_req_next.cursor = cursor_after;

    if (timer_free && timer_own) retx_ctx_req_next.timer_valid = 1'b0;
    if (timer_timeout) begin
      retx_ctx_req_next.retry_count = req.retry_count + 1'b1;
      retx_ctx_req_next.cursor = req.oldest_psn;
      retx_ctx_req_next.round_end = req.next_psn;
      retx_ctx_req_next.deadline = new_deadline;
    end

    if (walk_en) begin
      retx_ctx_req_next.oldest_psn = walk_psn;
      if (walk_cross) begin
        retx_ctx_req_next.oldest_wqe   = req.oldest_wqe + 1'b1;
        retx_ctx_req_next.oldest_start = walk_psn;
      end
      if (walk_at_next) retx_ctx_req_next.outstanding = 1'b0;
      retx_ctx_req_next.retx_active = ack_round || timer_timeout ||
          (retx_turn ? round_after : round_active) || walk_pending;
    end

    if (mine && !live) retx_ctx_req_next.retx_active = 1'b0;
    if (enter_error) begin
      retx_ctx_req_next.error = 1'b1;
      retx_ctx_req_next.retx_active = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Work after the execute stage
  // ---------------------------------------------------------------------

  logic  post_job;
  logic  post_run;
  post_t post_d;

  assign post_job = retx_job || sel_job;
  assign post_run = (walk_en && walk_cross) || (enter_error && (req.oldest_wqe != req.sq_producer));

  always_comb begin
    post_d = '0;
    post_d.carry.job = post_job;
    post_d.carry.run = post_run;
    post_d.carry.flush = enter_error;
    post_d.carry.psn = enter_error ? acked_new : retx_job ? retx_psn : ack.nak_psn;
    post_d.start_ring = req.start_ring;
    post_d.carry.oldest_psn = req.oldest_psn;
    post_d.carry.oldest_start = req.oldest_start;
    post_d.carry.oldest_wqe = req.oldest_wqe;
    post_d.carry.acked_psn = acked_new;
    post_d.carry.next_psn = req.next_psn;
    post_d.carry.sq_send = req.sq_send;
    post_d.carry.run_end = enter_error ? req.sq_producer : req.oldest_wqe + 1'b1;
    post_d.carry.fail_status = own_error ? own_status : pb_error_status;
    post_d.carry.mtu_shift = mtu_shift_of(cfg.mtu);
    post_d.carry.qpn = op.qpn;
    post_d.carry.slot = ctx_exec_b.slot;
    post_d.carry.cqn = cfg.sq_cqn;
    post_d.carry.peer = gdr_peer_from_cfg(cfg);
    post_d.carry.pd = cfg.pd;
    post_d.carry.sq_base = cfg.sq_base;
    post_d.carry.sq_log_size = cfg.sq_log_size;
  end

  // Register the results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_post_valid <= 1'b0;
      exec_confirm_valid <= 1'b0;
      exec_timer_valid <= 1'b0;
      exec_err_valid <= 1'b0;
      exec_resp_valid <= 1'b0;
      exec_kill_valid <= 1'b0;
      exec_stat_ack_rx <= 1'b0;
      exec_stat_nak_rx <= 1'b0;
      exec_stat_cnp_rx <= 1'b0;
      exec_stat_stale <= 1'b0;
      exec_stat_drop_state <= 1'b0;
      exec_stat_retx <= 1'b0;
      exec_stat_timeout <= 1'b0;
      exec_stat_retry_err <= 1'b0;
      exec_stat_qp_error <= 1'b0;
    end else begin
      exec_post_valid <= post_job || post_run;
      exec_confirm_valid <= is_confirm;
      exec_timer_valid <= timer_free || timer_reinsert || timer_timeout;
      exec_err_valid <= own_error;
      exec_resp_valid <= rx_resp;
      exec_kill_valid <= enter_error;
      exec_stat_ack_rx <= ack_ok && (ack.syndrome == SYN_ACK);
      exec_stat_nak_rx <= ack_ok && (ack.syndrome != SYN_ACK);
      exec_stat_cnp_rx <= rx_cnp && live;
      exec_stat_stale <= is_rx && live && !rx_cnp && !ack_ok && !rx_resp;
      exec_stat_drop_state <= is_rx && !live;
      exec_stat_retx <= is_confirm && confirm_keep;
      exec_stat_timeout <= timer_timeout || timer_retry_err;
      exec_stat_retry_err <= timer_retry_err;
      exec_stat_qp_error <= own_error;
    end
  end

  always_ff @(posedge clk) begin
    if (post_job || post_run) exec_post <= post_d;
    if (is_confirm) begin
      exec_confirm_tag  <= op.aux[TAG_LSB+:TAG_W];
      exec_confirm_keep <= confirm_keep;
    end
    if (is_timer) begin
      exec_timer.insert <= timer_reinsert || timer_timeout;
      exec_timer.handle <= timer_handle;
      exec_timer.qpn <= op.qpn;
      exec_timer.deadline <= timer_timeout ? new_deadline : req.deadline;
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
    if (enter_error) exec_kill_qpn <= op.qpn;
    if (own_error) begin
      exec_err <= '0;
      exec_err.kind <= PA_ERROR;
      exec_err.qpn <= op.qpn;
      exec_err.aux <= AUX_W'({1'b1, own_status});
    end
  end

endmodule
