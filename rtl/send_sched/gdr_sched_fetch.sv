// WQE fetch and re-read of the scheduler

module gdr_sched_fetch
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    parameter int FETCH_DEPTH = 4,
    parameter int LAND_DEPTH  = 8,
    parameter int RETX_DEPTH  = 4
) (
    input logic clk,
    input logic rst_n,

    // Fetch requests of the send-queue table
    input  logic   table_fetch_valid,
    output logic   fetch_table_space,
    input  fetch_t table_fetch,

    // Landed fetches
    output logic   fetch_land_valid,
    input  logic   fetch_land_ready,
    output sq_ev_t fetch_land,

    // Retransmission jobs and READ or atomic ranges, re-read their WQE
    input  logic        retx_sched_job_valid,
    output logic        retx_sched_job_ready,
    input  reread_job_t retx_sched_job,
    output logic        fetch_tx_job_valid,
    input  logic        fetch_tx_job_ready,
    output job_wqe_t    fetch_tx_job,

    // DMA read client
    output logic           sched_dma_wqe_rd_req_valid,
    input  logic           sched_dma_wqe_rd_req_ready,
    output gdr_dma_req_t   sched_dma_wqe_rd_req,
    input  logic           dma_sched_wqe_rd_data_valid,
    input  gdr_dma_rdata_t dma_sched_wqe_rd_data,

    // Landing into the WQE buffer
    input  logic          [ENTRY_W-1:0] buf_fetch_alloc_entry,
    output logic                        fetch_buf_wr_valid,
    output gdr_send_wqe_t               fetch_buf_wr_wqe,

    // Fetch errors
    output logic           fetch_err_valid,
    input  logic           fetch_err_ready,
    output gdr_err_event_t fetch_err
);

  // FIFO status not needed here, the pushes are bounded by credits
  logic fetch_q_in_ready;
  logic fetch_q_almost_full;
  logic retx_in_almost_full;
  logic read_q_in_ready;
  logic read_q_almost_full;
  logic retx_fly_in_ready;
  logic retx_fly_almost_full;
  logic retx_out_in_ready;
  logic retx_out_almost_full;
  logic land_q_in_ready;
  logic land_q_almost_full;
  logic err_q_in_ready;
  logic err_q_almost_full;
  logic unused_fifo_status;

  localparam int FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);
  localparam int LAND_COUNT_W = $clog2(LAND_DEPTH + 1);
  localparam int RETX_COUNT_W = $clog2(RETX_DEPTH + 1);

  // Read in flight, in request order
  typedef struct packed {
    logic   retx;
    fetch_t fetch;
  } read_t;

  // Retransmission job waiting for its WQE, with the end of its payload cap
  typedef struct packed {
    reread_job_t     job;
    logic [MLEN_W:0] cap_end;
  } fly_t;

  logic                                            fetch_q_valid;
  logic                                            fetch_q_ready;
  fetch_t                                          fetch_q;
  logic           [FETCH_COUNT_W-1:0]              fetch_q_count;

  logic                                            retx_in_valid;
  logic                                            retx_in_ready;
  reread_job_t                                     retx_in;
  logic           [ RETX_COUNT_W-1:0]              retx_in_count;
  logic                                            retx_fly_push;
  fly_t                                            retx_fly_in;
  logic                                            retx_fly_valid;
  fly_t                                            retx_fly;
  logic           [ RETX_COUNT_W-1:0]              retx_fly_count;
  logic                                            retx_out_push;
  job_wqe_t                                        retx_out_in;
  logic           [ RETX_COUNT_W-1:0]              retx_out_count;
  logic           [ RETX_COUNT_W+1:0]              retx_held;
  gdr_send_wqe_t                                   retx_wqe;
  logic           [         MLEN_W:0]              retx_remaining;
  logic                                            retx_first;
  logic                                            retx_last;

  logic                                            read_q_valid;
  logic                                            read_q_pop;
  read_t                                           read_q;
  logic           [ LAND_COUNT_W-1:0]              read_q_count;
  logic           [ LAND_COUNT_W-1:0]              land_q_count;
  logic           [ LAND_COUNT_W-1:0]              err_q_count;
  logic           [ LAND_COUNT_W+1:0]              fetch_held;

  logic                                            req_load;
  logic                                            pick_retx;
  logic                                            pick_fetch;
  read_t                                           req_read;
  logic           [       ADDR_W-1:0]              req_addr;
  logic           [    DMA_LEN_W-1:0]              req_len;

  logic           [       HELD_W-1:0]              beat;
  logic                                            beat_err;
  logic           [        SHARE-1:0][ENTRY_W-1:0] land_entries;
  sq_ev_t                                          land_in;
  logic                                            land_push;
  logic                                            err_push;
  gdr_err_event_t                                  err_in;
  logic                                            land_last;
  logic                                            unused_bits;

  // Queue the table's fetches
  gdr_fifo #(
      .T    (fetch_t),
      .DEPTH(FETCH_DEPTH)
  ) u_fetch_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (table_fetch_valid),
      .in_ready   (fetch_q_in_ready),
      .in_data    (table_fetch),
      .out_valid  (fetch_q_valid),
      .out_ready  (fetch_q_ready),
      .out_data   (fetch_q),
      .count      (fetch_q_count),
      .almost_full(fetch_q_almost_full)
  );

  assign fetch_table_space = (fetch_q_count < FETCH_COUNT_W'(FETCH_DEPTH));

  // Hold retransmission jobs until their WQE is back
  assign retx_held = (RETX_COUNT_W + 2)'(retx_in_count) + (RETX_COUNT_W + 2)'(retx_fly_count) +
      (RETX_COUNT_W + 2)'(retx_out_count);

  gdr_fifo #(
      .T    (reread_job_t),
      .DEPTH(RETX_DEPTH)
  ) u_retx_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (retx_sched_job_valid && (retx_held < (RETX_COUNT_W + 2)'(RETX_DEPTH))),
      .in_ready   (retx_in_ready),
      .in_data    (retx_sched_job),
      .out_valid  (retx_in_valid),
      .out_ready  (req_load && pick_retx),
      .out_data   (retx_in),
      .count      (retx_in_count),
      .almost_full(retx_in_almost_full)
  );

  assign retx_sched_job_ready = retx_in_ready && (retx_held < (RETX_COUNT_W + 2)'(RETX_DEPTH));

  // Choose the next read: retransmissions first, fetches while their landings have room
  assign fetch_held = (LAND_COUNT_W + 2)'(read_q_count) + (LAND_COUNT_W + 2)'(land_q_count) +
      (LAND_COUNT_W + 2)'(err_q_count);
  assign pick_retx = retx_in_valid;
  assign pick_fetch = !retx_in_valid && fetch_q_valid &&
      (fetch_held < (LAND_COUNT_W + 2)'(LAND_DEPTH));
  assign req_load = (pick_retx || pick_fetch) &&
      (!sched_dma_wqe_rd_req_valid || sched_dma_wqe_rd_req_ready) &&
      (read_q_count < LAND_COUNT_W'(LAND_DEPTH));
  assign fetch_q_ready = req_load && pick_fetch;
  assign retx_fly_push = req_load && pick_retx;

  // Address of the first WQE: ring base plus index times 64
  always_comb begin
    logic [     WQE_IDX_W-1:0] mask;
    logic [     WQE_IDX_W-1:0] index;
    logic [               4:0] log_size;
    logic [ADDR_W-1:WQE_SHIFT] base;
    if (pick_retx) begin
      log_size = (retx_in.job.sq_log_size >= 8'd16) ? 5'd16 : retx_in.job.sq_log_size[4:0];
      index = retx_in.job.wqe_index;
      base = retx_in.job.sq_base[ADDR_W-1:WQE_SHIFT];
    end else begin
      log_size = fetch_q.sq_log_size;
      index = fetch_q.first;
      base = fetch_q.sq_base;
    end
    mask = (log_size >= 5'd16) ? '1 : WQE_IDX_W'((17'd1 << log_size) - 17'd1);
    req_addr = {base + (ADDR_W - WQE_SHIFT)'(index & mask), WQE_SHIFT'(0)};
    req_len = pick_retx ? DMA_LEN_W'(WQE_BYTES) : DMA_LEN_W'(fetch_q.count) << WQE_SHIFT;
    req_read.retx = pick_retx;
    req_read.fetch = fetch_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dma_wqe_rd_req_valid <= 1'b0;
    end else if (req_load) begin
      sched_dma_wqe_rd_req_valid <= 1'b1;
    end else if (sched_dma_wqe_rd_req_ready) begin
      sched_dma_wqe_rd_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      sched_dma_wqe_rd_req.addr <= req_addr;
      sched_dma_wqe_rd_req.len  <= req_len;
    end
  end

  // Reads in flight, popped by their last beat
  gdr_fifo #(
      .T    (read_t),
      .DEPTH(LAND_DEPTH)
  ) u_read_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (req_load),
      .in_ready   (read_q_in_ready),
      .in_data    (req_read),
      .out_valid  (read_q_valid),
      .out_ready  (read_q_pop),
      .out_data   (read_q),
      .count      (read_q_count),
      .almost_full(read_q_almost_full)
  );

  // The sum here leaves one compare for the landing beat
  assign retx_fly_in.job = retx_in;
  assign retx_fly_in.cap_end = {1'b0, retx_in.job.msg_offset} + (MLEN_W + 1)'(retx_in.job.pay_len);

  gdr_fifo #(
      .T    (fly_t),
      .DEPTH(RETX_DEPTH)
  ) u_retx_fly (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (retx_fly_push),
      .in_ready   (retx_fly_in_ready),
      .in_data    (retx_fly_in),
      .out_valid  (retx_fly_valid),
      .out_ready  (retx_out_push),
      .out_data   (retx_fly),
      .count      (retx_fly_count),
      .almost_full(retx_fly_almost_full)
  );

  // Land each beat: a fetched WQE into the buffer, or a re-read WQE to its job
  assign land_last = dma_sched_wqe_rd_data.last;
  assign read_q_pop = dma_sched_wqe_rd_data_valid && land_last;
  assign fetch_buf_wr_valid = dma_sched_wqe_rd_data_valid && read_q_valid && !read_q.retx;
  assign fetch_buf_wr_wqe = gdr_send_wqe_t'(dma_sched_wqe_rd_data.data);
  assign retx_out_push = dma_sched_wqe_rd_data_valid && read_q_valid && read_q.retx;
  assign unused_bits = ^{retx_fly_valid, read_q.fetch.sq_log_size};

  // Complete a retransmission job from its WQE: the job brings the PSN, the offset and the
  // MTU as a cap on the payload. An offset past the message end, from a WQE rewritten by
  // software, sends no payload.
  assign retx_wqe = gdr_send_wqe_t'(dma_sched_wqe_rd_data.data);
  assign retx_remaining = {1'b0, retx_wqe.len} - {1'b0, retx_fly.job.job.msg_offset};
  assign retx_first = (retx_fly.job.job.msg_offset == '0);
  assign retx_last = ({1'b0, retx_wqe.len} <= retx_fly.cap_end);

  always_comb begin
    retx_out_in.job = retx_fly.job.job;
    retx_out_in.rd = retx_fly.job.rd;
    retx_out_in.wqe = retx_wqe;
    retx_out_in.wqe_err = dma_sched_wqe_rd_data.err;
    retx_out_in.job.opcode = wire_opcode(retx_wqe.opcode[WQE_OP_W-1:0], retx_first, retx_last);
    retx_out_in.job.ack_req = retx_last;
    retx_out_in.job.solicited = wqe_solicited(retx_wqe.solicited, retx_out_in.job.opcode);
    if (retx_last) begin
      retx_out_in.job.pay_len = retx_remaining[MLEN_W] ? '0 : retx_remaining[PLEN_W-1:0];
    end

    // Send a READ or atomic range as its request, without payload. A retransmission that
    // finds a READ or atomic WQE goes out the same way with tag 0 and length 0, which the
    // peer answers with nothing the request table accepts, rather than as a WRITE of the
    // READ's local buffer.
    if (retx_fly.job.rd.valid || wqe_op_rd(retx_wqe.opcode[WQE_OP_W-1:0])) begin
      retx_out_in.rd.valid = 1'b1;
      retx_out_in.job.opcode = rd_wire_opcode(retx_wqe.opcode[WQE_OP_W-1:0]);
      retx_out_in.job.ack_req = 1'b1;
      retx_out_in.job.solicited = 1'b0;
      retx_out_in.job.pay_len = '0;
    end
  end

  gdr_fifo #(
      .T    (job_wqe_t),
      .DEPTH(RETX_DEPTH)
  ) u_retx_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (retx_out_push),
      .in_ready   (retx_out_in_ready),
      .in_data    (retx_out_in),
      .out_valid  (fetch_tx_job_valid),
      .out_ready  (fetch_tx_job_ready),
      .out_data   (fetch_tx_job),
      .count      (retx_out_count),
      .almost_full(retx_out_almost_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
      beat_err <= 1'b0;
    end else if (fetch_buf_wr_valid) begin
      beat <= land_last ? '0 : beat + 1'b1;
      beat_err <= land_last ? 1'b0 : beat_err || dma_sched_wqe_rd_data.err;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_buf_wr_valid) land_entries[beat[SHARE_W-1:0]] <= buf_fetch_alloc_entry;
  end

  // Queue the landing event at the last beat
  assign land_push = fetch_buf_wr_valid && land_last;
  assign err_push  = land_push && (beat_err || dma_sched_wqe_rd_data.err);

  always_comb begin
    land_in = '0;
    land_in.entries = land_entries;
    land_in.entries[beat[SHARE_W-1:0]] = buf_fetch_alloc_entry;
    land_in.kind = EV_LAND;
    land_in.slot = read_q.fetch.slot;
    land_in.origin = read_q.fetch.slot;
    land_in.qpn = read_q.fetch.qpn;
    land_in.gen = read_q.fetch.gen;
    land_in.index = read_q.fetch.first;
    land_in.count = read_q.fetch.count;
    land_in.err = beat_err || dma_sched_wqe_rd_data.err;
    land_in.no_fetch = land_in.err;
    land_in.sq_base = read_q.fetch.sq_base;
    land_in.sq_log_size = read_q.fetch.sq_log_size;
  end

  gdr_fifo #(
      .T    (sq_ev_t),
      .DEPTH(LAND_DEPTH)
  ) u_land_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (land_push),
      .in_ready   (land_q_in_ready),
      .in_data    (land_in),
      .out_valid  (fetch_land_valid),
      .out_ready  (fetch_land_ready),
      .out_data   (fetch_land),
      .count      (land_q_count),
      .almost_full(land_q_almost_full)
  );

  assign err_in.qpn = read_q.fetch.qpn;
  assign err_in.status = CQS_DMA_ERROR;

  gdr_fifo #(
      .T    (gdr_err_event_t),
      .DEPTH(LAND_DEPTH)
  ) u_err_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (err_push),
      .in_ready   (err_q_in_ready),
      .in_data    (err_in),
      .out_valid  (fetch_err_valid),
      .out_ready  (fetch_err_ready),
      .out_data   (fetch_err),
      .count      (err_q_count),
      .almost_full(err_q_almost_full)
  );



  assign unused_fifo_status = ^{fetch_q_in_ready, fetch_q_almost_full, retx_in_almost_full, read_q_in_ready, read_q_almost_full, retx_fly_in_ready, retx_fly_almost_full, retx_out_in_ready, retx_out_almost_full, land_q_in_ready, land_q_almost_full, err_q_in_ready, err_q_almost_full};

endmodule
