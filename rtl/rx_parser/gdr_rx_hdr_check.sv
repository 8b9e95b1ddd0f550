// Receive header checker

module gdr_rx_hdr_check
  import gdr_pkg::*;
#(
    localparam int WINDOW_BYTES = 2 * BEAT_BYTES,
    localparam int FRAME_LEN_W = 17,
    localparam int OFFSET_W = 7,
    localparam int CELLS_W = 7
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Header window, bytes 0 to 127 of the frame
    input  logic                                    in_valid,
    input  logic          [  WINDOW_BYTES-1:0][7:0] in_window,
    input  logic                                    in_vlan,
    input  logic                                    in_ipv4,
    input  logic                                    in_ipv6,
    input  logic          [   FRAME_LEN_W-1:0]      in_exp_len,
    // Local addresses
    input  logic          [              47:0]      regs_local_mac,
    input  logic          [              31:0]      regs_local_ipv4,
    input  logic          [             127:0]      regs_local_ipv6,
    input  logic          [              15:0]      regs_udp_port,
    // Verdict, three cycles after the window
    output logic                                    out_valid,
    output logic          [N_DROP_REASONS-1:0]      out_flags,
    output gdr_rx_event_t                           out_event,
    output logic          [       CELLS_W-1:0]      out_cells,
    output logic                                    out_two_events
);

  localparam int BYTE = 8;
  localparam int WORD = 16;
  localparam int IPV4_BYTES = 20;
  localparam int IPV6_BYTES = 40;
  localparam int UDP_BYTES = 8;
  localparam int TP_BYTES = BTH_BYTES + EXT_MAX_BYTES;
  localparam int TP_WORDS = TP_BYTES / 2;
  localparam int BTH_WORDS = BTH_BYTES / 2;
  localparam int IPV4_WORDS = IPV4_BYTES / 2;
  localparam int L3_OFFSET = 14;
  localparam int VLAN_BYTES = 4;
  localparam int UDP_OFFSET_V4 = L3_OFFSET + IPV4_BYTES;
  localparam int UDP_OFFSET_V6 = L3_OFFSET + IPV6_BYTES;
  localparam int TP_OFFSET_V4 = UDP_OFFSET_V4 + UDP_BYTES;
  localparam int TP_OFFSET_V6 = UDP_OFFSET_V6 + UDP_BYTES;
  localparam int NORM_BYTES = TP_OFFSET_V6 + TP_BYTES;
  localparam int LEN_W = 16;
  localparam int IPV4_SUM_W = WORD + $clog2(IPV4_WORDS);
  localparam int TP_SUM_W = WORD + $clog2(TP_WORDS);
  localparam int FIXED_BYTES = UDP_BYTES + BTH_BYTES + 4;
  localparam int MAX_PAYLOAD = 4096;
  localparam int HEAD_MIN_LEN = 3 * BEAT_BYTES;
  localparam logic [16:0] SUM_GOOD = 17'h0FFFF;

  // The payload's cells, ceil((offset in the first cell + payload) / 64),
  // are (UDP length + transport offset - CELL_BIAS) / 64 for every extension
  localparam int CELL_BIAS = FIXED_BYTES + 1 - BTH_BYTES;

  // Stage 1: window and the decode of beat 0
  logic valid_s1;
  logic [WINDOW_BYTES-1:0][7:0] window_s1;
  logic vlan_s1;
  logic ipv4_s1;
  logic ipv6_s1;
  logic [FRAME_LEN_W-1:0] exp_len_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      window_s1  <= in_window;
      vlan_s1    <= in_vlan;
      ipv4_s1    <= in_ipv4;
      ipv6_s1    <= in_ipv6;
      exp_len_s1 <= in_exp_len;
    end
  end

  // Remove the tag so that every later field sits at one offset
  logic [NORM_BYTES-1:0][7:0] norm_s1;
  logic [47:0] dst_mac_s1;
  logic [IPV4_BYTES*BYTE-1:0] ipv4_bits_s1;
  logic [IPV6_BYTES*BYTE-1:0] ipv6_bits_s1;
  logic [UDP_BYTES*BYTE-1:0] udp_bits_s1;
  logic [TP_BYTES*BYTE-1:0] tp_bits_s1;
  logic [OFFSET_W-1:0] tp_offset_s1;

  always_comb begin
    for (int i = 0; i < NORM_BYTES; i++) begin
      norm_s1[i] = vlan_s1 ? window_s1[i+VLAN_BYTES] : window_s1[i];
    end
  end

  // Gather each header with its first byte most significant
  always_comb begin
    for (int k = 0; k < 6; k++) dst_mac_s1[BYTE*(5-k)+:BYTE] = window_s1[k];
    for (int k = 0; k < IPV4_BYTES; k++) begin
      ipv4_bits_s1[BYTE*(IPV4_BYTES-1-k)+:BYTE] = norm_s1[L3_OFFSET+k];
    end
    for (int k = 0; k < IPV6_BYTES; k++) begin
      ipv6_bits_s1[BYTE*(IPV6_BYTES-1-k)+:BYTE] = norm_s1[L3_OFFSET+k];
    end
    for (int k = 0; k < UDP_BYTES; k++) begin
      udp_bits_s1[BYTE*(UDP_BYTES-1-k)+:BYTE] =
          ipv6_s1 ? norm_s1[UDP_OFFSET_V6+k] : norm_s1[UDP_OFFSET_V4+k];
    end
    for (int k = 0; k < TP_BYTES; k++) begin
      tp_bits_s1[BYTE*(TP_BYTES-1-k)+:BYTE] =
          ipv6_s1 ? norm_s1[TP_OFFSET_V6+k] : norm_s1[TP_OFFSET_V4+k];
    end
  end

  assign tp_offset_s1 = OFFSET_W'(ipv6_s1 ? TP_OFFSET_V6 : TP_OFFSET_V4) +
      (vlan_s1 ? OFFSET_W'(VLAN_BYTES) : '0);

  // Stage 2: field checks and checksum sums
  logic valid_s2;
  logic [47:0] dst_mac_s2;
  gdr_ipv4_hdr_t ipv4_s2;
  gdr_ipv6_hdr_t ipv6_s2;
  gdr_udp_hdr_t udp_s2;
  logic [TP_BYTES*BYTE-1:0] tp_bits_s2;
  logic [OFFSET_W-1:0] tp_offset_s2;
  logic ipv4_is_s2;
  logic ipv6_is_s2;
  logic [FRAME_LEN_W-1:0] exp_len_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      dst_mac_s2   <= dst_mac_s1;
      ipv4_s2      <= gdr_ipv4_hdr_t'(ipv4_bits_s1);
      ipv6_s2      <= gdr_ipv6_hdr_t'(ipv6_bits_s1);
      udp_s2       <= gdr_udp_hdr_t'(udp_bits_s1);
      tp_bits_s2   <= tp_bits_s1;
      tp_offset_s2 <= tp_offset_s1;
      ipv4_is_s2   <= ipv4_s1;
      ipv6_is_s2   <= ipv6_s1;
      exp_len_s2   <= exp_len_s1;
    end
  end

  gdr_bth_t bth_s2;
  logic [EXT_W-1:0] ext_raw_s2;
  logic [5:0] ext_bytes_s2;
  logic [LEN_W-1:0] ip_payload_len_s2;
  logic [LEN_W:0] pay_len_s2;
  logic pay_len_zero_s2;
  logic [LEN_W:0] cells_raw_s2;
  logic [N_DROP_REASONS-1:0] flags_s2;
  logic [TP_WORDS-1:0] tp_word_used_s2;
  logic [TP_WORDS-1:0][WORD-1:0] tp_words_s2;
  logic [IPV4_WORDS-1:0][WORD-1:0] ipv4_words_s2;
  logic [TP_SUM_W-1:0] tp_sum_s2;
  logic [IPV4_SUM_W-1:0] ipv4_sum_s2;
  logic [EXT_W-1:0] ext_s2;

  assign bth_s2 = gdr_bth_t'(tp_bits_s2[TP_BYTES*BYTE-1-:BTH_BYTES*BYTE]);
  assign ext_raw_s2 = tp_bits_s2[EXT_W-1:0];
  assign ext_bytes_s2 = gdr_ext_bytes(bth_s2.opcode);
  assign ip_payload_len_s2 = ipv6_is_s2 ? ipv6_s2.payload_len :
      ipv4_s2.total_len - LEN_W'(IPV4_BYTES);

  // Payload length and cells from the UDP length
  assign pay_len_s2 = {1'b0, udp_s2.len} - (LEN_W + 1)'(FIXED_BYTES) - (LEN_W + 1)'(ext_bytes_s2);
  assign pay_len_zero_s2 = pay_len_s2 == '0;
  assign cells_raw_s2 = ({1'b0, udp_s2.len} + (LEN_W + 1)'(tp_offset_s2) -
      (LEN_W + 1)'(CELL_BIAS)) >> $clog2(
      BEAT_BYTES
  );

  // Drop conditions known from the headers
  always_comb begin
    flags_s2 = '0;
    flags_s2[DROP_ETHERTYPE] = !ipv4_is_s2 && !ipv6_is_s2;
    flags_s2[DROP_DST_MAC] = dst_mac_s2 != regs_local_mac;
    flags_s2[DROP_DST_IP] = ipv4_is_s2 ? ipv4_s2.dst_ip != regs_local_ipv4 :
        ipv6_is_s2 && ipv6_s2.dst_ip != regs_local_ipv6;
    flags_s2[DROP_IPV4_HDR] = ipv4_is_s2 && (ipv4_s2.version != 4'd4 || ipv4_s2.ihl != 4'd5 ||
        ipv4_s2.proto != IP_PROTO_UDP);
    flags_s2[DROP_IPV4_FRAG] = ipv4_is_s2 && (ipv4_s2.flag_mf || ipv4_s2.frag_off != '0);
    flags_s2[DROP_IPV6_NEXT] = ipv6_is_s2 && (ipv6_s2.version != 4'd6 ||
        ipv6_s2.next_hdr != IP_PROTO_UDP);
    flags_s2[DROP_UDP_PORT] = udp_s2.dst_port != regs_udp_port;
    flags_s2[DROP_LENGTH] = udp_s2.len != ip_payload_len_s2 || pay_len_s2[LEN_W] ||
        pay_len_s2 > (LEN_W + 1)'(MAX_PAYLOAD) ||
        (!gdr_op_has_payload(bth_s2.opcode) && !pay_len_zero_s2);
    flags_s2[DROP_VERSION] = bth_s2.version != TRANSPORT_VERSION;
    flags_s2[DROP_OPCODE] = !gdr_op_valid(bth_s2.opcode);
    flags_s2[DROP_QPN_RANGE] = bth_s2.dst_qpn[HDR_QPN_W-1:QPN_W] != '0;
  end

  // Sum the header words that the opcode puts on the wire
  always_comb begin
    for (int j = 0; j < TP_WORDS; j++) begin
      tp_word_used_s2[j] = j < BTH_WORDS + int'(ext_bytes_s2[5:1]);
    end
  end

  always_comb begin
    tp_words_s2   = '0;
    ipv4_words_s2 = '0;
    for (int j = 0; j < TP_WORDS; j++) begin
      if (tp_word_used_s2[j]) tp_words_s2[j] = tp_bits_s2[WORD*(TP_WORDS-1-j)+:WORD];
    end
    for (int j = 0; j < IPV4_WORDS; j++) begin
      ipv4_words_s2[j] = ipv4_s2[WORD*(IPV4_WORDS-1-j)+:WORD];
    end
  end

  gdr_word_sum #(
      .WORDS(TP_WORDS)
  ) u_tp_sum (
      .words(tp_words_s2),
      .sum  (tp_sum_s2)
  );

  gdr_word_sum #(
      .WORDS(IPV4_WORDS)
  ) u_ipv4_sum (
      .words(ipv4_words_s2),
      .sum  (ipv4_sum_s2)
  );

  // Clear the bytes past the extension
  always_comb begin
    for (int k = 0; k < EXT_MAX_BYTES; k++) begin
      ext_s2[BYTE*(EXT_MAX_BYTES-1-k)+:BYTE] =
          (k < int'(ext_bytes_s2)) ? ext_raw_s2[BYTE*(EXT_MAX_BYTES-1-k)+:BYTE] : '0;
    end
  end

  // Fields the receiver ignores
  logic unused_fields_s2;
  assign unused_fields_s2 = ^{ipv6_s2.src_ip, ipv6_s2.flow_label, ipv6_s2.dscp, ipv6_s2.hop_limit,
      udp_s2.src_port, udp_s2.csum, bth_s2.flags_rsvd, bth_s2.qpn_rsvd, bth_s2.psn_rsvd,
      bth_s2.oldest_rsvd, bth_s2.hdr_csum, cells_raw_s2[LEN_W:CELLS_W]};

  // Stage 3: fold the sums and hand out the verdict
  logic valid_s3;
  logic [N_DROP_REASONS-1:0] flags_s3;
  logic check_ipv4_sum_s3;
  logic [IPV4_SUM_W-1:0] ipv4_sum_s3;
  logic [TP_SUM_W-1:0] tp_sum_s3;
  gdr_rx_event_t event_s3;
  logic [CELLS_W-1:0] cells_s3;
  logic two_events_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      flags_s3            <= flags_s2;
      check_ipv4_sum_s3   <= ipv4_is_s2;
      ipv4_sum_s3         <= ipv4_sum_s2;
      tp_sum_s3           <= tp_sum_s2;
      cells_s3            <= pay_len_zero_s2 ? CELLS_W'(1) : CELLS_W'(cells_raw_s2);
      two_events_s3       <= exp_len_s2 > FRAME_LEN_W'(HEAD_MIN_LEN);
      event_s3.kind       <= RXE_FULL;
      event_s3.head_cell  <= '0;
      event_s3.pay_offset <= 6'(tp_offset_s2 + OFFSET_W'(BTH_BYTES) + OFFSET_W'(ext_bytes_s2));
      event_s3.pay_len    <= PLEN_W'(pay_len_s2);
      event_s3.opcode     <= bth_s2.opcode;
      event_s3.ack_req    <= bth_s2.ack_req;
      event_s3.solicited  <= bth_s2.solicited;
      event_s3.ecn_ce     <= ipv6_is_s2 ? ipv6_s2.ecn == ECN_CE : ipv4_s2.ecn == ECN_CE;
      event_s3.qpn        <= bth_s2.dst_qpn[QPN_W-1:0];
      event_s3.psn        <= bth_s2.psn;
      event_s3.oldest_psn <= bth_s2.oldest_psn;
      event_s3.ext        <= gdr_ext_u'(ext_s2);
      event_s3.crc_ok     <= 1'b0;
      event_s3.mac_ok     <= 1'b0;
    end
  end

  // A sum of words with its own complement folds to all ones
  logic ipv4_sum_bad_s3;
  logic tp_sum_bad_s3;

  assign ipv4_sum_bad_s3 = check_ipv4_sum_s3 &&
      (17'(ipv4_sum_s3[WORD-1:0]) + 17'(ipv4_sum_s3[IPV4_SUM_W-1:WORD]) != SUM_GOOD);
  assign tp_sum_bad_s3 = 17'(tp_sum_s3[WORD-1:0]) + 17'(tp_sum_s3[TP_SUM_W-1:WORD]) != SUM_GOOD;

  always_comb begin
    out_flags = flags_s3;
    out_flags[DROP_IPV4_CSUM] = ipv4_sum_bad_s3;
    out_flags[DROP_HDR_CSUM] = tp_sum_bad_s3;
  end

  assign out_valid = valid_s3;
  assign out_event = event_s3;
  assign out_cells = cells_s3;
  assign out_two_events = two_events_s3;

endmodule
