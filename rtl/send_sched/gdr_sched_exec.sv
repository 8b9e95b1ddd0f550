// Send scheduler execute stage

module gdr_sched_exec
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_rate_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         ctx_exec_b_valid,
    input  gdr_pb_exec_t ctx_exec_b,
    output gdr_req_t     sched_ctx_req_next,

    input logic [TICK_W-1:0] regs_tick_count,

    // Timer entry offered by the wheel, taken by the first send of a QP without one
    input  logic              timer_sched_alloc_valid,
    input  logic [ TMR_W-1:0] timer_sched_alloc_handle,
    output logic              sched_timer_alloc_valid,
    output logic [ QPN_W-1:0] sched_timer_alloc_qpn,
    output logic [TICK_W-1:0] sched_timer_alloc_deadline,

    // Outstanding-request entry offered by the table, taken by a READ or atomic request
    input  logic                    rdreq_sched_alloc_valid,
    input  logic       [RTAG_W-1:0] rdreq_sched_alloc_tag,
    output logic                    sched_rdreq_alloc_valid,
    output ort_alloc_t              sched_rdreq_alloc,

    // Packet job, registered
    output logic      exec_job_valid,
    output exec_job_t exec_job,

    // Send-queue table event, registered
    output logic   exec_ev_valid,
    output sq_ev_t exec_ev,

    // Inline WQE turned at once, registered
    output logic               exec_direct_valid,
    output logic  [SLOT_W-1:0] exec_direct_slot,
    output turn_t              exec_direct_turn,

    // Whether the QP of each executed operation is stopped, out of READY or in error
    output logic              exec_stop_valid,
    output logic [SLOT_W-1:0] exec_stop_slot,
    output logic              exec_stop,

    // Retransmission turn executed
    output logic              exec_retx_done_valid,
    output logic [SLOT_W-1:0] exec_retx_done_slot,

    // Missing READ or atomic range to send again, registered
    output logic        exec_rereq_valid,
    output logic        exec_rereq_seen,
    output reread_job_t exec_rereq,
    output gdr_hold_t   exec_rereq_hold,

    // Turn refused by a fence, the atomic window, or for want of a timer or request entry
    output logic              exec_fence_valid,
    output logic              exec_timer_wait_valid,
    output logic              exec_atomic_wait_valid,
    output logic              exec_rd_wait_valid,
    output logic [SLOT_W-1:0] exec_fence_slot,

    // Opcode the transmit path cannot build
    output logic           exec_err_valid,
    output gdr_err_event_t exec_err
);

  gdr_pb_op_t                      op;
  gdr_req_t                        req;
  gdr_cfg_t                        cfg;
  logic                            is_send;
  logic                            is_rereq;
  logic                            is_db;
  logic                            is_retx;

  // PB_SEND
  send_aux_t                       send_aux;
  logic                            window_open;
  logic                            turn_ok;
  logic                            base_ok;
  logic                            ready_qp;
  logic                            fence_hold;
  logic            [ WQE_OP_W-1:0] send_op;
  logic            [ WQE_OP_W-1:0] db_op;
  logic                            supported;
  logic                            idle;
  logic                            timer_ok;
  logic                            timer_take;
  gdr_rate_grant_t                 grant;
  logic                            rate_fresh;
  logic                            rate_ok;
  logic            [   TICK_W-1:0] new_deadline;
  logic                            send;
  logic                            first;
  logic                            last;
  logic            [   MLEN_W-1:0] remaining_m1;
  logic            [   PLEN_W-1:0] mtu;
  logic            [          3:0] mtu_shift;
  logic            [   PLEN_W-1:0] pay_len;
  logic            [    PSN_W-1:0] packets_before;
  gdr_req_t                        send_next;

  // READ and atomic requests
  logic                            rd_op;
  logic                            rd_atomic;
  logic                            rd_window_closed;
  logic                            rd_last;
  logic            [   MLEN_W-1:0] rd_step;
  logic            [    PSN_W-1:0] rd_packets_before;
  rd_fields_t                      rd_fields;
  ort_alloc_t                      rd_alloc;
  logic            [          3:0] rd_atomic_valid_next;
  logic            [         31:0] rd_atomic_psn_next;
  logic                            rd_ok;
  logic                            rereq_live;
  reread_job_t                     rereq_job;
  gdr_hold_t                       rereq_hold;
  logic                            packet_last;

  // PB_SQ_DB
  sq_db_aux_t                      db_aux;
  logic                            newer;
  logic            [WQE_IDX_W-1:0] inline_index;
  logic                            fast;
  gdr_req_t                        db_next;

  logic                            unused_fields;

  assign unused_fields = ^{op.rx, send_aux.rsvd, db_aux.rsvd};
  assign op = ctx_exec_b.op;
  assign req = ctx_exec_b.req;
  assign cfg = ctx_exec_b.cfg;
  assign is_send = ctx_exec_b_valid && (op.kind == PB_SEND) && !send_aux.rereq;
  assign is_rereq = ctx_exec_b_valid && (op.kind == PB_SEND) && send_aux.rereq;
  assign is_db = ctx_exec_b_valid && (op.kind == PB_SQ_DB);
  assign is_retx = ctx_exec_b_valid && (op.kind == PB_RETX);

  // Check the turn against the context
  assign send_aux = send_aux_t'(op.aux);
  assign window_open = gdr_req_window_open(req);
  assign ready_qp = (cfg.state == QPS_READY) && !req.error;
  assign base_ok = (send_aux.slot == ctx_exec_b.slot) && (send_aux.index == req.sq_send[7:0]) &&
      (req.sq_send != req.sq_producer) && window_open && ready_qp;

  // A fenced WQE starts only when nothing earlier is outstanding
  assign send_op = {1'b0, send_aux.opcode[WQE_OP_W-2:0]};
  assign fence_hold = first && send_aux.opcode[WQE_OP_W-1] && (req.oldest_psn != req.next_psn);
  assign turn_ok = base_ok && !fence_hold;
  assign supported = wqe_op_supported(send_op) || rd_op;

  gdr_sched_rd_req u_rd_req (
      .rereq_valid          (is_rereq),
      .ctx_exec_b           (ctx_exec_b),
      .send_aux             (send_aux),
      .rdreq_sched_alloc_tag(rdreq_sched_alloc_tag),
      .rd_op                (rd_op),
      .rd_atomic            (rd_atomic),
      .rd_window_closed     (rd_window_closed),
      .rd_last              (rd_last),
      .rd_step              (rd_step),
      .rd_packets_before    (rd_packets_before),
      .rd_fields            (rd_fields),
      .rd_alloc             (rd_alloc),
      .rd_atomic_valid_next (rd_atomic_valid_next),
      .rd_atomic_psn_next   (rd_atomic_psn_next),
      .rereq_live           (rereq_live),
      .rereq_job            (rereq_job),
      .rereq_hold           (rereq_hold)
  );

  // A READ or atomic takes a request entry, and atomic k + 4 waits for the response of k
  assign rd_ok = !rd_op || (rdreq_sched_alloc_valid && !rd_window_closed);

  // A QP sends only while it holds a timer entry, taking the offered one if it has none
  assign timer_ok = req.timer_valid || timer_sched_alloc_valid;
  // A limited QP starts a packet only on a fresh, open grant
  assign grant = gdr_rate_grant_of(op);
  assign rate_fresh = gdr_rate_fresh(req, grant, op.qpn);
  assign rate_ok = !gdr_rate_limited(req) || (rate_fresh && grant.open);

  assign send = is_send && turn_ok && supported && timer_ok && rate_ok && rd_ok;
  assign timer_take = send && !req.timer_valid;
  assign new_deadline = regs_tick_count + TICK_W'(cfg.timeout_ticks);

  assign sched_timer_alloc_valid = timer_take;
  assign sched_timer_alloc_qpn = op.qpn;
  assign sched_timer_alloc_deadline = new_deadline;

  assign sched_rdreq_alloc_valid = send && rd_op;
  assign sched_rdreq_alloc = rd_alloc;

  // Size the packet: last when at most one MTU remains
  assign mtu = gdr_mtu_bytes(cfg.mtu);
  assign remaining_m1 = send_aux.len + ~req.wqe_offset;
  assign first = (req.wqe_offset == '0);

  always_comb begin
    unique case (cfg.mtu)
      MTU_1K: begin
        mtu_shift = 4'd10;
        last = (remaining_m1[MLEN_W-1:10] == '0);
      end
      MTU_2K: begin
        mtu_shift = 4'd11;
        last = (remaining_m1[MLEN_W-1:11] == '0);
      end
      default: begin
        mtu_shift = 4'd12;
        last = (remaining_m1[MLEN_W-1:12] == '0);
      end
    endcase
    if (send_aux.len == '0) last = 1'b1;
  end

  assign packet_last = rd_op ? rd_last : last;
  assign pay_len = (rd_op || (send_aux.len == '0)) ? '0 : !last ? mtu :
      remaining_m1[PLEN_W-1:0] + 1'b1;
  assign packets_before = rd_op ? rd_packets_before : PSN_W'(req.wqe_offset >> mtu_shift);

  // Next REQ of a send. The deadline starts over only from an idle QP or with a new timer
  // entry. Once packets are outstanding the retransmission unit moves the oldest PSN and
  // the deadline.
  assign idle = (req.oldest_psn == req.next_psn);

  always_comb begin
    send_next = req;
    send_next.next_psn = req.next_psn + 1'b1;
    send_next.wqe_offset = packet_last ? '0 : req.wqe_offset + (rd_op ? rd_step : MLEN_W'(mtu));
    send_next.sq_send = packet_last ? req.sq_send + 1'b1 : req.sq_send;
    if (rd_atomic) begin
      send_next.atomic_valid = rd_atomic_valid_next;
      send_next.atomic_psn   = rd_atomic_psn_next;
    end
    send_next.start_ring[req.next_psn[WINDOW_W-1:0]] = first;
    send_next.outstanding = 1'b1;
    if (idle || timer_take) send_next.deadline = new_deadline;
    if (idle) begin
      send_next.oldest_psn   = req.next_psn;
      send_next.oldest_wqe   = req.sq_send;
      send_next.oldest_start = req.next_psn - packets_before;
    end
    if (timer_take) begin
      send_next.timer = 16'(timer_sched_alloc_handle);
      send_next.timer_valid = 1'b1;
    end
    send_next = gdr_rate_charge(send_next, grant, rate_fresh, pay_len);
  end

  // Next REQ of a doorbell: the later producer index wins
  assign db_aux = sq_db_aux_t'(op.aux);
  assign newer = !db_aux.poke && (cfg.state != QPS_RESET) && producer_newer(
      db_aux.producer, req.sq_producer
  );
  assign inline_index = db_aux.producer - 1'b1;
  assign db_op = {1'b0, db_aux.opcode[WQE_OP_W-2:0]};
  assign fast = db_aux.inline_valid && newer && (inline_index == req.sq_send) &&
      (req.sq_producer == req.sq_send) && window_open && ready_qp && !req.retx_active &&
      !gdr_rate_limited(
      req
  ) && wqe_op_supported(
      db_op
  ) && !(db_aux.opcode[WQE_OP_W-1] && (req.oldest_psn != req.next_psn));

  always_comb begin
    db_next = req;
    if (newer) db_next.sq_producer = db_aux.producer;
  end

  // Leave the error bit of an unsupported WQE to the PB_ERROR that comes back
  // through pipeline A. That event also starts the completion run, which a
  // bit set here would suppress. The QP may take a few more refused turns
  // meanwhile.
  always_comb begin
    sched_ctx_req_next = req;
    if (send) begin
      sched_ctx_req_next = send_next;
    end else if (is_db) begin
      sched_ctx_req_next = db_next;
    end
  end

  // Register the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_job_valid <= 1'b0;
      exec_ev_valid <= 1'b0;
      exec_direct_valid <= 1'b0;
      exec_retx_done_valid <= 1'b0;
      exec_stop_valid <= 1'b0;
      exec_err_valid <= 1'b0;
      exec_fence_valid <= 1'b0;
      exec_timer_wait_valid <= 1'b0;
      exec_atomic_wait_valid <= 1'b0;
      exec_rd_wait_valid <= 1'b0;
      exec_rereq_valid <= 1'b0;
      exec_rereq_seen <= 1'b0;
    end else begin
      exec_fence_valid <= is_send && base_ok && fence_hold;
      exec_timer_wait_valid <= is_send && turn_ok && supported && !timer_ok && rate_ok;
      exec_atomic_wait_valid <= is_send && turn_ok && rd_window_closed;
      exec_rd_wait_valid <= is_send && turn_ok && rd_op && !rd_window_closed &&
          !rdreq_sched_alloc_valid;
      exec_rereq_valid <= is_rereq && rereq_live;
      exec_rereq_seen <= is_rereq;
      exec_job_valid <= send;
      exec_ev_valid <= is_send || is_db;
      exec_direct_valid <= is_db && fast;
      exec_retx_done_valid <= is_retx;
      exec_stop_valid <= ctx_exec_b_valid;
      exec_err_valid <= is_send && turn_ok && !supported;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      exec_job.job.retx <= 1'b0;
      exec_job.job.qpn <= op.qpn;
      exec_job.job.slot <= ctx_exec_b.slot;
      exec_job.job.opcode <= rd_op ? rd_wire_opcode(send_op) : wire_opcode(send_op, first, last);
      exec_job.job.ack_req <= packet_last || rd_op;
      exec_job.job.solicited <= 1'b0;
      exec_job.job.psn <= req.next_psn;
      exec_job.job.oldest_psn <= req.oldest_psn;
      exec_job.job.wqe_index <= req.sq_send;
      exec_job.job.msg_offset <= req.wqe_offset;
      exec_job.job.pay_len <= pay_len;
      exec_job.job.peer <= gdr_peer_from_cfg(cfg);
      exec_job.job.pd <= cfg.pd;
      exec_job.job.sq_base <= cfg.sq_base;
      exec_job.job.sq_log_size <= cfg.sq_log_size;
      exec_job.rd <= rd_fields;
      exec_job.entry <= send_aux.entry;
      exec_job.release_entry <= packet_last;
    end
  end

  always_ff @(posedge clk) begin
    if (is_rereq) exec_rereq <= rereq_job;
    if (is_rereq) exec_rereq_hold <= rereq_hold;
  end

  // Register the table event
  always_ff @(posedge clk) begin
    if (is_send || is_db) begin
      exec_ev <= '0;
      exec_ev.kind <= is_send ? EV_SEND : EV_DB;
      exec_ev.slot <= ctx_exec_b.slot;
      exec_ev.origin <= is_send ? send_aux.slot : ctx_exec_b.slot;
      exec_ev.qpn <= op.qpn;
      exec_ev.producer <= is_send ? req.sq_producer : db_next.sq_producer;
      exec_ev.sq_send <= req.sq_send;
      exec_ev.index <= inline_index;
      exec_ev.consumed <= send && packet_last;
      exec_ev.sq_base <= cfg.sq_base[ADDR_W-1:WQE_SHIFT];
      exec_ev.sq_log_size <= cfg.sq_log_size[4:0];
      exec_ev.inline_valid <= is_db && db_aux.inline_valid && !db_aux.poke;
      exec_ev.inline_drop <= !ready_qp;
      exec_ev.no_fetch <= !ready_qp;
      exec_ev.fast <= is_db && fast;
      exec_ev.entry <= db_aux.entry;
    end
  end

  // Register the direct turn of an inline WQE
  always_ff @(posedge clk) begin
    if (is_db && fast) begin
      exec_direct_slot <= ctx_exec_b.slot;
      exec_direct_turn.kind <= PB_SEND;
      exec_direct_turn.qpn <= op.qpn;
      exec_direct_turn.aux <= AUX_W'({
        2'b00,
        ctx_exec_b.slot,
        db_aux.entry,
        inline_index[7:0],
        db_aux.opcode,
        MLEN_W'(db_aux.inline_len)
      });
    end
  end

  // Report every operation, so the ready set sees a QP stop and start again
  always_ff @(posedge clk) begin
    if (ctx_exec_b_valid) begin
      exec_stop_slot <= ctx_exec_b.slot;
      exec_stop <= !ready_qp;
    end
  end

  always_ff @(posedge clk) begin
    if (is_retx) exec_retx_done_slot <= op.aux[SLOT_W-1:0];
    if (is_send) exec_fence_slot <= send_aux.slot;
  end

  always_ff @(posedge clk) begin
    if (is_send) begin
      exec_err.qpn <= op.qpn;
      exec_err.status <= CQS_LOCAL_ACCESS;
    end
  end

endmodule
