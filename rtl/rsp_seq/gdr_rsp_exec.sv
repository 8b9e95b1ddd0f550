// Responder execute stage

module gdr_rsp_exec
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
  import gdr_recv_pkg::*;
#(
    parameter int ARM_CREDITS = 64,
    localparam int CREDIT_W = $clog2(ARM_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Execute stage of pipeline A
    input  logic         ctx_rspseq_exec_valid,
    input  gdr_pa_exec_t ctx_rspseq_exec,
    output gdr_rsp_t     rspseq_ctx_rsp_next,

    // Registers, time and timer credits
    input logic [       7:0] regs_ack_count,
    input logic [TICK_W-1:0] regs_cnp_interval,
    input logic [TICK_W-1:0] regs_tick_count,
    input logic              ackgen_rspseq_arm_credit,

    // Bitmap tracking
    input  logic                    track_exec_handle_valid,
    input  logic      [  BMP_W-1:0] track_exec_handle,
    input  logic      [BITMAPS-1:0] track_exec_dirty,
    input  logic                    track_exec_end_pool_room,
    input  logic                    track_exec_end_slot_room,
    input  logic                    seq_exec_fail_room,
    input  logic                    seq_exec_ack_room,
    output logic                    exec_track_borrow,
    output logic                    exec_track_mark,
    output logic      [  BMP_W-1:0] exec_track_handle,
    output rsp_post_t               exec_track_post,

    // Packet lanes
    input  logic [ PARK_PTR_W-1:0] park_exec_head,
    input  logic [ PARK_PTR_W-1:0] park_exec_used,
    input  logic                   park_exec_free_valid,
    input  logic [PARK_LANE_W-1:0] park_exec_free_lane,
    output logic [PARK_LANE_W-1:0] exec_park_lane,
    output logic                   exec_park_take,
    output logic                   exec_park_push,
    output logic                   exec_park_release,
    output logic                   exec_park_consume,
    output logic                   exec_park_rewind,

    // READ and atomic hand-over
    input  logic rdat_exec_room_epsn,
    input  logic rdat_exec_room_ahead,
    input  logic rdat_exec_room_held,
    input  logic rdat_exec_done_found,
    output logic exec_rdat_take,
    output logic exec_rdat_held,
    output logic exec_rdat_again,
    output logic exec_rdat_replay,
    output logic exec_rdat_release,
    output logic exec_rdat_flush,
    output logic exec_rdat_clear,

    // Receive queue at the execute stage
    input  logic                     recv_exec_loaded,
    input  logic                     recv_exec_stored,
    input  logic                     recv_exec_fetching,
    input  logic                     recv_exec_read_failed,
    input  logic                     recv_exec_overflow,
    input  gdr_cpl_req_t             recv_exec_cpl,
    input  rq_state_t                recv_exec_state,
    output logic                     exec_recv_rq_db_take,
    output logic                     exec_recv_release,
    output logic                     exec_recv_error_next,
    output logic                     exec_recv_invalid,
    output logic                     exec_recv_accept_ahead,
    output logic                     exec_recv_end_commit,
    output logic                     exec_recv_advance,
    output logic         [PSN_W-1:0] exec_recv_advance_distance,

    // CNPs and error events for the output queues
    output logic           exec_out_cnp_push,
    output gdr_ack_req_t   exec_out_cnp_req,
    output logic           exec_out_err_push,
    output rsp_err_entry_t exec_out_err_entry,

    // Timer arming, for the checker
    output logic                exec_seq_arm,
    output logic [CREDIT_W-1:0] exec_seq_arm_credits
);

  localparam int STATUS_W = 8;

  gdr_pa_exec_t  exec;
  gdr_rx_event_t rx;
  gdr_rsp_t      rsp;
  gdr_cfg_t      cfg;

  assign exec = ctx_rspseq_exec;
  assign rx   = exec.op.rx;
  assign rsp  = exec.rsp;
  assign cfg  = exec.cfg;

  logic unused_fields;
  assign unused_fields = ^{exec.slot, rx.solicited, rx.qpn, rx.oldest_psn};

  // Tick a lies before tick b, modulo 2^32
  function automatic logic tick_before(logic [TICK_W-1:0] a, logic [TICK_W-1:0] b);
    logic [TICK_W-1:0] difference;
    difference = a - b;
    return difference[TICK_W-1];
  endfunction

  // Registered time and register values
  logic [TICK_W-1:0] cnp_limit_q;
  logic [       7:0] ack_limit_q;
  logic [TICK_W-1:0] tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnp_limit_q <= '0;
      ack_limit_q <= '0;
      tick_q      <= '0;
    end else begin
      cnp_limit_q <= regs_tick_count - regs_cnp_interval;
      ack_limit_q <= (regs_ack_count == '0) ? '0 : regs_ack_count - 8'd1;
      tick_q      <= regs_tick_count;
    end
  end

  // Packets of a QP whose lane holds earlier packets join the lane, and a
  // replayed packet runs only while it is the oldest in its lane. A replay
  // that a rewind overtook arrives again later and is ignored here.
  logic rx_event;
  logic replayed;
  logic replay_current;
  logic replay_stale;
  logic park_append;

  assign rx_event = ctx_rspseq_exec_valid && (exec.op.kind == PA_RX);
  assign replayed = exec.op.aux[PARK_AUX_REPLAY];
  assign exec_park_lane = rsp.park_valid ? rsp.park_lane : park_exec_free_lane;
  assign replay_current = rx_event && replayed && rsp.park_valid &&
      (exec.op.aux[PARK_AUX_LANE_LSB+:PARK_LANE_W] == rsp.park_lane) &&
      (exec.op.aux[PARK_AUX_ENTRY_LSB+:PARK_PTR_W] == park_exec_head);
  assign replay_stale = rx_event && replayed && !replay_current;
  assign park_append = rx_event && !replayed && rsp.park_valid;

  // Decode the operation
  logic is_rx;
  logic is_flush;
  logic is_error;
  logic is_rq_db;
  logic is_advance;
  logic is_release;
  logic reset_release;
  logic held;
  logic has_head;
  logic has_tail;
  logic is_full;
  logic frame_ok;
  logic usable;

  assign is_rx = rx_event && !park_append && !replay_stale;
  assign is_flush = ctx_rspseq_exec_valid && (exec.op.kind == PA_ACK_FLUSH);
  assign is_error = ctx_rspseq_exec_valid && (exec.op.kind == PA_ERROR);
  assign is_rq_db = ctx_rspseq_exec_valid && (exec.op.kind == PA_RQ_DB);
  assign is_advance = ctx_rspseq_exec_valid && (exec.op.kind == PA_ADVANCE);
  assign is_release = ctx_rspseq_exec_valid && (exec.op.kind == PA_RELEASE);
  assign held = rsp.bitmap_valid;
  assign is_full = (rx.kind == RXE_FULL);
  assign has_head = is_rx && ((rx.kind == RXE_HEAD) || is_full);
  assign has_tail = is_rx && ((rx.kind == RXE_TAIL) || is_full);
  assign frame_ok = rx.crc_ok && rx.mac_ok;
  assign usable = (cfg.state == QPS_READY) && !rsp.error;

  // Classify the PSN against ePSN
  logic [PSN_W-1:0] psn_delta;
  logic             psn_in_order;
  logic             psn_ahead;
  logic             psn_behind;

  assign psn_delta = rx.psn - rsp.epsn;
  assign psn_in_order = (psn_delta == '0);
  assign psn_ahead = (psn_delta[PSN_W-1:WINDOW_W] == '0) && !psn_in_order;
  assign psn_behind = psn_delta[PSN_W-1] && (psn_delta[PSN_W-2:0] != '0);

  // Opcode classes
  logic op_write;
  logic op_send;
  logic op_read;
  logic op_atomic;
  logic op_rdat;
  logic op_full_mtu;
  logic op_ends;
  logic op_needs_record;

  assign op_write = gdr_op_is_write(rx.opcode);
  assign op_send = gdr_op_is_send(rx.opcode);
  assign op_read = (rx.opcode == OP_READ_REQ);
  assign op_atomic = (rx.opcode == OP_CMP_SWAP) || (rx.opcode == OP_FETCH_ADD);
  assign op_rdat = op_read || op_atomic;
  assign op_ends = gdr_op_is_last(rx.opcode);
  assign op_full_mtu = (op_write || op_send) && !op_ends;
  assign op_needs_record = (op_write && gdr_op_has_imm(rx.opcode)) || (op_send && op_ends);

  // Rights of the QP and length rules
  logic [PLEN_W-1:0] mtu_bytes;
  logic [       4:0] read_limit_log;
  logic              read_len_ok;
  logic              length_ok;
  logic              qp_rights_ok;
  logic              request_valid;

  assign mtu_bytes = gdr_mtu_bytes(cfg.mtu);
  assign qp_rights_ok = (!op_write || cfg.remote_write) && (!op_read || cfg.remote_read) &&
      (!op_atomic || cfg.remote_atomic);

  // A READ may ask for 1 to 256 MTUs, 2^18 to 2^20 bytes at most
  always_comb begin
    unique case (cfg.mtu)
      MTU_1K:  read_limit_log = 5'd18;
      MTU_2K:  read_limit_log = 5'd19;
      default: read_limit_log = 5'd20;
    endcase
  end

  assign read_len_ok = (rx.ext.read_req.len != '0) &&
      ((rx.ext.read_req.len >> read_limit_log) == '0 ||
       (rx.ext.read_req.len == (MLEN_W'(1) << read_limit_log)));
  assign length_ok = (op_full_mtu ? (rx.pay_len == mtu_bytes) : (rx.pay_len <= mtu_bytes)) &&
      (!op_read || read_len_ok);
  assign request_valid = qp_rights_ok && length_ok;

  // Region check of the rkey, domain included
  logic prot_ok;

  assign prot_ok = !exec.op.prot.checked || (exec.op.prot.key_ok && exec.op.prot.bounds_ok &&
      exec.op.prot.rights_ok && (exec.op.prot.pd == cfg.pd));

  // Receive WQE posted for a SEND
  logic [WQE_IDX_W-1:0] rq_posted;
  logic                 wqe_posted;

  assign rq_posted  = rsp.rq_producer - rx.ext.send.ssn[WQE_IDX_W-1:0];
  assign wqe_posted = (rq_posted != '0) && !rq_posted[WQE_IDX_W-1];

  // Take a receive doorbell only when it moves the producer index forward,
  // and never in the RESET state
  logic [WQE_IDX_W-1:0] rq_advance;
  logic                 rq_db_take;

  assign rq_advance = exec.op.aux[WQE_IDX_W-1:0] - rsp.rq_producer;
  assign rq_db_take = is_rq_db && (cfg.state != QPS_RESET) && (rq_advance != '0) &&
      !rq_advance[WQE_IDX_W-1];

  // Receive WQE of a SEND
  logic read_fail;
  logic wait_nak;

  // Verdict at HEAD, checks in their fixed order. A short packet that
  // already failed its CRC or MAC check is dropped without any answer. A
  // message end ahead of ePSN that will find no record is refused here,
  // before RSP is written. Only a WRITE with immediate on a bitmap the QP
  // already holds is left to the next stage, because it takes no record when
  // every PSN before it is marked. A SEND whose receive WQE is still being fetched is dropped
  // without a NAK, and the arrival of a WQE sends one sequence NAK instead,
  // so the requester does not resend into the fetch. A duplicate READ
  // still needs its region check.
  logic head_eval;
  logic head_closed;
  logic head_duplicate;
  logic head_outside;
  logic head_new;
  logic head_refused;
  logic head_refused_ahead;
  logic head_invalid;
  logic head_access_fail;
  logic head_checked;
  logic head_room;
  logic head_ahead;
  logic head_borrow;
  logic head_accept;
  logic head_end_ahead;
  logic head_end_record;
  logic head_no_record;
  logic head_rnr;
  logic head_resource;
  logic head_no_entry;
  logic head_fetching;
  logic park_wait;
  logic seq_nak;
  logic rdat_room;
  logic duplicate_read;
  logic duplicate_atomic;
  logic duplicate_read_drop;
  logic duplicate_silent;

  assign head_eval = has_head && (!is_full || frame_ok);
  assign head_closed = head_eval && !usable;
  assign head_duplicate = head_eval && usable && psn_behind && !(op_read && !prot_ok);
  assign head_outside = head_eval && usable && !psn_in_order && !psn_ahead && !psn_behind;
  assign head_new = head_eval && usable && (psn_in_order || psn_ahead);
  assign head_refused = head_new && (!request_valid || !prot_ok ||
      (op_send && recv_exec_loaded && recv_exec_overflow));
  // A request ahead of ePSN that fails steps 3 to 5 or 9 is dropped like
  // one that finds no bitmap. The requester sends it again for the hole,
  // and it is refused when it arrives at ePSN, so every request before it
  // still lands and completes.
  assign head_refused_ahead = head_refused && psn_ahead;
  assign head_invalid = head_new && psn_in_order &&
      (!request_valid || (op_send && recv_exec_loaded && recv_exec_overflow));
  assign head_access_fail = (head_new && psn_in_order && request_valid && !prot_ok) ||
      (head_eval && usable && psn_behind && op_read && !prot_ok);
  assign head_checked = head_new && !head_refused;
  assign head_room = psn_in_order || held || track_exec_handle_valid;
  assign head_ahead = head_checked && psn_ahead && !head_room;
  assign head_end_ahead = psn_ahead && op_needs_record;
  assign head_end_record = head_checked && head_room && head_end_ahead &&
      (op_send ? recv_exec_loaded : !held);
  assign head_no_record = head_end_record &&
      !(track_exec_end_pool_room && (!held || track_exec_end_slot_room));
  // One READ response entry is kept for the request at ePSN, and a QP holds
  // only a few ahead of it
  assign rdat_room = psn_in_order ? rdat_exec_room_epsn :
      (rdat_exec_room_ahead && rdat_exec_room_held);
  // A HEAD that would take a placement ticket is refused while the failure
  // list keeps no entry for it
  assign head_no_entry = head_checked && head_room && !head_no_record && !seq_exec_fail_room &&
      (op_write || (op_send && wqe_posted && recv_exec_loaded));
  assign head_accept = head_checked && head_room && !head_no_record && !head_no_entry &&
      (op_write || (op_send && recv_exec_loaded) || (op_rdat && rdat_room));
  assign head_borrow = head_accept && psn_ahead && !held;
  assign head_rnr = head_checked && head_room && op_send && !wqe_posted;
  assign head_resource = (head_checked && head_room && op_rdat && !rdat_room) || head_no_entry;
  assign head_fetching = head_checked && head_room && op_send && wqe_posted && !recv_exec_loaded &&
      !park_wait;

  // A duplicate READ older than ePSN runs again when an entry is spare, and
  // a duplicate atomic is answered only from a done record. The others are
  // dropped without an answer.
  assign duplicate_read = head_duplicate && op_read && rdat_exec_room_ahead;
  assign duplicate_read_drop = head_duplicate && op_read && !rdat_exec_room_ahead;
  assign duplicate_atomic = head_duplicate && op_atomic && rdat_exec_done_found;
  assign duplicate_silent = duplicate_read_drop || (head_duplicate && op_atomic && !rdat_exec_done_found);
  assign seq_nak = (head_ahead || (head_refused_ahead && !held)) && !rsp.nak_sent;

  // A SEND whose receive WQE is being read waits in a lane with every later
  // packet of its QP, and the lane is replayed when a WQE of the QP is
  // stored. With no lane free it is dropped as before.
  logic park_room;
  logic park_drop;

  assign park_wait = head_checked && head_room && op_send && wqe_posted && !recv_exec_loaded &&
      recv_exec_fetching && (replay_current || park_exec_free_valid);
  assign exec_park_take = park_wait && !replay_current;
  assign exec_park_rewind = park_wait && replay_current;
  assign exec_park_consume = replay_current && !exec_park_rewind;
  assign park_room = (rx.kind == RXE_HEAD) ? (park_exec_used < PARK_PTR_W'(PARK_DEPTH - 1)) :
      (park_exec_used < PARK_PTR_W'(PARK_DEPTH));
  assign exec_park_push = exec_park_take || (park_append && park_room);
  assign park_drop = park_append && !park_room && (rx.kind != RXE_TAIL);
  assign exec_park_release = ctx_rspseq_exec_valid && rsp.park_valid && (recv_exec_stored ||
      (cfg.state != QPS_READY) || rsp.error || head_invalid || head_access_fail || is_error ||
      read_fail || is_release);

  // Follow-up operation: move ePSN over a marked run or give the bitmap back
  logic [PSN_W-1:0] advance_target;
  logic [PSN_W-1:0] advance_distance;
  logic             advance_own;
  logic             advance_move;
  logic             advance_release;
  logic             release_map;
  logic             tracked;
  logic [BMP_W-1:0] tracked_handle;

  assign advance_target = exec.op.aux[ADV_TARGET_LSB+:PSN_W];
  assign advance_distance = advance_target - rsp.epsn;
  assign advance_own = is_advance && held && usable &&
      (exec.op.aux[ADV_HANDLE_LSB+:BMP_W] == rsp.bitmap);
  assign advance_move = advance_own && !exec.op.aux[ADV_PROBE] && (advance_distance != '0) &&
      (advance_distance <= PSN_W'(WINDOW));
  assign advance_release = advance_own && exec.op.aux[ADV_RELEASE] && (advance_distance == '0) &&
      !rsp.head_accepted && !track_exec_dirty[rsp.bitmap];
  assign release_map = held && (advance_release || (ctx_rspseq_exec_valid &&
      (!usable || is_error || read_fail || head_invalid || head_access_fail || is_release)));
  assign tracked = held || head_borrow;
  assign tracked_handle = held ? rsp.bitmap : track_exec_handle;

  // Commit at TAIL, or at once for a short packet. A packet of a QP that
  // holds a bitmap is marked instead, and answered at once.
  logic settle;
  logic commit;
  logic mark;
  logic ack_due;
  logic arm;
  logic answer_now;
  logic flush_ack;
  logic flush_current;
  logic cnp_send;
  logic cnp_allowed;
  logic err_forward;
  logic err_nak;
  logic modify_error;
  logic [CREDIT_W-1:0] arm_credits_q;

  assign settle = ((has_tail && !is_full && rsp.head_accepted && frame_ok && usable) ||
      (is_full && head_accept)) && (psn_in_order || psn_ahead);
  // An accepted packet ahead of ePSN always marks, so the in-order commit
  // needs no borrow verdict and the loop stays short
  assign commit = settle && !held && psn_in_order;
  assign mark = settle && (held || psn_ahead);
  assign ack_due = rx.ack_req || (rsp.ack_count >= ack_limit_q) || mark ||
      (!rsp.ack_pending && (arm_credits_q == '0));
  assign arm = settle && !ack_due && !rsp.ack_pending;
  // A flush armed before the oldest unacknowledged commit is stale and
  // ignored, because that commit armed a timer entry of its own
  assign flush_current = !tick_before(exec.op.aux[TICK_W-1:0], rsp.ack_time);
  assign flush_ack = is_flush && rsp.ack_pending && usable && flush_current;
  assign err_forward = is_error && !rsp.error && !exec.op.aux[ERR_AUX_FROM_B];

  // Take a MODIFY to ERROR on the first operation after it, and tell pipeline B so that both
  // error bits are set even when the requester side has no operation of its own
  assign modify_error = ctx_rspseq_exec_valid && (cfg.state == QPS_ERROR) && !rsp.error &&
      !is_error && !is_release;

  // A failed translation names the packet's PSN, and acknowledges no PSN at
  // or after it although ePSN may have passed it
  logic             err_names_psn;
  logic [PSN_W-1:0] err_psn;
  logic [PSN_W-1:0] err_psn_delta;

  assign err_names_psn = is_error && exec.op.aux[ERR_AUX_NAMES_PSN];
  assign err_psn = exec.op.aux[ERR_AUX_PSN_LSB+:PSN_W];
  assign err_psn_delta = err_psn - rsp.epsn;

  // Send the NAK of an error that may pass a full ACK queue only while that queue has room. The
  // QP still enters the error state without it, and the peer learns of it by its timeout.
  logic err_nak_room;

  assign err_nak_room = seq_exec_ack_room || !exec.op.aux[ERR_AUX_NAK_SPARE];
  assign err_nak = (err_forward && (cfg.state == QPS_READY) && !exec.op.aux[ERR_AUX_SEND_SIDE] &&
      err_nak_room) || read_fail;
  assign wait_nak = recv_exec_stored && rsp.recv_wait;
  assign read_fail = recv_exec_read_failed && !rsp.error;
  assign answer_now = (settle && ack_due) || (head_duplicate && !duplicate_silent) || seq_nak ||
      head_invalid || head_access_fail || head_rnr || head_resource || head_no_record ||
      flush_ack || err_nak || wait_nak;

  assign cnp_allowed = !tick_before(cnp_limit_q, rsp.cnp_time);
  assign cnp_send = head_eval && usable && rx.ecn_ce && cnp_allowed && !park_wait;

  // Next responder state
  always_comb begin
    rspseq_ctx_rsp_next = rsp;

    if (is_rx) rspseq_ctx_rsp_next.head_accepted = (rx.kind == RXE_HEAD) && head_accept;

    if (commit) begin
      rspseq_ctx_rsp_next.epsn = rsp.epsn + PSN_W'(1);
      rspseq_ctx_rsp_next.nak_sent = 1'b0;
    end else if (seq_nak) begin
      rspseq_ctx_rsp_next.nak_sent = 1'b1;
    end
    if (advance_move) begin
      rspseq_ctx_rsp_next.epsn = advance_target;
      rspseq_ctx_rsp_next.nak_sent = 1'b0;
    end

    if (head_borrow) begin
      rspseq_ctx_rsp_next.bitmap_valid = 1'b1;
      rspseq_ctx_rsp_next.bitmap = track_exec_handle;
    end
    // Drop the open HEAD with the bitmap. Its QP has left READY or is in
    // error, so its TAIL could not commit anyway.
    if (release_map) begin
      rspseq_ctx_rsp_next.bitmap_valid  = 1'b0;
      rspseq_ctx_rsp_next.head_accepted = 1'b0;
    end

    if (answer_now || (is_flush && !usable)) begin
      rspseq_ctx_rsp_next.ack_pending = 1'b0;
      rspseq_ctx_rsp_next.ack_count   = '0;
    end else if (settle) begin
      rspseq_ctx_rsp_next.ack_pending = 1'b1;
      rspseq_ctx_rsp_next.ack_count   = rsp.ack_count + 8'd1;
    end
    if (arm) rspseq_ctx_rsp_next.ack_time = tick_q;

    if (cnp_send) rspseq_ctx_rsp_next.cnp_time = tick_q;
    if (head_invalid || head_access_fail || is_error || read_fail || modify_error) begin
      rspseq_ctx_rsp_next.error = 1'b1;
    end
    if (head_fetching) rspseq_ctx_rsp_next.recv_wait = 1'b1;
    else if (wait_nak) rspseq_ctx_rsp_next.recv_wait = 1'b0;
    if (rq_db_take) rspseq_ctx_rsp_next.rq_producer = exec.op.aux[WQE_IDX_W-1:0];

    rspseq_ctx_rsp_next.expected_ssn = recv_exec_state.expected_ssn;
    rspseq_ctx_rsp_next.rq_consumer = recv_exec_state.consumer;
    rspseq_ctx_rsp_next.rq_prefetch = recv_exec_state.prefetch;
    rspseq_ctx_rsp_next.rq_loaded = recv_exec_state.loaded;
    rspseq_ctx_rsp_next.rq_handles = recv_exec_state.handles;
    rspseq_ctx_rsp_next.rq_end_held = recv_exec_state.end_held;
    rspseq_ctx_rsp_next.rq_end_psn = recv_exec_state.end_psn;

    if (exec_park_take) begin
      rspseq_ctx_rsp_next.park_valid = 1'b1;
      rspseq_ctx_rsp_next.park_lane  = park_exec_free_lane;
    end else if (exec_park_consume && (park_exec_used == PARK_PTR_W'(1))) begin
      rspseq_ctx_rsp_next.park_valid = 1'b0;
    end
  end

  // Timer credits of the ACK generator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_credits_q <= CREDIT_W'(ARM_CREDITS);
    end else if (arm != ackgen_rspseq_arm_credit) begin
      arm_credits_q <= arm ? arm_credits_q - 1'b1 : arm_credits_q + 1'b1;
    end
  end

  // Build the placement request; the ticket is given after the bitmap check
  gdr_place_req_t place_req;
  logic           place_push;

  assign place_push = (has_head && !park_wait) || park_drop;

  always_comb begin
    place_req            = '0;
    place_req.kind       = (head_accept && !op_rdat) ? PL_PLACE : PL_DROP;
    place_req.qpn        = exec.op.qpn;
    place_req.head_cell  = rx.head_cell;
    place_req.pay_offset = rx.pay_offset;
    place_req.pay_len    = rx.pay_len;
    place_req.vaddr      = rx.ext.write.raddr;
    place_req.key        = rx.ext.write.rkey;
    place_req.pd         = cfg.pd;
  end

  // Build the ACK or NAK
  gdr_ack_req_t ack_req;
  gdr_ack_req_t cnp_req;
  logic         ack_push;
  logic         cnp_push;

  assign ack_push = answer_now || arm || err_names_psn;
  assign cnp_push = cnp_send;

  always_comb begin
    ack_req          = '0;
    ack_req.now      = answer_now;
    ack_req.opcode   = OP_ACK;
    ack_req.qpn      = exec.op.qpn;
    ack_req.syndrome = SYN_ACK;
    ack_req.cum_psn  = rsp.epsn - PSN_W'(1);
    ack_req.nak_psn  = rsp.epsn;
    ack_req.peer     = gdr_peer_from_cfg(cfg);
    if (commit) begin
      ack_req.cum_psn = rsp.epsn;
      ack_req.nak_psn = rsp.epsn + PSN_W'(1);
    end
    if (seq_nak) begin
      ack_req.syndrome = SYN_NAK_SEQ;
    end else if (head_invalid) begin
      ack_req.syndrome = SYN_NAK_INVALID;
      ack_req.nak_psn  = rx.psn;
    end else if (head_access_fail) begin
      ack_req.syndrome = SYN_NAK_ACCESS;
      ack_req.nak_psn  = rx.psn;
    end else if (head_rnr) begin
      ack_req.syndrome = SYN_NAK_RNR;
      ack_req.nak_psn  = rx.psn;
    end else if (head_resource || head_no_record) begin
      ack_req.syndrome = SYN_NAK_SEL;
      ack_req.nak_psn  = rx.psn;
    end else if (err_nak) begin
      ack_req.syndrome = SYN_NAK_ACCESS;
      if (err_names_psn) begin
        ack_req.nak_psn = err_psn;
        if (err_psn_delta[PSN_W-1]) ack_req.cum_psn = err_psn - PSN_W'(1);
      end
    end else if (wait_nak) begin
      ack_req.syndrome = SYN_NAK_SEQ;
    end

    cnp_req         = '0;
    cnp_req.now     = 1'b1;
    cnp_req.opcode  = OP_CNP;
    cnp_req.qpn     = exec.op.qpn;
    cnp_req.cum_psn = rsp.epsn - PSN_W'(1);
    cnp_req.peer    = gdr_peer_from_cfg(cfg);
  end

  // Build the completion of a WRITE with immediate
  gdr_cpl_req_t cpl_req;
  logic         cpl_push;

  assign cpl_push = settle && op_needs_record;

  always_comb begin
    cpl_req               = '0;
    cpl_req.cqn           = cfg.rq_cqn;
    cpl_req.cqe.opcode    = WQE_WRITE_IMM;
    cpl_req.cqe.status    = CQS_OK;
    cpl_req.cqe.recv      = 1'b1;
    cpl_req.cqe.imm_valid = 1'b1;
    cpl_req.cqe.qpn       = 32'(exec.op.qpn);
    cpl_req.cqe.byte_len  = rx.ext.write.msg_len;
    cpl_req.cqe.imm       = rx.ext.write.imm;
    cpl_req.fenced        = 1'b1;
  end

  // Build the error event for pipeline B
  gdr_err_event_t err_event;
  logic           err_push;

  // Return a scheduler's error with its send-side mark, so that pipeline B
  // gives its status to the send WQE
  assign exec_out_err_entry.release_req = reset_release;
  assign exec_out_err_entry.send_side = err_forward && exec.op.aux[ERR_AUX_SEND_SIDE];
  assign exec_out_err_entry.error = err_event;

  // A MODIFY to RESET reaches this stage as the receive queue's flush, and
  // pipeline B is told to give back the requester bitmap at once
  assign reset_release = ctx_rspseq_exec_valid && (exec.op.kind == PA_RWQE) &&
      exec.op.aux[RWQE_AUX_FLUSH] && (cfg.state == QPS_RESET);

  assign err_push = head_invalid || head_access_fail || err_forward || read_fail || modify_error ||
      reset_release;

  always_comb begin
    err_event.qpn = exec.op.qpn;
    if (head_invalid) begin
      err_event.status = STATUS_W'(CQS_REMOTE_INVALID);
    end else if (head_access_fail) begin
      err_event.status = STATUS_W'(CQS_REMOTE_ACCESS);
    end else if (read_fail) begin
      err_event.status = STATUS_W'(CQS_DMA_ERROR);
    end else if (modify_error) begin
      err_event.status = STATUS_W'(CQS_FLUSHED);
    end else begin
      err_event.status = exec.op.aux[STATUS_W-1:0];
    end
  end

  // Work for the stages after execute; a NAK naming the packet keeps its PSN
  rsp_post_t post;
  logic      names_epsn;

  assign names_epsn = !(head_invalid || head_access_fail || head_rnr || head_resource ||
      head_no_record || err_names_psn);

  always_comb begin
    post = '0;
    post.qpn = exec.op.qpn;
    post.psn = rx.psn;
    post.epsn_before = rsp.epsn;
    post.epsn_after = rspseq_ctx_rsp_next.epsn;
    post.tracked = tracked;
    post.fresh = head_borrow;
    post.handle = tracked_handle;
    post.verdict = head_accept;
    post.mark = mark;
    post.split_tail = !is_full;
    post.end_ahead = head_end_ahead;
    post.end_tail = has_tail && !is_full && rsp.head_accepted && op_needs_record;
    post.end_wqe = op_send;
    post.still = is_advance && !advance_move && !exec.op.aux[ADV_PROBE];
    post.probe = is_advance && exec.op.aux[ADV_PROBE];
    post.moved = advance_move;
    post.whole = advance_distance == PSN_W'(WINDOW);
    post.release_map = release_map;
    post.place = place_push;
    post.place_req = place_req;
    post.cpl = cpl_push;
    post.cpl_req = op_send ? recv_exec_cpl : cpl_req;
    post.ack = ack_push;
    post.ack_req = ack_req;
    post.names_epsn = names_epsn;
    post.marker = err_names_psn;
    post.drop_window = head_outside;
    post.duplicate = head_duplicate;
    post.drop_qp_state = head_closed;
    post.drop_no_bitmap = head_ahead || head_refused_ahead;
    post.drop_resource = head_resource || head_no_record || head_fetching || duplicate_read_drop ||
      park_drop;
    post.drop_rnr = head_rnr;
    post.access_err = head_invalid || head_access_fail;
    post.qp_error = err_push && !reset_release;
  end

  // Requests to the units beside the execute stage
  assign exec_track_borrow = head_borrow;
  assign exec_track_mark = mark;
  assign exec_track_handle = tracked_handle;
  assign exec_track_post = post;

  assign exec_rdat_take = head_accept && op_rdat;
  assign exec_rdat_held = held || psn_ahead;
  assign exec_rdat_again = duplicate_read;
  assign exec_rdat_replay = duplicate_atomic;
  assign exec_rdat_release = advance_move;
  assign exec_rdat_flush = (is_error && !rsp.error) || read_fail || head_invalid ||
      head_access_fail || (has_head && (cfg.state != QPS_READY)) || is_release;
  assign exec_rdat_clear = head_eval && usable && !head_outside && !park_wait;

  assign exec_recv_rq_db_take = rq_db_take;
  assign exec_recv_release = is_release;
  assign exec_recv_error_next = rsp.error || head_invalid || head_access_fail || is_error ||
      read_fail;
  assign exec_recv_invalid = head_invalid && op_send;
  assign exec_recv_accept_ahead = head_accept && psn_ahead && op_send && op_ends;
  assign exec_recv_end_commit = settle && psn_in_order && op_send && op_ends;
  assign exec_recv_advance = advance_move;
  assign exec_recv_advance_distance = advance_distance;

  assign exec_out_cnp_push = cnp_push;
  assign exec_out_cnp_req = cnp_req;
  assign exec_out_err_push = err_push;

  assign exec_seq_arm = arm;
  assign exec_seq_arm_credits = arm_credits_q;

endmodule
