// READ response engine

module gdr_rdat_read
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
#(
    parameter int RECORDS = 16,
    parameter int CELL_CAP = 512,
    localparam int RECORD_W = $clog2(RECORDS),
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
    output logic           read_desc_valid,
    input  logic           read_desc_ready,
    output gdr_tx_desc_t   read_desc,
    output logic           read_err_valid,
    input  logic           read_err_ready,
    output gdr_err_event_t read_err
);

  localparam int unsigned BYTE = 8;
  localparam int unsigned PIECE_W = 13;
  localparam int unsigned CELLS_W = 7;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PAGE_BYTES = 1 << PAGE_SHIFT;
  localparam int unsigned PLAN_DEPTH = RECORDS * 2;
  localparam int unsigned PLAN_COUNT_W = $clog2(PLAN_DEPTH + 1);
  localparam int unsigned CELL_Q_DEPTH = 8;
  localparam int unsigned CELL_Q_COUNT_W = $clog2(CELL_Q_DEPTH + 1);

  // Static part of a response record, read when it retires
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [PSN_W-1:0]  psn;
    logic [RTAG_W-1:0] tag;
    logic [MLEN_W-1:0] offset;
    logic [PLEN_W-1:0] pay_len;
    gdr_peer_t         peer;
  } resp_info_t;

  // Translation work of one response, one or two pieces
  typedef struct packed {
    logic [RECORD_W-1:0] record;
    logic [ADDR_W-1:0]   vaddr;
    logic [PIECE_W-1:0]  first_len;
    logic [PLEN_W-1:0]   pay_len;
    logic                two_pieces;
    logic [KEY_W-1:0]    rkey;
    logic [PD_W-1:0]     pd;
  } xlate_work_t;

  typedef struct packed {
    logic [RECORD_W-1:0] record;
    logic [PIECE_W-1:0]  len;
    logic                first;
  } xlate_wait_t;

  typedef struct packed {
    logic [RECORD_W-1:0] record;
    logic [ADDR_W-1:0]   paddr;
    logic [PIECE_W-1:0]  len;
    logic                first;
  } read_work_t;

  // Cell waiting for the buffer's write port
  typedef struct packed {
    logic [RECORD_W-1:0] record;
    logic                first;
    logic [DATA_W-1:0]   data;
  } cell_write_t;

  // Beats expected from one DMA read
  typedef struct packed {
    logic [RECORD_W-1:0] record;
    logic [CELLS_W-1:0]  beats;
    logic                first;
    logic [5:0]          shift;
  } beat_plan_t;


  // Current READ
  logic                                                  cur_valid;
  logic           [  RDAT_ENTRY_W-1:0]                   cur_entry;
  gdr_rdat_req_t                                         cur;
  logic                                                  cur_failed;
  logic           [        PLEN_W-1:0]                   mtu_bytes;
  logic                                                  last_packet;
  logic           [        PLEN_W-1:0]                   pkt_len;
  logic           [       PIECE_W-1:0]                   page_room;
  logic                                                  two_pieces;
  logic           [       CELLS_W-1:0]                   pkt_cells;
  logic                                                  cur_stop;
  logic                                                  seg_room;
  logic                                                  seg_packet;
  logic                                                  seg_marker;
  logic                                                  seg_push;

  // Records
  logic           [       RECORDS-1:0]                   rec_busy;
  logic           [       RECORDS-1:0]                   rec_failed;
  logic           [       RECORDS-1:0]                   rec_marker;
  logic           [       RECORDS-1:0]                   rec_last;
  logic           [       RECORDS-1:0]                   rec_two;
  logic           [       RECORDS-1:0][             1:0] rec_done;
  logic           [       RECORDS-1:0][             7:0] rec_status;
  logic           [       RECORDS-1:0][RDAT_ENTRY_W-1:0] rec_entry;
  logic           [       RECORDS-1:0][     CELLS_W-1:0] rec_cells;
  logic           [       RECORDS-1:0][     CELLS_W-1:0] rec_written;
  logic           [       RECORDS-1:0][     CELLS_W-1:0] rec_queued;
  logic           [       RECORDS-1:0][      CELL_W-1:0] rec_head;
  logic           [      RECORD_W-1:0]                   rec_tail;
  logic           [      RECORD_W-1:0]                   rec_head_index;
  resp_info_t                                            info_in;
  resp_info_t                                            info_out;

  // Translation
  logic                                                  work_valid;
  logic                                                  work_pop;
  xlate_work_t                                           work_in;
  xlate_work_t                                           work;
  logic           [ QUEUE_COUNT_W-1:0]                   work_count;
  logic                                                  piece_second;
  logic                                                  xlate_issue;
  xlate_wait_t                                           wait_in;
  logic                                                  wait_valid;
  xlate_wait_t                                           wait_head;
  logic           [ QUEUE_COUNT_W-1:0]                   wait_count;
  logic                                                  xlate_ok;
  logic                                                  xlate_fail;
  logic           [        ADDR_W-1:0]                   second_vaddr;

  // DMA reads
  read_work_t                                            read_in;
  logic                                                  read_valid;
  read_work_t                                            read_head;
  logic           [ QUEUE_COUNT_W-1:0]                   read_count;
  logic                                                  read_issue;
  beat_plan_t                                            plan_in;
  logic                                                  plan_valid;
  beat_plan_t                                            plan;
  logic           [  PLAN_COUNT_W-1:0]                   plan_count;

  // Fill
  logic                                                  beat;
  logic                                                  beat_drop;
  logic           [       CELLS_W-1:0]                   beat_index;
  logic           [       CELLS_W-1:0]                   fill_cells;
  logic           [        DATA_W-1:0]                   prev;
  logic           [               5:0]                   fill_shift;
  logic                                                  first_beat;
  logic                                                  plan_end;
  logic                                                  record_end;
  logic                                                  beat_write;
  logic                                                  needs_flush;
  logic                                                  flush_pending;
  logic           [      RECORD_W-1:0]                   flush_record;
  logic           [               5:0]                   flush_shift;
  logic           [       CELLS_W-1:0]                   flush_cells;
  logic                                                  fill_write;
  logic           [      RECORD_W-1:0]                   fill_record;
  logic           [        DATA_W-1:0]                   fill_data;
  logic                                                  fill_first_cell;
  cell_write_t                                           cell_in;
  cell_write_t                                           cell_head;
  logic                                                  cell_valid;
  logic                                                  cell_pop;
  logic           [CELL_Q_COUNT_W-1:0]                   cell_count;
  logic                                                  cell_in_ready;
  logic                                                  cell_almost_full;
  logic           [        CELL_W-1:0]                   drain_prev_cell;
  logic           [  CELL_COUNT_W-1:0]                   reserved_total;
  logic           [  CELL_COUNT_W-1:0]                   reserve_now;
  logic           [  CELL_COUNT_W-1:0]                   release_now;

  // Retire
  logic                                                  head_complete;
  logic                                                  retire_pop;
  logic                                                  ret_valid;
  logic           [      RECORD_W-1:0]                   ret_record;
  logic                                                  ret_drop;
  logic                                                  ret_marker;
  logic                                                  ret_last;
  logic                                                  ret_failed;
  logic           [               7:0]                   ret_status;
  logic           [  RDAT_ENTRY_W-1:0]                   ret_entry;
  logic           [       CELLS_W-1:0]                   ret_written;
  logic           [        CELL_W-1:0]                   ret_head;
  logic                                                  ret_leave;
  logic                                                  ret_room;
  logic                                                  desc_push;
  gdr_tx_desc_t                                          desc_in;
  logic           [   OUT_COUNT_W-1:0]                   desc_count;
  logic                                                  err_push;
  gdr_err_event_t                                        err_in;
  logic           [   OUT_COUNT_W-1:0]                   err_count;
  logic                                                  chain_push;
  logic                                                  desc_drop_valid;
  logic                                                  desc_drop_ready;
  gdr_tx_desc_t                                          desc_drop;
  logic                                                  chain_free_push;
  logic           [        CELL_W-1:0]                   chain_free_head;
  logic           [       CELLS_W-1:0]                   chain_free_cells;
  logic           [   OUT_COUNT_W-1:0]                   chain_count;

  logic           [               4:0]                   queue_in_ready;
  logic           [               4:0]                   queue_almost_full;
  logic                                                  unused_bits;
  logic                                                  chain_free_ready;

  // Realign so that the response's first byte lands at byte 0 of its first cell
  function automatic logic [DATA_W-1:0] realign(logic [DATA_W-1:0] low, logic [DATA_W-1:0] high,
                                                logic [5:0] shift);
    return DATA_W'({high, low} >> (shift * BYTE));
  endfunction

  // Take a READ once every earlier placement has its write responses
  assign read_table_job_ready = !cur_valid && gdr_rdat_ticket_passed(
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
    end else if (xlate_fail && cur_valid && (rec_entry[wait_head.record] == cur_entry)) begin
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
      .WIDTH($bits(resp_info_t))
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
        rec_failed[wait_head.record] <= 1'b1;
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
          rec_done[r] <= rec_done[r] + 2'(xlate_fail && (wait_head.record == RECORD_W'(r))) +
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
    if (xlate_fail) rec_status[wait_head.record] <= gdr_rdat_xlate_status(xlate_read_rsp.status);
    if (cell_pop && cell_head.first) rec_head[cell_head.record] <= txbuf_read_alloc_cell;
  end

  // Translate each piece, the second one from the next page
  always_comb begin
    work_in.record = rec_tail;
    work_in.vaddr = cur.vaddr;
    work_in.first_len = two_pieces ? page_room : PIECE_W'(pkt_len);
    work_in.pay_len = pkt_len;
    work_in.two_pieces = two_pieces;
    work_in.rkey = cur.rkey;
    work_in.pd = cur.pd;
  end

  gdr_fifo #(
      .T    (xlate_work_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_work_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (seg_packet),
      .in_ready   (queue_in_ready[0]),
      .in_data    (work_in),
      .out_valid  (work_valid),
      .out_ready  (work_pop),
      .out_data   (work),
      .count      (work_count),
      .almost_full(queue_almost_full[0])
  );

  assign second_vaddr = {work.vaddr[ADDR_W-1:PAGE_SHIFT] + 1'b1, PAGE_SHIFT'(0)};
  // Every translation in flight has room in the read queue
  assign read_xlate_req_valid = work_valid &&
      ((wait_count + read_count) < QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign xlate_issue = read_xlate_req_valid && read_xlate_req_ready;
  assign work_pop = xlate_issue && (piece_second || !work.two_pieces);

  always_comb begin
    read_xlate_req.vaddr = piece_second ? second_vaddr : work.vaddr;
    read_xlate_req.len = piece_second ? PIECE_W'(work.pay_len) - work.first_len : work.first_len;
    read_xlate_req.key = work.rkey;
    read_xlate_req.pd = work.pd;
    read_xlate_req.access = ACC_REMOTE_READ;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_second <= 1'b0;
    end else if (xlate_issue) begin
      piece_second <= !piece_second && work.two_pieces;
    end
  end

  always_comb begin
    wait_in.record = work.record;
    wait_in.len = read_xlate_req.len;
    wait_in.first = !piece_second;
  end

  gdr_fifo #(
      .T    (xlate_wait_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_wait_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (xlate_issue),
      .in_ready   (queue_in_ready[1]),
      .in_data    (wait_in),
      .out_valid  (wait_valid),
      .out_ready  (xlate_read_rsp_valid),
      .out_data   (wait_head),
      .count      (wait_count),
      .almost_full(queue_almost_full[1])
  );

  // The read queue has room for every piece waiting on translation
  assign xlate_ok   = xlate_read_rsp_valid && (xlate_read_rsp.status == XS_OK);
  assign xlate_fail = xlate_read_rsp_valid && (xlate_read_rsp.status != XS_OK);

  always_comb begin
    read_in.record = wait_head.record;
    read_in.paddr = xlate_read_rsp.paddr;
    read_in.len = wait_head.len;
    read_in.first = wait_head.first;
  end

  gdr_fifo #(
      .T    (read_work_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_read_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (xlate_ok),
      .in_ready   (queue_in_ready[2]),
      .in_data    (read_in),
      .out_valid  (read_valid),
      .out_ready  (read_issue),
      .out_data   (read_head),
      .count      (read_count),
      .almost_full(queue_almost_full[2])
  );

  // Issue each read and note the beats it returns
  assign read_dma_rd_req_valid = read_valid;
  assign read_dma_rd_req.addr = read_head.paddr;
  assign read_dma_rd_req.len = DMA_LEN_W'(read_head.len);
  assign read_issue = read_valid && read_dma_rd_req_ready;

  always_comb begin
    plan_in.record = read_head.record;
    plan_in.beats = CELLS_W'((PIECE_W'(read_head.paddr[5:0]) + read_head.len +
                              PIECE_W'(BEAT_BYTES - 1)) >> 6);
    plan_in.first = read_head.first;
    plan_in.shift = read_head.paddr[5:0];
  end

  gdr_fifo #(
      .T    (beat_plan_t),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (read_issue),
      .in_ready   (queue_in_ready[3]),
      .in_data    (plan_in),
      .out_valid  (plan_valid),
      .out_ready  (plan_end),
      .out_data   (plan),
      .count      (plan_count),
      .almost_full(queue_almost_full[3])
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
  assign retire_pop = head_complete && (!ret_valid || ret_leave);
  assign release_now = retire_pop ?
      CELL_COUNT_W'(rec_cells[rec_head_index] - rec_written[rec_head_index]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
    end else if (retire_pop) begin
      ret_valid <= 1'b1;
    end else if (ret_leave) begin
      ret_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_pop) begin
      ret_record <= rec_head_index;
      ret_marker <= rec_marker[rec_head_index];
      ret_last <= rec_last[rec_head_index];
      ret_failed <= rec_failed[rec_head_index];
      ret_status <= rec_status[rec_head_index];
      ret_entry <= rec_entry[rec_head_index];
      ret_written <= rec_written[rec_head_index];
      ret_head <= rec_head[rec_head_index];
    end
  end

  // Send a whole response, or free the cells of a failed or flushed one
  assign ret_drop = ret_failed || table_entry_dead[ret_entry] || ret_marker;
  assign ret_room = (desc_count < OUT_COUNT_W'(OUT_DEPTH)) &&
      (err_count < OUT_COUNT_W'(OUT_DEPTH)) && (chain_count < OUT_COUNT_W'(OUT_DEPTH));
  assign ret_leave = ret_valid && ret_room;
  assign desc_push = ret_leave && !ret_drop;
  assign err_push = ret_leave && ret_failed && !table_entry_dead[ret_entry];
  assign chain_push = ret_leave && ret_drop && (ret_written != '0);
  assign read_table_free_valid = ret_leave && ret_last;
  assign read_table_free_entry = ret_entry;

  always_comb begin
    desc_in = '0;
    desc_in.tx_class = TXC_RESP;
    desc_in.qpn = info_out.qpn;
    desc_in.opcode = OP_READ_RESP;
    desc_in.psn = info_out.psn;
    desc_in.peer = info_out.peer;
    desc_in.ext.read_resp.tag = info_out.tag;
    desc_in.ext.read_resp.offset = info_out.offset;
    desc_in.pay_len = info_out.pay_len;
    desc_in.head_cell = ret_head;
    err_in.qpn = info_out.qpn;
    err_in.status = ret_status;
  end

  // Responses wait here, and those of a QP flushed meanwhile are dropped
  gdr_rdat_resp_q #(
      .DEPTH(OUT_DEPTH)
  ) u_desc_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (desc_push),
      .push_desc  (desc_in),
      .count      (desc_count),
      .flush_valid(rspseq_rdat_flush_valid),
      .flush_qpn  (rspseq_rdat_flush_qpn),
      .out_valid  (read_desc_valid),
      .out_ready  (read_desc_ready),
      .out_desc   (read_desc),
      .drop_valid (desc_drop_valid),
      .drop_ready (desc_drop_ready),
      .drop_desc  (desc_drop)
  );

  // Free the cells of a dropped response when the retire stage frees none
  assign desc_drop_ready = !chain_push && (chain_count < OUT_COUNT_W'(OUT_DEPTH));
  assign chain_free_push = chain_push || (desc_drop_valid && desc_drop_ready);
  assign chain_free_head = chain_push ? ret_head : desc_drop.head_cell;
  assign chain_free_cells = chain_push ? ret_written :
      CELLS_W'((desc_drop.pay_len + PLEN_W'(BEAT_BYTES - 1)) >> 6);

  gdr_fifo #(
      .T    (gdr_err_event_t),
      .DEPTH(OUT_DEPTH)
  ) u_err_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (err_push),
      .in_ready   (queue_in_ready[4]),
      .in_data    (err_in),
      .out_valid  (read_err_valid),
      .out_ready  (read_err_ready),
      .out_data   (read_err),
      .count      (err_count),
      .almost_full(queue_almost_full[4])
  );

  gdr_cell_chain_free #(
      .DEPTH  (OUT_DEPTH),
      .CELLS_W(CELLS_W)
  ) u_chain_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .chain_push (chain_free_push),
      .chain_head (chain_free_head),
      .chain_cells(chain_free_cells),
      .chain_ready(chain_free_ready),
      .chain_count(chain_count),
      .link_valid (read_txbuf_link_valid),
      .link_cell  (read_txbuf_link_cell),
      .link_next  (read_txbuf_link_next),
      .free_valid (read_txbuf_free_valid),
      .free_ready (txbuf_read_free_ready),
      .free_cell  (read_txbuf_free_cell)
  );

  // Queue pushes are bounded by the checks above, and the checker asserts it
  assign unused_bits = ^{chain_free_ready, desc_drop, cur.kind, cur.held, cur.swap_add, cur.compare, cur.ticket, plan_valid, plan_count, wait_valid, dma_read_rd_data.last, ret_record,
                         queue_in_ready, queue_almost_full, cell_in_ready, cell_almost_full, cell_count};

endmodule
