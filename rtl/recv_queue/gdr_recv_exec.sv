// Receive queue at the execute stage

module gdr_recv_exec
  import gdr_pkg::*;
  import gdr_recv_pkg::*;
#(
    parameter int FLUSH_DEPTH = 256,
    parameter int SPARE_FLUSHES = 224,
    parameter int SLACK = 16,
    parameter int CPL_COUNT_W = 6,
    parameter int CPL_WALK_LIMIT = 16,
    localparam int FLUSH_COUNT_W = $clog2(FLUSH_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Execute stage of pipeline A
    input  logic                     seq_recv_exec_valid,
    input  gdr_pa_exec_t             seq_recv_exec,
    input  logic                     seq_recv_rq_db_take,
    input  logic                     seq_recv_release,
    input  logic                     seq_recv_error_next,
    input  logic                     seq_recv_invalid,
    input  logic                     seq_recv_accept_ahead,
    input  logic                     seq_recv_end_commit,
    input  logic                     seq_recv_advance,
    input  logic         [PSN_W-1:0] seq_recv_advance_distance,
    output logic                     recv_seq_loaded,
    output logic                     recv_seq_stored,
    output logic                     recv_seq_fetching,
    output logic                     recv_seq_read_failed,
    output logic                     recv_seq_overflow,
    output gdr_cpl_req_t             recv_seq_cpl,
    output rq_state_t                recv_seq_state,
    output logic                     recv_seq_room,
    output logic                     recv_seq_spare_room,

    // Placement and completion requests one stage after execute
    input  gdr_place_req_t                   track_recv_place_req,
    output gdr_place_req_t                   recv_seq_place_req,
    input  logic                             track_recv_cpl_push,
    input  gdr_cpl_req_t                     track_recv_cpl_req,
    input  logic                             track_recv_cpl_marker,
    input  logic           [CPL_COUNT_W-1:0] seq_recv_cpl_fill,
    output logic                             recv_seq_cpl_push,
    output gdr_cpl_req_t                     recv_seq_cpl_req,
    output logic                             recv_seq_cpl_marker,

    // Receive queue
    output logic                                           recv_rq_fetch_valid,
    output rq_fetch_t                                      recv_rq_fetch,
    input  logic                                           rq_recv_fetch_room,
    input  logic                                           rq_recv_len_valid,
    input  logic      [  RQ_HANDLE_W-1:0]                  rq_recv_len_handle,
    input  logic      [       MLEN_W-1:0]                  rq_recv_len,
    output logic                                           recv_rq_read_valid,
    output logic      [  RQ_HANDLE_W-1:0]                  recv_rq_read_handle,
    input  rq_wqe_t                                        rq_recv_read_wqe,
    output logic      [RQ_FREE_LANES-1:0]                  recv_rq_free_valid,
    output logic      [RQ_FREE_LANES-1:0][RQ_HANDLE_W-1:0] recv_rq_free_handle
);

  localparam int STALE_LANE = RQ_PER_QP;

  if (FLUSH_DEPTH <= SLACK + SPARE_FLUSHES) begin : g_bad_flush_depth
    $error("gdr_recv_exec: FLUSH_DEPTH must exceed SLACK plus SPARE_FLUSHES");
  end

  // Reads a few fields of the whole operation and context
  /* verilator lint_off UNUSEDSIGNAL */
  gdr_pa_exec_t  exec;
  gdr_rx_event_t rx;
  gdr_rsp_t      rsp;
  gdr_cfg_t      cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign exec = seq_recv_exec;
  assign rx   = exec.op.rx;
  assign rsp  = exec.rsp;
  assign cfg  = exec.cfg;

  // Decode the operation
  logic is_rx;
  logic is_rwqe;
  logic op_send;
  logic op_imm;
  logic send_head;
  logic usable;
  logic usable_next;

  assign is_rx = seq_recv_exec_valid && (exec.op.kind == PA_RX);
  assign is_rwqe = seq_recv_exec_valid && (exec.op.kind == PA_RWQE);
  assign op_send = gdr_op_is_send(rx.opcode);
  assign op_imm = gdr_op_has_imm(rx.opcode);
  assign send_head = is_rx && op_send && (rx.kind != RXE_TAIL);
  assign usable = (cfg.state == QPS_READY) && !rsp.error;
  assign usable_next = (cfg.state == QPS_READY) && !seq_recv_error_next;

  // Keep the buffer length of every handle, because the bound is checked here
  logic [MLEN_W-1:0] len_q[RQ_ENTRIES];

  always_ff @(posedge clk) begin
    if (rq_recv_len_valid) len_q[rq_recv_len_handle] <= rq_recv_len;
  end

  // Find the SEND's receive WQE from its sequence number
  logic [  WQE_IDX_W-1:0] send_index;
  logic [  RQ_SLOT_W-1:0] send_slot;
  logic [  WQE_IDX_W-1:0] send_ahead;
  logic [RQ_HANDLE_W-1:0] send_handle;
  logic [     MLEN_W-1:0] send_end;
  logic                   send_end_carry;

  assign send_index = rx.ext.send.ssn[WQE_IDX_W-1:0];
  assign send_slot = send_index[RQ_SLOT_W-1:0];
  assign send_ahead = send_index - rsp.rq_consumer;
  assign send_handle = rsp.rq_handles[send_slot*RQ_HANDLE_W+:RQ_HANDLE_W];
  assign {send_end_carry, send_end} = {1'b0, rx.ext.send.offset} + (MLEN_W + 1)'(rx.pay_len);

  assign recv_seq_loaded = (send_ahead < WQE_IDX_W'(RQ_PER_QP)) && rsp.rq_loaded[send_slot];
  assign recv_seq_fetching = send_ahead < (rsp.rq_prefetch - rsp.rq_consumer);
  assign recv_seq_overflow = send_end_carry || (send_end > len_q[send_handle]);

  // Build the completion of a message end
  always_comb begin
    recv_seq_cpl               = '0;
    recv_seq_cpl.cqn           = cfg.rq_cqn;
    recv_seq_cpl.cqe.opcode    = op_imm ? WQE_SEND_IMM : WQE_SEND;
    recv_seq_cpl.cqe.status    = CQS_OK;
    recv_seq_cpl.cqe.recv      = 1'b1;
    recv_seq_cpl.cqe.imm_valid = op_imm;
    recv_seq_cpl.cqe.qpn       = 32'(exec.op.qpn);
    recv_seq_cpl.cqe.wqe_index = send_index;
    recv_seq_cpl.cqe.byte_len  = send_end;
    recv_seq_cpl.cqe.imm       = op_imm ? rx.ext.send.imm : '0;
    recv_seq_cpl.fenced        = 1'b1;
  end

  // Read the WQE for the placement request
  assign recv_rq_read_valid  = send_head && recv_seq_loaded;
  assign recv_rq_read_handle = send_handle;

  // A fetched WQE, or the flush of a QP that a command took out of READY
  logic [  WQE_IDX_W-1:0] rwqe_index;
  logic [  RQ_SLOT_W-1:0] rwqe_slot;
  logic [  WQE_IDX_W-1:0] rwqe_ahead;
  logic [RQ_HANDLE_W-1:0] rwqe_handle;
  logic                   rwqe_flush;
  logic                   rwqe_reclaim;
  logic                   rwqe_err;
  logic                   rwqe_fetched;
  logic                   store;
  logic                   stale;

  assign rwqe_index = exec.op.aux[RWQE_AUX_INDEX_LSB+:WQE_IDX_W];
  assign rwqe_slot = rwqe_index[RQ_SLOT_W-1:0];
  assign rwqe_ahead = rwqe_index - rsp.rq_consumer;
  assign rwqe_handle = exec.op.aux[RWQE_AUX_HANDLE_LSB+:RQ_HANDLE_W];
  assign rwqe_flush = exec.op.aux[RWQE_AUX_FLUSH];
  assign rwqe_reclaim = exec.op.aux[RWQE_AUX_RECLAIM];
  assign rwqe_err = exec.op.aux[RWQE_AUX_ERR];
  assign rwqe_fetched = is_rwqe && !rwqe_flush && !rwqe_reclaim && !rwqe_err;
  // Store a WQE only inside the fetched window. A read that was in flight
  // when the window was given back (RESET or DESTROY) returns as stale.
  assign store = rwqe_fetched && usable && (rwqe_ahead < WQE_IDX_W'(RQ_PER_QP)) &&
      (rwqe_ahead < (rsp.rq_prefetch - rsp.rq_consumer)) && !rsp.rq_loaded[rwqe_slot];
  assign stale = rwqe_fetched && !store;
  assign recv_seq_stored = store;
  assign recv_seq_read_failed = is_rwqe && !rwqe_flush && !rwqe_reclaim && rwqe_err && usable;

  // Complete the WQE at the consumer when its SEND ends at ePSN, or when
  // an advance passes the end held for it
  logic [RQ_SLOT_W-1:0] consumer_slot;
  logic [    PSN_W-1:0] held_distance;
  logic                 held_passed;
  logic                 complete;

  assign consumer_slot = rsp.rq_consumer[RQ_SLOT_W-1:0];
  assign held_distance = rsp.rq_end_psn[consumer_slot*PSN_W+:PSN_W] - rsp.epsn;
  assign held_passed = seq_recv_advance && rsp.rq_end_held[consumer_slot] &&
      (held_distance < seq_recv_advance_distance);
  assign complete = rsp.rq_loaded[consumer_slot] && (held_passed ||
      (seq_recv_end_commit && (send_index == rsp.rq_consumer)));

  // Slots after the operation
  logic [RQ_PER_QP-1:0]                  loaded_mid;
  logic [RQ_PER_QP-1:0][RQ_HANDLE_W-1:0] handles_mid;
  logic [RQ_PER_QP-1:0][RQ_HANDLE_W-1:0] handles_now;
  logic [WQE_IDX_W-1:0]                  consumer_mid;
  logic [WQE_IDX_W-1:0]                  producer_next;

  assign handles_now = rsp.rq_handles;

  always_comb begin
    loaded_mid  = rsp.rq_loaded;
    handles_mid = handles_now;
    if (store) begin
      loaded_mid[rwqe_slot]  = 1'b1;
      handles_mid[rwqe_slot] = rwqe_handle;
    end
    if (complete) loaded_mid[consumer_slot] = 1'b0;
  end

  // Remember where a SEND ahead of ePSN ends
  logic [RQ_PER_QP-1:0]            end_held_mid;
  logic [RQ_PER_QP-1:0][PSN_W-1:0] end_psn_mid;

  always_comb begin
    end_held_mid = rsp.rq_end_held;
    end_psn_mid  = rsp.rq_end_psn;
    if (complete) end_held_mid[consumer_slot] = 1'b0;
    if (seq_recv_accept_ahead) begin
      end_held_mid[send_slot] = 1'b1;
      end_psn_mid[send_slot]  = rx.psn;
    end
  end

  assign consumer_mid  = rsp.rq_consumer + WQE_IDX_W'(complete);
  assign producer_next = seq_recv_rq_db_take ? exec.op.aux[WQE_IDX_W-1:0] : rsp.rq_producer;

  // Flush every posted WQE once the QP is in error
  logic flush;

  assign flush = seq_recv_exec_valid && (seq_recv_error_next || (cfg.state == QPS_ERROR)) &&
      (cfg.state != QPS_RESET) && (consumer_mid != producer_next);

  // Reclaim from a QP that is between messages: the WQEs past the consumer
  // go first, and the consumer's own only when it is the last one left.
  // A QP with a HEAD open, packets in a lane or a SEND end held refuses.
  logic [WQE_IDX_W-1:0] window;
  logic                 reclaim_idle;
  logic                 reclaim_ahead;
  logic                 reclaim_all;

  assign window = rsp.rq_prefetch - rsp.rq_consumer;
  assign reclaim_idle = is_rwqe && rwqe_reclaim && usable && !seq_recv_release && !flush &&
      !rsp.park_valid && !rsp.head_accepted && (rsp.rq_end_held == '0);
  assign reclaim_ahead = reclaim_idle && (window > WQE_IDX_W'(1));
  assign reclaim_all = reclaim_idle && (window == WQE_IDX_W'(1));

  // Give back the fetched WQEs of a QP in RESET or destroyed, to be fetched
  // again later
  logic give_back;

  assign give_back = seq_recv_exec_valid &&
      ((cfg.state == QPS_RESET) || seq_recv_release || reclaim_all) && !flush &&
      ((rsp.rq_prefetch != rsp.rq_consumer) || (rsp.rq_loaded != '0));

  // Fetch up to four WQEs ahead of the consumer
  logic [ WQE_IDX_W-1:0] fetched;
  logic [ WQE_IDX_W-1:0] unfetched;
  logic [RQ_COUNT_W-1:0] room;
  logic [RQ_COUNT_W-1:0] fetch_count;
  logic                  fetch;

  assign fetched = rsp.rq_prefetch - consumer_mid;
  assign unfetched = producer_next - rsp.rq_prefetch;
  assign room = (fetched >= WQE_IDX_W'(RQ_PER_QP)) ? '0 :
      RQ_COUNT_W'(RQ_PER_QP) - RQ_COUNT_W'(fetched);
  assign fetch_count = (unfetched < WQE_IDX_W'(room)) ? RQ_COUNT_W'(unfetched) : room;
  assign fetch = seq_recv_exec_valid && usable_next && !seq_recv_release &&
      !(is_rwqe && rwqe_reclaim) && (fetch_count != '0) && rq_recv_fetch_room;

  // Receive-queue fields after the operation
  always_comb begin
    recv_seq_state.expected_ssn = rsp.expected_ssn + MLEN_W'(complete);
    recv_seq_state.consumer = consumer_mid;
    recv_seq_state.prefetch = rsp.rq_prefetch + WQE_IDX_W'(fetch ? fetch_count : '0);
    recv_seq_state.loaded = loaded_mid;
    recv_seq_state.handles = handles_mid;
    recv_seq_state.end_held = end_held_mid;
    recv_seq_state.end_psn = end_psn_mid;
    if (flush) begin
      recv_seq_state.consumer = producer_next;
      recv_seq_state.prefetch = producer_next;
      recv_seq_state.loaded   = '0;
      recv_seq_state.end_held = '0;
    end
    if (give_back) begin
      recv_seq_state.prefetch = consumer_mid;
      recv_seq_state.loaded   = '0;
      recv_seq_state.end_held = '0;
    end
    if (reclaim_ahead) begin
      recv_seq_state.prefetch = consumer_mid + 1'b1;
      recv_seq_state.loaded   = loaded_mid & (RQ_PER_QP'(1) << consumer_slot);
    end
  end

  // Give back completed, flushed and stale entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recv_rq_free_valid  <= '0;
      recv_rq_fetch_valid <= 1'b0;
    end else begin
      for (int k = 0; k < RQ_PER_QP; k++) begin
        recv_rq_free_valid[k] <= ((flush || give_back) && loaded_mid[k]) ||
            (reclaim_ahead && loaded_mid[k] && (consumer_slot != RQ_SLOT_W'(k))) ||
            (complete && (consumer_slot == RQ_SLOT_W'(k)));
      end
      recv_rq_free_valid[STALE_LANE] <= stale;
      recv_rq_fetch_valid <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < RQ_PER_QP; k++) recv_rq_free_handle[k] <= handles_now[k];
    recv_rq_free_handle[STALE_LANE] <= rwqe_handle;
    if (fetch) begin
      recv_rq_fetch.qpn      <= exec.op.qpn;
      recv_rq_fetch.base     <= cfg.rq_base;
      recv_rq_fetch.log_size <= cfg.rq_log_size[RQ_LOG_W-1:0];
      recv_rq_fetch.first    <= rsp.rq_prefetch;
      recv_rq_fetch.count    <= fetch_count;
    end
  end

  // Queue the flushes
  rq_flush_t                     flush_in;
  rq_flush_t                     job;
  logic                          job_valid;
  logic                          job_pop;
  logic      [FLUSH_COUNT_W-1:0] flush_fill;
  logic                          unused_flush_in_ready;
  logic                          unused_flush_almost_full;

  assign flush_in.qpn   = exec.op.qpn;
  assign flush_in.cqn   = cfg.rq_cqn;
  assign flush_in.first = consumer_mid;
  assign flush_in.last  = producer_next;
  always_comb begin
    flush_in.first_status = 8'(CQS_FLUSHED);
    if (recv_seq_read_failed) flush_in.first_status = 8'(CQS_DMA_ERROR);
    else if (seq_recv_invalid && (send_index == consumer_mid))
      flush_in.first_status = 8'(CQS_REMOTE_INVALID);
  end

  gdr_fifo #(
      .T    (rq_flush_t),
      .DEPTH(FLUSH_DEPTH)
  ) u_flush_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (flush),
      .in_ready   (unused_flush_in_ready),
      .in_data    (flush_in),
      .out_valid  (job_valid),
      .out_ready  (job_pop),
      .out_data   (job),
      .count      (flush_fill),
      .almost_full(unused_flush_almost_full)
  );

  // Keep SPARE_FLUSHES entries for placement's write errors and atomic-done events. The walk
  // drains this queue only behind completions that wait for placement's tickets, and placement
  // publishes them only while its write errors get through. Once the other operations stop at
  // the lower mark, no new ticket is taken, so the reserve must cover one flush per ticket not
  // yet retired and per READ response table entry.
  assign recv_seq_room = flush_fill <= FLUSH_COUNT_W'(FLUSH_DEPTH - SLACK - SPARE_FLUSHES);
  assign recv_seq_spare_room = flush_fill <= FLUSH_COUNT_W'(FLUSH_DEPTH - SLACK);

  // Place a SEND packet at its WQE's buffer plus its offset
  logic              send_place_s1;
  logic [MLEN_W-1:0] offset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_place_s1 <= 1'b0;
    end else begin
      send_place_s1 <= recv_rq_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (recv_rq_read_valid) offset_s1 <= rx.ext.send.offset;
  end

  always_comb begin
    recv_seq_place_req = track_recv_place_req;
    if (send_place_s1) begin
      recv_seq_place_req.vaddr = rq_recv_read_wqe.addr + ADDR_W'(offset_s1);
      recv_seq_place_req.key = rq_recv_read_wqe.lkey;
      recv_seq_place_req.local_write = 1'b1;
    end
  end

  // Walk the flushed WQEs in the gaps of the completion queue
  logic         [WQE_IDX_W-1:0] cursor_q;
  logic         [WQE_IDX_W-1:0] walk_index;
  logic                         walk_push;
  gdr_cpl_req_t                 walk_cpl;

  assign walk_index = job.first + cursor_q;
  assign walk_push = job_valid && !track_recv_cpl_push &&
      (seq_recv_cpl_fill <= CPL_COUNT_W'(CPL_WALK_LIMIT));
  assign job_pop = walk_push && ((walk_index + 1'b1) == job.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= '0;
    end else if (walk_push) begin
      cursor_q <= job_pop ? '0 : cursor_q + 1'b1;
    end
  end

  always_comb begin
    walk_cpl               = '0;
    walk_cpl.cqn           = job.cqn;
    walk_cpl.cqe.opcode    = 8'hFF;
    walk_cpl.cqe.status    = (cursor_q == '0) ? job.first_status : 8'(CQS_FLUSHED);
    walk_cpl.cqe.recv      = 1'b1;
    walk_cpl.cqe.qpn       = 32'(job.qpn);
    walk_cpl.cqe.wqe_index = walk_index;
  end

  assign recv_seq_cpl_push = track_recv_cpl_push || walk_push;
  assign recv_seq_cpl_req = track_recv_cpl_push ? track_recv_cpl_req : walk_cpl;
  assign recv_seq_cpl_marker = track_recv_cpl_push && track_recv_cpl_marker;

  logic unused_fields;
  assign unused_fields = ^rq_recv_read_wqe.len;

endmodule
