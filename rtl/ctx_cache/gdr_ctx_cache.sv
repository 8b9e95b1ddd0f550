// Context cache with pipelines A and B

module gdr_ctx_cache
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic ctx_init_done,

    input logic [ADDR_W-1:0] regs_ctx_qpc_base,

    // Receive events
    input  logic            rx_ctx_event_valid,
    output logic            rx_ctx_event_ready,
    input  gdr_rx_checked_t rx_ctx_event,

    // Other clients of pipeline A and B
    input  logic       pa_client_valid[PA_CLIENTS],
    output logic       pa_client_ready[PA_CLIENTS],
    input  gdr_pa_op_t pa_client_op   [PA_CLIENTS],
    input  logic       pb_client_valid[PB_CLIENTS],
    output logic       pb_client_ready[PB_CLIENTS],
    input  gdr_pb_op_t pb_client_op   [PB_CLIENTS],

    // Pipeline A execute stage
    output logic         ctx_rspseq_exec_valid,
    output gdr_pa_exec_t ctx_rspseq_exec,
    output gdr_rec_t     ctx_rspseq_exec_rec,
    input  gdr_rsp_t     rspseq_ctx_rsp_next,
    input  gdr_rec_t     rspseq_ctx_rec_next,
    input  logic         rspseq_ctx_exec_ready,
    input  logic         rspseq_ctx_place_ready,
    input  logic         rspseq_ctx_spare_ready,

    // QP moved out of READY by a command, in pipeline A order
    output logic             ctx_rspseq_cmd_flush_valid,
    output logic [QPN_W-1:0] ctx_rspseq_cmd_flush_qpn,
    input  logic             rq_ctx_flush_room,

    // Pipeline B execute stage
    output logic         ctx_exec_b_valid,
    output gdr_pb_exec_t ctx_exec_b,
    output logic         ctx_exec_b_failed,
    input  gdr_req_t     sched_ctx_req_next,
    input  logic         sched_ctx_exec_ready,
    input  gdr_req_t     retx_ctx_req_next,
    input  logic         retx_ctx_exec_ready,
    input  logic         retx_ctx_client_ready,
    input  logic         retx_ctx_run_ready,

    // Pipeline B writes for the ready set
    output logic                  ctx_sched_wb_valid,
    output logic     [SLOT_W-1:0] ctx_sched_wb_slot,
    output logic     [ QPN_W-1:0] ctx_sched_wb_qpn,
    output gdr_req_t              ctx_sched_wb_req,

    // Scheduler pins
    input  logic              sched_ctx_pin_valid,
    input  logic [SLOT_W-1:0] sched_ctx_pin_slot,
    input  logic              sched_ctx_pin_set,
    output logic              ctx_sched_evict_req_valid,
    input  logic              ctx_sched_evict_req_ready,
    output logic [SLOT_W-1:0] ctx_sched_evict_req_slot,
    output logic              ctx_sched_slot_valid,
    output logic [SLOT_W-1:0] ctx_sched_slot,
    output logic              ctx_sched_slot_owned,
    output logic [ QPN_W-1:0] ctx_sched_slot_qpn,

    // QP commands
    input  logic                    regs_ctx_cmd_valid,
    output logic                    regs_ctx_cmd_ready,
    input  gdr_qp_cmd_e             regs_ctx_cmd,
    input  logic        [QPN_W-1:0] regs_ctx_cmd_qpn,
    output logic                    ctx_regs_cmd_done,
    output logic                    ctx_regs_cmd_err,

    // Packets dropped at their HEAD
    output logic           ctx_place_drop_valid,
    input  logic           ctx_place_drop_ready,
    output gdr_place_req_t ctx_place_drop,

    // Counter pulses and the global error
    output logic [1:0] ctx_regs_hit,
    output logic [1:0] ctx_regs_miss,
    output logic       ctx_regs_evict,
    output logic       ctx_regs_writeback,
    output logic       ctx_regs_drop_pool,
    output logic       ctx_regs_drop_miss,
    output logic       ctx_regs_drop_fill,
    output logic       ctx_regs_dma_err,

    // Failed reads, for CTX_ERR_QPN and CTX_ERR_STATUS
    output logic             ctx_regs_fill_err_valid,
    output logic [QPN_W-1:0] ctx_regs_fill_err_qpn,

    // DMA client
    output logic           ctx_dma_rd_req_valid,
    input  logic           ctx_dma_rd_req_ready,
    output gdr_dma_req_t   ctx_dma_rd_req,
    input  logic           dma_ctx_rd_data_valid,
    input  gdr_dma_rdata_t dma_ctx_rd_data,
    output logic           ctx_dma_wr_req_valid,
    input  logic           ctx_dma_wr_req_ready,
    output gdr_dma_req_t   ctx_dma_wr_req,
    output logic           ctx_dma_wr_data_valid,
    input  logic           ctx_dma_wr_data_ready,
    output gdr_dma_wdata_t ctx_dma_wr_data,
    input  logic           dma_ctx_wr_done_valid,
    input  logic           dma_ctx_wr_done_err
);

  // Issue slot to exec valid on a hit, which exec units size their queues for
  localparam int unsigned CTX_ISSUE_TO_EXEC = 4;
  localparam int unsigned CTX_ISSUE_TO_EXEC_MAX = 8;

  if (CTX_ISSUE_TO_EXEC > CTX_ISSUE_TO_EXEC_MAX) begin : g_bad_depth
    $error("gdr_ctx_cache: issue-to-exec depth over the exec units' allowance");
  end

  // Shared control
  logic init_done;
  logic room_guaranteed;
  logic room_turn;
  logic room_send;
  logic room_error;
  logic room_parser;
  logic freeze_valid;
  logic [SET_W-1:0] freeze_set;
  logic tag_wr_en;
  logic [SET_W-1:0] tag_wr_set;
  logic [SET_TAGS_W-1:0] tag_wr_data;

  // Receive events split by pipeline
  logic rx_is_request;
  gdr_pa_op_t a_parser_op;
  gdr_pb_op_t b_parser_op;
  logic a_parser_ready;
  logic b_parser_ready;

  assign rx_is_request = gdr_op_is_request(rx_ctx_event.ev.opcode);
  assign rx_ctx_event_ready = rx_is_request ? a_parser_ready : b_parser_ready;

  always_comb begin
    a_parser_op = '0;
    a_parser_op.kind = PA_RX;
    a_parser_op.qpn = rx_ctx_event.ev.qpn;
    a_parser_op.rx = rx_ctx_event.ev;
    a_parser_op.prot = rx_ctx_event.prot;
    b_parser_op = '0;
    b_parser_op.kind = PB_RX;
    b_parser_op.qpn = rx_ctx_event.ev.qpn;
    b_parser_op.rx = rx_ctx_event.ev;
  end

  // Pipeline A
  logic a_s0_valid;
  ctx_ctl_t a_s0_ctl;
  gdr_pa_op_t a_s0_op;
  logic a_cmd_valid;
  logic a_cmd_ready;
  gdr_pa_op_t a_cmd_op;
  logic a_cmd_exec;
  logic a_internal_valid;
  logic a_internal_ready;
  ctx_internal_t a_internal;
  gdr_pa_op_t a_release_op;
  logic a_replay_valid;
  logic a_replay_ready;
  gdr_pa_op_t a_replay_op;
  logic [SLOT_W-1:0] a_replay_slot;
  logic [MISS_W-1:0] a_replay_miss;
  ctx_lookup_t a_lookup;
  gdr_pa_op_t a_s1_op;
  logic a_proceed;
  logic a_touch_valid;
  logic [SLOT_W-1:0] a_touch_slot;
  logic a_fill_rd_en;
  logic [MISS_W-1:0] a_fill_rd_miss;
  logic [CFG_W-1:0] a_fill_cfg;
  logic a_cfg_fill_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // only the state of the new configuration is read
  gdr_cfg_t a_cfg_filled;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RSP_W-1:0] a_fill_rsp;
  logic [REC_W-1:0] a_fill_rec;
  logic a_wb_wr_en;
  logic [MISS_W-1:0] a_wb_wr_miss;
  logic [RSP_W-1:0] a_wb_wr_data;
  logic [REC_W-1:0] a_wb_wr_rec;
  logic [SLOT_W-1:0] a_wr_slot;
  logic a_wr_exec;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic [QPN_W-1:0] a_wr_qpn;
  logic a_wr_dyn_en;
  logic a_wr_cfg_en;
  logic [RSP_W+REC_W-1:0] a_wr_dyn;
  logic b_wr_cfg_en;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] a_pin_valid;
  logic [4:0][SLOT_W-1:0] a_pin_slot;

  // Keep a release of the cache on a QP in READY and not in error
  logic a_exec_held;
  logic a_exec_keep;
  logic a_release_seen;

  assign a_exec_keep = (ctx_rspseq_exec.op.kind == PA_RELEASE) &&
      ctx_rspseq_exec.op.aux[CTX_AUX_KEEP_LIVE] &&
      (ctx_rspseq_exec.cfg.state == 8'(QPS_READY)) && !ctx_rspseq_exec.rsp.error;
  assign a_release_seen = a_exec_held && (ctx_rspseq_exec.op.kind == PA_RELEASE) &&
      ctx_rspseq_exec.op.aux[CTX_AUX_FROM_CMD];

  // Release of a destroyed line's pool entries
  always_comb begin
    a_release_op = '0;
    a_release_op.kind = PA_RELEASE;
    a_release_op.qpn = a_internal.qpn;
    a_release_op.aux[CTX_AUX_KEEP_LIVE] = 1'b1;
  end

  // Only a packet event writes the placement queue. Every other kind, placement's own errors
  // among them, must pass while that queue is full, because placement drains it only while
  // its error queue has room, and that queue drains through pipeline A. For the same reason an
  // error with a spare NAK waits only for the queues that do not wait on placement. So does an
  // atomic-done event, which frees its READ response table entry only as it issues and writes
  // no ACK or completion.
  function automatic logic a_ready_of(gdr_pa_kind_e kind, logic nak_spare, logic exec_ready,
                                      logic place_ready, logic spare_ready);
    if ((kind == PA_ERROR) && nak_spare) return spare_ready;
    if (kind == PA_ATOMIC_DONE) return spare_ready;
    return exec_ready && (place_ready || (kind != PA_RX));
  endfunction

  logic a_client_exec_ready[PA_CLIENTS];
  logic a_client_room[PA_CLIENTS];
  logic a_parser_exec_ready;
  logic a_cmd_exec_ready;
  logic a_replay_exec_ready;

  always_comb begin
    for (int i = 0; i < PA_CLIENTS; i++) begin
      a_client_exec_ready[i] = a_ready_of(
          pa_client_op[i].kind,
          pa_client_op[i].aux[ERR_AUX_NAK_SPARE],
          rspseq_ctx_exec_ready,
          rspseq_ctx_place_ready,
          rspseq_ctx_spare_ready
      );
      a_client_room[i] = room_guaranteed;
    end
    a_client_room[PA_CL_PLACE] = room_error;
    a_client_room[PA_CL_RETX]  = room_error;
  end

  assign a_parser_exec_ready = rspseq_ctx_exec_ready && rspseq_ctx_place_ready;
  assign a_cmd_exec_ready = a_ready_of(
      a_cmd_op.kind,
      a_cmd_op.aux[ERR_AUX_NAK_SPARE],
      rspseq_ctx_exec_ready,
      rspseq_ctx_place_ready,
      rspseq_ctx_spare_ready
  );
  assign a_replay_exec_ready = a_ready_of(
      a_replay_op.kind,
      a_replay_op.aux[ERR_AUX_NAK_SPARE],
      rspseq_ctx_exec_ready,
      rspseq_ctx_place_ready,
      rspseq_ctx_spare_ready
  );

  gdr_ctx_issue #(
      .OP_T   (gdr_pa_op_t),
      .CLIENTS(PA_CLIENTS)
  ) u_issue_a (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .room_guaranteed  (room_guaranteed),
      .room_parser      (room_parser),
      .parser_exec_ready(a_parser_exec_ready),
      .client_exec_ready(a_client_exec_ready),
      .client_room      (a_client_room),
      .cmd_exec_ready   (a_cmd_exec_ready),
      .replay_exec_ready(a_replay_exec_ready),
      .freeze_valid     (freeze_valid),
      .freeze_set       (freeze_set),
      .parser_valid     (rx_ctx_event_valid && rx_is_request),
      .parser_ready     (a_parser_ready),
      .parser_op        (a_parser_op),
      .client_valid     (pa_client_valid),
      .client_ready     (pa_client_ready),
      .client_op        (pa_client_op),
      .cmd_valid        (a_cmd_valid),
      .cmd_ready        (a_cmd_ready),
      .cmd_op           (a_cmd_op),
      .cmd_exec         (a_cmd_exec),
      .internal_valid   (a_internal_valid),
      .internal_ready   (a_internal_ready),
      .internal_op      (a_internal),
      .release_op       (a_release_op),
      .replay_valid     (a_replay_valid),
      .replay_ready     (a_replay_ready),
      .replay_op        (a_replay_op),
      .replay_slot      (a_replay_slot),
      .replay_miss      (a_replay_miss),
      .s0_valid         (a_s0_valid),
      .s0_ctl           (a_s0_ctl),
      .s0_op            (a_s0_op)
  );

  // Pipeline A carries REC beside RSP, so the replay records are forwarded,
  // filled and written back with them
  gdr_ctx_pipe #(
      .OP_T (gdr_pa_op_t),
      .DYN_W(RSP_W + REC_W)
  ) u_pipe_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .s0_valid      (a_s0_valid),
      .s0_ctl        (a_s0_ctl),
      .s0_op         (a_s0_op),
      .tag_wr_en     (tag_wr_en),
      .tag_wr_set    (tag_wr_set),
      .tag_wr_data   (tag_wr_data),
      .s1_lookup     (a_lookup),
      .s1_op         (a_s1_op),
      .s1_proceed    (a_proceed),
      .s2_valid      (a_touch_valid),
      .s2_slot       (a_touch_slot),
      .fill_rd_en    (a_fill_rd_en),
      .fill_rd_miss  (a_fill_rd_miss),
      .fill_cfg      (a_fill_cfg),
      .fill_dyn      ({a_fill_rec, a_fill_rsp}),
      .wb_buf_wr_en  (a_wb_wr_en),
      .wb_buf_wr_miss(a_wb_wr_miss),
      .wb_buf_wr_data({a_wb_wr_rec, a_wb_wr_data}),
      .exec_valid    (ctx_rspseq_exec_valid),
      .exec_slot     (ctx_rspseq_exec.slot),
      .exec_op       (ctx_rspseq_exec.op),
      .exec_cfg      (ctx_rspseq_exec.cfg),
      .exec_dyn      ({ctx_rspseq_exec_rec, ctx_rspseq_exec.rsp}),
      .exec_next     ({rspseq_ctx_rec_next, rspseq_ctx_rsp_next}),
      .exec_keep     (a_exec_keep),
      .exec_held     (a_exec_held),
      .wr_qpn        (a_wr_qpn),
      .wr_slot       (a_wr_slot),
      .wr_dyn_en     (a_wr_dyn_en),
      .wr_cfg_en     (a_wr_cfg_en),
      .wr_dyn        (a_wr_dyn),
      .wr_exec       (a_wr_exec),
      .cfg_fill_valid(a_cfg_fill_valid),
      .cfg_fill_qpn  (ctx_rspseq_cmd_flush_qpn),
      .pin_valid     (a_pin_valid),
      .pin_slot      (a_pin_slot)
  );

  // Free the held READs and atomics of a QP that a MODIFY takes out of READY
  assign a_cfg_filled = gdr_cfg_t'(a_fill_cfg);
  assign ctx_rspseq_cmd_flush_valid = a_cfg_fill_valid && (a_cfg_filled.state != 8'(QPS_READY));

  // Track the slots whose CFG reads RESET, taken from pipeline A's CFG writes. The fill data
  // meets its operation one stage before the write, so the state is held for one cycle.
  logic a_fill_ex;
  logic a_fill_reset_wr;
  logic [SLOTS-1:0] slot_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_fill_ex <= 1'b0;
    end else begin
      a_fill_ex <= a_fill_rd_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_fill_reset_wr <= 1'b0;
    end else if (a_fill_ex) begin
      a_fill_reset_wr <= a_cfg_filled.state == 8'(QPS_RESET);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_reset <= '0;
    end else if (a_wr_cfg_en) begin
      slot_reset[a_wr_slot] <= a_fill_reset_wr;
    end
  end

  // Pipeline B
  logic b_s0_valid;
  ctx_ctl_t b_s0_ctl;
  gdr_pb_op_t b_s0_op;
  logic b_cmd_valid;
  logic b_cmd_ready;
  gdr_pb_op_t b_cmd_op;
  logic b_internal_valid;
  logic b_internal_ready;
  ctx_internal_t b_internal;
  gdr_pb_op_t b_release_op;
  logic b_replay_valid;
  logic b_replay_ready;
  gdr_pb_op_t b_replay_op;
  logic [SLOT_W-1:0] b_replay_slot;
  logic [MISS_W-1:0] b_replay_miss;
  ctx_lookup_t b_lookup;
  gdr_pb_op_t b_s1_op;
  logic b_proceed;
  logic b_touch_valid;
  logic [SLOT_W-1:0] b_touch_slot;
  logic b_fill_rd_en;
  logic [MISS_W-1:0] b_fill_rd_miss;
  logic [CFG_W-1:0] b_fill_cfg;
  // Commands come through pipeline A only
  /* verilator lint_off UNUSEDSIGNAL */
  logic b_cfg_fill_unused;
  logic [QPN_W-1:0] b_cfg_fill_qpn_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REQ_W-1:0] b_fill_req;
  logic b_wb_wr_en;
  logic [MISS_W-1:0] b_wb_wr_miss;
  logic [REQ_W-1:0] b_wb_wr_data;
  logic [QPN_W-1:0] b_wr_qpn;
  logic [SLOT_W-1:0] b_wr_slot;
  logic b_wr_dyn_en;
  logic [REQ_W-1:0] b_wr_dyn;
  logic b_wr_exec;
  logic [4:0] b_pin_valid;
  logic [4:0][SLOT_W-1:0] b_pin_slot;
  logic [REQ_W-1:0] b_exec_next;
  logic b_exec_sched;
  logic b_client_exec_ready[PB_CLIENTS];
  logic b_client_room[PB_CLIENTS];
  logic b_replay_exec_ready;
  logic b_cmd_exec_ready;
  logic b_release_room;

  // Wait only for the queues the operation's own execute units may write. A parser event
  // (ACK, NAK, CNP or response) may pass the soft limits of the retransmission unit's job
  // and search queues, so it waits for their room. Every other operation adds a job or a
  // search only below those limits. Only a send or a doorbell writes the scheduler's
  // queues. A confirm therefore never waits for the queues that its own execution drains.
  // A send writes nothing in the retransmission unit, and it must not wait for its queues,
  // because the missing ranges that drain its lookup queue reach the execute stage as sends.
  // Error events, releases and doorbells write only completion runs there. An error event
  // must not wait for the retransmission unit's error queue, which pipeline A drains while it
  // waits for the sequence tracker's error queue, which error events drain.
  function automatic logic b_ready_of(gdr_pb_kind_e kind, logic parser_ready, logic send_ready,
                                      logic client_ready, logic run_ready);
    unique case (kind)
      PB_RX: return parser_ready;
      PB_SEND: return send_ready;
      PB_SQ_DB: return send_ready && run_ready;
      PB_ERROR, PB_RELEASE: return run_ready;
      default: return client_ready;
    endcase
  endfunction

  // Tell a ready-set turn from a missing range, which is a PB_SEND of a QP that may miss
  function automatic logic ready_set_turn(gdr_pb_op_t op);
    return (op.kind == PB_RETX) || gdr_sched_pkg::send_turn(op);
  endfunction

  always_comb begin
    for (int i = 0; i < PB_CLIENTS; i++) begin
      b_client_exec_ready[i] = b_ready_of(pb_client_op[i].kind, retx_ctx_exec_ready,
                                          sched_ctx_exec_ready, retx_ctx_client_ready,
                                          retx_ctx_run_ready);
      b_client_room[i] = room_guaranteed;
    end

    // Let the scheduler's confirms, missing ranges and pokes use the reserve of miss entries
    // that no other client reaches, and let its turns issue without a miss entry. An operation
    // held on this port must not wait behind misses that only turns can end.
    b_client_room[PB_CL_SCHED] = ready_set_turn(pb_client_op[PB_CL_SCHED]) ? room_send :
        room_turn;

    // Let the sequence tracker's error events use the reserve that packets leave, because
    // request packets wait in their lists for room in the tracker's error queue
    b_client_room[PB_CL_RSPSEQ] = room_error;
  end

  assign b_replay_exec_ready = b_ready_of(
      b_replay_op.kind,
      retx_ctx_exec_ready,
      sched_ctx_exec_ready,
      retx_ctx_client_ready,
      retx_ctx_run_ready
  );
  assign b_cmd_exec_ready = b_ready_of(
      b_cmd_op.kind,
      retx_ctx_exec_ready,
      sched_ctx_exec_ready,
      retx_ctx_client_ready,
      retx_ctx_run_ready
  );

  // Room for the releases of a DESTROY
  assign b_release_room = b_ready_of(
      PB_RELEASE,
      retx_ctx_exec_ready,
      sched_ctx_exec_ready,
      retx_ctx_client_ready,
      retx_ctx_run_ready
  );

  assign b_exec_sched = (ctx_exec_b.op.kind == PB_SEND) || (ctx_exec_b.op.kind == PB_SQ_DB);
  assign b_exec_next = b_exec_sched ? sched_ctx_req_next : retx_ctx_req_next;

  // Keep a release of the cache on a QP in READY and not in error
  logic b_exec_held;
  logic b_exec_keep;
  logic b_release_seen;

  assign b_exec_keep = (ctx_exec_b.op.kind == PB_RELEASE) &&
      ctx_exec_b.op.aux[CTX_AUX_KEEP_LIVE] && (ctx_exec_b.cfg.state == 8'(QPS_READY)) &&
      !ctx_exec_b.req.error;
  assign b_release_seen = b_exec_held && (ctx_exec_b.op.kind == PB_RELEASE) &&
      ctx_exec_b.op.aux[CTX_AUX_FROM_CMD];

  always_comb begin
    b_release_op = '0;
    b_release_op.kind = PB_RELEASE;
    b_release_op.qpn = b_internal.qpn;
    b_release_op.aux[CTX_AUX_KEEP_LIVE] = 1'b1;
  end

  gdr_ctx_issue #(
      .OP_T   (gdr_pb_op_t),
      .CLIENTS(PB_CLIENTS)
  ) u_issue_b (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .room_guaranteed  (room_guaranteed),
      .room_parser      (room_parser),
      .parser_exec_ready(retx_ctx_exec_ready),
      .client_exec_ready(b_client_exec_ready),
      .client_room      (b_client_room),
      .cmd_exec_ready   (b_cmd_exec_ready),
      .replay_exec_ready(b_replay_exec_ready),
      .freeze_valid     (freeze_valid),
      .freeze_set       (freeze_set),
      .parser_valid     (rx_ctx_event_valid && !rx_is_request),
      .parser_ready     (b_parser_ready),
      .parser_op        (b_parser_op),
      .client_valid     (pb_client_valid),
      .client_ready     (pb_client_ready),
      .client_op        (pb_client_op),
      .cmd_valid        (b_cmd_valid),
      .cmd_ready        (b_cmd_ready),
      .cmd_op           (b_cmd_op),
      .cmd_exec         (1'b1),
      .internal_valid   (b_internal_valid),
      .internal_ready   (b_internal_ready),
      .internal_op      (b_internal),
      .release_op       (b_release_op),
      .replay_valid     (b_replay_valid),
      .replay_ready     (b_replay_ready),
      .replay_op        (b_replay_op),
      .replay_slot      (b_replay_slot),
      .replay_miss      (b_replay_miss),
      .s0_valid         (b_s0_valid),
      .s0_ctl           (b_s0_ctl),
      .s0_op            (b_s0_op)
  );

  gdr_ctx_pipe #(
      .OP_T (gdr_pb_op_t),
      .DYN_W(REQ_W)
  ) u_pipe_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .s0_valid      (b_s0_valid),
      .s0_ctl        (b_s0_ctl),
      .s0_op         (b_s0_op),
      .tag_wr_en     (tag_wr_en),
      .tag_wr_set    (tag_wr_set),
      .tag_wr_data   (tag_wr_data),
      .s1_lookup     (b_lookup),
      .s1_op         (b_s1_op),
      .s1_proceed    (b_proceed),
      .s2_valid      (b_touch_valid),
      .s2_slot       (b_touch_slot),
      .fill_rd_en    (b_fill_rd_en),
      .fill_rd_miss  (b_fill_rd_miss),
      .fill_cfg      (b_fill_cfg),
      .fill_dyn      (b_fill_req),
      .wb_buf_wr_en  (b_wb_wr_en),
      .wb_buf_wr_miss(b_wb_wr_miss),
      .wb_buf_wr_data(b_wb_wr_data),
      .exec_valid    (ctx_exec_b_valid),
      .exec_slot     (ctx_exec_b.slot),
      .exec_op       (ctx_exec_b.op),
      .exec_cfg      (ctx_exec_b.cfg),
      .exec_dyn      (ctx_exec_b.req),
      .exec_next     (b_exec_next),
      .exec_keep     (b_exec_keep),
      .exec_held     (b_exec_held),
      .wr_qpn        (b_wr_qpn),
      .wr_slot       (b_wr_slot),
      .wr_dyn_en     (b_wr_dyn_en),
      .wr_cfg_en     (b_wr_cfg_en),
      .wr_dyn        (b_wr_dyn),
      .wr_exec       (b_wr_exec),
      .cfg_fill_valid(b_cfg_fill_unused),
      .cfg_fill_qpn  (b_cfg_fill_qpn_unused),
      .pin_valid     (b_pin_valid),
      .pin_slot      (b_pin_slot)
  );

  // Every REQ write, fills included, refreshes the scheduler's view
  assign ctx_sched_wb_valid = b_wr_dyn_en;
  assign ctx_sched_wb_slot  = b_wr_slot;
  assign ctx_sched_wb_qpn   = b_wr_qpn;
  assign ctx_sched_wb_req   = b_wr_dyn;

  // Miss entries, pending lists, victims, fills and write-backs
  logic [POOL_CNT_W-1:0] pool_free;
  logic a_take, b_take;
  logic [1:0] count_take;
  logic count_give;
  logic a_append, b_append;
  logic [MISS_W-1:0] a_append_miss, b_append_miss;
  logic [MISS_ENTRIES-1:0] list_drained;
  logic [MISS_ENTRIES-1:0] replay_enable;
  logic [MISS_ENTRIES-1:0] replay_failed;
  logic [MISS_ENTRIES-1:0][SLOT_W-1:0] entry_slot;
  logic [SLOTS-1:0] slot_failed;

  // Tell pipeline B's execute stage that its line failed to fill
  assign ctx_exec_b_failed = slot_failed[ctx_exec_b.slot];
  logic fail_mark_valid;
  logic [SLOT_W-1:0] fail_mark_slot;
  logic fail_mark_set;

  logic [MISS_ENTRIES-1:0] vic_req_valid;
  ctx_victim_kind_e [MISS_ENTRIES-1:0] vic_req_kind;
  logic [MISS_ENTRIES-1:0][QPN_W-1:0] vic_req_qpn;
  logic [MISS_ENTRIES-1:0][SLOT_W-1:0] vic_req_slot;
  logic vic_res_valid;
  ctx_victim_result_t vic_res;

  logic [MISS_ENTRIES-1:0] rd_want;
  logic [MISS_ENTRIES-1:0] rd_whole;
  logic [MISS_ENTRIES-1:0][QPN_W-1:0] rd_qpn;
  logic rd_issue;
  logic [MISS_W-1:0] rd_issue_miss;
  logic rd_done;
  logic [MISS_W-1:0] rd_done_miss;
  logic rd_done_err;
  logic [MISS_ENTRIES-1:0] wr_want;
  logic [MISS_ENTRIES-1:0][QPN_W-1:0] wr_qpn;
  logic wr_issue;
  logic [MISS_W-1:0] wr_issue_miss;
  logic wr_done;
  logic [MISS_W-1:0] wr_done_miss;
  logic wr_done_err;

  logic [MISS_ENTRIES-1:0] miss_pin_valid;
  logic [MISS_ENTRIES-1:0][SLOT_W-1:0] miss_pin_slot;
  logic open_valid;
  logic [QPN_W-1:0] open_qpn;

  logic cmd_res_valid;
  ctx_cmd_result_e cmd_res;
  logic cmd_done;
  logic cmd_err;

  gdr_ctx_miss u_miss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .a_lookup            (a_lookup),
      .a_op                (a_s1_op),
      .a_proceed           (a_proceed),
      .b_lookup            (b_lookup),
      .b_op                (b_s1_op),
      .b_proceed           (b_proceed),
      .room_guaranteed     (room_guaranteed),
      .room_turn           (room_turn),
      .room_send           (room_send),
      .room_error          (room_error),
      .room_parser         (room_parser),
      .pool_free           (pool_free),
      .a_take              (a_take),
      .b_take              (b_take),
      .count_take          (count_take),
      .count_give          (count_give),
      .a_append            (a_append),
      .a_append_miss       (a_append_miss),
      .b_append            (b_append),
      .b_append_miss       (b_append_miss),
      .list_drained        (list_drained),
      .replay_enable       (replay_enable),
      .replay_failed       (replay_failed),
      .entry_slot          (entry_slot),
      .vic_req_valid       (vic_req_valid),
      .vic_req_kind        (vic_req_kind),
      .vic_req_qpn         (vic_req_qpn),
      .vic_req_slot        (vic_req_slot),
      .vic_res_valid       (vic_res_valid),
      .vic_res             (vic_res),
      .slot_failed         (slot_failed),
      .slot_reset          (slot_reset),
      .fail_mark_valid     (fail_mark_valid),
      .fail_mark_slot      (fail_mark_slot),
      .fail_mark_set       (fail_mark_set),
      .rd_want             (rd_want),
      .rd_whole            (rd_whole),
      .rd_qpn              (rd_qpn),
      .rd_issue            (rd_issue),
      .rd_issue_miss       (rd_issue_miss),
      .rd_done             (rd_done),
      .rd_done_miss        (rd_done_miss),
      .rd_done_err         (rd_done_err),
      .wr_want             (wr_want),
      .wr_qpn              (wr_qpn),
      .wr_issue            (wr_issue),
      .wr_issue_miss       (wr_issue_miss),
      .wr_done             (wr_done),
      .wr_done_miss        (wr_done_miss),
      .wr_done_err         (wr_done_err),
      .a_wb_capture        (a_wb_wr_en),
      .a_wb_capture_miss   (a_wb_wr_miss),
      .b_wb_capture        (b_wb_wr_en),
      .b_wb_capture_miss   (b_wb_wr_miss),
      .a_exec_room         (rspseq_ctx_exec_ready),
      .b_release_room      (b_release_room),
      .a_internal_valid    (a_internal_valid),
      .a_internal          (a_internal),
      .a_internal_ready    (a_internal_ready),
      .b_internal_valid    (b_internal_valid),
      .b_internal          (b_internal),
      .b_internal_ready    (b_internal_ready),
      .miss_pin_valid      (miss_pin_valid),
      .miss_pin_slot       (miss_pin_slot),
      .open_valid          (open_valid),
      .open_qpn            (open_qpn),
      .cmd_res_valid       (cmd_res_valid),
      .cmd_res             (cmd_res),
      .cmd_done            (cmd_done),
      .cmd_err             (cmd_err),
      .ctx_place_drop_valid(ctx_place_drop_valid),
      .ctx_place_drop_ready(ctx_place_drop_ready),
      .ctx_place_drop      (ctx_place_drop),
      .hit_count           (ctx_regs_hit),
      .miss_count          (ctx_regs_miss),
      .drop_pool_pulse     (ctx_regs_drop_pool),
      .drop_miss_pulse     (ctx_regs_drop_miss),
      .dma_err_pulse       (ctx_regs_dma_err),
      .fill_err_valid      (ctx_regs_fill_err_valid),
      .fill_err_qpn        (ctx_regs_fill_err_qpn)
  );

  gdr_ctx_pending u_pending (
      .clk                (clk),
      .rst_n              (rst_n),
      .pool_free          (pool_free),
      .a_take             (a_take),
      .b_take             (b_take),
      .count_take         (count_take),
      .count_give         (count_give),
      .a_append           (a_append),
      .a_append_miss      (a_append_miss),
      .a_append_op        (a_s1_op),
      .b_append           (b_append),
      .b_append_miss      (b_append_miss),
      .b_append_op        (b_s1_op),
      .list_drained       (list_drained),
      .replay_enable      (replay_enable),
      .replay_failed      (replay_failed),
      .entry_slot         (entry_slot),
      .a_replay_valid     (a_replay_valid),
      .a_replay_ready     (a_replay_ready),
      .a_replay_op        (a_replay_op),
      .a_replay_slot      (a_replay_slot),
      .a_replay_miss      (a_replay_miss),
      .b_replay_valid     (b_replay_valid),
      .b_replay_ready     (b_replay_ready),
      .b_replay_op        (b_replay_op),
      .b_replay_slot      (b_replay_slot),
      .b_replay_miss      (b_replay_miss),
      .failed_replay_pulse(ctx_regs_drop_fill)
  );

  gdr_ctx_victim u_victim (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (init_done),
      .tag_wr_en                (tag_wr_en),
      .tag_wr_set               (tag_wr_set),
      .tag_wr_data              (tag_wr_data),
      .freeze_valid             (freeze_valid),
      .freeze_set               (freeze_set),
      .req_valid                (vic_req_valid),
      .req_kind                 (vic_req_kind),
      .req_qpn                  (vic_req_qpn),
      .req_slot                 (vic_req_slot),
      .res_valid                (vic_res_valid),
      .res                      (vic_res),
      .a_pin_valid              (a_pin_valid),
      .a_pin_slot               (a_pin_slot),
      .b_pin_valid              (b_pin_valid),
      .b_pin_slot               (b_pin_slot),
      .miss_pin_valid           (miss_pin_valid),
      .miss_pin_slot            (miss_pin_slot),
      .open_valid               (open_valid),
      .open_qpn                 (open_qpn),
      .sched_ctx_pin_valid      (sched_ctx_pin_valid),
      .sched_ctx_pin_slot       (sched_ctx_pin_slot),
      .sched_ctx_pin_set        (sched_ctx_pin_set),
      .ctx_sched_evict_req_valid(ctx_sched_evict_req_valid),
      .ctx_sched_evict_req_ready(ctx_sched_evict_req_ready),
      .ctx_sched_evict_req_slot (ctx_sched_evict_req_slot),
      .ctx_sched_slot_valid     (ctx_sched_slot_valid),
      .ctx_sched_slot           (ctx_sched_slot),
      .ctx_sched_slot_owned     (ctx_sched_slot_owned),
      .ctx_sched_slot_qpn       (ctx_sched_slot_qpn),
      .a_touch_valid            (a_touch_valid),
      .a_touch_slot             (a_touch_slot),
      .b_touch_valid            (b_touch_valid),
      .b_touch_slot             (b_touch_slot),
      .a_dirty_valid            (a_wr_exec),
      .a_dirty_slot             (a_wr_slot),
      .b_dirty_valid            (b_wr_exec),
      .b_dirty_slot             (b_wr_slot),
      .fail_mark_valid          (fail_mark_valid),
      .fail_mark_slot           (fail_mark_slot),
      .fail_mark_set            (fail_mark_set),
      .slot_failed              (slot_failed),
      .evict_pulse              (ctx_regs_evict),
      .writeback_pulse          (ctx_regs_writeback)
  );

  assign ctx_init_done = init_done;

  // Tell the commands when no way of their set can take a line
  logic cmd_set_failed;

  always_comb begin
    cmd_set_failed = 1'b1;
    for (int way = 0; way < WAYS; way++) begin
      cmd_set_failed = cmd_set_failed && slot_failed[ctx_slot(ctx_set(a_cmd_op.qpn), WAY_W'(way))];
    end
  end

  gdr_ctx_dma u_dma (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_ctx_qpc_base    (regs_ctx_qpc_base),
      .rd_want              (rd_want),
      .rd_whole             (rd_whole),
      .rd_qpn               (rd_qpn),
      .rd_issue             (rd_issue),
      .rd_issue_miss        (rd_issue_miss),
      .rd_done              (rd_done),
      .rd_done_miss         (rd_done_miss),
      .rd_done_err          (rd_done_err),
      .wr_want              (wr_want),
      .wr_qpn               (wr_qpn),
      .wr_issue             (wr_issue),
      .wr_issue_miss        (wr_issue_miss),
      .wr_done              (wr_done),
      .wr_done_miss         (wr_done_miss),
      .wr_done_err          (wr_done_err),
      .a_fill_rd_en         (a_fill_rd_en),
      .a_fill_rd_miss       (a_fill_rd_miss),
      .a_fill_cfg           (a_fill_cfg),
      .a_fill_rsp           (a_fill_rsp),
      .a_fill_rec           (a_fill_rec),
      .b_fill_rd_en         (b_fill_rd_en),
      .b_fill_rd_miss       (b_fill_rd_miss),
      .b_fill_cfg           (b_fill_cfg),
      .b_fill_req           (b_fill_req),
      .a_wb_wr_en           (a_wb_wr_en),
      .a_wb_wr_miss         (a_wb_wr_miss),
      .a_wb_wr_data         (a_wb_wr_data),
      .a_wb_wr_rec          (a_wb_wr_rec),
      .b_wb_wr_en           (b_wb_wr_en),
      .b_wb_wr_miss         (b_wb_wr_miss),
      .b_wb_wr_data         (b_wb_wr_data),
      .ctx_dma_rd_req_valid (ctx_dma_rd_req_valid),
      .ctx_dma_rd_req_ready (ctx_dma_rd_req_ready),
      .ctx_dma_rd_req       (ctx_dma_rd_req),
      .dma_ctx_rd_data_valid(dma_ctx_rd_data_valid),
      .dma_ctx_rd_data      (dma_ctx_rd_data),
      .ctx_dma_wr_req_valid (ctx_dma_wr_req_valid),
      .ctx_dma_wr_req_ready (ctx_dma_wr_req_ready),
      .ctx_dma_wr_req       (ctx_dma_wr_req),
      .ctx_dma_wr_data_valid(ctx_dma_wr_data_valid),
      .ctx_dma_wr_data_ready(ctx_dma_wr_data_ready),
      .ctx_dma_wr_data      (ctx_dma_wr_data),
      .dma_ctx_wr_done_valid(dma_ctx_wr_done_valid),
      .dma_ctx_wr_done_err  (dma_ctx_wr_done_err)
  );

  // Tell the sequencer when pipeline B has written its QP's CFG
  logic b_cfg_written;

  assign b_cfg_written = b_wr_cfg_en && (b_wr_qpn == a_cmd_op.qpn);

  gdr_ctx_cmd u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .flush_room        (rq_ctx_flush_room),
      .regs_ctx_cmd_valid(regs_ctx_cmd_valid),
      .regs_ctx_cmd_ready(regs_ctx_cmd_ready),
      .regs_ctx_cmd      (regs_ctx_cmd),
      .regs_ctx_cmd_qpn  (regs_ctx_cmd_qpn),
      .ctx_regs_cmd_done (ctx_regs_cmd_done),
      .ctx_regs_cmd_err  (ctx_regs_cmd_err),
      .cmd_valid         (a_cmd_valid),
      .cmd_ready         (a_cmd_ready),
      .cmd_op            (a_cmd_op),
      .cmd_exec          (a_cmd_exec),
      .cmd_b_valid       (b_cmd_valid),
      .cmd_b_ready       (b_cmd_ready),
      .cmd_b_op          (b_cmd_op),
      .cmd_res_valid     (cmd_res_valid),
      .cmd_res           (cmd_res),
      .cmd_done          (cmd_done),
      .cmd_err           (cmd_err),
      .cmd_set_failed    (cmd_set_failed),
      .a_release_seen    (a_release_seen),
      .b_release_seen    (b_release_seen),
      .b_cfg_written     (b_cfg_written)
  );

endmodule
