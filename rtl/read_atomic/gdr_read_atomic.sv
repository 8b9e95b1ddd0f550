// READ and atomic responder

module gdr_read_atomic
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
#(
    parameter  int XLATE_DEPTH   = 16,
    parameter  int HOLD_PERIOD_W = 24,
    localparam int CELL_COUNT_W  = CELL_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Sequence tracker
    input logic rspseq_rdat_req_valid,
    output logic rdat_rspseq_req_ready,
    input gdr_rdat_req_t rspseq_rdat_req,
    output logic [RDAT_COUNT_W-1:0] rdat_rspseq_free_count,
    input logic rspseq_rdat_release_valid,
    output logic rdat_rspseq_release_ready,
    input gdr_rdat_release_t rspseq_rdat_release,
    input logic rspseq_rdat_flush_valid,
    input logic [QPN_W-1:0] rspseq_rdat_flush_qpn,
    input logic [RDAT_ENTRIES-1:0] rspseq_rdat_handover_valid,
    input logic [RDAT_ENTRIES-1:0][QPN_W-1:0] rspseq_rdat_handover_qpn,
    input logic [TICKET_W-1:0] place_done_ticket,
    output gdr_place_pkg::gdr_place_guard_t rdat_place_guard,
    input logic rspseq_rdat_replay_valid,
    output logic rdat_rspseq_replay_ready,
    input gdr_tx_desc_t rspseq_rdat_replay,

    // Atomic results and errors into pipeline A
    output logic       rdat_ctx_op_valid,
    input  logic       rdat_ctx_op_ready,
    output gdr_pa_op_t rdat_ctx_op,

    // Translation
    output logic           rdat_mpt_xlate_req_valid,
    input  logic           rdat_mpt_xlate_req_ready,
    output gdr_xlate_req_t rdat_mpt_xlate_req,
    input  logic           mpt_rdat_xlate_rsp_valid,
    input  gdr_xlate_rsp_t mpt_rdat_xlate_rsp,

    // DMA, READ data
    output logic           rdrsp_dma_rd_req_valid,
    input  logic           rdrsp_dma_rd_req_ready,
    output gdr_dma_req_t   rdrsp_dma_rd_req,
    input  logic           dma_rdrsp_rd_data_valid,
    input  gdr_dma_rdata_t dma_rdrsp_rd_data,

    // DMA, atomics
    output logic           atomic_dma_rd_req_valid,
    input  logic           atomic_dma_rd_req_ready,
    output gdr_dma_req_t   atomic_dma_rd_req,
    input  logic           dma_atomic_rd_data_valid,
    input  gdr_dma_rdata_t dma_atomic_rd_data,
    output logic           atomic_dma_wr_req_valid,
    input  logic           atomic_dma_wr_req_ready,
    output gdr_dma_req_t   atomic_dma_wr_req,
    output logic           atomic_dma_wr_data_valid,
    input  logic           atomic_dma_wr_data_ready,
    output gdr_dma_wdata_t atomic_dma_wr_data,
    input  logic           dma_atomic_wr_done_valid,
    input  logic           dma_atomic_wr_done_err,

    // Transmit cells
    input  logic [CELL_COUNT_W-1:0] txbuf_rdat_free_count,
    output logic [CELL_COUNT_W-1:0] rdat_txbuf_reserved,
    input  logic [      CELL_W-1:0] txbuf_rdat_alloc_cell,
    input  logic                    txbuf_rdat_wr_grant,
    output logic                    rdat_txbuf_wr_valid,
    output logic [      CELL_W-1:0] rdat_txbuf_wr_cell,
    output logic [      DATA_W-1:0] rdat_txbuf_wr_data,
    output logic                    rdat_txbuf_link_valid,
    output logic [      CELL_W-1:0] rdat_txbuf_link_cell,
    output logic [      CELL_W-1:0] rdat_txbuf_link_next,
    output logic                    rdat_txbuf_free_valid,
    input  logic                    txbuf_rdat_free_ready,
    output logic [      CELL_W-1:0] rdat_txbuf_free_cell,

    // Responses to the framer
    output logic         resp_framer_desc_valid,
    input  logic         resp_framer_desc_ready,
    output gdr_tx_desc_t resp_framer_desc
);

  localparam int unsigned XLATE_COUNT_W = $clog2(XLATE_DEPTH + 1);
  localparam int unsigned REPLAY_DEPTH = 4;
  localparam int unsigned REPLAY_COUNT_W = $clog2(REPLAY_DEPTH + 1);

  // Table and engines
  logic                                                              table_read_job_valid;
  logic                                                              read_table_job_ready;
  logic                                                              table_atomic_job_valid;
  logic                                                              atomic_table_job_ready;
  gdr_rdat_job_t                                                     table_job;
  logic                            [ ATOMIC_SLOTS-1:0]               atomic_table_live;
  logic                            [ ATOMIC_SLOTS-1:0][   QPN_W-1:0] atomic_table_qpn;
  logic                                                              read_table_free_valid;
  logic                            [ RDAT_ENTRY_W-1:0]               read_table_free_entry;
  logic                                                              atomic_table_free_valid;
  logic                            [ RDAT_ENTRY_W-1:0]               atomic_table_free_entry;
  logic                            [ RDAT_ENTRIES-1:0]               table_entry_dead;
  logic                            [ RDAT_ENTRIES-1:0]               table_guard_queued;
  logic                            [ RDAT_ENTRIES-1:0][   QPN_W-1:0] table_guard_qpn;
  logic                            [ RDAT_ENTRIES-1:0][TICKET_W-1:0] table_guard_ticket;
  logic                                                              table_guard_scan;
  logic                            [        QPN_W-1:0]               table_guard_scan_qpn;
  logic                            [     TICKET_W-1:0]               table_guard_scan_ticket;
  logic                                                              event_table_free_valid;
  logic                            [ RDAT_ENTRY_W-1:0]               event_table_free_entry;
  gdr_place_pkg::gdr_place_guard_t                                   atomic_guard;

  // Translation clients
  logic                                                              read_xlate_req_valid;
  logic                                                              read_xlate_req_ready;
  gdr_xlate_req_t                                                    read_xlate_req;
  logic                                                              xlate_read_rsp_valid;
  logic                                                              atomic_xlate_req_valid;
  logic                                                              atomic_xlate_req_ready;
  gdr_xlate_req_t                                                    atomic_xlate_req;
  logic                                                              xlate_atomic_rsp_valid;
  logic                                                              xlate_room;
  logic                                                              xlate_pick_atomic;
  logic                                                              xlate_issue;
  logic                                                              xlate_owner_valid;
  logic                                                              xlate_owner_atomic;
  logic                            [XLATE_COUNT_W-1:0]               xlate_owner_count;
  logic                                                              xlate_owner_in_ready;
  logic                                                              xlate_owner_almost_full;

  // Outputs of the engines
  logic                                                              read_desc_valid;
  logic                                                              read_desc_ready;
  gdr_tx_desc_t                                                      read_desc;
  logic                                                              read_err_valid;
  logic                                                              read_err_ready;
  gdr_rdat_event_t                                                   read_err;
  logic                                                              atomic_desc_valid;
  logic                                                              atomic_desc_ready;
  gdr_tx_desc_t                                                      atomic_desc;
  logic                                                              atomic_event_valid;
  logic                                                              atomic_event_ready;
  gdr_rdat_event_t                                                   atomic_event;
  logic                                                              xlate_locked;
  logic                                                              xlate_locked_atomic;
  logic                                                              op_locked;
  logic                            [              1:0]               op_locked_source;
  logic                            [              1:0]               op_source;
  logic                                                              unused_xlate;

  logic                                                              table_expired_valid;
  logic                                                              table_expired_ready;
  logic                            [        QPN_W-1:0]               table_expired_qpn;

  // Register the flush and the placement ticket, which reach the response queues and the
  // translation port. Every part sees the flush in the same cycle.
  logic                                                              flush_valid_q;
  logic                            [        QPN_W-1:0]               flush_qpn_q;
  logic                            [     TICKET_W-1:0]               place_done_ticket_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q       <= 1'b0;
      place_done_ticket_q <= '0;
    end else begin
      flush_valid_q       <= rspseq_rdat_flush_valid;
      place_done_ticket_q <= place_done_ticket;
    end
  end

  always_ff @(posedge clk) begin
    if (rspseq_rdat_flush_valid) flush_qpn_q <= rspseq_rdat_flush_qpn;
  end

  gdr_rdat_table #(
      .HOLD_PERIOD_W(HOLD_PERIOD_W)
  ) u_table (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rspseq_rdat_req_valid    (rspseq_rdat_req_valid),
      .rdat_rspseq_req_ready    (rdat_rspseq_req_ready),
      .rspseq_rdat_req          (rspseq_rdat_req),
      .rdat_rspseq_free_count   (rdat_rspseq_free_count),
      .rspseq_rdat_release_valid(rspseq_rdat_release_valid),
      .rdat_rspseq_release_ready(rdat_rspseq_release_ready),
      .rspseq_rdat_release      (rspseq_rdat_release),
      .rspseq_rdat_flush_valid  (flush_valid_q),
      .rspseq_rdat_flush_qpn    (flush_qpn_q),
      .table_read_job_valid     (table_read_job_valid),
      .read_table_job_ready     (read_table_job_ready),
      .table_atomic_job_valid   (table_atomic_job_valid),
      .atomic_table_job_ready   (atomic_table_job_ready),
      .table_job                (table_job),
      .atomic_table_live        (atomic_table_live),
      .atomic_table_qpn         (atomic_table_qpn),
      .read_table_free_valid    (read_table_free_valid),
      .read_table_free_entry    (read_table_free_entry),
      .atomic_table_free_valid  (atomic_table_free_valid),
      .atomic_table_free_entry  (atomic_table_free_entry),
      .event_table_free_valid   (event_table_free_valid),
      .event_table_free_entry   (event_table_free_entry),
      .table_entry_dead         (table_entry_dead),
      .table_guard_queued       (table_guard_queued),
      .table_guard_qpn          (table_guard_qpn),
      .table_guard_ticket       (table_guard_ticket),
      .table_guard_scan         (table_guard_scan),
      .table_guard_scan_qpn     (table_guard_scan_qpn),
      .table_guard_scan_ticket  (table_guard_scan_ticket),
      .table_expired_valid      (table_expired_valid),
      .table_expired_ready      (table_expired_ready),
      .table_expired_qpn        (table_expired_qpn)
  );

  // QPs whose held requests waited too long, put in error through pipeline A
  localparam int unsigned EXPIRED_DEPTH = 4;

  logic                                 expired_valid;
  logic                                 expired_ready;
  logic [                    QPN_W-1:0] expired_qpn;
  logic [$clog2(EXPIRED_DEPTH + 1)-1:0] expired_count;
  logic                                 expired_almost_full;
  logic                                 unused_expired;

  gdr_fifo #(
      .WIDTH(QPN_W),
      .DEPTH(EXPIRED_DEPTH)
  ) u_expired_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (table_expired_valid),
      .in_ready   (table_expired_ready),
      .in_data    (table_expired_qpn),
      .out_valid  (expired_valid),
      .out_ready  (expired_ready),
      .out_data   (expired_qpn),
      .count      (expired_count),
      .almost_full(expired_almost_full)
  );

  assign unused_expired = ^{expired_count, expired_almost_full};

  // A READ error puts its QP in error and needs no PSN or value
  logic unused_read_err;
  assign unused_read_err = ^{read_err.failed, read_err.psn, read_err.value};

  gdr_rdat_read u_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .table_read_job_valid   (table_read_job_valid),
      .read_table_job_ready   (read_table_job_ready),
      .table_job              (table_job),
      .place_done_ticket      (place_done_ticket),
      .table_entry_dead       (table_entry_dead),
      .rspseq_rdat_flush_valid(flush_valid_q),
      .rspseq_rdat_flush_qpn  (flush_qpn_q),
      .read_table_free_valid  (read_table_free_valid),
      .read_table_free_entry  (read_table_free_entry),
      .read_xlate_req_valid   (read_xlate_req_valid),
      .read_xlate_req_ready   (read_xlate_req_ready),
      .read_xlate_req         (read_xlate_req),
      .xlate_read_rsp_valid   (xlate_read_rsp_valid),
      .xlate_read_rsp         (mpt_rdat_xlate_rsp),
      .read_dma_rd_req_valid  (rdrsp_dma_rd_req_valid),
      .read_dma_rd_req_ready  (rdrsp_dma_rd_req_ready),
      .read_dma_rd_req        (rdrsp_dma_rd_req),
      .dma_read_rd_data_valid (dma_rdrsp_rd_data_valid),
      .dma_read_rd_data       (dma_rdrsp_rd_data),
      .txbuf_read_free_count  (txbuf_rdat_free_count),
      .read_txbuf_reserved    (rdat_txbuf_reserved),
      .txbuf_read_alloc_cell  (txbuf_rdat_alloc_cell),
      .txbuf_read_wr_grant    (txbuf_rdat_wr_grant),
      .read_txbuf_wr_valid    (rdat_txbuf_wr_valid),
      .read_txbuf_wr_cell     (rdat_txbuf_wr_cell),
      .read_txbuf_wr_data     (rdat_txbuf_wr_data),
      .read_txbuf_link_valid  (rdat_txbuf_link_valid),
      .read_txbuf_link_cell   (rdat_txbuf_link_cell),
      .read_txbuf_link_next   (rdat_txbuf_link_next),
      .read_txbuf_free_valid  (rdat_txbuf_free_valid),
      .txbuf_read_free_ready  (txbuf_rdat_free_ready),
      .read_txbuf_free_cell   (rdat_txbuf_free_cell),
      .read_desc_valid        (read_desc_valid),
      .read_desc_ready        (read_desc_ready),
      .read_desc              (read_desc),
      .read_err_valid         (read_err_valid),
      .read_err_ready         (read_err_ready),
      .read_err               (read_err)
  );

  gdr_rdat_atomic u_atomic (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .table_atomic_job_valid  (table_atomic_job_valid),
      .atomic_table_job_ready  (atomic_table_job_ready),
      .table_job               (table_job),
      .place_done_ticket       (place_done_ticket_q),
      .table_entry_dead        (table_entry_dead),
      .rspseq_rdat_flush_valid (flush_valid_q),
      .rspseq_rdat_flush_qpn   (flush_qpn_q),
      .atomic_table_live       (atomic_table_live),
      .atomic_table_qpn        (atomic_table_qpn),
      .atomic_table_free_valid (atomic_table_free_valid),
      .atomic_table_free_entry (atomic_table_free_entry),
      .atomic_guard            (atomic_guard),
      .atomic_xlate_req_valid  (atomic_xlate_req_valid),
      .atomic_xlate_req_ready  (atomic_xlate_req_ready),
      .atomic_xlate_req        (atomic_xlate_req),
      .xlate_atomic_rsp_valid  (xlate_atomic_rsp_valid),
      .xlate_atomic_rsp        (mpt_rdat_xlate_rsp),
      .atomic_dma_rd_req_valid (atomic_dma_rd_req_valid),
      .atomic_dma_rd_req_ready (atomic_dma_rd_req_ready),
      .atomic_dma_rd_req       (atomic_dma_rd_req),
      .dma_atomic_rd_data_valid(dma_atomic_rd_data_valid),
      .dma_atomic_rd_data      (dma_atomic_rd_data),
      .atomic_dma_wr_req_valid (atomic_dma_wr_req_valid),
      .atomic_dma_wr_req_ready (atomic_dma_wr_req_ready),
      .atomic_dma_wr_req       (atomic_dma_wr_req),
      .atomic_dma_wr_data_valid(atomic_dma_wr_data_valid),
      .atomic_dma_wr_data_ready(atomic_dma_wr_data_ready),
      .atomic_dma_wr_data      (atomic_dma_wr_data),
      .dma_atomic_wr_done_valid(dma_atomic_wr_done_valid),
      .dma_atomic_wr_done_err  (dma_atomic_wr_done_err),
      .atomic_desc_valid       (atomic_desc_valid),
      .atomic_desc_ready       (atomic_desc_ready),
      .atomic_desc             (atomic_desc),
      .atomic_event_valid      (atomic_event_valid),
      .atomic_event_ready      (atomic_event_ready),
      .atomic_event            (atomic_event)
  );

  if (gdr_place_pkg::GUARD_QUEUED != RDAT_ENTRIES ||
      gdr_place_pkg::GUARD_HANDOVER != RDAT_ENTRIES) begin : g_bad_guard
    $error("gdr_read_atomic: the guard needs a place per table entry and hand-over event");
  end

  // Tell placement which atomics a later packet of their QP must wait for:
  // those in the engine's slots, those queued in the table, a release being
  // scanned, and the atomics and releases still in the hand-over queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdat_place_guard <= '0;
    end else begin
      rdat_place_guard                <= atomic_guard;
      rdat_place_guard.queued_valid   <= table_guard_queued;
      rdat_place_guard.queued_qpn     <= table_guard_qpn;
      rdat_place_guard.queued_ticket  <= table_guard_ticket;
      rdat_place_guard.scan_valid     <= table_guard_scan;
      rdat_place_guard.scan_qpn       <= table_guard_scan_qpn;
      rdat_place_guard.scan_ticket    <= table_guard_scan_ticket;
      rdat_place_guard.handover_valid <= rspseq_rdat_handover_valid;
      rdat_place_guard.handover_qpn   <= rspseq_rdat_handover_qpn;
    end
  end

  // Share the translation port, atomics first, and route answers in order
  assign xlate_room = (xlate_owner_count < XLATE_COUNT_W'(XLATE_DEPTH));
  assign xlate_pick_atomic = xlate_locked ? xlate_locked_atomic : atomic_xlate_req_valid;
  assign rdat_mpt_xlate_req_valid = xlate_room && (atomic_xlate_req_valid || read_xlate_req_valid);
  assign rdat_mpt_xlate_req = xlate_pick_atomic ? atomic_xlate_req : read_xlate_req;
  assign xlate_issue = rdat_mpt_xlate_req_valid && rdat_mpt_xlate_req_ready;
  assign atomic_xlate_req_ready = xlate_room && rdat_mpt_xlate_req_ready && xlate_pick_atomic;
  assign read_xlate_req_ready = xlate_room && rdat_mpt_xlate_req_ready && !xlate_pick_atomic;

  gdr_fifo #(
      .WIDTH(1),
      .DEPTH(XLATE_DEPTH)
  ) u_xlate_owner (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (xlate_issue),
      .in_ready   (xlate_owner_in_ready),
      .in_data    (xlate_pick_atomic),
      .out_valid  (xlate_owner_valid),
      .out_ready  (mpt_rdat_xlate_rsp_valid),
      .out_data   (xlate_owner_atomic),
      .count      (xlate_owner_count),
      .almost_full(xlate_owner_almost_full)
  );

  assign xlate_atomic_rsp_valid = mpt_rdat_xlate_rsp_valid && xlate_owner_atomic;
  assign xlate_read_rsp_valid = mpt_rdat_xlate_rsp_valid && !xlate_owner_atomic;
  assign unused_xlate = ^{xlate_owner_valid, xlate_owner_in_ready, xlate_owner_almost_full};

  // Hold each choice while its output waits, so the payload stays stable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlate_locked <= 1'b0;
      xlate_locked_atomic <= 1'b0;
      op_locked <= 1'b0;
      op_locked_source <= '0;
    end else begin
      xlate_locked <= rdat_mpt_xlate_req_valid && !rdat_mpt_xlate_req_ready;
      xlate_locked_atomic <= xlate_pick_atomic;
      op_locked <= rdat_ctx_op_valid && !rdat_ctx_op_ready;
      op_locked_source <= op_source;
    end
  end

  // Pipeline A events: the atomic engine's first, then READ errors, then
  // expiries. An event frees its table entry as pipeline A takes it.
  always_comb begin
    if (op_locked) op_source = op_locked_source;
    else if (atomic_event_valid) op_source = 2'd0;
    else if (read_err_valid) op_source = 2'd1;
    else op_source = 2'd2;

    rdat_ctx_op_valid = atomic_event_valid || read_err_valid || expired_valid;
    rdat_ctx_op = '0;
    unique case (op_source)
      2'd0: begin
        rdat_ctx_op.kind = atomic_event.failed ? PA_ERROR : PA_ATOMIC_DONE;
        rdat_ctx_op.qpn = atomic_event.qpn;
        rdat_ctx_op.rx.psn = atomic_event.psn;
        rdat_ctx_op.aux = atomic_event.failed ? AUX_W'(atomic_event.status) : atomic_event.value;
      end
      2'd1: begin
        rdat_ctx_op.kind = PA_ERROR;
        rdat_ctx_op.qpn  = read_err.qpn;
        rdat_ctx_op.aux  = AUX_W'(read_err.status);
      end
      default: begin
        rdat_ctx_op.kind = PA_ERROR;
        rdat_ctx_op.qpn  = expired_qpn;
        rdat_ctx_op.aux  = AUX_W'(CQS_RETRY_EXCEEDED);
      end
    endcase
  end

  assign atomic_event_ready = rdat_ctx_op_ready && (op_source == 2'd0);
  assign read_err_ready = rdat_ctx_op_ready && (op_source == 2'd1);
  assign expired_ready = rdat_ctx_op_ready && (op_source == 2'd2);
  assign event_table_free_valid = (atomic_event_valid && atomic_event_ready) ||
      (read_err_valid && read_err_ready);
  assign event_table_free_entry = (op_source == 2'd0) ? atomic_event.entry : read_err.entry;

  // Answers from replay records wait beside the atomic engine's responses
  logic                              replay_desc_valid;
  logic                              replay_desc_ready;
  gdr_tx_desc_t                      replay_desc;
  logic         [REPLAY_COUNT_W-1:0] replay_count;
  logic                              replay_drop_valid;
  gdr_tx_desc_t                      replay_drop;
  logic                              replay_locked;
  logic                              replay_locked_take;
  logic                              replay_take;
  logic                              short_desc_valid;
  logic                              short_desc_ready;
  gdr_tx_desc_t                      short_desc;
  logic                              unused_replay;

  assign rdat_rspseq_replay_ready = (replay_count < REPLAY_COUNT_W'(REPLAY_DEPTH));

  // A record pushed in the cycle of the registered flush came after the flush
  gdr_rdat_resp_q #(
      .DEPTH     (REPLAY_DEPTH),
      .PUSH_OLDER(1'b0)
  ) u_replay_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (rspseq_rdat_replay_valid && rdat_rspseq_replay_ready),
      .push_desc  (rspseq_rdat_replay),
      .count      (replay_count),
      .flush_valid(flush_valid_q),
      .flush_qpn  (flush_qpn_q),
      .out_valid  (replay_desc_valid),
      .out_ready  (replay_desc_ready),
      .out_desc   (replay_desc),
      .drop_valid (replay_drop_valid),
      .drop_ready (1'b1),
      .drop_desc  (replay_drop)
  );

  // An answer from a record has no cells, so dropping it is all
  assign unused_replay = ^{replay_drop_valid, replay_drop};

  // Merge the atomic engine's responses and the answers from records
  assign replay_take = replay_locked ? replay_locked_take : (replay_desc_valid && !atomic_desc_valid);
  assign short_desc_valid = atomic_desc_valid || replay_desc_valid;
  assign short_desc = replay_take ? replay_desc : atomic_desc;
  assign atomic_desc_ready = short_desc_ready && !replay_take;
  assign replay_desc_ready = short_desc_ready && replay_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_locked <= 1'b0;
      replay_locked_take <= 1'b0;
    end else begin
      replay_locked <= short_desc_valid && !short_desc_ready;
      replay_locked_take <= replay_take;
    end
  end

  // Responses to the framer, taking turns between the engines
  gdr_merge2 #(
      .T(gdr_tx_desc_t)
  ) u_desc_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .a_valid  (short_desc_valid),
      .a_ready  (short_desc_ready),
      .a_data   (short_desc),
      .b_valid  (read_desc_valid),
      .b_ready  (read_desc_ready),
      .b_data   (read_desc),
      .out_valid(resp_framer_desc_valid),
      .out_ready(resp_framer_desc_ready),
      .out_data (resp_framer_desc)
  );

endmodule
