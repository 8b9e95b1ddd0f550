// Placement cell walker and realigner

module gdr_place_mover
  import gdr_pkg::*;
  import gdr_place_pkg::*;
#(
    parameter int CELL_DEPTH = 4,
    parameter int ALIGN_DEPTH = 4,
    parameter int AW_DEPTH = 4,
    parameter int W_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Translated packets
    input  logic           job_valid,
    output logic           job_ready,
    input  gdr_place_job_t job,

    // Write-response tracking
    output logic             track_push,
    input  logic             track_room,
    output gdr_place_track_t track,

    // Receive cells
    input  gdr_rx_progress_t              parser_place_progress,
    output logic                          place_rxbuf_rd_valid,
    output logic             [CELL_W-1:0] place_rxbuf_rd_cell,
    input  logic                          rxbuf_place_rd_data_valid,
    input  logic             [DATA_W-1:0] rxbuf_place_rd_data,
    input  logic             [CELL_W-1:0] rxbuf_place_rd_next,
    output logic                          place_rxbuf_free_valid,
    output logic             [CELL_W-1:0] place_rxbuf_free_cell,

    // DMA writes
    output logic           place_dma_wr_req_valid,
    input  logic           place_dma_wr_req_ready,
    output gdr_dma_req_t   place_dma_wr_req,
    output logic           place_dma_wr_data_valid,
    input  logic           place_dma_wr_data_ready,
    output gdr_dma_wdata_t place_dma_wr_data
);

  localparam int CELL_COUNT_W = $clog2(CELL_DEPTH + 1);
  localparam int AW_COUNT_W = $clog2(AW_DEPTH + 1);
  localparam int LANES = KEEP_W;
  localparam int BYTE = 8;

  // Job start: load the walker, queue the realignment and the write
  // requests, and one tracking entry per piece. A job with two pieces takes
  // a second cycle for its second write request and tracking entry.
  logic                              start_second_q;
  logic                              walk_busy_q;
  logic                              walk_finish;
  logic                              align_in_ready;
  logic             [AW_COUNT_W-1:0] aw_count;
  logic                              aw_room;
  logic                              track_ok;
  logic                              first_room;
  gdr_dma_req_t                      aw_in;
  gdr_place_align_t                  align_in;
  logic                              start_first;
  logic                              start_second;
  logic                              start_more;
  logic                              start_done;
  logic                              piece;
  logic                              unused_aw_in_ready;
  logic                              unused_aw_almost_full;
  logic                              tracked;
  logic                              unused_gate_fields;

  // The ticket and the last words only serve the gate ahead of the mover
  assign unused_gate_fields = ^{job.ticket, job.last_word};

  assign piece = start_second_q;
  assign start_more = !start_second_q && (job.pieces == 2'd2);
  assign aw_room = (aw_count < AW_COUNT_W'(AW_DEPTH));
  assign tracked = job.ticketed || job.side.rdreq;
  assign track_ok = !tracked || track_room;
  assign first_room = (!walk_busy_q || walk_finish) && (job.drop || align_in_ready) && aw_room &&
      track_ok;

  assign start_first = job_valid && !start_second_q && first_room;
  assign start_second = job_valid && start_second_q && aw_room && track_ok;
  assign start_done = (start_first && !start_more) || start_second;
  assign job_ready = start_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_second_q <= 1'b0;
    end else if (start_first && start_more) begin
      start_second_q <= 1'b1;
    end else if (start_second) begin
      start_second_q <= 1'b0;
    end
  end

  // Write request of the piece
  assign aw_in.addr = job.paddr[piece];
  assign aw_in.len  = job.len[piece];

  gdr_fifo #(
      .T    (gdr_dma_req_t),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   ((start_first || start_second) && job.write[piece]),
      .in_ready   (unused_aw_in_ready),
      .in_data    (aw_in),
      .out_valid  (place_dma_wr_req_valid),
      .out_ready  (place_dma_wr_req_ready),
      .out_data   (place_dma_wr_req),
      .count      (aw_count),
      .almost_full(unused_aw_almost_full)
  );

  // Tracking entry of the piece, or of a packet with nothing to write
  assign track_push = (start_first || start_second) && tracked;

  always_comb begin
    track           = '0;
    track.qpn       = job.qpn;
    track.wait_done = job.write[piece];
    track.failed    = job.failed[piece] && !job.reported;
    track.status    = job.status[piece];
    track.retire    = !start_more;
    track.rdreq     = job.side.rdreq;
    track.entry     = job.side.entry;
  end

  // Realignment of the packet. An atomic result takes no cells.
  assign align_in.cells      = job.side.atomic ? '0 : job.cells;
  assign align_in.beats      = job.beats;
  assign align_in.split      = job.split;
  assign align_in.shift      = job.shift;
  assign align_in.late_start = job.late_start;
  assign align_in.first_lane = job.first_lane;
  assign align_in.end_lane   = job.end_lane;
  assign align_in.write      = job.write;
  assign align_in.atomic     = job.side.atomic;
  assign align_in.data       = job.side.data;

  // Register the parser's progress, so that no read request waits on an
  // input. The copy is one cycle old, which only holds a read back: a new
  // packet's head cell is written in the cycle before its progress shows,
  // and every job reaches the walker many cycles after its receive event.
  gdr_rx_progress_t progress_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_q.head_cell <= '0;
      progress_q.beats     <= '0;
      progress_q.done      <= 1'b1;
    end else begin
      progress_q <= parser_place_progress;
    end
  end

  // Walker: reads the chain one cell a cycle, never ahead of the parser

  logic [      CELL_W-1:0] walk_head_q;
  logic [      CELL_W-1:0] walk_next_q;
  logic [  BEAT_IDX_W-1:0] walk_index_q;
  logic [  BEAT_IDX_W-1:0] walk_cells_q;
  logic                    walk_drop_q;
  logic                    read_pending_q;
  logic                    read_keep_q;
  logic [      CELL_W-1:0] read_cell_q;
  logic [CELL_COUNT_W-1:0] cell_count;
  logic                    walk_read;
  logic                    walk_written;
  logic                    walk_room;
  logic                    walk_last;
  logic [      CELL_W-1:0] walk_cell;

  // A cell of the packet being written is readable below the beat count,
  // because the parser writes each cell together with its link. A dropped
  // packet is walked only once the parser has finished it.
  always_comb begin
    walk_written = 1'b1;
    if (progress_q.head_cell == walk_head_q && !progress_q.done) begin
      walk_written = !walk_drop_q && (progress_q.beats > walk_index_q);
    end
  end

  assign walk_last = (walk_index_q + 1'b1 == walk_cells_q);
  assign walk_room = walk_drop_q ||
      (32'(cell_count) + 32'(read_pending_q && read_keep_q) < CELL_DEPTH);
  assign walk_read = walk_busy_q && walk_written && walk_room;
  assign walk_finish = walk_read && walk_last;
  assign walk_cell = (walk_index_q == '0) ? walk_head_q :
      (read_pending_q ? rxbuf_place_rd_next : walk_next_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q    <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      if (start_first) begin
        walk_busy_q <= 1'b1;
      end else if (walk_finish) begin
        walk_busy_q <= 1'b0;
      end
      read_pending_q <= walk_read;
    end
  end

  always_ff @(posedge clk) begin
    if (start_first) begin
      walk_head_q  <= job.head_cell;
      walk_index_q <= '0;
      walk_cells_q <= job.cells;
      walk_drop_q  <= job.drop || job.side.atomic;
    end else if (walk_read) begin
      walk_index_q <= walk_index_q + 1'b1;
    end
    if (read_pending_q) walk_next_q <= rxbuf_place_rd_next;
    if (walk_read) begin
      read_cell_q <= walk_cell;
      read_keep_q <= !walk_drop_q;
    end
  end

  assign place_rxbuf_rd_valid = walk_read;
  assign place_rxbuf_rd_cell = walk_cell;

  // Free every cell once its data and link are back
  assign place_rxbuf_free_valid = read_pending_q;
  assign place_rxbuf_free_cell = read_cell_q;

  // Cells on their way to the realigner

  logic              cell_valid;
  logic              cell_pop;
  logic [DATA_W-1:0] cell_data;
  logic              unused_cell_in_ready;
  logic              unused_cell_almost_full;
  logic              unused_data_valid;

  assign unused_data_valid = rxbuf_place_rd_data_valid;

  gdr_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(CELL_DEPTH)
  ) u_cell_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (read_pending_q && read_keep_q),
      .in_ready   (unused_cell_in_ready),
      .in_data    (rxbuf_place_rd_data),
      .out_valid  (cell_valid),
      .out_ready  (cell_pop),
      .out_data   (cell_data),
      .count      (cell_count),
      .almost_full(unused_cell_almost_full)
  );

  // Realigner: host beat j is built from cells j + late_start - 1 and
  // j + late_start, each rotated to its host lanes

  gdr_place_align_t                             align;
  logic                                         align_valid;
  logic                                         align_pop;
  logic                                         unused_align_almost_full;
  logic             [$clog2(ALIGN_DEPTH+1)-1:0] unused_align_count;
  logic             [           BEAT_IDX_W-1:0] align_cells_q;
  logic             [           BEAT_IDX_W-1:0] align_beats_q;
  logic             [               DATA_W-1:0] prev_q;
  logic             [               DATA_W-1:0] cur_rotated;
  logic             [               DATA_W-1:0] atomic_rotated;
  logic             [               DATA_W-1:0] beat_data;
  logic             [                LANES-1:0] beat_strb;
  logic             [                LANES-1:0] low_lanes;
  logic             [                LANES-1:0] end_lanes;
  logic                                         cells_left;
  logic             [           BEAT_IDX_W-1:0] cells_after;
  logic             [           BEAT_IDX_W-1:0] beats_after;
  logic                                         beat_make;
  logic             [           BEAT_IDX_W-1:0] beat_index;
  logic                                         beat_piece;
  logic                                         beat_write;
  logic                                         beat_last;
  logic                                         align_step;
  logic                                         w_in_ready;
  logic                                         unused_w_almost_full;
  logic             [    $clog2(W_DEPTH+1)-1:0] unused_w_count;
  gdr_dma_wdata_t                               w_in;

  gdr_fifo #(
      .T    (gdr_place_align_t),
      .DEPTH(ALIGN_DEPTH)
  ) u_align_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (start_first && !job.drop),
      .in_ready   (align_in_ready),
      .in_data    (align_in),
      .out_valid  (align_valid),
      .out_ready  (align_pop),
      .out_data   (align),
      .count      (unused_align_count),
      .almost_full(unused_align_almost_full)
  );

  // Rotate a cell so that every byte sits in its host lane
  function automatic logic [DATA_W-1:0] rotate_lanes(logic [DATA_W-1:0] data,
                                                     logic [LANE_W-1:0] amount);
    logic [DATA_W-1:0] value;
    value = data;
    for (int step = 0; step < LANE_W; step++) begin
      if (amount[step]) begin
        value = (value << (BYTE << step)) | (value >> (DATA_W - (BYTE << step)));
      end
    end
    return value;
  endfunction

  assign cells_left = (align_cells_q != align.cells);
  assign beat_index = align_beats_q;
  assign beat_make = (align_beats_q != align.beats) &&
      (!cells_left || (align_cells_q != '0) || !align.late_start);
  assign beat_piece = (beat_index >= align.split);
  assign beat_write = beat_make && align.write[beat_piece];
  assign beat_last = (beat_index + 1'b1 == align.split) || (beat_index + 1'b1 == align.beats);

  // Step when the needed cell is here and the beat has room
  assign align_step = align_valid && (!cells_left || cell_valid) && (!beat_write || w_in_ready);
  assign cell_pop = align_step && cells_left;
  assign cells_after = align_cells_q + BEAT_IDX_W'(cells_left);
  assign beats_after = align_beats_q + BEAT_IDX_W'(beat_make);
  assign align_pop = align_step && (cells_after == align.cells) && (beats_after == align.beats);

  assign cur_rotated = cells_left ? rotate_lanes(cell_data, align.shift) : '0;
  assign atomic_rotated = rotate_lanes(
      {(DATA_W / 64) {align.data}}, LANE_W'(align.first_lane[2:0])
  );

  // Lanes below the shift come from the previous cell. An atomic result is
  // repeated in every 8-lane group, rotated to its first lane, little endian.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      low_lanes[lane] = (LANE_W'(lane) < align.shift);
      end_lanes[lane] = (align.end_lane == '0) || (LANE_W'(lane) < align.end_lane);
      beat_data[lane*BYTE+:BYTE] = low_lanes[lane] ? prev_q[lane*BYTE+:BYTE] :
          cur_rotated[lane*BYTE+:BYTE];
    end
    if (align.atomic) beat_data = atomic_rotated;
    beat_strb = '1;
    if (beat_index == '0) beat_strb &= ~((LANES'(1) << align.first_lane) - LANES'(1));
    if (beat_index + 1'b1 == align.beats) beat_strb &= end_lanes;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_cells_q <= '0;
      align_beats_q <= '0;
    end else if (align_pop) begin
      align_cells_q <= '0;
      align_beats_q <= '0;
    end else if (align_step) begin
      if (cells_left) align_cells_q <= align_cells_q + 1'b1;
      if (beat_make) align_beats_q <= align_beats_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_pop) prev_q <= cur_rotated;
  end

  assign w_in.data = beat_data;
  assign w_in.strb = beat_strb;
  assign w_in.last = beat_last;

  gdr_fifo #(
      .T    (gdr_dma_wdata_t),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (align_step && beat_write),
      .in_ready   (w_in_ready),
      .in_data    (w_in),
      .out_valid  (place_dma_wr_data_valid),
      .out_ready  (place_dma_wr_data_ready),
      .out_data   (place_dma_wr_data),
      .count      (unused_w_count),
      .almost_full(unused_w_almost_full)
  );

endmodule
