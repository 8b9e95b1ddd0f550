// Responder sequence tracker

module gdr_rsp_seq
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
  import gdr_recv_pkg::*;
  import gdr_rdat_pkg::*;
#(
    parameter int EXEC_SLACK = 8,
    parameter int OUT_DEPTH = 32,
    parameter int ARM_CREDITS = 64,
    localparam int CREDIT_W = $clog2(ARM_CREDITS + 1),
    localparam int COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Execute stage of pipeline A
    input  logic         ctx_rspseq_exec_valid,
    input  gdr_pa_exec_t ctx_rspseq_exec,
    output gdr_rsp_t     rspseq_ctx_rsp_next,
    output logic         rspseq_ctx_exec_ready,

    // Registers and time
    input logic [       7:0] regs_ack_count,
    input logic [TICK_W-1:0] regs_cnp_interval,
    input logic [TICK_W-1:0] regs_tick_count,

    // Placement requests
    output logic           rspseq_place_req_valid,
    input  logic           rspseq_place_req_ready,
    output gdr_place_req_t rspseq_place_req,

    // ACK generator requests and timer credits
    output logic         rspseq_ackgen_req_valid,
    input  logic         rspseq_ackgen_req_ready,
    output gdr_ack_req_t rspseq_ackgen_req,
    input  logic         ackgen_rspseq_arm_credit,

    // Responder completions
    output logic         rspseq_cpl_req_valid,
    input  logic         rspseq_cpl_req_ready,
    output gdr_cpl_req_t rspseq_cpl_req,

    // Follow-up operations into pipeline A
    output logic       rspseq_ctx_advance_valid,
    input  logic       rspseq_ctx_advance_ready,
    output gdr_pa_op_t rspseq_ctx_advance,

    // Error events to pipeline B
    output logic       rspseq_ctx_err_valid,
    input  logic       rspseq_ctx_err_ready,
    output gdr_pb_op_t rspseq_ctx_err,

    // Receive queue
    output logic                                           recv_rq_fetch_valid,
    output rq_fetch_t                                      recv_rq_fetch,
    input  logic                                           rq_recv_fetch_room,
    output logic      [  RQ_HANDLE_W-1:0]                  recv_rq_len_handle,
    input  logic      [       MLEN_W-1:0]                  rq_recv_len,
    output logic                                           recv_rq_read_valid,
    output logic      [  RQ_HANDLE_W-1:0]                  recv_rq_read_handle,
    input  rq_wqe_t                                        rq_recv_read_wqe,
    output logic      [RQ_FREE_LANES-1:0]                  recv_rq_free_valid,
    output logic      [RQ_FREE_LANES-1:0][RQ_HANDLE_W-1:0] recv_rq_free_handle,

    // Counter pulses
    output logic rspseq_regs_drop_window,
    output logic rspseq_regs_duplicate,
    output logic rspseq_regs_drop_qp_state,
    output logic rspseq_regs_drop_no_bitmap,
    output logic rspseq_regs_drop_resource,
    output logic rspseq_regs_drop_rnr,
    output logic rspseq_regs_access_err,
    output logic rspseq_regs_qp_error,

    // Pool levels
    output logic [        BMP_W:0] rspseq_regs_free_bitmaps,
    output logic [END_COUNT_W-1:0] rspseq_regs_free_msg_ends,

    // Replay records of the line
    input  gdr_rec_t ctx_rspseq_exec_rec,
    output gdr_rec_t rspseq_ctx_rec_next,

    // QP moved out of READY by a command
    input logic             ctx_rspseq_cmd_flush_valid,
    input logic [QPN_W-1:0] ctx_rspseq_cmd_flush_qpn,

    // READ and atomic responder
    output logic rspseq_rdat_req_valid,
    input logic rdat_rspseq_req_ready,
    output gdr_rdat_req_t rspseq_rdat_req,
    input logic [RDAT_COUNT_W-1:0] rdat_rspseq_free_count,
    output logic rspseq_rdat_release_valid,
    input logic rdat_rspseq_release_ready,
    output gdr_rdat_release_t rspseq_rdat_release,
    output logic rspseq_rdat_flush_valid,
    output logic [QPN_W-1:0] rspseq_rdat_flush_qpn,
    output logic rspseq_rdat_replay_valid,
    input logic rdat_rspseq_replay_ready,
    output gdr_tx_desc_t rspseq_rdat_replay
);

  // An error event whose aux carries the first bit came from pipeline B and
  // is not sent back there. The second marks an error of the send side,
  // which the peer is not told about with an access NAK.
  localparam int ERR_AUX_FROM_B = 8;
  localparam int ERR_AUX_SEND_SIDE = 9;
  localparam int STATUS_W = 8;
  localparam int FREE_MIN = EXEC_SLACK + 1 + TRACK_STAGES;

  if (OUT_DEPTH < FREE_MIN) begin : g_bad_depth
    $error("gdr_rsp_seq: OUT_DEPTH must exceed EXEC_SLACK");
  end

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
  logic                   rx_event;
  logic                   replayed;
  logic                   replay_current;
  logic                   replay_stale;
  logic                   park_append;
  logic [PARK_LANE_W-1:0] park_lane;
  logic [ PARK_PTR_W-1:0] park_head;
  logic [ PARK_PTR_W-1:0] park_used;
  logic                   park_free_valid;
  logic [PARK_LANE_W-1:0] park_free_lane;

  assign rx_event = ctx_rspseq_exec_valid && (exec.op.kind == PA_RX);
  assign replayed = exec.op.aux[PARK_AUX_REPLAY];
  assign park_lane = rsp.park_valid ? rsp.park_lane : park_free_lane;
  assign replay_current = rx_event && replayed && rsp.park_valid &&
      (exec.op.aux[PARK_AUX_LANE_LSB+:PARK_LANE_W] == rsp.park_lane) &&
      (exec.op.aux[PARK_AUX_ENTRY_LSB+:PARK_PTR_W] == park_head);
  assign replay_stale = rx_event && replayed && !replay_current;
  assign park_append = rx_event && !replayed && rsp.park_valid;

  // Decode the operation
  logic is_rx;
  logic is_flush;
  logic is_error;
  logic is_rq_db;
  logic is_advance;
  logic held;
  logic track_seq_handle_valid;
  logic [BMP_W-1:0] track_seq_handle;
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

  // Receive WQE of a SEND, and the receive-queue fields
  logic recv_loaded;
  logic recv_stored;
  logic recv_fetching;
  logic recv_read_failed;
  logic read_fail;
  logic wait_nak;
  logic recv_overflow;
  logic recv_room;
  logic recv_cpl_push;
  gdr_cpl_req_t recv_cpl;
  gdr_cpl_req_t recv_cpl_req;
  gdr_place_req_t recv_place_req;
  rq_state_t recv_state;

  // Verdict at HEAD, checks in their fixed order. A short packet that
  // already failed its CRC or MAC check is dropped without any answer. A
  // message end ahead of ePSN is refused one stage later when no record is
  // left for it. A SEND whose receive WQE is still being fetched is dropped
  // without a NAK, and the arrival of a WQE sends one sequence NAK instead,
  // so the requester does not resend into the fetch. A duplicate READ
  // still needs its region check.
  logic head_eval;
  logic head_closed;
  logic head_duplicate;
  logic head_outside;
  logic head_new;
  logic head_invalid;
  logic head_access_fail;
  logic head_checked;
  logic head_room;
  logic head_ahead;
  logic head_borrow;
  logic head_accept;
  logic head_end_ahead;
  logic head_rnr;
  logic head_resource;
  logic head_fetching;
  logic park_wait;
  logic seq_nak;
  logic rdat_room;
  logic rdat_room_epsn;
  logic rdat_room_ahead;
  logic rdat_done_found;
  logic rdat_ready;
  logic duplicate_read;
  logic duplicate_atomic;
  logic duplicate_read_drop;
  logic duplicate_silent;

  assign head_eval = has_head && (!is_full || frame_ok);
  assign head_closed = head_eval && !usable;
  assign head_duplicate = head_eval && usable && psn_behind && !(op_read && !prot_ok);
  assign head_outside = head_eval && usable && !psn_in_order && !psn_ahead && !psn_behind;
  assign head_new = head_eval && usable && (psn_in_order || psn_ahead);
  assign head_invalid = head_new && (!request_valid || (op_send && recv_loaded && recv_overflow));
  assign head_access_fail = (head_new && request_valid && !prot_ok) ||
      (head_eval && usable && psn_behind && op_read && !prot_ok);
  assign head_checked = head_new && request_valid && prot_ok &&
      !(op_send && recv_loaded && recv_overflow);
  assign head_room = psn_in_order || held || track_seq_handle_valid;
  assign head_ahead = head_checked && psn_ahead && !head_room;
  assign head_end_ahead = psn_ahead && op_needs_record;
  // One READ response entry is kept for the request at ePSN
  assign rdat_room = psn_in_order ? rdat_room_epsn : rdat_room_ahead;
  assign head_accept = head_checked && head_room &&
      (op_write || (op_send && recv_loaded) || (op_rdat && rdat_room));
  assign head_borrow = head_accept && psn_ahead && !held;
  assign head_rnr = head_checked && head_room && op_send && !wqe_posted;
  assign head_resource = head_checked && head_room && op_rdat && !rdat_room;
  assign head_fetching = head_checked && head_room && op_send && wqe_posted && !recv_loaded &&
      !park_wait;

  // A duplicate READ older than ePSN runs again when an entry is spare, and
  // a duplicate atomic is answered only from a done record. The others are
  // dropped without an answer.
  assign duplicate_read = head_duplicate && op_read && rdat_room_ahead;
  assign duplicate_read_drop = head_duplicate && op_read && !rdat_room_ahead;
  assign duplicate_atomic = head_duplicate && op_atomic && rdat_done_found;
  assign duplicate_silent = duplicate_read_drop || (head_duplicate && op_atomic && !rdat_done_found);
  assign seq_nak = head_ahead && !rsp.nak_sent;

  // A SEND whose receive WQE is being read waits in a lane with every later
  // packet of its QP, and the lane is replayed when a WQE of the QP is
  // stored. With no lane free it is dropped as before.
  logic park_take;
  logic park_rewind;
  logic park_consume;
  logic park_room;
  logic park_push;
  logic park_drop;
  logic park_release;

  assign park_wait = head_checked && head_room && op_send && wqe_posted && !recv_loaded &&
      recv_fetching && (replay_current || park_free_valid);
  assign park_take = park_wait && !replay_current;
  assign park_rewind = park_wait && replay_current;
  assign park_consume = replay_current && !park_rewind;
  assign park_room = (rx.kind == RXE_HEAD) ? (park_used < PARK_PTR_W'(PARK_DEPTH - 1)) :
      (park_used < PARK_PTR_W'(PARK_DEPTH));
  assign park_push = park_take || (park_append && park_room);
  assign park_drop = park_append && !park_room && (rx.kind != RXE_TAIL);
  assign park_release = ctx_rspseq_exec_valid && rsp.park_valid && (recv_stored ||
      (cfg.state != QPS_READY) || rsp.error || head_invalid || head_access_fail || is_error ||
      read_fail);

  // Follow-up operation: move ePSN over a marked run or give the bitmap back
  logic [  PSN_W-1:0] advance_target;
  logic [  PSN_W-1:0] advance_distance;
  logic               advance_own;
  logic               advance_move;
  logic               advance_release;
  logic               release_map;
  logic               tracked;
  logic [  BMP_W-1:0] tracked_handle;
  logic [BITMAPS-1:0] track_seq_dirty;

  assign advance_target = exec.op.aux[ADV_TARGET_LSB+:PSN_W];
  assign advance_distance = advance_target - rsp.epsn;
  assign advance_own = is_advance && held && usable &&
      (exec.op.aux[ADV_HANDLE_LSB+:BMP_W] == rsp.bitmap);
  assign advance_move = advance_own && !exec.op.aux[ADV_PROBE] && (advance_distance != '0) &&
      (advance_distance <= PSN_W'(WINDOW));
  assign advance_release = advance_own && exec.op.aux[ADV_RELEASE] && (advance_distance == '0) &&
      !rsp.head_accepted && !track_seq_dirty[rsp.bitmap];
  assign release_map = held && (advance_release || (ctx_rspseq_exec_valid &&
      (!usable || is_error || read_fail || head_invalid || head_access_fail)));
  assign tracked = held || head_borrow;
  assign tracked_handle = held ? rsp.bitmap : track_seq_handle;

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
      !is_error;
  assign err_nak = (err_forward && (cfg.state == QPS_READY) && !exec.op.aux[ERR_AUX_SEND_SIDE]) ||
      read_fail;
  assign wait_nak = recv_stored && rsp.recv_wait;
  assign read_fail = recv_read_failed && !rsp.error;
  assign answer_now = (settle && ack_due) || (head_duplicate && !duplicate_silent) || seq_nak ||
      head_invalid || head_access_fail || head_rnr || head_resource || flush_ack || err_nak ||
      wait_nak;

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
      rspseq_ctx_rsp_next.bitmap = track_seq_handle;
    end
    if (release_map) rspseq_ctx_rsp_next.bitmap_valid = 1'b0;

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

    rspseq_ctx_rsp_next.expected_ssn = recv_state.expected_ssn;
    rspseq_ctx_rsp_next.rq_consumer = recv_state.consumer;
    rspseq_ctx_rsp_next.rq_prefetch = recv_state.prefetch;
    rspseq_ctx_rsp_next.rq_loaded = recv_state.loaded;
    rspseq_ctx_rsp_next.rq_handles = recv_state.handles;
    rspseq_ctx_rsp_next.rq_end_held = recv_state.end_held;
    rspseq_ctx_rsp_next.rq_end_psn = recv_state.end_psn;

    if (park_take) begin
      rspseq_ctx_rsp_next.park_valid = 1'b1;
      rspseq_ctx_rsp_next.park_lane  = park_free_lane;
    end else if (park_consume && (park_used == PARK_PTR_W'(1))) begin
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

  assign ack_push = answer_now || arm;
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
    end else if (head_resource) begin
      ack_req.syndrome = SYN_NAK_SEL;
      ack_req.nak_psn  = rx.psn;
    end else if (err_nak) begin
      ack_req.syndrome = SYN_NAK_ACCESS;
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
  typedef struct packed {
    logic           send_side;
    gdr_err_event_t error;
  } err_entry_t;

  err_entry_t err_entry_in;
  err_entry_t err_entry_out;

  assign err_entry_in.send_side = err_forward && exec.op.aux[ERR_AUX_SEND_SIDE];
  assign err_entry_in.error = err_event;

  assign err_push = head_invalid || head_access_fail || err_forward || read_fail || modify_error;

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

  assign names_epsn = !(head_invalid || head_access_fail || head_rnr || head_resource);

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
    post.still = is_advance && !advance_move && !exec.op.aux[ADV_PROBE];
    post.probe = is_advance && exec.op.aux[ADV_PROBE];
    post.moved = advance_move;
    post.whole = advance_distance == PSN_W'(WINDOW);
    post.release_map = release_map;
    post.place = place_push;
    post.place_req = place_req;
    post.cpl = cpl_push;
    post.cpl_req = op_send ? recv_cpl : cpl_req;
    post.ack = ack_push;
    post.ack_req = ack_req;
    post.names_epsn = names_epsn;
    post.drop_window = head_outside;
    post.duplicate = head_duplicate;
    post.drop_qp_state = head_closed;
    post.drop_no_bitmap = head_ahead;
    post.drop_resource = head_resource || head_fetching || duplicate_read_drop || park_drop;
    post.drop_rnr = head_rnr;
    post.access_err = head_invalid || head_access_fail;
    post.qp_error = err_push;
  end

  // Bitmaps, follow-up operations and the SACK search
  logic                       track_seq_place_push;
  gdr_place_req_t             track_seq_place_req;
  logic                       track_seq_cpl_push;
  gdr_cpl_req_t               track_seq_cpl_req;
  logic                       track_seq_duplicate;
  logic                       track_sack_work_valid;
  sack_work_t                 track_sack_work;
  logic                       sack_seq_ack_push;
  gdr_ack_req_t               sack_seq_ack_req;
  logic                       track_epsn_valid;
  logic           [QPN_W-1:0] track_epsn_qpn;
  logic           [PSN_W-1:0] track_epsn_psn;
  logic                       track_advance_valid;
  logic                       track_advance_ready;
  gdr_pa_op_t                 track_advance;

  gdr_rsp_track u_track (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_track_read_valid     (ctx_rspseq_exec_valid && held),
      .seq_track_read_handle    (rsp.bitmap),
      .seq_track_borrow         (head_borrow),
      .seq_track_borrow_qpn     (exec.op.qpn),
      .track_seq_handle_valid   (track_seq_handle_valid),
      .track_seq_handle         (track_seq_handle),
      .seq_track_dirty_set      (mark),
      .seq_track_dirty_handle   (tracked_handle),
      .track_seq_dirty          (track_seq_dirty),
      .seq_track_post_valid     (ctx_rspseq_exec_valid),
      .seq_track_post           (post),
      .track_seq_place_push     (track_seq_place_push),
      .track_seq_place_req      (track_seq_place_req),
      .track_seq_cpl_push       (track_seq_cpl_push),
      .track_seq_cpl_req        (track_seq_cpl_req),
      .track_seq_duplicate      (track_seq_duplicate),
      .track_sack_work_valid    (track_sack_work_valid),
      .track_sack_work          (track_sack_work),
      .track_ctx_advance_valid  (track_advance_valid),
      .track_ctx_advance_ready  (track_advance_ready),
      .track_ctx_advance        (track_advance),
      .track_epsn_valid         (track_epsn_valid),
      .track_epsn_qpn           (track_epsn_qpn),
      .track_epsn_psn           (track_epsn_psn),
      .track_regs_drop_window   (rspseq_regs_drop_window),
      .track_regs_duplicate     (rspseq_regs_duplicate),
      .track_regs_drop_qp_state (rspseq_regs_drop_qp_state),
      .track_regs_drop_no_bitmap(rspseq_regs_drop_no_bitmap),
      .track_regs_drop_resource (rspseq_regs_drop_resource),
      .track_regs_drop_rnr      (rspseq_regs_drop_rnr),
      .track_regs_access_err    (rspseq_regs_access_err),
      .track_regs_qp_error      (rspseq_regs_qp_error),
      .track_regs_free_bitmaps  (rspseq_regs_free_bitmaps),
      .track_regs_free_msg_ends (rspseq_regs_free_msg_ends)
  );

  // Lanes of waiting packets
  park_entry_t park_entry;
  logic        park_replay_valid;
  logic        park_replay_ready;
  gdr_pa_op_t  park_replay;

  assign park_entry.qpn  = exec.op.qpn;
  assign park_entry.rx   = rx;
  assign park_entry.prot = exec.op.prot;

  gdr_recv_park u_park (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_park_lane        (park_lane),
      .park_seq_head        (park_head),
      .park_seq_used        (park_used),
      .park_seq_free_valid  (park_free_valid),
      .park_seq_free_lane   (park_free_lane),
      .seq_park_take        (park_take),
      .seq_park_push        (park_push),
      .seq_park_entry       (park_entry),
      .seq_park_release     (park_release),
      .seq_park_consume     (park_consume),
      .seq_park_rewind      (park_rewind),
      .park_ctx_replay_valid(park_replay_valid),
      .park_ctx_replay_ready(park_replay_ready),
      .park_ctx_replay      (park_replay)
  );

  // Follow-ups and replays share the client port of pipeline A
  gdr_merge2 #(
      .T(gdr_pa_op_t)
  ) u_advance_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .a_valid  (track_advance_valid),
      .a_ready  (track_advance_ready),
      .a_data   (track_advance),
      .b_valid  (park_replay_valid),
      .b_ready  (park_replay_ready),
      .b_data   (park_replay),
      .out_valid(rspseq_ctx_advance_valid),
      .out_ready(rspseq_ctx_advance_ready),
      .out_data (rspseq_ctx_advance)
  );

  // Hand READs and atomics to the responder
  logic rdat_held;
  logic rdat_flush;
  logic rdat_clear;

  assign rdat_held = held || psn_ahead;
  assign rdat_flush = (is_error && !rsp.error) || read_fail || head_invalid || head_access_fail ||
      (has_head && (cfg.state != QPS_READY));
  assign rdat_clear = head_eval && usable && !head_outside && !park_wait;

  gdr_rsp_rdat #(
      .DEPTH   (OUT_DEPTH),
      .FREE_MIN(FREE_MIN)
  ) u_rdat (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctx_rspseq_exec_valid    (ctx_rspseq_exec_valid),
      .ctx_rspseq_exec          (ctx_rspseq_exec),
      .seq_rdat_take            (head_accept && op_rdat),
      .seq_rdat_held            (rdat_held),
      .seq_rdat_again           (duplicate_read),
      .seq_rdat_replay          (duplicate_atomic),
      .seq_rdat_release         (advance_move),
      .seq_rdat_flush           (rdat_flush),
      .seq_rdat_clear           (rdat_clear),
      .rdat_seq_room_epsn       (rdat_room_epsn),
      .rdat_seq_room_ahead      (rdat_room_ahead),
      .rdat_seq_done_found      (rdat_done_found),
      .rdat_seq_ready           (rdat_ready),
      .ctx_rspseq_exec_rec      (ctx_rspseq_exec_rec),
      .ctx_rspseq_cmd_flush_valid(ctx_rspseq_cmd_flush_valid),
      .ctx_rspseq_cmd_flush_qpn (ctx_rspseq_cmd_flush_qpn),
      .rspseq_ctx_rec_next      (rspseq_ctx_rec_next),
      .track_seq_duplicate      (track_seq_duplicate),
      .track_seq_place_push     (track_seq_place_push),
      .track_seq_place_req      (track_seq_place_req),
      .rspseq_rdat_req_valid    (rspseq_rdat_req_valid),
      .rdat_rspseq_req_ready    (rdat_rspseq_req_ready),
      .rspseq_rdat_req          (rspseq_rdat_req),
      .rdat_rspseq_free_count   (rdat_rspseq_free_count),
      .rspseq_rdat_release_valid(rspseq_rdat_release_valid),
      .rdat_rspseq_release_ready(rdat_rspseq_release_ready),
      .rspseq_rdat_release      (rspseq_rdat_release),
      .rspseq_rdat_flush_valid  (rspseq_rdat_flush_valid),
      .rspseq_rdat_flush_qpn    (rspseq_rdat_flush_qpn),
      .rspseq_rdat_replay_valid (rspseq_rdat_replay_valid),
      .rdat_rspseq_replay_ready (rdat_rspseq_replay_ready),
      .rspseq_rdat_replay       (rspseq_rdat_replay)
  );

  gdr_rsp_sack u_sack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .track_sack_work_valid(track_sack_work_valid),
      .track_sack_work      (track_sack_work),
      .sack_seq_ack_push    (sack_seq_ack_push),
      .sack_seq_ack_req     (sack_seq_ack_req)
  );

  // Output queues
  logic           [COUNT_W-1:0] place_fill;
  logic           [COUNT_W-1:0] ack_fill;
  logic           [COUNT_W-1:0] cnp_fill;
  logic           [COUNT_W-1:0] cpl_fill;
  logic           [COUNT_W-1:0] err_fill;
  logic                         place_in_ready;
  logic                         unused_place_almost_full;
  logic                         ack_in_ready;
  logic                         unused_ack_almost_full;
  logic                         cnp_in_ready;
  logic                         unused_cnp_almost_full;
  logic                         cpl_in_ready;
  logic                         unused_cpl_almost_full;
  logic                         err_in_ready;
  logic                         unused_err_almost_full;
  logic                         ack_out_valid;
  logic                         ack_out_ready;
  gdr_ack_req_t                 ack_out;
  logic                         cnp_out_valid;
  logic                         cnp_out_ready;
  gdr_ack_req_t                 cnp_out;
  gdr_err_event_t               err_out;

  assign err_out = err_entry_out.error;

  gdr_fifo #(
      .T    (gdr_place_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_place_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (track_seq_place_push),
      .in_ready   (place_in_ready),
      .in_data    (recv_place_req),
      .out_valid  (rspseq_place_req_valid),
      .out_ready  (rspseq_place_req_ready),
      .out_data   (rspseq_place_req),
      .count      (place_fill),
      .almost_full(unused_place_almost_full)
  );

  gdr_fifo #(
      .T    (gdr_ack_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_ack_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (sack_seq_ack_push),
      .in_ready   (ack_in_ready),
      .in_data    (sack_seq_ack_req),
      .out_valid  (ack_out_valid),
      .out_ready  (ack_out_ready),
      .out_data   (ack_out),
      .count      (ack_fill),
      .almost_full(unused_ack_almost_full)
  );

  gdr_fifo #(
      .T    (gdr_ack_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_cnp_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (cnp_push),
      .in_ready   (cnp_in_ready),
      .in_data    (cnp_req),
      .out_valid  (cnp_out_valid),
      .out_ready  (cnp_out_ready),
      .out_data   (cnp_out),
      .count      (cnp_fill),
      .almost_full(unused_cnp_almost_full)
  );

  gdr_fifo #(
      .T    (gdr_cpl_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_cpl_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (recv_cpl_push),
      .in_ready   (cpl_in_ready),
      .in_data    (recv_cpl_req),
      .out_valid  (rspseq_cpl_req_valid),
      .out_ready  (rspseq_cpl_req_ready),
      .out_data   (rspseq_cpl_req),
      .count      (cpl_fill),
      .almost_full(unused_cpl_almost_full)
  );

  gdr_fifo #(
      .T    (err_entry_t),
      .DEPTH(OUT_DEPTH)
  ) u_err_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (err_push),
      .in_ready   (err_in_ready),
      .in_data    (err_entry_in),
      .out_valid  (rspseq_ctx_err_valid),
      .out_ready  (rspseq_ctx_err_ready),
      .out_data   (err_entry_out),
      .count      (err_fill),
      .almost_full(unused_err_almost_full)
  );

  // Receive-queue state and requests
  gdr_recv_exec #(
      .SLACK         (FREE_MIN),
      .CPL_COUNT_W   (COUNT_W),
      .CPL_WALK_LIMIT(OUT_DEPTH - FREE_MIN - 1)
  ) u_recv_exec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_recv_exec_valid (ctx_rspseq_exec_valid),
      .seq_recv_exec       (ctx_rspseq_exec),
      .seq_recv_rq_db_take (rq_db_take),
      .seq_recv_error_next (rsp.error || head_invalid || head_access_fail || is_error || read_fail),
      .seq_recv_invalid    (head_invalid && op_send),
      .seq_recv_accept_ahead(head_accept && psn_ahead && op_send && op_ends),
      .seq_recv_end_commit (settle && psn_in_order && op_send && op_ends),
      .seq_recv_advance    (advance_move),
      .seq_recv_advance_distance(advance_distance),
      .recv_seq_loaded     (recv_loaded),
      .recv_seq_stored     (recv_stored),
      .recv_seq_fetching   (recv_fetching),
      .recv_seq_read_failed(recv_read_failed),
      .recv_seq_overflow   (recv_overflow),
      .recv_seq_cpl        (recv_cpl),
      .recv_seq_state      (recv_state),
      .recv_seq_room       (recv_room),
      .track_recv_place_req(track_seq_place_req),
      .recv_seq_place_req  (recv_place_req),
      .track_recv_cpl_push (track_seq_cpl_push),
      .track_recv_cpl_req  (track_seq_cpl_req),
      .seq_recv_cpl_fill   (cpl_fill),
      .recv_seq_cpl_push   (recv_cpl_push),
      .recv_seq_cpl_req    (recv_cpl_req),
      .recv_rq_fetch_valid (recv_rq_fetch_valid),
      .recv_rq_fetch       (recv_rq_fetch),
      .rq_recv_fetch_room  (rq_recv_fetch_room),
      .recv_rq_len_handle  (recv_rq_len_handle),
      .rq_recv_len         (rq_recv_len),
      .recv_rq_read_valid  (recv_rq_read_valid),
      .recv_rq_read_handle (recv_rq_read_handle),
      .rq_recv_read_wqe    (rq_recv_read_wqe),
      .recv_rq_free_valid  (recv_rq_free_valid),
      .recv_rq_free_handle (recv_rq_free_handle)
  );

  // Take new operations only while every queue can absorb the ones in flight
  assign rspseq_ctx_exec_ready = (place_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN)) &&
      (ack_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN)) &&
      (cnp_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN)) &&
      (cpl_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN)) &&
      (err_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN)) && rdat_ready && recv_room;

  // Exec ready keeps room in every queue, and the checker asserts it
  logic unused_in_ready;
  assign unused_in_ready = place_in_ready & ack_in_ready & cnp_in_ready & cpl_in_ready &
      err_in_ready;

  // Error op for pipeline B
  logic [AUX_W-1:0] err_out_aux;

  assign err_out_aux = AUX_W'(err_out.status) |
      (AUX_W'(err_entry_out.send_side) << ERR_AUX_SEND_SIDE);

  always_comb begin
    rspseq_ctx_err      = '0;
    rspseq_ctx_err.kind = PB_ERROR;
    rspseq_ctx_err.qpn  = err_out.qpn;
    rspseq_ctx_err.aux  = err_out_aux;
  end

  // Merge ACKs and CNPs, alternating when both wait. A request shown and not
  // taken keeps its source so the port holds its payload.
  logic hold_q;
  logic hold_cnp_q;
  logic last_cnp_q;
  logic select_cnp;
  logic ackgen_transfer;

  assign select_cnp = hold_q ? hold_cnp_q : (cnp_out_valid && (!ack_out_valid || !last_cnp_q));
  assign rspseq_ackgen_req_valid = ack_out_valid || cnp_out_valid;
  assign rspseq_ackgen_req = select_cnp ? cnp_out : ack_out;
  assign ackgen_transfer = rspseq_ackgen_req_valid && rspseq_ackgen_req_ready;
  assign ack_out_ready = rspseq_ackgen_req_ready && !select_cnp;
  assign cnp_out_ready = rspseq_ackgen_req_ready && select_cnp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q     <= 1'b0;
      hold_cnp_q <= 1'b0;
      last_cnp_q <= 1'b0;
    end else begin
      hold_q     <= rspseq_ackgen_req_valid && !rspseq_ackgen_req_ready;
      hold_cnp_q <= select_cnp;
      if (ackgen_transfer) last_cnp_q <= select_cnp;
    end
  end

  // ePSN moves are shown to the checker
  logic unused_epsn;
  assign unused_epsn = ^{track_epsn_valid, track_epsn_qpn, track_epsn_psn};

endmodule
