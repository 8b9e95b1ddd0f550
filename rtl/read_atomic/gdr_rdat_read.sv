// READ response engine

module gdr_rdat_read
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
#(
    parameter int CELL_CAP = 512,
    localparam int RECORDS = RDAT_RECORDS,
    localparam int RECORD_W = RDAT_RECORD_W,
    localparam int CELL_COUNT_W = CELL_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Jobs
    input  logic                             table_read_job_valid,
    output logic                             read_table_job_ready,
    input  gdr_rdat_job_t                    table_job,
    input  logic          [    TICKET_W-1:0] place_done_ticket,
    input  logic          [RDAT_ENTRIES-1:0] table_entry_dead,
    input  logic                             rspseq_rdat_flush_valid,
    input  logic          [       QPN_W-1:0] rspseq_rdat_flush_qpn,
    output logic                             read_table_free_valid,
    output logic          [RDAT_ENTRY_W-1:0] read_table_free_entry,

    // Translation
    output logic           read_xlate_req_valid,
    input  logic           read_xlate_req_ready,
    output gdr_xlate_req_t read_xlate_req,
    input  logic           xlate_read_rsp_valid,
    input  gdr_xlate_rsp_t xlate_read_rsp,

    // DMA reads
    output logic           read_dma_rd_req_valid,
    input  logic           read_dma_rd_req_ready,
    output gdr_dma_req_t   read_dma_rd_req,
    input  logic           dma_read_rd_data_valid,
    input  gdr_dma_rdata_t dma_read_rd_data,

    // Transmit cells
    input  logic [CELL_COUNT_W-1:0] txbuf_read_free_count,
    output logic [CELL_COUNT_W-1:0] read_txbuf_reserved,
    input  logic [      CELL_W-1:0] txbuf_read_alloc_cell,
    input  logic                    txbuf_read_wr_grant,
    output logic                    read_txbuf_wr_valid,
    output logic [      CELL_W-1:0] read_txbuf_wr_cell,
    output logic [      DATA_W-1:0] read_txbuf_wr_data,
    output logic                    read_txbuf_link_valid,
    output logic [      CELL_W-1:0] read_txbuf_link_cell,
    output logic [      CELL_W-1:0] read_txbuf_link_next,
    output logic                    read_txbuf_free_valid,
    input  logic                    txbuf_read_free_ready,
    output logic [      CELL_W-1:0] read_txbuf_free_cell,

    // Responses and errors
    output logic            read_desc_valid,
    input  logic            read_desc_ready,
    output gdr_tx_desc_t    read_desc,
    output logic            read_err_valid,
    input  logic            read_err_ready,
    output gdr_rdat_event_t read_err
);

  localparam int unsigned BYTE = 8;
  localparam int unsigned PIECE_W = RDAT_PIECE_W;
  localparam int unsigned CELLS_W = RDAT_CELLS_W;
  localparam int unsigned QUEUE_DEPTH = RDAT_QUEUE_DEPTH;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PAGE_BYTES = 1 << PAGE_SHIFT;
  localparam int unsigned CELL_Q_DEPTH = 8;
  localparam int unsigned CELL_Q_COUNT_W = $clog2(CELL_Q_DEPTH + 1);

  // Cell waiting for the buffer's write port
  typedef struct packed {
    logic [RECORD_W-1:0] record;
    logic                first;
    logic [DATA_W-1:0]   data;
  } cell_write_t;


  // Current READ
  logic                                                       cur_valid;
  logic                [  RDAT_ENTRY_W-1:0]                   cur_entry;
  gdr_rdat_req_t                                              cur;
  logic                                                       cur_failed;
  logic                [        PLEN_W-1:0]                   mtu_bytes;
  logic                                                       last_packet;
  logic                [        PLEN_W-1:0]                   pkt_len;
  logic                [       PIECE_W-1:0]                   page_room;
  logic                                                       two_pieces;
  logic                [       CELLS_W-1:0]                   pkt_cells;
  logic                                                       cur_stop;
  logic                                                       seg_room;
  logic                                                       seg_packet;
  logic                                                       seg_marker;
  logic                                                       seg_push;

  // Records
  logic                [       RECORDS-1:0]                   rec_busy;
  logic                [       RECORDS-1:0]                   rec_failed;
  logic                [       RECORDS-1:0]                   rec_marker;
  logic                [       RECORDS-1:0]                   rec_last;
  logic                [       RECORDS-1:0]                   rec_two;
  logic                [       RECORDS-1:0][             1:0] rec_done;
  logic                [       RECORDS-1:0][             7:0] rec_status;
  logic                [       RECORDS-1:0][RDAT_ENTRY_W-1:0] rec_entry;
  logic                [       RECORDS-1:0][     CELLS_W-1:0] rec_cells;
  logic                [       RECORDS-1:0][     CELLS_W-1:0] rec_written;
  logic                [       RECORDS-1:0][     CELLS_W-1:0] rec_queued;
  logic                [       RECORDS-1:0][      CELL_W-1:0] rec_head;
  logic                [      RECORD_W-1:0]                   rec_tail;
  logic                [      RECORD_W-1:0]                   rec_head_index;
  gdr_rdat_resp_info_t                                        info_in;
  gdr_rdat_resp_info_t                                        info_out;

  // Translation and reads
  gdr_rdat_work_t                                             work_in;
  logic                [ QUEUE_COUNT_W-1:0]                   work_count;
  logic                                                       xlate_fail;
  logic                [      RECORD_W-1:0]                   xlate_fail_record;
  logic                                                       plan_valid;
  gdr_rdat_plan_t                                             plan;

  // Fill
  logic                                                       beat;
  logic                                                       beat_drop;
  logic                [       CELLS_W-1:0]                   beat_index;
  logic                [       CELLS_W-1:0]                   fill_cells;
  logic                [        DATA_W-1:0]                   prev;
  logic                [               5:0]                   fill_shift;
  logic                                                       first_beat;
  logic                                                       plan_end;
  logic                                                       record_end;
  logic                                                       beat_write;
  logic                                                       needs_flush;
  logic                                                       flush_pending;
  logic                [      RECORD_W-1:0]                   flush_record;
  logic                [               5:0]                   flush_shift;
  logic                [       CELLS_W-1:0]                   flush_cells;
  logic                                                       fill_write;
  logic                [      RECORD_W-1:0]                   fill_record;
  logic                [        DATA_W-1:0]                   fill_data;
  logic                                                       fill_first_cell;
  cell_write_t                                                cell_in;
  cell_write_t                                                cell_head;
  logic                                                       cell_valid;
  logic                                                       cell_pop;
  logic                [CELL_Q_COUNT_W-1:0]                   cell_count;
  logic                                                       cell_in_ready;
  logic                                                       cell_almost_full;
  logic                [        CELL_W-1:0]                   drain_prev_cell;
  logic                [  CELL_COUNT_W-1:0]                   reserved_total;
  logic                [  CELL_COUNT_W-1:0]                   reserve_now;
  logic                [  CELL_COUNT_W-1:0]                   release_now;

  // Retire
  logic                                                       head_complete;
  logic                                                       retire_pop;
  logic                                                       retire_ready;
  gdr_rdat_retire_t                                           retire_rec;

  logic                                                       unused_bits;

  // Realign so that the response's first byte lands at byte 0 of its first cell
  function automatic logic [DATA_W-1:0] realign(logic [DATA_W-1:0] low, logic [DATA_W-1:0] high,
                                                logic [5:0] shift);
    return DATA_W'({high, low} >> (shift * BYTE));
  endfunction

  // Take a READ once every earlier placement has its write responses
  assign read_table_job_ready = !cur_valid && gdr_ticket_reached(
      place_done_ticket, table_job.req.ticket
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
    end else if (table_read_job_valid && read_table_job_ready) begin
      cur_valid <= 1'b1;
    end else if (seg_push && (seg_marker || last_packet)) begin
      cur_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (table_read_job_valid && read_table_job_ready) begin
      cur_entry <= table_job.entry;
      cur <= table_job.req;
    end else if (seg_packet) begin
      cur.vaddr <= cur.vaddr + ADDR_W'(pkt_len);
      cur.offset <= cur.offset + MLEN_W'(pkt_len);
      cur.len <= cur.len - MLEN_W'(pkt_len);
    end
  end

  // Cut the next response
  assign mtu_bytes = gdr_mtu_bytes(cur.mtu);
  assign last_packet = (cur.len <= MLEN_W'(mtu_bytes));
  assign pkt_len = last_packet ? PLEN_W'(cur.len) : mtu_bytes;
  assign page_room = PIECE_W'(PAGE_BYTES) - PIECE_W'(cur.vaddr[PAGE_SHIFT-1:0]);
  assign two_pieces = (PIECE_W'(pkt_len) > page_room);
  assign pkt_cells = CELLS_W'((pkt_len + PLEN_W'(BEAT_BYTES - 1)) >> 6);

  // Stop a READ whose QP was flushed or whose earlier response failed
  assign cur_stop = table_entry_dead[cur_entry] || cur_failed;

  assign seg_room = !rec_busy[rec_tail] && (work_count < QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign reserve_now = CELL_COUNT_W'(pkt_cells);
  assign seg_packet = cur_valid && !cur_stop && seg_room &&
      (reserved_total + reserve_now <= CELL_COUNT_W'(CELL_CAP)) &&
      (reserved_total + reserve_now <= txbuf_read_free_count);
  assign seg_marker = cur_valid && cur_stop && !rec_busy[rec_tail];
  assign seg_push = seg_packet || seg_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_failed <= 1'b0;
    end else if (table_read_job_valid && read_table_job_ready) begin
      cur_failed <= 1'b0;
    end else if (xlate_fail && cur_valid && (rec_entry[xlate_fail_record] == cur_entry)) begin
      cur_failed <= 1'b1;
    end else if (beat && dma_read_rd_data.err && cur_valid &&
                 (rec_entry[plan.record] == cur_entry)) begin
      cur_failed <= 1'b1;
    end
  end

  // Record ring
  always_comb begin
    info_in.qpn = cur.qpn;
    info_in.psn = cur.psn;
    info_in.tag = cur.tag;
    info_in.offset = cur.offset;
    info_in.pay_len = pkt_len;
    info_in.peer = cur.peer;
  end

  gdr_ram_1r1w #(
      .DEPTH(RECORDS),
      .WIDTH($bits(gdr_rdat_resp_info_t))
  ) u_info (
      .clk    (clk),
      .wr_en  (seg_packet),
      .wr_addr(rec_tail),
      .wr_data(info_in),
      .wr_strb(1'b1),
      .rd_en  (retire_pop),
      .rd_addr(rec_head_index),
      .rd_data(info_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_busy <= '0;
      rec_failed <= '0;
      rec_done <= '0;
      rec_written <= '0;
      rec_queued <= '0;
      rec_tail <= '0;
      rec_head_index <= '0;
    end else begin
      if (seg_push) begin
        rec_busy[rec_tail] <= 1'b1;
        rec_failed[rec_tail] <= 1'b0;
        rec_done[rec_tail] <= '0;
        rec_written[rec_tail] <= '0;
        rec_tail <= rec_tail + 1'b1;
      end
      if (retire_pop) begin
        rec_busy[rec_head_index] <= 1'b0;
        rec_head_index <= rec_head_index + 1'b1;
      end
      if (xlate_fail) begin
        rec_failed[xlate_fail_record] <= 1'b1;
      end
      if (beat && dma_read_rd_data.err) rec_failed[plan.record] <= 1'b1;
      if (cell_pop) rec_written[cell_head.record] <= rec_written[cell_head.record] + 1'b1;

      // Count cells waiting for the write port
      for (int r = 0; r < RECORDS; r++) begin
        rec_queued[r] <= rec_queued[r] + CELLS_W'(fill_write && (fill_record == RECORD_W'(r))) -
            CELLS_W'(cell_pop && (cell_head.record == RECORD_W'(r)));
      end

      // Count pieces done, by translation failure or by their last beat
      for (int r = 0; r < RECORDS; r++) begin
        if (!(seg_push && (rec_tail == RECORD_W'(r)))) begin
          rec_done[r] <= rec_done[r] + 2'(xlate_fail && (xlate_fail_record == RECORD_W'(r))) +
              2'(plan_end && (plan.record == RECORD_W'(r)));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_push) begin
      rec_marker[rec_tail] <= seg_marker;
      rec_last[rec_tail] <= seg_marker || last_packet;
      rec_two[rec_tail] <= two_pieces;
      rec_entry[rec_tail] <= cur_entry;
      rec_cells[rec_tail] <= seg_marker ? '0 : pkt_cells;
      rec_status[rec_tail] <= 8'(CQS_DMA_ERROR);
    end
    if (xlate_fail) rec_status[xlate_fail_record] <= gdr_rdat_xlate_status(xlate_read_rsp.status);
    if (cell_pop && cell_head.first) rec_head[cell_head.record] <= txbuf_read_alloc_cell;
  end

  // Translate each piece and read it
  always_comb begin
    work_in.record = rec_tail;
    work_in.vaddr = cur.vaddr;
    work_in.first_len = two_pieces ? page_room : PIECE_W'(pkt_len);
    work_in.pay_len = pkt_len;
    work_in.two_pieces = two_pieces;
    work_in.rkey = cur.rkey;
    work_in.pd = cur.pd;
  end

  gdr_rdat_read_fetch u_fetch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seg_fetch_work_valid   (seg_packet),
      .seg_fetch_work         (work_in),
      .fetch_seg_work_count   (work_count),
      .read_xlate_req_valid   (read_xlate_req_valid),
      .read_xlate_req_ready   (read_xlate_req_ready),
      .read_xlate_req         (read_xlate_req),
      .xlate_read_rsp_valid   (xlate_read_rsp_valid),
      .xlate_read_rsp         (xlate_read_rsp),
      .fetch_record_fail      (xlate_fail),
      .fetch_record_fail_index(xlate_fail_record),
      .read_dma_rd_req_valid  (read_dma_rd_req_valid),
      .read_dma_rd_req_ready  (read_dma_rd_req_ready),
      .read_dma_rd_req        (read_dma_rd_req),
      .fetch_fill_plan_valid  (plan_valid),
      .fetch_fill_plan        (plan),
      .fill_fetch_plan_end    (plan_end)
  );

  // Fill cells from the beats: the first beat of a response is only held,
  // every later one completes the cell before it, and a final partial cell
  // is written in the next cycle, when the next beat can only be a first one
  assign beat = dma_read_rd_data_valid;
  assign beat_drop = rec_failed[plan.record] || dma_read_rd_data.err ||
      table_entry_dead[rec_entry[plan.record]];
  assign first_beat = plan.first && (beat_index == '0);
  assign plan_end = beat && (beat_index + 1'b1 == plan.beats);
  assign record_end = plan_end && (!rec_two[plan.record] || !plan.first);
  assign beat_write = beat && !first_beat && !beat_drop;
  assign needs_flush = record_end && !beat_drop &&
      ((first_beat ? CELLS_W'(0) : fill_cells + 1'b1) < rec_cells[plan.record]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
      fill_cells <= '0;
      flush_pending <= 1'b0;
    end else begin
      if (beat) beat_index <= plan_end ? '0 : beat_index + 1'b1;
      if (beat) fill_cells <= first_beat ? '0 : fill_cells + 1'b1;
      flush_pending <= needs_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) prev <= dma_read_rd_data.data;
    if (beat && first_beat) fill_shift <= plan.shift;
    if (needs_flush) begin
      flush_record <= plan.record;
      flush_shift  <= first_beat ? plan.shift : fill_shift;
      flush_cells  <= first_beat ? '0 : fill_cells + 1'b1;
    end
    if (cell_pop) drain_prev_cell <= txbuf_read_alloc_cell;
  end

  always_comb begin
    fill_write = beat_write || flush_pending;
    if (flush_pending) begin
      fill_record = flush_record;
      fill_data = realign(prev, '0, flush_shift);
      fill_first_cell = (flush_cells == '0);
    end else begin
      fill_record = plan.record;
      fill_data = realign(prev, dma_read_rd_data.data, fill_shift);
      fill_first_cell = (fill_cells == '0);
    end
  end

  // Wait for the buffer's write port, which the scheduler's writes take
  // first. Cells and links are assigned as each one drains.
  assign cell_in.record = fill_record;
  assign cell_in.first  = fill_first_cell;
  assign cell_in.data   = fill_data;

  gdr_fifo #(
      .T    (cell_write_t),
      .DEPTH(CELL_Q_DEPTH)
  ) u_cell_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (fill_write),
      .in_ready   (cell_in_ready),
      .in_data    (cell_in),
      .out_valid  (cell_valid),
      .out_ready  (cell_pop),
      .out_data   (cell_head),
      .count      (cell_count),
      .almost_full(cell_almost_full)
  );

  assign cell_pop = cell_valid && txbuf_read_wr_grant;
  assign read_txbuf_wr_valid = cell_pop;
  assign read_txbuf_wr_cell = txbuf_read_alloc_cell;
  assign read_txbuf_wr_data = cell_head.data;
  assign read_txbuf_link_valid = cell_pop && !cell_head.first;
  assign read_txbuf_link_cell = drain_prev_cell;
  assign read_txbuf_link_next = txbuf_read_alloc_cell;

  // Cells promised and not yet written
  assign read_txbuf_reserved = reserved_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_total <= '0;
    end else begin
      reserved_total <= reserved_total + (seg_packet ? reserve_now : '0) -
          CELL_COUNT_W'(cell_pop) - release_now;
    end
  end

  // Retire records in ring order once every piece is done
  assign head_complete = rec_busy[rec_head_index] && !flush_pending &&
      (rec_queued[rec_head_index] == '0) &&
      (rec_done[rec_head_index] == (rec_marker[rec_head_index] ? 2'd0 :
                                    (rec_two[rec_head_index] ? 2'd2 : 2'd1)));
  assign retire_pop = head_complete && retire_ready;
  assign release_now = retire_pop ?
      CELL_COUNT_W'(rec_cells[rec_head_index] - rec_written[rec_head_index]) : '0;

  always_comb begin
    retire_rec.marker = rec_marker[rec_head_index];
    retire_rec.last = rec_last[rec_head_index];
    retire_rec.failed = rec_failed[rec_head_index];
    retire_rec.status = rec_status[rec_head_index];
    retire_rec.entry = rec_entry[rec_head_index];
    retire_rec.written = rec_written[rec_head_index];
    retire_rec.head = rec_head[rec_head_index];
  end

  gdr_rdat_read_out u_out (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .read_out_retire_valid  (retire_pop),
      .read_out_retire        (retire_rec),
      .out_read_retire_ready  (retire_ready),
      .read_out_info          (info_out),
      .table_entry_dead       (table_entry_dead),
      .rspseq_rdat_flush_valid(rspseq_rdat_flush_valid),
      .rspseq_rdat_flush_qpn  (rspseq_rdat_flush_qpn),
      .read_table_free_valid  (read_table_free_valid),
      .read_table_free_entry  (read_table_free_entry),
      .read_txbuf_link_valid  (read_txbuf_link_valid),
      .read_txbuf_link_cell   (read_txbuf_link_cell),
      .read_txbuf_link_next   (read_txbuf_link_next),
      .read_txbuf_free_valid  (read_txbuf_free_valid),
      .txbuf_read_free_ready  (txbuf_read_free_ready),
      .read_txbuf_free_cell   (read_txbuf_free_cell),
      .read_desc_valid        (read_desc_valid),
      .read_desc_ready        (read_desc_ready),
      .read_desc              (read_desc),
      .read_err_valid         (read_err_valid),
      .read_err_ready         (read_err_ready),
      .read_err               (read_err)
  );

  assign unused_bits = ^{cur.kind, cur.held, cur.swap_add, cur.compare, cur.ticket,
                         dma_read_rd_data.last, plan_valid, cell_in_ready, cell_almost_full,
                         cell_count};

endmodule
