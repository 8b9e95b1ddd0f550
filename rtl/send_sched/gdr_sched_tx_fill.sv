// Transmit cell fill, descriptors and retransmission confirm

module gdr_sched_tx_fill
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    parameter int PIECE_DEPTH = 16,
    parameter int INLINE_DEPTH = 4,
    parameter int NEW_DEPTH = 4,
    parameter int FREE_DEPTH = 32,
    parameter int ERR_DEPTH = 4,
    parameter int RELEASE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Fast inline path
    input  logic                 front_fill_fast_valid,
    output logic                 fill_front_fast_ready,
    input  gdr_tx_desc_t         front_fill_fast_desc,
    input  logic         [255:0] front_fill_fast_payload,

    // Records in job order
    output logic                      fill_front_rec_space,
    output logic                      fill_front_empty,
    output logic       [TX_REC_W-1:0] fill_front_rec_index,
    input  logic                      front_fill_rec_valid,
    input  tx_rec_t                   front_fill_rec,
    output logic                      fill_front_inline_space,
    input  logic                      front_fill_inline_valid,
    input  tx_inline_t                front_fill_inline,

    // Reads
    output logic      [        12:0] fill_front_cells_avail,
    input  logic      [         6:0] front_fill_reserve,
    input  logic                     front_fill_piece_err_valid,
    input  logic      [TX_REC_W-1:0] front_fill_piece_err_index,
    output logic                     fill_front_piece_space,
    input  logic                     front_fill_piece_valid,
    input  tx_piece_t                front_fill_piece,

    // Payload read data
    input logic           dma_sched_txpay_rd_data_valid,
    input gdr_dma_rdata_t dma_sched_txpay_rd_data,

    // Transmit packet buffer
    input  logic              txbuf_sched_alloc_valid,
    input  logic [CELL_W-1:0] txbuf_sched_alloc_cell,
    output logic              sched_txbuf_alloc_ready,
    output logic              sched_txbuf_wr_valid,
    output logic [CELL_W-1:0] sched_txbuf_wr_cell,
    output logic [DATA_W-1:0] sched_txbuf_wr_data,
    output logic              sched_txbuf_link_valid,
    output logic [CELL_W-1:0] sched_txbuf_link_cell,
    output logic [CELL_W-1:0] sched_txbuf_link_next,
    input  logic [  CELL_W:0] txbuf_sched_free_count,
    output logic              sched_txbuf_free_valid,
    input  logic              sched_txbuf_free_ready,
    output logic [CELL_W-1:0] sched_txbuf_free_cell,

    // Descriptors to the framer
    output logic         sched_framer_new_valid,
    input  logic         sched_framer_new_ready,
    output gdr_tx_desc_t sched_framer_new,
    output logic         sched_framer_retx_valid,
    input  logic         sched_framer_retx_ready,
    output gdr_tx_desc_t sched_framer_retx,

    // Retransmission confirm
    output logic                      fill_confirm_valid,
    input  logic                      fill_confirm_ready,
    output turn_t                     fill_confirm,
    input  logic                      retx_sched_confirm_valid,
    input  logic  [CONFIRM_TAG_W-1:0] retx_sched_confirm_tag,
    input  logic                      retx_sched_confirm_keep,
    input  logic                      retx_sched_acked_valid,
    input  logic  [        QPN_W-1:0] retx_sched_acked_qpn,
    input  logic  [        PSN_W-1:0] retx_sched_acked_psn,
    input  logic  [  SACK_RANGES-1:0] retx_sched_marks_valid,
    input  gdr_sack_range_t [SACK_RANGES-1:0] retx_sched_marks,

    // Local errors
    output logic           fill_err_valid,
    input  logic           fill_err_ready,
    output gdr_err_event_t fill_err
);

  // FIFO status not needed here, the pushes are bounded by credits
  logic rec_q_in_ready;
  logic rec_q_almost_full;
  logic piece_q_in_ready;
  logic piece_q_almost_full;
  logic inline_q_in_ready;
  logic inline_q_almost_full;
  logic new_q_in_ready;
  logic new_q_almost_full;
  logic err_q_in_ready;
  logic err_q_almost_full;
  logic release_q_in_ready;
  logic release_q_almost_full;
  logic unused_fifo_status;

  localparam int PIECE_COUNT_W = $clog2(PIECE_DEPTH + 1);
  localparam int INLINE_COUNT_W = $clog2(INLINE_DEPTH + 1);
  localparam int NEW_COUNT_W = $clog2(NEW_DEPTH + 1);
  localparam int FREE_COUNT_W = $clog2(FREE_DEPTH + 1);
  localparam int ERR_COUNT_W = $clog2(ERR_DEPTH + 1);
  localparam int REC_COUNT_W = $clog2(TX_RECORDS + 1);
  localparam int RELEASE_COUNT_W = $clog2(RELEASE_DEPTH + 1);
  localparam int BYTE = 8;

  // Records
  logic                                            rec_valid;
  logic                                            rec_pop;
  tx_rec_t                                         rec;
  logic           [   REC_COUNT_W-1:0]             rec_count;
  logic           [      TX_REC_W-1:0]             rec_wr_index;
  logic           [      TX_REC_W-1:0]             rec_rd_index;
  logic           [    TX_RECORDS-1:0][       1:0] data_done;
  logic           [    TX_RECORDS-1:0][       1:0] err_done;
  logic           [    TX_RECORDS-1:0]             inline_done;
  logic           [    TX_RECORDS-1:0]             dma_err;
  logic           [    TX_RECORDS-1:0]             xlate_err;
  logic           [    TX_RECORDS-1:0][CELL_W-1:0] head_cell;
  logic           [    TX_RECORDS-1:0][       6:0] written;
  logic           [    TX_RECORDS-1:0][       6:0] reserved;

  // Cells
  logic           [              12:0]             reserved_total;
  logic           [              12:0]             avail_now;
  logic           [               6:0]             release_cells;

  // Pieces and beats
  logic                                            piece_valid;
  logic                                            piece_pop;
  tx_piece_t                                       piece;
  logic           [ PIECE_COUNT_W-1:0]             piece_count;
  logic           [               6:0]             beat_index;
  logic           [        DATA_W-1:0]             prev;
  logic           [        CELL_W-1:0]             prev_cell;
  logic           [               6:0]             record_cells;
  logic                                            beat;
  logic                                            first_beat;
  logic                                            beat_write;
  logic                                            piece_end;
  logic                                            record_end;
  logic                                            needs_flush;
  logic                                            flush_pending;
  logic           [      TX_REC_W-1:0]             flush_index;
  logic           [               5:0]             flush_shift;
  logic           [        CELL_W-1:0]             flush_prev_cell;
  logic           [               6:0]             flush_cells;
  logic                                            fill_write;
  logic           [      TX_REC_W-1:0]             fill_index;
  logic           [        DATA_W-1:0]             fill_data;
  logic                                            fill_link;
  logic           [        CELL_W-1:0]             fill_link_cell;
  logic                                            fill_first_cell;
  logic                                            fill_record_done;

  // Inline writers
  logic                                            fast_take;
  logic                                            inline_valid;
  logic                                            inline_take;
  tx_inline_t                                      inline_head;
  logic           [INLINE_COUNT_W-1:0]             inline_count;

  // Completion
  logic                                            complete;
  logic                                            rec_error;
  gdr_tx_desc_t                                    rec_desc;
  logic           [               6:0]             rec_cells_held;
  logic                                            new_push;
  gdr_tx_desc_t                                    new_in;
  logic           [   NEW_COUNT_W-1:0]             new_count;
  logic                                            err_push;
  gdr_err_event_t                                  err_in;
  logic           [   ERR_COUNT_W-1:0]             err_count;
  logic                                            free_push;
  logic                                            free_valid;
  free_chain_t                                     free_in;
  logic                                            free_q_in_ready;
  logic           [  FREE_COUNT_W-1:0]             free_count;

  // Release order
  logic                                            new_q_valid;
  logic                                            new_q_pop;
  logic                                            release_push;
  logic                                            release_valid;
  logic                                            release_retx;
  logic                                            release_pop;
  logic                                            confirm_release;
  logic           [RELEASE_COUNT_W-1:0]            release_count;

  // Confirm
  logic                                            confirm_room;
  logic                                            park;
  logic                                            confirm_free_hold;
  logic                                            confirm_free_valid;
  free_chain_t                                     confirm_free;

  logic                                            unused_bits;

  // Byte realignment: the packet's first payload byte goes to byte 0 of its first cell
  function automatic logic [DATA_W-1:0] realign(logic [DATA_W-1:0] low, logic [DATA_W-1:0] high,
                                                logic [5:0] shift);
    return DATA_W'({high, low} >> (shift * BYTE));
  endfunction

  // Record queue in job order
  gdr_fifo #(
      .T    (tx_rec_t),
      .DEPTH(TX_RECORDS)
  ) u_rec_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (front_fill_rec_valid),
      .in_ready   (rec_q_in_ready),
      .in_data    (front_fill_rec),
      .out_valid  (rec_valid),
      .out_ready  (rec_pop),
      .out_data   (rec),
      .count      (rec_count),
      .almost_full(rec_q_almost_full)
  );

  assign fill_front_rec_space = (rec_count < REC_COUNT_W'(TX_RECORDS));
  assign fill_front_empty = (rec_count == '0);
  assign fill_front_rec_index = rec_wr_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_wr_index <= '0;
      rec_rd_index <= '0;
    end else begin
      if (front_fill_rec_valid) rec_wr_index <= rec_wr_index + 1'b1;
      if (rec_pop) rec_rd_index <= rec_rd_index + 1'b1;
    end
  end

  // Pieces in read order
  gdr_fifo #(
      .T    (tx_piece_t),
      .DEPTH(PIECE_DEPTH)
  ) u_piece_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (front_fill_piece_valid),
      .in_ready   (piece_q_in_ready),
      .in_data    (front_fill_piece),
      .out_valid  (piece_valid),
      .out_ready  (piece_pop),
      .out_data   (piece),
      .count      (piece_count),
      .almost_full(piece_q_almost_full)
  );

  assign fill_front_piece_space = (piece_count < PIECE_COUNT_W'(PIECE_DEPTH));

  // Consume each beat: the first beat of a record is only held, every later one completes
  // the cell before it, and a final partial cell is written in the next cycle
  assign beat = dma_sched_txpay_rd_data_valid;
  assign first_beat = piece.first && (beat_index == '0);
  assign beat_write = beat && !first_beat;
  assign piece_end = beat && (beat_index + 7'd1 == piece.beats);
  assign record_end = piece_end && piece.last;
  assign needs_flush = record_end && ((first_beat ? 7'd0 : record_cells + 7'd1) < piece.cells);
  assign piece_pop = piece_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
      record_cells <= '0;
      flush_pending <= 1'b0;
    end else begin
      if (beat) beat_index <= piece_end ? '0 : beat_index + 7'd1;
      if (beat) record_cells <= first_beat ? 7'd0 : record_cells + 7'd1;
      flush_pending <= needs_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) prev <= dma_sched_txpay_rd_data.data;
    if (needs_flush) begin
      flush_index <= piece.index;
      flush_shift <= piece.shift;
      flush_prev_cell <= beat_write ? txbuf_sched_alloc_cell : prev_cell;
      flush_cells <= first_beat ? 7'd0 : record_cells + 7'd1;
    end
    if (fill_write) prev_cell <= txbuf_sched_alloc_cell;
  end

  // One cell write a cycle from the read stream
  always_comb begin
    fill_write = beat_write || flush_pending;
    fill_index = flush_pending ? flush_index : piece.index;
    if (flush_pending) begin
      fill_data = realign(prev, '0, flush_shift);
      fill_first_cell = (flush_cells == '0);
      fill_link_cell = flush_prev_cell;
      fill_record_done = 1'b1;
    end else begin
      fill_data = realign(prev, dma_sched_txpay_rd_data.data, piece.shift);
      fill_first_cell = (record_cells == '0) && !first_beat;
      fill_link_cell = prev_cell;
      fill_record_done = record_end && !needs_flush;
    end
    fill_link = fill_write && !fill_first_cell;
  end

  // Inline payloads fill one cell when the read stream leaves the port free
  assign avail_now = fill_front_cells_avail - 13'(front_fill_reserve);
  assign fast_take = front_fill_fast_valid && !fill_write && (avail_now != '0) &&
      (new_count < NEW_COUNT_W'(NEW_DEPTH));
  assign fill_front_fast_ready = fast_take;

  gdr_fifo #(
      .T    (tx_inline_t),
      .DEPTH(INLINE_DEPTH)
  ) u_inline_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (front_fill_inline_valid),
      .in_ready   (inline_q_in_ready),
      .in_data    (front_fill_inline),
      .out_valid  (inline_valid),
      .out_ready  (inline_take),
      .out_data   (inline_head),
      .count      (inline_count),
      .almost_full(inline_q_almost_full)
  );

  assign fill_front_inline_space = (inline_count < INLINE_COUNT_W'(INLINE_DEPTH));
  assign inline_take = inline_valid && !fill_write && !fast_take && (avail_now != '0);

  // Buffer ports
  assign sched_txbuf_alloc_ready = fill_write || fast_take || inline_take;
  assign sched_txbuf_wr_valid = sched_txbuf_alloc_ready;
  assign sched_txbuf_wr_cell = txbuf_sched_alloc_cell;
  always_comb begin
    if (fill_write) begin
      sched_txbuf_wr_data = fill_data;
    end else if (fast_take) begin
      sched_txbuf_wr_data = DATA_W'(front_fill_fast_payload);
    end else begin
      sched_txbuf_wr_data = DATA_W'(inline_head.payload);
    end
  end
  assign sched_txbuf_link_valid = fill_link;
  assign sched_txbuf_link_cell  = fill_link_cell;
  assign sched_txbuf_link_next  = txbuf_sched_alloc_cell;

  // Cells promised to reads and not yet taken
  assign fill_front_cells_avail = 13'(txbuf_sched_free_count) - reserved_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_total <= '0;
    end else begin
      reserved_total <= reserved_total + 13'(front_fill_reserve) - 13'(fill_write) -
          13'(release_cells);
    end
  end

  // Record progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_done <= '0;
      err_done <= '0;
      inline_done <= '0;
      dma_err <= '0;
      xlate_err <= '0;
      written <= '0;
      reserved <= '0;
    end else begin
      if (fill_write) begin
        written[fill_index] <= written[fill_index] + 7'd1;
        if (fill_record_done) data_done[fill_index] <= data_done[fill_index] + 2'd1;
      end
      if (piece_end && !piece.last) data_done[piece.index] <= data_done[piece.index] + 2'd1;
      if (beat && dma_sched_txpay_rd_data.err) dma_err[piece.index] <= 1'b1;
      if (front_fill_piece_err_valid) begin
        err_done[front_fill_piece_err_index]  <= err_done[front_fill_piece_err_index] + 2'd1;
        xlate_err[front_fill_piece_err_index] <= 1'b1;
      end
      if (front_fill_piece_valid && front_fill_piece.first) begin
        reserved[front_fill_piece.index] <= front_fill_piece.cells;
      end
      if (inline_take) inline_done[inline_head.index] <= 1'b1;
      if (front_fill_rec_valid) begin
        data_done[rec_wr_index] <= '0;
        err_done[rec_wr_index] <= '0;
        inline_done[rec_wr_index] <= 1'b0;
        dma_err[rec_wr_index] <= 1'b0;
        xlate_err[rec_wr_index] <= 1'b0;
        written[rec_wr_index] <= '0;
        reserved[rec_wr_index] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_write && fill_first_cell) head_cell[fill_index] <= txbuf_sched_alloc_cell;
    if (inline_take) head_cell[inline_head.index] <= txbuf_sched_alloc_cell;
  end

  // Retire the oldest record once its payload is whole
  assign complete = rec_valid && (rec.inline_data ? inline_done[rec_rd_index] :
      ((data_done[rec_rd_index] + err_done[rec_rd_index]) == rec.pieces));
  assign rec_error = rec.wqe_err || dma_err[rec_rd_index] || xlate_err[rec_rd_index];
  assign rec_cells_held = written[rec_rd_index] + 7'(inline_done[rec_rd_index]);

  always_comb begin
    rec_desc = rec.desc;
    rec_desc.head_cell = head_cell[rec_rd_index];
  end

  always_comb begin
    rec_pop = 1'b0;
    new_push = 1'b0;
    err_push = 1'b0;
    free_push = 1'b0;
    park = 1'b0;
    if (complete) begin
      if (rec_error) begin
        rec_pop = (err_count < ERR_COUNT_W'(ERR_DEPTH)) && !confirm_free_hold &&
            (free_count < FREE_COUNT_W'(FREE_DEPTH - CONFIRM_TAGS - 1));
        err_push = rec_pop;
        free_push = rec_pop && (rec_cells_held != '0);
      end else if (rec.retx) begin
        rec_pop = confirm_room;
        park = rec_pop;
      end else begin
        rec_pop  = (new_count < NEW_COUNT_W'(NEW_DEPTH)) && !fast_take;
        new_push = rec_pop;
      end
    end
  end

  assign release_cells = (rec_pop && rec_error) ? reserved[rec_rd_index] - written[rec_rd_index] :
      '0;

  assign err_in.qpn = rec.desc.qpn;
  assign err_in.status = xlate_err[rec_rd_index] ? CQS_LOCAL_ACCESS : CQS_DMA_ERROR;

  // New descriptors
  always_comb begin
    new_in = rec_desc;
    if (fast_take) begin
      new_in = front_fill_fast_desc;
      new_in.head_cell = txbuf_sched_alloc_cell;
    end
  end

  gdr_fifo #(
      .T    (gdr_tx_desc_t),
      .DEPTH(NEW_DEPTH)
  ) u_new_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (new_push || fast_take),
      .in_ready   (new_q_in_ready),
      .in_data    (new_in),
      .out_valid  (new_q_valid),
      .out_ready  (new_q_pop),
      .out_data   (sched_framer_new),
      .count      (new_count),
      .almost_full(new_q_almost_full)
  );

  // Release descriptors in record order, so a retransmission waiting for its verdict holds
  // back the descriptors that were popped after it
  assign release_push = new_push || fast_take || park;

  gdr_fifo #(
      .T    (logic),
      .DEPTH(RELEASE_DEPTH)
  ) u_release_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (release_push),
      .in_ready   (release_q_in_ready),
      .in_data    (park),
      .out_valid  (release_valid),
      .out_ready  (release_pop),
      .out_data   (release_retx),
      .count      (release_count),
      .almost_full(release_q_almost_full)
  );

  assign sched_framer_new_valid = new_q_valid && release_valid && !release_retx;
  assign new_q_pop = sched_framer_new_valid && sched_framer_new_ready;
  assign release_pop = new_q_pop || confirm_release;

  gdr_fifo #(
      .T    (gdr_err_event_t),
      .DEPTH(ERR_DEPTH)
  ) u_err_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (err_push),
      .in_ready   (err_q_in_ready),
      .in_data    (err_in),
      .out_valid  (fill_err_valid),
      .out_ready  (fill_err_ready),
      .out_data   (fill_err),
      .count      (err_count),
      .almost_full(err_q_almost_full)
  );

  // Park retransmissions until pipeline B confirms them
  gdr_sched_tx_confirm u_confirm (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .confirm_fill_room       (confirm_room),
      .fill_confirm_turn       (release_valid && release_retx),
      .confirm_fill_release    (confirm_release),
      .fill_confirm_park       (park),
      .fill_confirm_desc       (rec_desc),
      .fill_confirm_valid      (fill_confirm_valid),
      .fill_confirm_ready      (fill_confirm_ready),
      .fill_confirm            (fill_confirm),
      .retx_sched_confirm_valid(retx_sched_confirm_valid),
      .retx_sched_confirm_tag  (retx_sched_confirm_tag),
      .retx_sched_confirm_keep (retx_sched_confirm_keep),
      .retx_sched_acked_valid  (retx_sched_acked_valid),
      .retx_sched_acked_qpn    (retx_sched_acked_qpn),
      .retx_sched_acked_psn    (retx_sched_acked_psn),
      .retx_sched_marks_valid  (retx_sched_marks_valid),
      .retx_sched_marks        (retx_sched_marks),
      .sched_framer_retx_valid (sched_framer_retx_valid),
      .sched_framer_retx_ready (sched_framer_retx_ready),
      .sched_framer_retx       (sched_framer_retx),
      .fill_confirm_free_room  (free_count < FREE_COUNT_W'(FREE_DEPTH)),
      .confirm_fill_free_hold  (confirm_free_hold),
      .confirm_fill_free_valid (confirm_free_valid),
      .confirm_fill_free       (confirm_free)
  );

  // Free discarded and failed chains, following a copy of the links
  always_comb begin
    if (confirm_free_hold) begin
      free_in = confirm_free;
    end else begin
      free_in.head  = rec_desc.head_cell;
      free_in.cells = rec_cells_held;
    end
  end

  assign free_valid = free_push || confirm_free_valid;

  gdr_cell_chain_free #(
      .DEPTH  (FREE_DEPTH),
      .CELLS_W(7)
  ) u_chain_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .chain_push (free_valid),
      .chain_head (free_in.head),
      .chain_cells(free_in.cells),
      .chain_ready(free_q_in_ready),
      .chain_count(free_count),
      .link_valid (fill_link),
      .link_cell  (fill_link_cell),
      .link_next  (txbuf_sched_alloc_cell),
      .free_valid (sched_txbuf_free_valid),
      .free_ready (sched_txbuf_free_ready),
      .free_cell  (sched_txbuf_free_cell)
  );

  assign unused_bits = ^{txbuf_sched_alloc_valid, rec.cells, piece_valid, dma_sched_txpay_rd_data.last};



  assign unused_fifo_status = ^{release_q_in_ready, release_q_almost_full, release_count, rec_q_in_ready, rec_q_almost_full, piece_q_in_ready, piece_q_almost_full, inline_q_in_ready, inline_q_almost_full, new_q_in_ready, new_q_almost_full, err_q_in_ready, err_q_almost_full, free_q_in_ready};

endmodule
