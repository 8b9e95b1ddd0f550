// Transmit framer

module gdr_tx_framer
  import gdr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Descriptors, served in this order of priority
    input  logic                             ackgen_framer_desc_valid,
    output logic                             ackgen_framer_desc_ready,
    input  gdr_tx_desc_t                     ackgen_framer_desc,
    input  logic                             resp_framer_desc_valid,
    output logic                             resp_framer_desc_ready,
    input  gdr_tx_desc_t                     resp_framer_desc,
    input  logic                             sched_framer_retx_valid,
    output logic                             sched_framer_retx_ready,
    input  gdr_tx_desc_t                     sched_framer_retx,
    input  logic                             sched_framer_new_valid,
    output logic                             sched_framer_new_ready,
    input  gdr_tx_desc_t                     sched_framer_new,
    // Request table: whether the request of a READ or atomic sent again is still wanted
    output logic         [       RTAG_W-1:0] framer_rdreq_open_tag,
    input  logic                             rdreq_framer_open,
    output logic                             framer_regs_withdraw,
    // Configuration
    input  logic         [             47:0] regs_framer_local_mac,
    input  logic         [             31:0] regs_framer_local_ipv4,
    input  logic         [            127:0] regs_framer_local_ipv6,
    input  logic         [             15:0] regs_framer_udp_port,
    input  logic                             regs_framer_enable,
    // Transmit buffer
    output logic                             framer_txbuf_rd_valid,
    output logic         [       CELL_W-1:0] framer_txbuf_rd_cell,
    input  logic                             txbuf_framer_rd_data_valid,
    input  logic         [       DATA_W-1:0] txbuf_framer_rd_data,
    input  logic         [       CELL_W-1:0] txbuf_framer_rd_next,
    output logic                             framer_txbuf_free_valid,
    output logic         [       CELL_W-1:0] framer_txbuf_free_cell,
    // Transmit stream
    output logic                             tx_axis_tvalid,
    input  logic                             tx_axis_tready,
    output logic         [       DATA_W-1:0] tx_axis_tdata,
    output logic         [       KEEP_W-1:0] tx_axis_tkeep,
    output logic                             tx_axis_tlast,
    output logic                             tx_axis_tuser,
    // Transmit frame counter events
    output logic                             framer_regs_tx_frame_valid,
    output logic         [FRAME_BYTES_W-1:0] framer_regs_tx_frame_bytes
);

  localparam int BYTE = 8;
  localparam int CLASSES = 4;
  localparam int OFFSET_W = 7;
  localparam int LEN_W = 13;
  localparam int BEATS_W = 7;
  localparam int LANE_W = $clog2(BEAT_BYTES);
  localparam int HDR_BYTES = 2 * BEAT_BYTES;
  localparam int TRAILER_BYTES = 4;
  localparam int JOB_DEPTH = 4;
  localparam int CELL_DEPTH = 4;
  localparam int OUT_DEPTH = 8;
  localparam int FRAME_ID_W = 4;

  // The trailer is known six cycles after the beat with the last payload
  // byte is built: one to feed the CRC, its four stages and one to queue it
  localparam int OUT_LEAD = 6;

  typedef struct packed {
    logic [CELL_W-1:0]  head_cell;
    logic [BEATS_W-1:0] count;
  } read_job_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              tail;          // carries trailer lanes
    logic [LANE_W:0]   trailer_base;  // lane of trailer byte 0, may be negative
  } out_beat_t;

  // Lanes below a byte count, for counts that may be negative or past a beat
  function automatic logic [KEEP_W-1:0] lanes_below(logic signed [LEN_W+1:0] count);
    logic [KEEP_W-1:0] lanes;
    for (int i = 0; i < KEEP_W; i++) lanes[i] = count > (LEN_W + 2)'(i);
    return lanes;
  endfunction

  // Descriptor arbitration, fixed priority
  logic [CLASSES-1:0] desc_valid;
  gdr_tx_desc_t desc_pick;
  logic desc_any;
  logic hdr_advance;
  logic job_room;
  logic desc_room;
  logic desc_take;
  logic desc_request;
  logic desc_withdraw;
  logic desc_accept;

  assign desc_valid = {
    sched_framer_new_valid,
    sched_framer_retx_valid,
    resp_framer_desc_valid,
    ackgen_framer_desc_valid
  };
  // Start no frame while CONTROL.ENABLE is 0
  assign desc_any = desc_valid != '0;
  assign desc_room = job_room && hdr_advance && regs_framer_enable;
  assign desc_take = desc_any && desc_room;

  always_comb begin
    if (ackgen_framer_desc_valid) desc_pick = ackgen_framer_desc;
    else if (resp_framer_desc_valid) desc_pick = resp_framer_desc;
    else if (sched_framer_retx_valid) desc_pick = sched_framer_retx;
    else desc_pick = sched_framer_new;
  end

  // Take and discard a READ or atomic sent again whose request has completed, failed, been
  // acknowledged or been killed since the table issued it. It may have waited behind earlier
  // packets of its QP long after the table's check.
  assign desc_request = (desc_pick.opcode == OP_READ_REQ) || (desc_pick.opcode == OP_CMP_SWAP) ||
      (desc_pick.opcode == OP_FETCH_ADD);
  assign framer_rdreq_open_tag = (desc_pick.opcode == OP_READ_REQ) ?
      desc_pick.ext.read_req.tag : desc_pick.ext.atomic.tag;
  assign desc_withdraw = (desc_pick.tx_class == TXC_RETX) && desc_request && !rdreq_framer_open;
  assign desc_accept = desc_take && !desc_withdraw;
  assign framer_regs_withdraw = desc_take && desc_withdraw;

  assign ackgen_framer_desc_ready = desc_room;
  assign resp_framer_desc_ready = desc_room && !ackgen_framer_desc_valid;
  assign sched_framer_retx_ready = resp_framer_desc_ready && !resp_framer_desc_valid;
  assign sched_framer_new_ready = sched_framer_retx_ready && !sched_framer_retx_valid;

  // Headers
  logic hdr_valid;
  logic [PLEN_W-1:0] hdr_pay_len;
  logic [HDR_BYTES-1:0][7:0] hdr_bytes;
  logic [OFFSET_W-1:0] hdr_len;
  logic [OFFSET_W-1:0] hdr_tp_offset;
  logic frame_start;

  assign hdr_advance = !hdr_valid || frame_start;

  gdr_tx_hdr_build u_hdr_build (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (desc_accept),
      .in_desc        (desc_pick),
      .in_advance     (hdr_advance),
      .regs_local_mac (regs_framer_local_mac),
      .regs_local_ipv4(regs_framer_local_ipv4),
      .regs_local_ipv6(regs_framer_local_ipv6),
      .regs_udp_port  (regs_framer_udp_port),
      .out_valid      (hdr_valid),
      .out_pay_len    (hdr_pay_len),
      .out_header     (hdr_bytes),
      .out_hdr_len    (hdr_len),
      .out_tp_offset  (hdr_tp_offset)
  );

  // Payload reads, one job per descriptor in acceptance order
  read_job_t job_in;
  logic job_valid;
  read_job_t job;
  logic job_take;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic job_almost_full;

  assign job_in.head_cell = desc_pick.head_cell;
  assign job_in.count = BEATS_W'((desc_pick.pay_len + PLEN_W'(BEAT_BYTES - 1)) >> LANE_W);

  gdr_fifo #(
      .T    (read_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (desc_accept),
      .in_ready   (job_room),
      .in_data    (job_in),
      .out_valid  (job_valid),
      .out_ready  (job_take),
      .out_data   (job),
      .count      (job_count),
      .almost_full(job_almost_full)
  );

  logic read_active;
  logic [BEATS_W-1:0] read_left;
  logic [CELL_W-1:0] read_link;
  logic read_pending;
  logic read_pending_more;
  logic [CELL_W-1:0] read_pending_cell;
  logic read_issue;
  logic [$clog2(CELL_DEPTH+1)-1:0] cell_count;
  logic cell_almost_full;
  logic cell_room;

  // Count the read in flight so returning data always has a place
  assign cell_room = 32'(cell_count) + 32'(read_pending) < CELL_DEPTH;
  assign job_take = job_valid && !read_active;
  assign read_issue = read_active && cell_room;

  assign framer_txbuf_rd_valid = read_issue;
  assign framer_txbuf_rd_cell = read_pending_more ? txbuf_framer_rd_next : read_link;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active       <= 1'b0;
      read_left         <= '0;
      read_link         <= '0;
      read_pending      <= 1'b0;
      read_pending_more <= 1'b0;
      read_pending_cell <= '0;
    end else begin
      read_pending      <= read_issue;
      read_pending_more <= read_issue && read_left != BEATS_W'(1);
      if (read_issue) read_pending_cell <= framer_txbuf_rd_cell;
      if (job_take) begin
        read_active <= job.count != '0;
        read_left   <= job.count;
        read_link   <= job.head_cell;
      end else if (read_issue) begin
        read_left <= read_left - 1'b1;
        if (read_left == BEATS_W'(1)) read_active <= 1'b0;
      end
      if (read_pending_more && !read_issue) read_link <= txbuf_framer_rd_next;
    end
  end

  // Free each cell as its data comes back
  assign framer_txbuf_free_valid = txbuf_framer_rd_data_valid;
  assign framer_txbuf_free_cell  = read_pending_cell;

  logic cell_valid;
  logic [DATA_W-1:0] cell_data;
  logic cell_take;
  logic cell_ready;

  gdr_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(CELL_DEPTH)
  ) u_cell_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (txbuf_framer_rd_data_valid),
      .in_ready   (cell_ready),
      .in_data    (txbuf_framer_rd_data),
      .out_valid  (cell_valid),
      .out_ready  (cell_take),
      .out_data   (cell_data),
      .count      (cell_count),
      .almost_full(cell_almost_full)
  );

  // Frame being built
  logic frame_active;
  logic [BEAT_BYTES-1:0][7:0] frame_hdr_high;
  logic [OFFSET_W-1:0] frame_hdr_len;
  logic [OFFSET_W-1:0] frame_tp_offset;
  logic [LEN_W-1:0] frame_data_end;
  logic [LEN_W-1:0] frame_len;
  logic [BEATS_W-1:0] frame_beats;
  logic [BEATS_W-1:0] frame_cells;
  logic [BEATS_W-1:0] beat;
  logic [DATA_W-1:0] prev_cell;

  logic [LEN_W-1:0] start_data_end;
  logic [LEN_W-1:0] start_len;

  assign start_data_end = LEN_W'(hdr_len) + LEN_W'(hdr_pay_len);
  assign start_len = start_data_end + LEN_W'(TRAILER_BYTES);

  // Current beat: header, realigned payload, and the lanes still owed the CRC
  logic [BEATS_W-1:0] build_beat;
  logic [LEN_W-1:0] build_hdr_len;
  logic [LEN_W-1:0] build_data_end;
  logic [LEN_W-1:0] build_len;
  logic [LANE_W-1:0] build_shift;
  logic [BEAT_BYTES-1:0][7:0] build_hdr;
  logic build_needs_cell;
  logic [2*DATA_W-1:0] build_window;
  logic [DATA_W-1:0] build_payload;
  logic signed [LEN_W+1:0] build_base;
  logic [KEEP_W-1:0] build_hdr_lanes;
  logic signed [LEN_W+1:0] build_data_left;
  logic [KEEP_W-1:0] build_data_lanes;
  logic [KEEP_W-1:0] build_keep;
  logic [DATA_W-1:0] build_data;
  logic [BEATS_W-1:0] build_first_tail;
  logic [BEATS_W-1:0] build_frame_beats;

  assign build_beat = frame_start ? '0 : beat;
  assign build_hdr_len = LEN_W'(frame_start ? hdr_len : frame_hdr_len);
  assign build_data_end = frame_start ? start_data_end : frame_data_end;
  assign build_len = frame_start ? start_len : frame_len;
  assign build_hdr = frame_start ? hdr_bytes[BEAT_BYTES-1:0] : frame_hdr_high;
  assign build_first_tail = BEATS_W'(build_data_end >> LANE_W);
  assign build_frame_beats = frame_start ? BEATS_W'((start_len + LEN_W'(BEAT_BYTES - 1)) >> LANE_W) :
      frame_beats;
  assign build_shift = LANE_W'(frame_hdr_len);
  assign build_base = {2'b00, build_beat, LANE_W'(0)};

  // Payload beat b takes cell b-1 and the tail of cell b-2
  assign build_needs_cell = !frame_start && beat != '0 && (beat - 1'b1) < frame_cells;
  assign build_window = {build_needs_cell ? cell_data : DATA_W'(0), prev_cell};
  assign build_payload = DATA_W'(build_window >> (BYTE * (BEAT_BYTES - int'(build_shift))));

  assign build_hdr_lanes = lanes_below((LEN_W + 2)'(build_hdr_len) - build_base);
  assign build_data_left = (LEN_W + 2)'(build_data_end) - build_base;
  assign build_data_lanes = lanes_below(build_data_left);
  assign build_keep = lanes_below((LEN_W + 2)'(build_len) - build_base);

  always_comb begin
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (build_hdr_lanes[i]) build_data[BYTE*i+:BYTE] = build_hdr[i];
      else if (build_data_lanes[i]) build_data[BYTE*i+:BYTE] = build_payload[BYTE*i+:BYTE];
      else build_data[BYTE*i+:BYTE] = '0;
    end
  end

  // Queue every beat; the lanes owed the trailer are filled on the way out
  logic build_en;
  logic out_room;
  logic building;
  logic [FRAME_ID_W-1:0] build_frame;
  logic [LANE_W:0] build_trailer_base;
  out_beat_t out_in;

  assign building = frame_active && beat != frame_beats;
  assign frame_start = hdr_valid && (!frame_active || beat == frame_beats) && out_room;
  assign build_en = frame_start || (building && (!build_needs_cell || cell_valid) && out_room);
  assign cell_take = build_en && build_needs_cell;

  // Lane of trailer byte 0, relative to this beat
  assign build_trailer_base = (LANE_W + 1)'(build_data_end) - (LANE_W + 1)'(build_base);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active <= 1'b0;
      beat         <= '0;
      build_frame  <= '0;
    end else if (frame_start) begin
      frame_active <= 1'b1;
      beat         <= BEATS_W'(1);
      build_frame  <= build_frame + 1'b1;
    end else if (build_en) begin
      beat <= beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) begin
      frame_hdr_high  <= hdr_bytes[HDR_BYTES-1:BEAT_BYTES];
      frame_hdr_len   <= hdr_len;
      frame_tp_offset <= hdr_tp_offset;
      frame_data_end  <= start_data_end;
      frame_len       <= start_len;
      frame_beats     <= build_frame_beats;
      frame_cells     <= BEATS_W'((hdr_pay_len + PLEN_W'(BEAT_BYTES - 1)) >> LANE_W);
    end
    if (cell_take) prev_cell <= cell_data;
  end

  always_comb begin
    out_in.data         = build_data;
    out_in.keep         = build_keep;
    out_in.last         = build_beat == build_frame_beats - 1'b1;
    out_in.tail         = build_beat >= build_first_tail;
    out_in.trailer_base = build_trailer_base;
  end

  // CRC-32 over the transport header and payload, from a copy of each beat
  logic crc_feed_valid;
  logic crc_feed_sop;
  logic crc_feed_eop;
  logic [DATA_W-1:0] crc_feed_data;
  logic [KEEP_W-1:0] crc_feed_keep;
  logic [LANE_W-1:0] crc_feed_first;
  logic [OFFSET_W-1:0] build_tp_offset;
  logic crc_out_valid;
  logic [31:0] crc_out;

  assign build_tp_offset = frame_start ? hdr_tp_offset : frame_tp_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc_feed_valid <= 1'b0;
    else
      crc_feed_valid <= build_en && build_beat >= BEATS_W'(build_tp_offset[LANE_W]) &&
        build_data_lanes != '0;
  end

  always_ff @(posedge clk) begin
    if (build_en) begin
      crc_feed_sop   <= build_beat == BEATS_W'(build_tp_offset[LANE_W]);
      crc_feed_eop   <= build_data_left > 0 && build_data_left <= (LEN_W + 2)'(BEAT_BYTES);
      crc_feed_data  <= build_data;
      crc_feed_keep  <= build_data_lanes;
      crc_feed_first <= build_tp_offset[LANE_W-1:0];
    end
  end

  gdr_crc32_512 u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (crc_feed_valid),
      .in_sop       (crc_feed_sop),
      .in_eop       (crc_feed_eop),
      .in_data      (crc_feed_data),
      .in_keep      (crc_feed_keep),
      .in_first_byte(crc_feed_first),
      .out_valid    (crc_out_valid),
      .out_crc      (crc_out)
  );

  // One CRC per frame, in frame order
  logic crc_valid;
  logic [31:0] crc_value;
  logic crc_take;
  logic crc_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] crc_count;
  logic crc_almost_full;

  gdr_fifo #(
      .WIDTH(32),
      .DEPTH(OUT_DEPTH)
  ) u_crc_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (crc_out_valid),
      .in_ready   (crc_ready),
      .in_data    (crc_out),
      .out_valid  (crc_valid),
      .out_ready  (crc_take),
      .out_data   (crc_value),
      .count      (crc_count),
      .almost_full(crc_almost_full)
  );

  // Beats wait in a queue deep enough that the CRC always arrives before the
  // trailer reaches the output, so a frame never pauses once it starts
  logic out_valid;
  out_beat_t out_beat;
  logic out_ready;
  logic out_pop;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_almost_full;

  assign out_room = out_ready;

  gdr_fifo #(
      .T    (out_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (build_en),
      .in_ready   (out_ready),
      .in_data    (out_in),
      .out_valid  (out_valid),
      .out_ready  (out_pop),
      .out_data   (out_beat),
      .count      (out_count),
      .almost_full(out_almost_full)
  );

  // Start a frame once its CRC is known, or once it leads the output by
  // enough beats while it is still being built
  logic [FRAME_ID_W-1:0] out_frame;
  logic out_in_frame;
  logic out_start_ok;
  logic out_show;
  logic out_shown;

  assign out_start_ok = crc_valid ||
      (building && build_frame == out_frame + 1'b1 && beat >= BEATS_W'(OUT_LEAD));
  assign out_show = out_valid && (out_in_frame || out_start_ok || out_shown) &&
      (!out_beat.tail || crc_valid);
  assign out_pop = out_show && tx_axis_tready;
  assign crc_take = out_pop && out_beat.last;

  // A shown beat stays valid until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_frame    <= '0;
      out_in_frame <= 1'b0;
      out_shown    <= 1'b0;
    end else begin
      out_shown <= out_show && !tx_axis_tready;
      if (out_pop) begin
        out_in_frame <= !out_beat.last;
        if (out_beat.last) out_frame <= out_frame + 1'b1;
      end
    end
  end

  // Trailer, least significant byte first
  always_comb begin
    tx_axis_tdata = out_beat.data;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      for (int k = 0; k < TRAILER_BYTES; k++) begin
        if (out_beat.tail && (LANE_W + 1)'(i) == out_beat.trailer_base + (LANE_W + 1)'(k)) begin
          tx_axis_tdata[BYTE*i+:BYTE] = crc_value[BYTE*k+:BYTE];
        end
      end
    end
  end

  assign tx_axis_tvalid = out_show;
  assign tx_axis_tkeep  = out_beat.keep;
  assign tx_axis_tlast  = out_show && out_beat.last;
  assign tx_axis_tuser  = 1'b0;

  // Frame bytes, two stages behind the last beat
  logic [BEATS_W-1:0] sent_beats;
  logic sent_valid_s1;
  logic [BEATS_W-1:0] sent_beats_s1;
  logic [KEEP_W-1:0] sent_keep_s1;
  logic out_end;

  assign out_end = out_pop && out_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_beats                 <= '0;
      sent_valid_s1              <= 1'b0;
      framer_regs_tx_frame_valid <= 1'b0;
    end else begin
      if (out_pop) sent_beats <= out_beat.last ? '0 : sent_beats + 1'b1;
      sent_valid_s1              <= out_end;
      framer_regs_tx_frame_valid <= sent_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_end) begin
      sent_beats_s1 <= sent_beats;
      sent_keep_s1  <= out_beat.keep;
    end
  end

  always_ff @(posedge clk) begin
    if (sent_valid_s1) begin
      framer_regs_tx_frame_bytes <= FRAME_BYTES_W'({sent_beats_s1, LANE_W'(0)}) +
          FRAME_BYTES_W'(gdr_keep_count(sent_keep_s1));
    end
  end

  // Status outputs of the queues that the flow control above makes redundant
  logic unused_status;
  assign unused_status = ^{job_count, job_almost_full, cell_almost_full, cell_ready, out_count,
                           out_almost_full, crc_count, crc_almost_full, crc_ready};

endmodule
