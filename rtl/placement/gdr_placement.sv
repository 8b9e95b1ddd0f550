// Receive placement engine

module gdr_placement
  import gdr_pkg::*;
  import gdr_place_pkg::*;
  import gdr_read_req_pkg::*;
#(
    parameter int XLATE_DEPTH = 16,
    parameter int WAIT_DEPTH = 16,
    parameter int JOB_DEPTH = 4,
    parameter int TRACK_DEPTH = 64,
    parameter int BLOCK_ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,

    // Requests in pipeline A order, and drops from the cache and the retransmission unit
    input  logic           rspseq_place_req_valid,
    output logic           rspseq_place_req_ready,
    input  gdr_place_req_t rspseq_place_req,
    input  logic           ctx_place_drop_valid,
    output logic           ctx_place_drop_ready,
    input  gdr_place_req_t ctx_place_drop,
    input  logic           retx_place_drop_valid,
    output logic           retx_place_drop_ready,
    input  gdr_place_req_t retx_place_drop,

    // READ and atomic responses from the request table
    input  logic                   rdreq_place_req_valid,
    output logic                   rdreq_place_req_ready,
    input  ort_place_t             rdreq_place_req,
    input  logic                   rdreq_place_req_cancel,
    output logic                   place_rdreq_done_valid,
    output logic       [ORT_W-1:0] place_rdreq_done_entry,
    output logic       [      7:0] place_rdreq_done_status,

    // Receive cells
    input  gdr_rx_progress_t              parser_place_progress,
    output logic                          place_rxbuf_rd_valid,
    output logic             [CELL_W-1:0] place_rxbuf_rd_cell,
    input  logic                          rxbuf_place_rd_data_valid,
    input  logic             [DATA_W-1:0] rxbuf_place_rd_data,
    input  logic             [CELL_W-1:0] rxbuf_place_rd_next,
    output logic                          place_rxbuf_free_valid,
    output logic             [CELL_W-1:0] place_rxbuf_free_cell,

    // Translation, client 0 of memory protection
    output logic           place_mpt_xlate_req_valid,
    input  logic           place_mpt_xlate_req_ready,
    output gdr_xlate_req_t place_mpt_xlate_req,
    input  logic           mpt_place_xlate_rsp_valid,
    input  gdr_xlate_rsp_t mpt_place_xlate_rsp,

    // DMA writes
    output logic           place_dma_wr_req_valid,
    input  logic           place_dma_wr_req_ready,
    output gdr_dma_req_t   place_dma_wr_req,
    output logic           place_dma_wr_data_valid,
    input  logic           place_dma_wr_data_ready,
    output gdr_dma_wdata_t place_dma_wr_data,
    input  logic           dma_place_wr_done_valid,
    input  logic           dma_place_wr_done_err,

    // Atomics of the responder still to write
    input gdr_place_guard_t rdat_place_guard,

    // Translated tickets, translation failures in ticket order, retired
    // tickets and QP errors
    output logic       [     TICKET_W-1:0]            place_known_ticket,
    input  logic       [BLOCK_ENTRIES-1:0]            rspseq_place_block_valid,
    input  logic       [BLOCK_ENTRIES-1:0][QPN_W-1:0] rspseq_place_block_qpn,
    output logic                                      place_xlate_fail_valid,
    output logic       [     TICKET_W-1:0]            place_xlate_fail_ticket,
    output logic       [        QPN_W-1:0]            place_xlate_fail_qpn,
    output logic       [              7:0]            place_xlate_fail_status,
    output logic       [     TICKET_W-1:0]            place_done_ticket,
    output logic                                      place_ctx_err_valid,
    input  logic                                      place_ctx_err_ready,
    output gdr_pa_op_t                                place_ctx_err
);

  localparam int CREDIT_W = $clog2(XLATE_DEPTH + 1);
  localparam int ERR_DEPTH = 4;

  // Requests, their page split and their translation requests
  gdr_place_wait_t wait_head;
  logic            wait_valid;
  logic            wait_pop;
  logic            result_pop;

  gdr_place_front #(
      .XLATE_DEPTH(XLATE_DEPTH),
      .WAIT_DEPTH (WAIT_DEPTH)
  ) u_front (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rspseq_place_req_valid   (rspseq_place_req_valid),
      .rspseq_place_req_ready   (rspseq_place_req_ready),
      .rspseq_place_req         (rspseq_place_req),
      .ctx_place_drop_valid     (ctx_place_drop_valid),
      .ctx_place_drop_ready     (ctx_place_drop_ready),
      .ctx_place_drop           (ctx_place_drop),
      .retx_place_drop_valid    (retx_place_drop_valid),
      .retx_place_drop_ready    (retx_place_drop_ready),
      .retx_place_drop          (retx_place_drop),
      .rdreq_place_req_valid    (rdreq_place_req_valid),
      .rdreq_place_req_ready    (rdreq_place_req_ready),
      .rdreq_place_req          (rdreq_place_req),
      .rdreq_place_req_cancel   (rdreq_place_req_cancel),
      .place_mpt_xlate_req_valid(place_mpt_xlate_req_valid),
      .place_mpt_xlate_req_ready(place_mpt_xlate_req_ready),
      .place_mpt_xlate_req      (place_mpt_xlate_req),
      .result_pop               (result_pop),
      .wait_valid               (wait_valid),
      .wait_ready               (wait_pop),
      .wait_head                (wait_head)
  );

  // Translation results in request order, with room kept by the credit. A
  // result that finds the queue empty is joined in the cycle it arrives, so
  // the commit that waits for it loses no cycle to the queue.
  gdr_xlate_rsp_t                result;
  logic                          result_valid;
  gdr_xlate_rsp_t                queued_result;
  logic                          queued_valid;
  logic                          queue_bypass;
  logic                          queue_push;
  logic                          queue_pop;
  logic                          unused_result_in_ready;
  logic                          unused_result_almost_full;
  logic           [CREDIT_W-1:0] unused_result_count;

  assign queue_bypass = !queued_valid && mpt_place_xlate_rsp_valid;
  assign result_valid = queued_valid || mpt_place_xlate_rsp_valid;
  assign result = queued_valid ? queued_result : mpt_place_xlate_rsp;
  assign queue_push = mpt_place_xlate_rsp_valid && !(queue_bypass && result_pop);
  assign queue_pop = queued_valid && result_pop;

  gdr_fifo #(
      .T    (gdr_xlate_rsp_t),
      .DEPTH(XLATE_DEPTH)
  ) u_result_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (queue_push),
      .in_ready   (unused_result_in_ready),
      .in_data    (mpt_place_xlate_rsp),
      .out_valid  (queued_valid),
      .out_ready  (queue_pop),
      .out_data   (queued_result),
      .count      (unused_result_count),
      .almost_full(unused_result_almost_full)
  );

  // Join each packet with its translations, holding the first of two
  logic           join_held_q;
  gdr_xlate_rsp_t join_first_q;
  gdr_xlate_rsp_t first_result;
  gdr_xlate_rsp_t second_result;
  logic           join_ready;
  logic           job_in_ready;
  gdr_place_job_t job_in;
  logic           job_valid;
  logic           job_ready;
  gdr_place_job_t job;
  logic           join_hold;
  logic           join_blocked;

  assign join_ready = (wait_head.pieces == 2'd0) ||
      ((wait_head.pieces == 2'd1 || join_held_q) && result_valid);
  assign join_hold = wait_valid && (wait_head.pieces == 2'd2) && !join_held_q && result_valid;
  assign wait_pop = wait_valid && join_ready && job_in_ready;
  assign result_pop = join_hold || (wait_pop && (wait_head.pieces != 2'd0));

  assign first_result = join_held_q ? join_first_q : result;
  assign second_result = result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_held_q <= 1'b0;
    end else if (join_hold) begin
      join_held_q <= 1'b1;
    end else if (wait_pop) begin
      join_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (join_hold) join_first_q <= result;
  end

  // Translation status as a completion status
  function automatic logic [7:0] failure_status(gdr_xlate_status_e status);
    return (status == XS_DMA) ? 8'(CQS_DMA_ERROR) : 8'(CQS_LOCAL_ACCESS);
  endfunction

  // Beat and cell counts of the packet
  logic           [  PLEN_W:0]             host_end;
  logic           [  PLEN_W:0]             cell_end;
  logic           [LANE_W-1:0]             host_lane;
  gdr_place_req_t                          head_req;
  logic                                    unused_head_fields;
  logic           [       1:0][PAGE_W-1:0] last_byte;
  logic                                    unused_last_lanes;

  assign head_req = wait_head.req;
  assign unused_head_fields = ^{head_req.key, head_req.pd, head_req.local_write};
  assign unused_last_lanes = ^{last_byte[0][ATOMIC_WORD_SHIFT-1:0], last_byte[1][ATOMIC_WORD_SHIFT-1:0]};
  assign host_lane = head_req.vaddr[LANE_W-1:0];
  assign host_end = (PLEN_W + 1)'(host_lane) + (PLEN_W + 1)'(wait_head.write_len) +
      (PLEN_W + 1)'(BEAT_BYTES - 1);
  assign cell_end = (PLEN_W + 1)'(head_req.pay_offset) + (PLEN_W + 1)'(head_req.pay_len) +
      (PLEN_W + 1)'(BEAT_BYTES - 1);

  always_comb begin
    job_in = '0;
    job_in.drop = (head_req.kind == PL_DROP);
    job_in.ticketed = (head_req.kind == PL_PLACE) && !wait_head.side.rdreq;
    job_in.ticket = head_req.ticket;
    job_in.side = wait_head.side;
    job_in.qpn = head_req.qpn;
    job_in.head_cell = head_req.head_cell;
    job_in.cells = (head_req.pay_len == '0) ? BEAT_IDX_W'(1) : BEAT_IDX_W'(cell_end >> LANE_W);
    job_in.beats = (wait_head.pieces == 2'd0) ? '0 : BEAT_IDX_W'(host_end >> LANE_W);
    job_in.split      = (wait_head.pieces == 2'd2) ?
        BEAT_IDX_W'(7'd64 - 7'(head_req.vaddr[PAGE_W-1:LANE_W])) : job_in.beats;
    job_in.shift = host_lane - head_req.pay_offset;
    job_in.late_start = (host_lane < head_req.pay_offset);
    job_in.first_lane = host_lane;
    job_in.end_lane = host_lane + LANE_W'(wait_head.write_len);
    job_in.pieces = wait_head.pieces;
    job_in.failed[0] = (wait_head.pieces != 2'd0) && (first_result.status != XS_OK);
    job_in.failed[1] = (wait_head.pieces == 2'd2) && (second_result.status != XS_OK);
    job_in.write[0] = (wait_head.pieces != 2'd0) && (job_in.failed == '0) && !join_blocked;
    job_in.write[1] = (wait_head.pieces == 2'd2) && (job_in.failed == '0) && !join_blocked;
    job_in.status[0] = failure_status(first_result.status);
    job_in.status[1] = failure_status(second_result.status);
    job_in.paddr[0] = first_result.paddr;
    job_in.paddr[1] = second_result.paddr;
    job_in.len[0] = wait_head.first_len;
    job_in.len[1] = wait_head.write_len - wait_head.first_len;
    last_byte[0] = first_result.paddr[PAGE_W-1:0] + PAGE_W'(job_in.len[0]) - 1'b1;
    last_byte[1] = second_result.paddr[PAGE_W-1:0] + PAGE_W'(job_in.len[1]) - 1'b1;
    job_in.last_word[0] = last_byte[0][PAGE_W-1:ATOMIC_WORD_SHIFT];
    job_in.last_word[1] = last_byte[1][PAGE_W-1:ATOMIC_WORD_SHIFT];
    job_in.reported = job_in.ticketed && (job_in.failed != '0);
  end

  // Write nothing of a packet of a listed QP. Tickets join in order and a
  // failure is listed after its join, so every ticketed packet at the join
  // comes after the failures listed, and only the QPN is compared. The
  // failure reported in the cycle before is not yet listed, so it is
  // compared too.
  always_comb begin
    join_blocked = place_xlate_fail_valid && (place_xlate_fail_qpn == head_req.qpn);
    for (int e = 0; e < BLOCK_ENTRIES; e++) begin
      if (rspseq_place_block_valid[e] && (rspseq_place_block_qpn[e] == head_req.qpn)) begin
        join_blocked = 1'b1;
      end
    end
    join_blocked = join_blocked && (head_req.kind == PL_PLACE) && !wait_head.side.rdreq;
  end

  // Publish the tickets whose translations are known, and each ticketed
  // packet whose translation failed, for the commit that waits on them.
  // The sequence tracker keeps an entry for every ticket not yet known, so
  // every failure is reported here and none raises a QP error at
  // retirement.
  logic join_ticketed;
  logic join_failed;

  assign join_ticketed = wait_pop && job_in.ticketed;
  assign join_failed   = wait_pop && job_in.reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_known_ticket     <= '0;
      place_xlate_fail_valid <= 1'b0;
    end else begin
      if (join_ticketed) place_known_ticket <= place_known_ticket + 1'b1;
      place_xlate_fail_valid <= join_failed;
    end
  end

  always_ff @(posedge clk) begin
    if (join_failed) begin
      place_xlate_fail_ticket <= job_in.ticket;
      place_xlate_fail_status <= job_in.failed[0] ? job_in.status[0] : job_in.status[1];
      place_xlate_fail_qpn    <= head_req.qpn;
    end
  end

  logic unused_job_almost_full;
  logic [$clog2(JOB_DEPTH+1)-1:0] unused_job_count;

  gdr_fifo #(
      .T    (gdr_place_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (wait_pop),
      .in_ready   (job_in_ready),
      .in_data    (job_in),
      .out_valid  (job_valid),
      .out_ready  (job_ready),
      .out_data   (job),
      .count      (unused_job_count),
      .almost_full(unused_job_almost_full)
  );

  // Hold a packet while an atomic of its QP that came before it in ticket
  // order may still write its bytes, so that the atomic's write never lands
  // on the packet's data. A piece never crosses a page, so the word compare
  // is a page match and a range check within the page. The wait is
  // registered. Every atomic that came before a packet is in the guard
  // before the packet reaches the gate and only leaves it, so the one-cycle
  // delay never releases a packet early.
  logic           gate_valid_q;
  logic           gate_hold_q;
  gdr_place_job_t gate_job_q;
  logic           gate_load;
  logic           mover_job_valid;
  logic           mover_job_ready;

  // Fields of a job that the gate compares
  typedef struct packed {
    logic                                   ordered;     // ticketed and writes bytes
    logic [TICKET_W-1:0]                    ticket;
    logic [QPN_W-1:0]                       qpn;
    logic [1:0]                             write;
    logic [1:0][ADDR_W-1:PAGE_W]            page;
    logic [1:0][PAGE_W-1:ATOMIC_WORD_SHIFT] first_word;
    logic [1:0][PAGE_W-1:ATOMIC_WORD_SHIFT] last_word;
  } gate_key_t;

  gate_key_t job_key;
  gate_key_t gate_key;
  logic      job_wait;
  logic      gate_wait;

  function automatic logic must_wait(gate_key_t k, gdr_place_guard_t guard);
    logic hold;
    logic overlap;
    logic earlier;
    hold = 1'b0;
    for (int s = 0; s < GUARD_SLOTS; s++) begin
      overlap = !guard.slot_known[s];
      for (int p = 0; p < 2; p++) begin
        if (k.write[p] && (k.page[p] == guard.slot_word[s][ADDR_W-1:PAGE_W]) &&
            (guard.slot_word[s][PAGE_W-1:ATOMIC_WORD_SHIFT] >= k.first_word[p]) &&
            (guard.slot_word[s][PAGE_W-1:ATOMIC_WORD_SHIFT] <= k.last_word[p])) begin
          overlap = 1'b1;
        end
      end
      earlier = gdr_ticket_reached(k.ticket, guard.slot_ticket[s]);
      if (guard.slot_valid[s] && (guard.slot_qpn[s] == k.qpn) && earlier && overlap) begin
        hold = 1'b1;
      end
    end
    for (int q = 0; q < GUARD_QUEUED; q++) begin
      if (guard.queued_valid[q] && (guard.queued_qpn[q] == k.qpn) && gdr_ticket_reached(
              k.ticket, guard.queued_ticket[q]
          )) begin
        hold = 1'b1;
      end
    end
    if (guard.scan_valid && (guard.scan_qpn == k.qpn) && gdr_ticket_reached(
            k.ticket, guard.scan_ticket
        )) begin
      hold = 1'b1;
    end
    for (int h = 0; h < GUARD_HANDOVER; h++) begin
      if (guard.handover_valid[h] && (guard.handover_qpn[h] == k.qpn)) hold = 1'b1;
    end
    return k.ordered && hold;
  endfunction

  always_comb begin
    job_key.ordered  = job.ticketed && (job.write != '0);
    job_key.ticket   = job.ticket;
    job_key.qpn      = job.qpn;
    job_key.write    = job.write;
    gate_key.ordered = gate_job_q.ticketed && (gate_job_q.write != '0);
    gate_key.ticket  = gate_job_q.ticket;
    gate_key.qpn     = gate_job_q.qpn;
    gate_key.write   = gate_job_q.write;
    for (int p = 0; p < 2; p++) begin
      job_key.page[p]        = job.paddr[p][ADDR_W-1:PAGE_W];
      job_key.first_word[p]  = job.paddr[p][PAGE_W-1:ATOMIC_WORD_SHIFT];
      job_key.last_word[p]   = job.last_word[p];
      gate_key.page[p]       = gate_job_q.paddr[p][ADDR_W-1:PAGE_W];
      gate_key.first_word[p] = gate_job_q.paddr[p][PAGE_W-1:ATOMIC_WORD_SHIFT];
      gate_key.last_word[p]  = gate_job_q.last_word[p];
    end
  end

  assign job_wait = must_wait(job_key, rdat_place_guard);
  assign gate_wait = must_wait(gate_key, rdat_place_guard);
  assign gate_load = !gate_valid_q || (mover_job_valid && mover_job_ready);
  assign job_ready = gate_load;
  assign mover_job_valid = gate_valid_q && !gate_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_valid_q <= 1'b0;
      gate_hold_q  <= 1'b0;
    end else begin
      if (gate_load) gate_valid_q <= job_valid;
      gate_hold_q <= gate_load ? job_valid && job_wait : gate_wait;
    end
  end

  always_ff @(posedge clk) begin
    if (gate_load) gate_job_q <= job;
  end

  // Walk, realign and write
  logic             track_push;
  logic             track_room;
  gdr_place_track_t track_in;

  gdr_place_mover u_mover (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .job_valid                (mover_job_valid),
      .job_ready                (mover_job_ready),
      .job                      (gate_job_q),
      .track_push               (track_push),
      .track_room               (track_room),
      .track                    (track_in),
      .parser_place_progress    (parser_place_progress),
      .place_rxbuf_rd_valid     (place_rxbuf_rd_valid),
      .place_rxbuf_rd_cell      (place_rxbuf_rd_cell),
      .rxbuf_place_rd_data_valid(rxbuf_place_rd_data_valid),
      .rxbuf_place_rd_data      (rxbuf_place_rd_data),
      .rxbuf_place_rd_next      (rxbuf_place_rd_next),
      .place_rxbuf_free_valid   (place_rxbuf_free_valid),
      .place_rxbuf_free_cell    (place_rxbuf_free_cell),
      .place_dma_wr_req_valid   (place_dma_wr_req_valid),
      .place_dma_wr_req_ready   (place_dma_wr_req_ready),
      .place_dma_wr_req         (place_dma_wr_req),
      .place_dma_wr_data_valid  (place_dma_wr_data_valid),
      .place_dma_wr_data_ready  (place_dma_wr_data_ready),
      .place_dma_wr_data        (place_dma_wr_data)
  );

  // Pieces in write-response order
  gdr_place_track_t                             track_head;
  logic                                         track_valid;
  logic                                         track_pop;
  logic                                         unused_track_almost_full;
  logic             [$clog2(TRACK_DEPTH+1)-1:0] unused_track_count;

  gdr_fifo #(
      .T    (gdr_place_track_t),
      .DEPTH(TRACK_DEPTH)
  ) u_track_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (track_push),
      .in_ready   (track_room),
      .in_data    (track_in),
      .out_valid  (track_valid),
      .out_ready  (track_pop),
      .out_data   (track_head),
      .count      (unused_track_count),
      .almost_full(unused_track_almost_full)
  );

  // Write responses; every one belongs to a tracking entry, so the queue
  // never overflows
  logic done_valid;
  logic done_err;
  logic done_pop;
  logic unused_done_in_ready;
  logic unused_done_almost_full;
  logic [$clog2(TRACK_DEPTH+1)-1:0] unused_done_count;

  gdr_fifo #(
      .WIDTH(1),
      .DEPTH(TRACK_DEPTH)
  ) u_done_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (dma_place_wr_done_valid),
      .in_ready   (unused_done_in_ready),
      .in_data    (dma_place_wr_done_err),
      .out_valid  (done_valid),
      .out_ready  (done_pop),
      .out_data   (done_err),
      .count      (unused_done_count),
      .almost_full(unused_done_almost_full)
  );

  // Retire tickets in order and report failures
  logic                                     retire_error;
  logic                                     err_in_ready;
  gdr_err_event_t                           err_in;
  gdr_err_event_t                           err_out;
  logic                                     unused_err_almost_full;
  logic           [$clog2(ERR_DEPTH+1)-1:0] unused_err_count;

  assign retire_error = track_head.failed || (track_head.wait_done && done_err);
  assign track_pop = track_valid && (!track_head.wait_done || done_valid) &&
      (!retire_error || track_head.rdreq || err_in_ready);
  assign done_pop = track_pop && track_head.wait_done;
  assign err_in.qpn = track_head.qpn;
  assign err_in.status = track_head.failed ? track_head.status : 8'(CQS_DMA_ERROR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_done_ticket <= '0;
    end else if (track_pop && track_head.retire && !track_head.rdreq) begin
      place_done_ticket <= place_done_ticket + 1'b1;
    end
  end

  // Answer each table request once, with the first failure of its pieces.
  // The table fails the request, so no QP error is raised here.
  logic       rdreq_failed_q;
  logic [7:0] rdreq_status_q;
  logic       rdreq_piece_failed;

  assign rdreq_piece_failed = track_pop && track_head.rdreq && retire_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdreq_failed_q <= 1'b0;
      place_rdreq_done_valid <= 1'b0;
    end else begin
      if (track_pop && track_head.rdreq) begin
        rdreq_failed_q <= !track_head.retire && (rdreq_failed_q || retire_error);
      end
      place_rdreq_done_valid <= track_pop && track_head.rdreq && track_head.retire;
    end
  end

  always_ff @(posedge clk) begin
    if (rdreq_piece_failed && !rdreq_failed_q) rdreq_status_q <= err_in.status;
    if (track_pop && track_head.rdreq && track_head.retire) begin
      place_rdreq_done_entry <= track_head.entry;
      place_rdreq_done_status <= rdreq_failed_q ? rdreq_status_q :
          retire_error ? err_in.status : 8'(CQS_OK);
    end
  end

  gdr_fifo #(
      .T    (gdr_err_event_t),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (track_pop && retire_error && !track_head.rdreq),
      .in_ready   (err_in_ready),
      .in_data    (err_in),
      .out_valid  (place_ctx_err_valid),
      .out_ready  (place_ctx_err_ready),
      .out_data   (err_out),
      .count      (unused_err_count),
      .almost_full(unused_err_almost_full)
  );

  always_comb begin
    place_ctx_err      = '0;
    place_ctx_err.kind = PA_ERROR;
    place_ctx_err.qpn  = err_out.qpn;
    place_ctx_err.aux  = AUX_W'(err_out.status) | (AUX_W'(1) << ERR_AUX_NAK_SPARE);
  end

endmodule
