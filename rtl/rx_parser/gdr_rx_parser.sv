// Receive parser and checker

module gdr_rx_parser
  import gdr_pkg::*;
#(
    localparam int COUNT_W = $clog2(CELLS + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Receive stream
    input  logic                                  rx_axis_tvalid,
    output logic                                  rx_axis_tready,
    input  logic             [        DATA_W-1:0] rx_axis_tdata,
    input  logic             [        KEEP_W-1:0] rx_axis_tkeep,
    input  logic                                  rx_axis_tlast,
    input  logic                                  rx_axis_tuser,
    // Configuration
    input  logic             [              47:0] regs_parser_local_mac,
    input  logic             [              31:0] regs_parser_local_ipv4,
    input  logic             [             127:0] regs_parser_local_ipv6,
    input  logic             [              15:0] regs_parser_udp_port,
    input  logic                                  regs_parser_enable,
    // Receive buffer
    input  logic                                  rxbuf_parser_init_done,
    input  logic             [       COUNT_W-1:0] rxbuf_parser_free_count,
    input  logic                                  rxbuf_parser_alloc_valid,
    input  logic             [        CELL_W-1:0] rxbuf_parser_alloc_cell,
    output logic                                  parser_rxbuf_alloc_ready,
    output logic                                  parser_rxbuf_wr_valid,
    output logic             [        CELL_W-1:0] parser_rxbuf_wr_cell,
    output logic             [        DATA_W-1:0] parser_rxbuf_wr_data,
    output logic                                  parser_rxbuf_link_valid,
    output logic             [        CELL_W-1:0] parser_rxbuf_link_cell,
    output logic             [        CELL_W-1:0] parser_rxbuf_link_next,
    // Events and placement progress
    output logic                                  parser_mpt_event_valid,
    input  logic                                  parser_mpt_event_ready,
    output gdr_rx_event_t                         parser_mpt_event,
    output gdr_rx_progress_t                      parser_place_progress,
    // Counters
    output logic             [N_DROP_REASONS-1:0] parser_regs_drop,
    output logic                                  parser_regs_packet,
    output logic             [ FRAME_BYTES_W-1:0] parser_regs_rx_frame_bytes
);

  localparam int BYTE = 8;
  localparam int IDX_W = 11;
  localparam int FRAME_LEN_W = 17;
  localparam int OFFSET_W = 7;
  localparam int CELLS_W = 7;
  localparam int LANE_W = $clog2(BEAT_BYTES);
  localparam int WINDOW_BYTES = 2 * BEAT_BYTES;
  localparam int ETH_BYTES = 14;
  localparam int VLAN_BYTES = 4;
  localparam int IPV4_BYTES = 20;
  localparam int IPV6_BYTES = 40;
  localparam int UDP_BYTES = 8;
  localparam int EVENT_DEPTH = 8;
  localparam logic [31:0] CRC_RESIDUE = 32'h2144DF1C;

  // Every beat in the pipeline can still add one event after the input
  // stops, so the input stops while three or more events wait
  localparam int EVENT_ROOM = 3;

  // Delay from the input register to the write and event stage
  localparam int WRITE_STAGE = 4;

  typedef struct packed {
    logic [IDX_W-1:0]         idx;
    logic                     last;
    logic                     user;
    logic                     trigger;  // beat that completes the header window
    logic                     runt;     // last beat, frame shorter than its headers or IP length
    logic                     over;     // last beat, frame longer than its IP length
    logic                     hold;     // last beat of a short frame that stopped the input
    logic [FRAME_BYTES_W-1:0] len;      // last beat, frame bytes
  } beat_info_t;

  function automatic logic [15:0] field16(logic [DATA_W-1:0] data, int offset);
    return {data[BYTE*offset+:BYTE], data[BYTE*(offset+1)+:BYTE]};
  endfunction

  // Input register
  logic accept_in;
  logic [IDX_W-1:0] next_idx;
  logic valid_s0;
  logic [DATA_W-1:0] data_s0;
  logic [KEEP_W-1:0] keep_s0;
  logic last_s0;
  logic user_s0;
  logic [IDX_W-1:0] idx_s0;
  logic stall_s0;
  logic runt_hold;
  logic event_almost_full;
  logic rxbuf_init_done_q;
  logic regs_enable_q;

  // Register the buffer and ENABLE inputs, which would otherwise reach
  // rx_axis_tready through no flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxbuf_init_done_q <= 1'b0;
      regs_enable_q     <= 1'b0;
    end else begin
      rxbuf_init_done_q <= rxbuf_parser_init_done;
      regs_enable_q     <= regs_parser_enable;
    end
  end

  // Take a frame in progress to its last beat before ENABLE stops the input
  assign accept_in = rx_axis_tvalid && rx_axis_tready;
  assign rx_axis_tready = rxbuf_init_done_q && (regs_enable_q || (next_idx != '0)) &&
      !event_almost_full && !runt_hold && !stall_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      next_idx <= '0;
    end else begin
      valid_s0 <= accept_in;
      if (accept_in) begin
        if (rx_axis_tlast) next_idx <= '0;
        else if (next_idx != '1) next_idx <= next_idx + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_in) begin
      data_s0 <= rx_axis_tdata;
      keep_s0 <= rx_axis_tkeep;
      last_s0 <= rx_axis_tlast;
      user_s0 <= rx_axis_tuser;
      idx_s0  <= next_idx;
    end
  end

  // Decode beat 0: tag, IP version, offsets and expected frame length
  logic first_s0;
  logic vlan_first_s0;
  logic [15:0] ethertype_first_s0;
  logic ipv4_first_s0;
  logic ipv6_first_s0;
  logic [15:0] ip_len_first_s0;
  logic [OFFSET_W-1:0] l2_first_s0;
  logic [FRAME_LEN_W-1:0] exp_len_first_s0;
  logic [FRAME_LEN_W-1:0] exp_last_first_s0;
  logic [OFFSET_W-1:0] hdr_min_first_s0;
  logic [OFFSET_W-1:0] tp_offset_first_s0;

  assign first_s0 = idx_s0 == '0;
  assign vlan_first_s0 = field16(data_s0, 12) == ETHERTYPE_VLAN;
  assign ethertype_first_s0 = vlan_first_s0 ? field16(data_s0, 16) : field16(data_s0, 12);
  assign ipv4_first_s0 = ethertype_first_s0 == ETHERTYPE_IPV4;
  assign ipv6_first_s0 = ethertype_first_s0 == ETHERTYPE_IPV6;
  assign l2_first_s0 = vlan_first_s0 ? OFFSET_W'(ETH_BYTES + VLAN_BYTES) : OFFSET_W'(ETH_BYTES);

  // The IP length field sits in beat 0 for every header combination
  always_comb begin
    unique case ({
      ipv6_first_s0, vlan_first_s0
    })
      2'b00:   ip_len_first_s0 = field16(data_s0, ETH_BYTES + 2);
      2'b01:   ip_len_first_s0 = field16(data_s0, ETH_BYTES + VLAN_BYTES + 2);
      2'b10:   ip_len_first_s0 = field16(data_s0, ETH_BYTES + 4);
      default: ip_len_first_s0 = field16(data_s0, ETH_BYTES + VLAN_BYTES + 4);
    endcase
  end

  assign exp_len_first_s0 = FRAME_LEN_W'(l2_first_s0) + FRAME_LEN_W'(ip_len_first_s0) +
      (ipv6_first_s0 ? FRAME_LEN_W'(IPV6_BYTES) : '0);
  assign exp_last_first_s0 = exp_len_first_s0 - 1'b1;
  assign hdr_min_first_s0 = l2_first_s0 +
      (ipv4_first_s0 ? OFFSET_W'(IPV4_BYTES + UDP_BYTES + BTH_BYTES) :
       ipv6_first_s0 ? OFFSET_W'(IPV6_BYTES + UDP_BYTES + BTH_BYTES) : '0);
  assign tp_offset_first_s0 = l2_first_s0 + (ipv6_first_s0 ? OFFSET_W'(IPV6_BYTES + UDP_BYTES) :
      OFFSET_W'(IPV4_BYTES + UDP_BYTES));

  // Keep the decode and beat 0 for the rest of the frame
  logic frame_vlan;
  logic frame_ipv4;
  logic frame_ipv6;
  logic [FRAME_LEN_W-1:0] frame_exp_len;
  logic [FRAME_LEN_W-1:0] frame_exp_last;
  logic [OFFSET_W-1:0] frame_hdr_min;
  logic [OFFSET_W-1:0] frame_tp_offset;
  logic [DATA_W-1:0] frame_first_beat;

  always_ff @(posedge clk) begin
    if (valid_s0 && first_s0) begin
      frame_vlan       <= vlan_first_s0;
      frame_ipv4       <= ipv4_first_s0;
      frame_ipv6       <= ipv6_first_s0;
      frame_exp_len    <= exp_len_first_s0;
      frame_exp_last   <= exp_last_first_s0;
      frame_hdr_min    <= hdr_min_first_s0;
      frame_tp_offset  <= tp_offset_first_s0;
      frame_first_beat <= data_s0;
    end
  end

  logic vlan_s0;
  logic ipv4_s0;
  logic ipv6_s0;
  logic [FRAME_LEN_W-1:0] exp_len_s0;
  logic [OFFSET_W-1:0] hdr_min_s0;
  logic [OFFSET_W-1:0] tp_offset_s0;

  assign vlan_s0 = first_s0 ? vlan_first_s0 : frame_vlan;
  assign ipv4_s0 = first_s0 ? ipv4_first_s0 : frame_ipv4;
  assign ipv6_s0 = first_s0 ? ipv6_first_s0 : frame_ipv6;
  assign exp_len_s0 = first_s0 ? exp_len_first_s0 : frame_exp_len;
  assign hdr_min_s0 = first_s0 ? hdr_min_first_s0 : frame_hdr_min;
  assign tp_offset_s0 = first_s0 ? tp_offset_first_s0 : frame_tp_offset;

  // Frame length checks on the last beat
  logic [FRAME_LEN_W-1:0] frame_len_s0;
  logic runt_s0;
  logic over_s0;

  assign frame_len_s0 = {idx_s0, LANE_W'(0)} + FRAME_LEN_W'(gdr_keep_count(keep_s0));
  assign runt_s0 = frame_len_s0 < FRAME_LEN_W'(hdr_min_s0) ||
      ((ipv4_s0 || ipv6_s0) && frame_len_s0 < exp_len_s0);
  assign over_s0 = (ipv4_s0 || ipv6_s0) && frame_len_s0 > exp_len_s0;

  // A frame that ends early after beat 0 may owe cells, so the input stops
  // until they are linked. The test is made on the beat at the input and
  // registered with it, so rx_axis_tready reads a flop. Beat 0 can still be
  // in stage 0 while beat 1 arrives, so its expected end is taken from there.
  logic [FRAME_LEN_W-1:0] exp_last_in;
  logic short_after_first_in;
  logic stall_in;

  assign exp_last_in = (valid_s0 && first_s0) ? exp_last_first_s0 : frame_exp_last;
  assign short_after_first_in = next_idx < exp_last_in[FRAME_LEN_W-1:LANE_W] ||
      (next_idx == exp_last_in[FRAME_LEN_W-1:LANE_W] && !rx_axis_tkeep[exp_last_in[LANE_W-1:0]]);
  assign stall_in = accept_in && rx_axis_tlast && (next_idx != '0) && short_after_first_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_s0 <= 1'b0;
    else stall_s0 <= stall_in;
  end

  // CRC-32 over the transport header, payload and trailer
  logic crc_in_valid;
  logic crc_sop;
  logic crc_out_valid;
  logic [31:0] crc_out;

  assign crc_in_valid = valid_s0 && (idx_s0 != '0 || !tp_offset_s0[LANE_W] || last_s0);
  assign crc_sop = idx_s0 == IDX_W'(tp_offset_s0[LANE_W]) || (first_s0 && last_s0);

  gdr_crc32_512 u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (crc_in_valid),
      .in_sop       (crc_sop),
      .in_eop       (last_s0),
      .in_data      (data_s0),
      .in_keep      (keep_s0),
      .in_first_byte(idx_s0 == IDX_W'(tp_offset_s0[LANE_W]) ? tp_offset_s0[LANE_W-1:0] : '0),
      .out_valid    (crc_out_valid),
      .out_crc      (crc_out)
  );

  // Header checks on the first two beats
  logic trigger_s0;
  logic [WINDOW_BYTES-1:0][7:0] window_s0;
  logic hdr_valid_s3;
  logic [N_DROP_REASONS-1:0] hdr_flags_s3;
  gdr_rx_event_t hdr_event_s3;
  logic [CELLS_W-1:0] hdr_cells_s3;
  logic hdr_two_events_s3;

  // Bytes past the end of a short frame read as zero, so its checks do not
  // depend on what the MAC left in the unused lanes
  logic [DATA_W-1:0] kept_s0;

  always_comb begin
    for (int i = 0; i < KEEP_W; i++)
    kept_s0[BYTE*i+:BYTE] = keep_s0[i] ? data_s0[BYTE*i+:BYTE] : '0;
  end

  assign trigger_s0 = valid_s0 && (idx_s0 == IDX_W'(1) || (first_s0 && last_s0));
  assign window_s0  = first_s0 ? {DATA_W'(0), kept_s0} : {kept_s0, frame_first_beat};

  gdr_rx_hdr_check u_hdr_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (trigger_s0),
      .in_window      (window_s0),
      .in_vlan        (vlan_s0),
      .in_ipv4        (ipv4_s0),
      .in_ipv6        (ipv6_s0),
      .in_exp_len     (exp_len_s0),
      .regs_local_mac (regs_parser_local_mac),
      .regs_local_ipv4(regs_parser_local_ipv4),
      .regs_local_ipv6(regs_parser_local_ipv6),
      .regs_udp_port  (regs_parser_udp_port),
      .out_valid      (hdr_valid_s3),
      .out_flags      (hdr_flags_s3),
      .out_event      (hdr_event_s3),
      .out_cells      (hdr_cells_s3),
      .out_two_events (hdr_two_events_s3)
  );

  // Beat delay line up to the write stage
  beat_info_t info_s0;
  logic [WRITE_STAGE:1] line_valid;
  beat_info_t [WRITE_STAGE:1] line_info;
  logic [WRITE_STAGE:1][DATA_W-1:0] line_data;

  always_comb begin
    info_s0.idx     = idx_s0;
    info_s0.last    = last_s0;
    info_s0.user    = user_s0;
    info_s0.trigger = trigger_s0;
    info_s0.runt    = last_s0 && runt_s0;
    info_s0.over    = last_s0 && over_s0;
    info_s0.hold    = stall_s0;
    info_s0.len     = FRAME_BYTES_W'(frame_len_s0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_valid <= '0;
    else line_valid <= {line_valid[WRITE_STAGE-1:1], valid_s0};
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      line_info[1] <= info_s0;
      line_data[1] <= data_s0;
    end
    for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
      if (line_valid[stage-1]) begin
        line_info[stage] <= line_info[stage-1];
        line_data[stage] <= line_data[stage-1];
      end
    end
  end

  logic last_s3;
  logic runt_s3;
  logic over_s3;
  logic valid_s4;
  beat_info_t info_s4;
  logic [DATA_W-1:0] data_s4;

  assign last_s3  = line_info[WRITE_STAGE-1].last;
  assign runt_s3  = line_info[WRITE_STAGE-1].runt;
  assign over_s3  = line_info[WRITE_STAGE-1].over;
  assign valid_s4 = line_valid[WRITE_STAGE];
  assign info_s4  = line_info[WRITE_STAGE];
  assign data_s4  = line_data[WRITE_STAGE];

  // Verdict: headers, lengths known so far and room for every cell
  logic spare_valid;
  logic [CELL_W-1:0] spare_cell;
  logic next_valid;
  logic [CELL_W-1:0] next_cell;
  logic take_cell_s4;
  logic [N_DROP_REASONS-1:0] flags_s3;
  logic room_s3;

  always_comb begin
    flags_s3 = hdr_flags_s3;
    if (last_s3) begin
      flags_s3[DROP_RUNT]   = runt_s3;
      flags_s3[DROP_LENGTH] = hdr_flags_s3[DROP_LENGTH] || over_s3;
    end
    flags_s3[DROP_BUF_FULL] = !room_s3;
  end

  // The cell held behind the spare counts as free. A cell taken this cycle
  // is not yet out of the free count.
  assign room_s3 = spare_valid &&
      (COUNT_W + 1)'(rxbuf_parser_free_count) + (COUNT_W + 1)'(next_valid) >=
      (COUNT_W + 1)'(hdr_cells_s3) + (COUNT_W + 1)'(take_cell_s4);

  logic verdict_accept;
  logic [N_DROP_REASONS-1:0] verdict_flags;
  gdr_rx_event_t verdict_event;
  logic [CELLS_W-1:0] verdict_cells;
  logic verdict_two_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) verdict_accept <= 1'b0;
    else if (hdr_valid_s3) verdict_accept <= flags_s3 == '0;
  end

  always_ff @(posedge clk) begin
    if (hdr_valid_s3) begin
      verdict_flags      <= flags_s3;
      verdict_event      <= hdr_event_s3;
      verdict_cells      <= hdr_cells_s3;
      verdict_two_events <= hdr_two_events_s3 && !last_s3;
    end
  end

  // Write stage: cells, links and events
  logic trigger_s4;
  logic end_s4;
  logic pay_zero_s4;
  logic write_s4;
  logic single_s4;
  logic [CELLS_W-1:0] pad_left;
  logic pad_s4;
  logic alloc_take;
  logic spare_load;
  logic next_load;
  logic pad_start_s4;

  assign trigger_s4 = valid_s4 && info_s4.trigger;
  assign end_s4 = valid_s4 && info_s4.last;
  assign pay_zero_s4 = verdict_event.pay_len == '0;
  assign write_s4 = valid_s4 && verdict_accept && !pay_zero_s4 && info_s4.idx != '0 &&
      info_s4.idx <= IDX_W'(verdict_cells);
  assign single_s4 = trigger_s4 && verdict_accept && pay_zero_s4;
  assign pad_s4 = pad_left != '0;
  assign take_cell_s4 = write_s4 || single_s4 || pad_s4;
  assign pad_start_s4 = end_s4 && verdict_accept && info_s4.runt && !pay_zero_s4 &&
      info_s4.idx < IDX_W'(verdict_cells);

  assign parser_rxbuf_alloc_ready = take_cell_s4 || !next_valid;
  assign parser_rxbuf_wr_valid = write_s4;
  assign parser_rxbuf_wr_cell = spare_cell;
  assign parser_rxbuf_wr_data = data_s4;
  assign parser_rxbuf_link_valid = take_cell_s4 && next_valid;
  assign parser_rxbuf_link_cell = spare_cell;
  assign parser_rxbuf_link_next = next_cell;

  // Hold two allocated cells ahead, the spare that is written next and the
  // cell it links to. Each link then comes from a flop, and the offered cell
  // reaches no output.
  assign alloc_take = rxbuf_parser_alloc_valid && parser_rxbuf_alloc_ready;
  assign spare_load = take_cell_s4 || !spare_valid;
  assign next_load = spare_load ? next_valid : !next_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid <= 1'b0;
      spare_cell  <= '0;
    end else if (spare_load) begin
      spare_valid <= next_valid || alloc_take;
      spare_cell  <= next_valid ? next_cell : rxbuf_parser_alloc_cell;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      next_cell  <= '0;
    end else if (next_load) begin
      next_valid <= alloc_take;
      next_cell  <= rxbuf_parser_alloc_cell;
    end
  end

  // Link the cells a short frame still owes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pad_left <= '0;
    else if (pad_start_s4) pad_left <= verdict_cells - CELLS_W'(info_s4.idx);
    else if (pad_s4) pad_left <= pad_left - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) runt_hold <= 1'b0;
    else if (stall_s0) runt_hold <= 1'b1;
    else if (end_s4 && info_s4.hold && !pad_start_s4) runt_hold <= 1'b0;
    else if (pad_s4 && pad_left == CELLS_W'(1)) runt_hold <= 1'b0;
  end

  // Placement progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_place_progress.head_cell <= '0;
      parser_place_progress.beats     <= '0;
      parser_place_progress.done      <= 1'b1;
    end else if (take_cell_s4) begin
      if (trigger_s4) begin
        parser_place_progress.head_cell <= spare_cell;
        parser_place_progress.beats     <= BEAT_IDX_W'(1);
        parser_place_progress.done      <= verdict_cells == CELLS_W'(1);
      end else begin
        parser_place_progress.beats <= parser_place_progress.beats + 1'b1;
        parser_place_progress.done  <= parser_place_progress.beats + 1'b1 ==
            BEAT_IDX_W'(verdict_cells);
      end
    end
  end

  logic [CELL_W-1:0] frame_head_cell;

  always_ff @(posedge clk) begin
    if (trigger_s4 && verdict_accept) frame_head_cell <= spare_cell;
  end

  // Events
  logic crc_good_s4;
  logic head_push_s4;
  logic end_push_s4;
  logic event_push;
  gdr_rx_event_t event_s4;
  logic event_ready;
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_count;

  assign crc_good_s4  = crc_out_valid && crc_out == CRC_RESIDUE;
  assign head_push_s4 = trigger_s4 && verdict_accept && verdict_two_events;
  assign end_push_s4  = end_s4 && verdict_accept;
  assign event_push   = head_push_s4 || end_push_s4;

  always_comb begin
    event_s4 = verdict_event;
    event_s4.head_cell = trigger_s4 ? spare_cell : frame_head_cell;
    if (head_push_s4) event_s4.kind = RXE_HEAD;
    else event_s4.kind = verdict_two_events ? RXE_TAIL : RXE_FULL;
    event_s4.crc_ok = end_push_s4 && crc_good_s4 && !info_s4.runt && !info_s4.over;
    event_s4.mac_ok = end_push_s4 && !info_s4.user;
  end

  gdr_fifo #(
      .T          (gdr_rx_event_t),
      .DEPTH      (EVENT_DEPTH),
      .ALMOST_FULL(EVENT_ROOM)
  ) u_event_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (event_push),
      .in_ready   (event_ready),
      .in_data    (event_s4),
      .out_valid  (parser_mpt_event_valid),
      .out_ready  (parser_mpt_event_ready),
      .out_data   (parser_mpt_event),
      .count      (event_count),
      .almost_full(event_almost_full)
  );

  // The input stops early enough that the queue always has room
  logic unused_event;
  assign unused_event = event_ready ^ (^event_count);

  // Count every frame once, in the first reason that holds
  logic [N_DROP_REASONS-1:0] end_flags_s4;
  logic [N_DROP_REASONS-1:0] end_reason_s4;

  always_comb begin
    end_flags_s4 = verdict_flags;
    end_flags_s4[DROP_MAC_ERR] = info_s4.user;
    end_flags_s4[DROP_RUNT] = verdict_flags[DROP_RUNT] || info_s4.runt;
    end_flags_s4[DROP_LENGTH] = verdict_flags[DROP_LENGTH] || info_s4.over;
    end_flags_s4[DROP_CRC] = !crc_good_s4;
  end

  assign end_reason_s4 = end_flags_s4 & (~end_flags_s4 + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_regs_drop   <= '0;
      parser_regs_packet <= 1'b0;
    end else begin
      parser_regs_drop   <= end_s4 ? end_reason_s4 : '0;
      parser_regs_packet <= end_s4 && end_flags_s4 == '0;
    end
  end

  // Only frames with no drop reason are counted, and they fit the counter width
  always_ff @(posedge clk) begin
    if (end_s4) parser_regs_rx_frame_bytes <= info_s4.len;
  end

endmodule
