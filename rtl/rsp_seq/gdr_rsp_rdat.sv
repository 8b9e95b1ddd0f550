// READ and atomic hand-over

module gdr_rsp_rdat
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
#(
    parameter  int DEPTH    = 32,
    parameter  int FREE_MIN = 15,
    localparam int COUNT_W  = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Execute stage: the operation and its verdicts
    input  logic         ctx_rspseq_exec_valid,
    input  gdr_pa_exec_t ctx_rspseq_exec,
    input  logic         seq_rdat_take,
    input  logic         seq_rdat_held,
    input  logic         seq_rdat_again,
    input  logic         seq_rdat_replay,
    input  logic         seq_rdat_release,
    input  logic         seq_rdat_flush,
    input  logic         seq_rdat_clear,
    output logic         rdat_seq_room_epsn,
    output logic         rdat_seq_room_ahead,
    output logic         rdat_seq_room_held,
    output logic         rdat_seq_done_found,
    output logic         rdat_seq_ready,

    // Replay records of the line
    input  gdr_rec_t ctx_rspseq_exec_rec,
    output gdr_rec_t rspseq_ctx_rec_next,

    // QP moved out of READY by a command, in the place of an execute operation
    input logic             ctx_rspseq_cmd_flush_valid,
    input logic [QPN_W-1:0] ctx_rspseq_cmd_flush_qpn,

    // Stage after execute
    input logic           track_seq_duplicate,
    input logic           track_seq_place_push,
    input gdr_place_req_t track_seq_place_req,

    // READ and atomic responder
    output logic                                 rspseq_rdat_req_valid,
    input  logic                                 rdat_rspseq_req_ready,
    output gdr_rdat_req_t                        rspseq_rdat_req,
    input  logic              [RDAT_COUNT_W-1:0] rdat_rspseq_free_count,
    output logic                                 rspseq_rdat_release_valid,
    input  logic                                 rdat_rspseq_release_ready,
    output gdr_rdat_release_t                    rspseq_rdat_release,
    output logic                                 rspseq_rdat_flush_valid,
    output logic              [       QPN_W-1:0] rspseq_rdat_flush_qpn,
    output logic                                 rspseq_rdat_replay_valid,
    input  logic                                 rdat_rspseq_replay_ready,
    output gdr_tx_desc_t                         rspseq_rdat_replay,

    // QPs of the atomics and releases in the queue, for placement's wait
    output logic [DEPTH-1:0]            rspseq_rdat_handover_valid,
    output logic [DEPTH-1:0][QPN_W-1:0] rspseq_rdat_handover_qpn
);

  typedef enum logic [1:0] {
    EV_REQUEST = 2'd0,
    EV_RELEASE = 2'd1,
    EV_FLUSH   = 2'd2,
    EV_REPLAY  = 2'd3
  } event_kind_e;

  // One event for the responder. A replay carries its stored value in
  // compare, and a release carries its new ePSN in psn.
  typedef struct packed {
    event_kind_e   kind;
    gdr_rdat_req_t req;
  } rdat_event_t;

  localparam int unsigned PENDING_W = RDAT_COUNT_W + 1;
  localparam int unsigned WINDOW_LIMIT = WINDOW - 1;
  localparam int unsigned HELD_LIMIT = 8;

  gdr_pa_exec_t  exec;
  gdr_rx_event_t rx;
  gdr_rec_t      rec;

  assign exec = ctx_rspseq_exec;
  assign rx   = exec.op.rx;
  assign rec  = ctx_rspseq_exec_rec;

  // The operation's other fields belong to the sequence tracker
  logic unused_fields;
  assign unused_fields = ^{exec, rx, track_seq_place_req};

  // Find the records that hold the request's PSN
  logic [REPLAY_RECORDS-1:0] record_match;
  logic [REPLAY_RECORDS-1:0] record_stale;
  logic                      record_found;
  logic [  REPLAY_REC_W-1:0] match_index;

  always_comb begin
    match_index = '0;
    for (int i = 0; i < REPLAY_RECORDS; i++) begin
      record_match[i] = rec.record[i].valid && (rec.record[i].psn == rx.psn);
      record_stale[i] = rec.record[i].valid && gdr_psn_before(rec.record[i].psn, rx.oldest_psn);
    end
    for (int i = REPLAY_RECORDS - 1; i >= 0; i--) begin
      if (record_match[i]) match_index = REPLAY_REC_W'(i);
    end
  end

  assign record_found = |record_match;
  assign rdat_seq_done_found = record_found && rec.record[match_index].done;

  // Clear only for a request whose oldest PSN is sane, which is not after
  // ePSN and at most one window before its own PSN. A stale packet outside the window
  // must not clear the record of a result the requester still waits for.
  logic             oldest_sane;
  logic [PSN_W-1:0] oldest_span;

  assign oldest_span = rx.psn - rx.oldest_psn;
  assign oldest_sane = !gdr_psn_before(
      exec.rsp.epsn, rx.oldest_psn
  ) && (oldest_span <= PSN_W'(WINDOW_LIMIT));

  // Pick the record for a new atomic: a free one, else the one of the
  // oldest PSN. Of five atomics the requester has sent, the oldest is
  // complete before the newest leaves, so its record can go.
  logic [REPLAY_RECORDS-1:0]            valid_after_clear;
  logic [REPLAY_RECORDS-1:0][PSN_W-1:0] record_age;
  logic [  REPLAY_REC_W-1:0]            free_index;
  logic                                 free_any;
  logic [  REPLAY_REC_W-1:0]            oldest_low;
  logic [  REPLAY_REC_W-1:0]            oldest_high;
  logic [  REPLAY_REC_W-1:0]            oldest_index;
  logic [  REPLAY_REC_W-1:0]            take_index;

  always_comb begin
    free_index = '0;
    free_any   = 1'b0;
    for (int i = 0; i < REPLAY_RECORDS; i++) begin
      valid_after_clear[i] = rec.record[i].valid &&
          !(seq_rdat_clear && oldest_sane && record_stale[i]);
      // Age against ePSN with the sign bit flipped, so that the smallest
      // value is the oldest PSN within half the PSN space of ePSN
      record_age[i] = (rec.record[i].psn - exec.rsp.epsn) ^ (PSN_W'(1) << (PSN_W - 1));
    end
    for (int i = REPLAY_RECORDS - 1; i >= 0; i--) begin
      if (!valid_after_clear[i]) begin
        free_index = REPLAY_REC_W'(i);
        free_any   = 1'b1;
      end
    end
    oldest_low   = (record_age[1] < record_age[0]) ? 2'd1 : 2'd0;
    oldest_high  = (record_age[3] < record_age[2]) ? 2'd3 : 2'd2;
    oldest_index = (record_age[oldest_high] < record_age[oldest_low]) ? oldest_high : oldest_low;
    take_index   = free_any ? free_index : oldest_index;
  end

  // Next records: clear, take, then write a result
  logic take_record;
  logic done_event;
  logic done_write;

  assign take_record = ctx_rspseq_exec_valid && seq_rdat_take &&
      ((rx.opcode == OP_CMP_SWAP) || (rx.opcode == OP_FETCH_ADD)) && !record_found;
  assign done_event = ctx_rspseq_exec_valid && (exec.op.kind == PA_ATOMIC_DONE);
  assign done_write = done_event && record_found && !rec.record[match_index].done;

  always_comb begin
    rspseq_ctx_rec_next = rec;
    for (int i = 0; i < REPLAY_RECORDS; i++) begin
      rspseq_ctx_rec_next.record[i].valid = valid_after_clear[i];
    end
    if (take_record) begin
      rspseq_ctx_rec_next.record[take_index].valid  = 1'b1;
      rspseq_ctx_rec_next.record[take_index].done   = 1'b0;
      rspseq_ctx_rec_next.record[take_index].psn    = rx.psn;
      rspseq_ctx_rec_next.record[take_index].result = '0;
    end
    if (done_write) begin
      rspseq_ctx_rec_next.record[match_index].done   = 1'b1;
      rspseq_ctx_rec_next.record[match_index].result = exec.op.aux;
    end
  end

  // Build the event of the operation
  rdat_event_t event_exec;
  logic        event_exec_valid;
  logic        request_exec;

  assign request_exec = seq_rdat_take || seq_rdat_again;
  assign event_exec_valid = (ctx_rspseq_exec_valid &&
      (request_exec || seq_rdat_replay || seq_rdat_release || seq_rdat_flush)) ||
      ctx_rspseq_cmd_flush_valid;

  always_comb begin
    event_exec = '0;
    event_exec.req.qpn = exec.op.qpn;
    event_exec.req.psn = rx.psn;
    event_exec.req.tag = rx.ext.read_req.tag;
    event_exec.req.vaddr = rx.ext.read_req.raddr;
    event_exec.req.len = rx.ext.read_req.len;
    event_exec.req.offset = rx.ext.read_req.offset;
    event_exec.req.rkey = rx.ext.read_req.rkey;
    event_exec.req.pd = exec.cfg.pd;
    event_exec.req.mtu = exec.cfg.mtu;
    event_exec.req.peer = gdr_peer_from_cfg(exec.cfg);
    event_exec.req.held = seq_rdat_held && !seq_rdat_again;
    event_exec.req.kind = RDAT_READ;
    if (rx.opcode != OP_READ_REQ) begin
      event_exec.req.kind = (rx.opcode == OP_CMP_SWAP) ? RDAT_CMP_SWAP : RDAT_FETCH_ADD;
      event_exec.req.tag = rx.ext.atomic.tag;
      event_exec.req.vaddr = rx.ext.atomic.raddr;
      event_exec.req.rkey = rx.ext.atomic.rkey;
      event_exec.req.len = MLEN_W'(8);
      event_exec.req.offset = '0;
      event_exec.req.swap_add = rx.ext.atomic.swap_add;
      event_exec.req.compare = rx.ext.atomic.compare;
    end

    if (ctx_rspseq_cmd_flush_valid) begin
      event_exec.kind = EV_FLUSH;
      event_exec.req.qpn = ctx_rspseq_cmd_flush_qpn;
    end else if (seq_rdat_flush) begin
      event_exec.kind = EV_FLUSH;
    end else if (seq_rdat_release) begin
      event_exec.kind = EV_RELEASE;
      event_exec.req.psn = exec.op.aux[PSN_W-1:0];
    end else if (seq_rdat_replay) begin
      event_exec.kind = EV_REPLAY;
      event_exec.req.tag = rx.ext.atomic.tag;
      event_exec.req.compare = rec.record[match_index].result;
    end else begin
      event_exec.kind = EV_REQUEST;
    end
  end

  // Stage after execute: a request that the bitmap shows marked already is
  // a duplicate ahead of ePSN and is only acknowledged
  logic        event_valid_s1;
  rdat_event_t event_s1;
  logic        reserved_s1;
  logic        dropped_s1;
  logic        push_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s1 <= 1'b0;
      reserved_s1    <= 1'b0;
    end else begin
      event_valid_s1 <= event_exec_valid;
      reserved_s1    <= ctx_rspseq_exec_valid && request_exec;
    end
  end

  always_ff @(posedge clk) begin
    if (event_exec_valid) event_s1 <= event_exec;
  end

  assign dropped_s1 = reserved_s1 && event_s1.req.held && track_seq_duplicate;
  assign push_s1 = event_valid_s1 && !dropped_s1;

  // Keep the QP and PSN of every held request from its push until a release
  // passes it or a flush ends it, as the table's held entries do. A QP may
  // take an entry for an out-of-order request only while it holds fewer than
  // HELD_LIMIT, so that it cannot keep the others' entries for a hold period.
  logic [RDAT_ENTRIES-1:0]            held_valid_q;
  logic [RDAT_ENTRIES-1:0][QPN_W-1:0] held_qpn_q;
  logic [RDAT_ENTRIES-1:0][PSN_W-1:0] held_psn_q;
  logic [RDAT_ENTRIES-1:0]            held_end;
  logic [RDAT_ENTRIES-1:0]            held_same_qp;
  logic [RDAT_ENTRY_W-1:0]            held_free_index;
  logic                               held_free_any;
  logic                               held_push;
  logic                               held_s1_same_qp;
  logic [RDAT_COUNT_W-1:0]            held_count;

  assign held_push = push_s1 && (event_s1.kind == EV_REQUEST) && event_s1.req.held;

  always_comb begin
    held_free_index = '0;
    held_free_any   = 1'b0;
    for (int i = RDAT_ENTRIES - 1; i >= 0; i--) begin
      if (!held_valid_q[i]) begin
        held_free_index = RDAT_ENTRY_W'(i);
        held_free_any   = 1'b1;
      end
    end
    for (int i = 0; i < RDAT_ENTRIES; i++) begin
      held_end[i] = push_s1 && (held_qpn_q[i] == event_s1.req.qpn) &&
          ((event_s1.kind == EV_FLUSH) ||
           ((event_s1.kind == EV_RELEASE) && gdr_psn_before(held_psn_q[i], event_s1.req.psn)));
      held_same_qp[i] = held_valid_q[i] && (held_qpn_q[i] == exec.op.qpn);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      held_valid_q <= held_valid_q & ~held_end;
      if (held_push && held_free_any) held_valid_q[held_free_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (held_push && held_free_any) begin
      held_qpn_q[held_free_index] <= event_s1.req.qpn;
      held_psn_q[held_free_index] <= event_s1.req.psn;
    end
  end

  // Count the request one stage ahead too, which may still be dropped
  assign held_s1_same_qp = event_valid_s1 && (event_s1.kind == EV_REQUEST) &&
      event_s1.req.held && (event_s1.req.qpn == exec.op.qpn);
  assign held_count = RDAT_COUNT_W'($countones(held_same_qp)) + RDAT_COUNT_W'(held_s1_same_qp);
  assign rdat_seq_room_held = (held_count < RDAT_COUNT_W'(HELD_LIMIT));

  // Placement tickets handed out so far, as the tracker numbers them
  logic [TICKET_W-1:0] ticket_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticket_q <= '0;
    end else if (track_seq_place_push && (track_seq_place_req.kind == PL_PLACE)) begin
      ticket_q <= track_seq_place_req.ticket + TICKET_W'(1);
    end
  end

  rdat_event_t event_in;

  always_comb begin
    event_in = event_s1;
    event_in.req.ticket = ticket_q;
  end

  // Events in pipeline A order
  logic                      head_valid;
  logic                      head_ready;
  rdat_event_t               head;
  logic        [COUNT_W-1:0] fill;
  logic                      unused_in_ready;
  logic                      unused_almost_full;

  gdr_fifo #(
      .T    (rdat_event_t),
      .DEPTH(DEPTH)
  ) u_event_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (push_s1),
      .in_ready   (unused_in_ready),
      .in_data    (event_in),
      .out_valid  (head_valid),
      .out_ready  (head_ready),
      .out_data   (head),
      .count      (fill),
      .almost_full(unused_almost_full)
  );

  assign rdat_seq_ready = (fill <= COUNT_W'(DEPTH - FREE_MIN));

  // Mirror the queue's order with the QP of each event that may put an
  // atomic in the table: an atomic that runs at once, or a release
  localparam int unsigned HANDOVER_W = $clog2(DEPTH);

  logic                  handover_push;
  logic                  handover_pop;
  logic [HANDOVER_W-1:0] handover_tail_q;
  logic [HANDOVER_W-1:0] handover_head_q;

  assign handover_push = push_s1;
  assign handover_pop  = head_valid && head_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handover_tail_q <= '0;
      handover_head_q <= '0;
      rspseq_rdat_handover_valid <= '0;
    end else begin
      if (handover_push) handover_tail_q <= handover_tail_q + 1'b1;
      if (handover_pop) begin
        handover_head_q <= handover_head_q + 1'b1;
        rspseq_rdat_handover_valid[handover_head_q] <= 1'b0;
      end
      if (handover_push) begin
        rspseq_rdat_handover_valid[handover_tail_q] <= (event_s1.kind == EV_RELEASE) ||
            ((event_s1.kind == EV_REQUEST) && !event_s1.req.held &&
             (event_s1.req.kind != RDAT_READ));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handover_push) rspseq_rdat_handover_qpn[handover_tail_q] <= event_s1.req.qpn;
  end

  // Hand the head to its port. A request that runs at once waits while a
  // release scan is queuing held entries, so that it never passes them.
  logic head_request;
  logic head_runs_now;

  assign head_request = head_valid && (head.kind == EV_REQUEST);
  assign head_runs_now = !head.req.held;

  assign rspseq_rdat_req_valid = head_request && (!head_runs_now || rdat_rspseq_release_ready);
  assign rspseq_rdat_req = head.req;
  assign rspseq_rdat_release_valid = head_valid && (head.kind == EV_RELEASE);
  assign rspseq_rdat_flush_valid = head_valid && (head.kind == EV_FLUSH);
  assign rspseq_rdat_flush_qpn = head.req.qpn;
  assign rspseq_rdat_replay_valid = head_valid && (head.kind == EV_REPLAY);

  always_comb begin
    rspseq_rdat_release.qpn = head.req.qpn;
    rspseq_rdat_release.epsn = head.req.psn;
    rspseq_rdat_release.ticket = head.req.ticket;

    rspseq_rdat_replay = '0;
    rspseq_rdat_replay.tx_class = TXC_RESP;
    rspseq_rdat_replay.qpn = head.req.qpn;
    rspseq_rdat_replay.opcode = OP_ATOMIC_RESP;
    rspseq_rdat_replay.psn = head.req.psn;
    rspseq_rdat_replay.peer = head.req.peer;
    rspseq_rdat_replay.ext.atomic_resp.tag = head.req.tag;
    rspseq_rdat_replay.ext.atomic_resp.orig = head.req.compare;
  end

  always_comb begin
    unique case (head.kind)
      EV_REQUEST: head_ready = rspseq_rdat_req_valid && rdat_rspseq_req_ready;
      EV_RELEASE: head_ready = rdat_rspseq_release_ready;
      EV_FLUSH:   head_ready = 1'b1;
      default:    head_ready = rdat_rspseq_replay_ready;
    endcase
  end

  // Entries taken at execute and not yet seen in the table's free count,
  // which lags its allocations by two cycles
  logic [PENDING_W-1:0] pending_q;
  logic                 alloc_q;
  logic                 alloc;
  logic [PENDING_W-1:0] available;

  assign alloc = rspseq_rdat_req_valid && rdat_rspseq_req_ready;
  assign available = PENDING_W'(rdat_rspseq_free_count) - pending_q;
  assign rdat_seq_room_epsn = !available[PENDING_W-1] && (available >= PENDING_W'(1));
  assign rdat_seq_room_ahead = !available[PENDING_W-1] && (available >= PENDING_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      alloc_q   <= 1'b0;
    end else begin
      alloc_q <= alloc;
      pending_q <= pending_q + PENDING_W'(ctx_rspseq_exec_valid && request_exec) -
          PENDING_W'(dropped_s1) - PENDING_W'(alloc_q);
    end
  end

endmodule
