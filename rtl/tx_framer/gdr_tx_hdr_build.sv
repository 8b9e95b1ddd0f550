// Transmit header builder

module gdr_tx_hdr_build
  import gdr_pkg::*;
#(
    localparam int HDR_BYTES = 2 * BEAT_BYTES,
    localparam int OFFSET_W  = 7
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Descriptor, registered by the caller
    input  logic                              in_valid,
    input  gdr_tx_desc_t                      in_desc,
    input  logic                              in_advance,
    // Local addresses
    input  logic         [         47:0]      regs_local_mac,
    input  logic         [         31:0]      regs_local_ipv4,
    input  logic         [        127:0]      regs_local_ipv6,
    input  logic         [         15:0]      regs_udp_port,
    // Headers, one cycle after the descriptor
    output logic                              out_valid,
    output logic         [   PLEN_W-1:0]      out_pay_len,
    output logic         [HDR_BYTES-1:0][7:0] out_header,
    output logic         [ OFFSET_W-1:0]      out_hdr_len,
    output logic         [ OFFSET_W-1:0]      out_tp_offset
);

  localparam int BYTE = 8;
  localparam int WORD = 16;
  localparam int ETH_BYTES = 14;
  localparam int VLAN_BYTES = 4;
  localparam int IPV4_BYTES = 20;
  localparam int IPV6_BYTES = 40;
  localparam int UDP_BYTES = 8;
  localparam int TP_BYTES = BTH_BYTES + EXT_MAX_BYTES;
  localparam int TP_WORDS = TP_BYTES / 2;
  localparam int IPV4_WORDS = IPV4_BYTES / 2;
  localparam int SUM_W = WORD + $clog2(TP_WORDS);
  localparam int IPV4_SUM_W = WORD + $clog2(IPV4_WORDS);
  localparam int V4_BYTES = ETH_BYTES + IPV4_BYTES + UDP_BYTES + TP_BYTES;
  localparam int V6_BYTES = ETH_BYTES + IPV6_BYTES + UDP_BYTES + TP_BYTES;
  localparam int TAG_OFFSET = 12;
  localparam int TRAILER_BYTES = 4;
  localparam logic [15:0] IPV4_FLAGS_DF = 16'h4000;
  localparam logic [7:0] IPV4_VERSION_IHL = 8'h45;

  // Ones' complement of the folded sum
  function automatic logic [WORD-1:0] fold_invert(logic [SUM_W-1:0] sum);
    logic [  WORD:0] once;
    logic [WORD-1:0] twice;
    once  = (WORD + 1)'(sum[WORD-1:0]) + (WORD + 1)'(sum[SUM_W-1:WORD]);
    twice = once[WORD-1:0] + WORD'(once[WORD]);
    return ~twice;
  endfunction

  // The framer's caller routes the class, local QPN and cells itself
  logic unused_desc;
  assign unused_desc = ^{in_desc.tx_class, in_desc.qpn, in_desc.head_cell};

  // Stage 1: headers with zero checksums, and their sums
  logic [5:0] ext_bytes;
  logic [15:0] udp_len;
  gdr_ipv4_hdr_t ipv4;
  gdr_ipv6_hdr_t ipv6;
  gdr_udp_hdr_t udp;
  gdr_bth_t bth;
  logic [EXT_W-1:0] ext;
  logic [TP_WORDS-1:0][WORD-1:0] tp_words;
  logic [IPV4_WORDS-1:0][WORD-1:0] ipv4_words;
  logic [SUM_W-1:0] tp_sum;
  logic [IPV4_SUM_W-1:0] ipv4_sum;

  assign ext_bytes = gdr_ext_bytes(in_desc.opcode);
  assign udp_len = 16'(UDP_BYTES + BTH_BYTES + TRAILER_BYTES) + 16'(ext_bytes) +
      16'(in_desc.pay_len);

  always_comb begin
    ipv4                                                        = '0;
    ipv4.version                                                = IPV4_VERSION_IHL[7:4];
    ipv4.ihl                                                    = IPV4_VERSION_IHL[3:0];
    ipv4.dscp                                                   = in_desc.peer.dscp[5:0];
    ipv4.ecn                                                    = ECN_ECT0;
    ipv4.total_len                                              = udp_len + 16'(IPV4_BYTES);
    {ipv4.flag_rsvd, ipv4.flag_df, ipv4.flag_mf, ipv4.frag_off} = IPV4_FLAGS_DF;
    ipv4.ttl                                                    = in_desc.peer.hop_limit;
    ipv4.proto                                                  = IP_PROTO_UDP;
    ipv4.src_ip                                                 = regs_local_ipv4;
    ipv4.dst_ip                                                 = in_desc.peer.dst_ip[31:0];

    ipv6                                                        = '0;
    ipv6.version                                                = 4'd6;
    ipv6.dscp                                                   = in_desc.peer.dscp[5:0];
    ipv6.ecn                                                    = ECN_ECT0;
    ipv6.payload_len                                            = udp_len;
    ipv6.next_hdr                                               = IP_PROTO_UDP;
    ipv6.hop_limit                                              = in_desc.peer.hop_limit;
    ipv6.src_ip                                                 = regs_local_ipv6;
    ipv6.dst_ip                                                 = in_desc.peer.dst_ip;

    udp                                                         = '0;
    udp.src_port                                                = in_desc.peer.udp_src_port;
    udp.dst_port                                                = regs_udp_port;
    udp.len                                                     = udp_len;

    bth                                                         = '0;
    bth.opcode                                                  = in_desc.opcode;
    bth.ack_req                                                 = in_desc.ack_req;
    bth.solicited                                               = in_desc.solicited;
    bth.version                                                 = TRANSPORT_VERSION;
    bth.dst_qpn                                                 = in_desc.peer.dst_qpn;
    bth.psn                                                     = in_desc.psn;
    bth.oldest_psn                                              = in_desc.oldest_psn;
  end

  // Only the opcode's extension goes on the wire
  always_comb begin
    for (int k = 0; k < EXT_MAX_BYTES; k++) begin
      ext[BYTE*(EXT_MAX_BYTES-1-k)+:BYTE] =
          (k < int'(ext_bytes)) ? in_desc.ext.raw[BYTE*(EXT_MAX_BYTES-1-k)+:BYTE] : '0;
    end
  end

  always_comb begin
    tp_words = {bth, ext};
    for (int j = 0; j < IPV4_WORDS; j++) begin
      ipv4_words[j] = ipv4[WORD*(IPV4_WORDS-1-j)+:WORD];
    end
  end

  gdr_word_sum #(
      .WORDS(TP_WORDS)
  ) u_tp_sum (
      .words(tp_words),
      .sum  (tp_sum)
  );

  gdr_word_sum #(
      .WORDS(IPV4_WORDS)
  ) u_ipv4_sum (
      .words(ipv4_words),
      .sum  (ipv4_sum)
  );

  logic valid_s1;
  logic [47:0] dst_mac_s1;
  logic is_ipv6_s1;
  logic vlan_en_s1;
  logic [15:0] vlan_tci_s1;
  logic [PLEN_W-1:0] pay_len_s1;
  gdr_ipv4_hdr_t ipv4_s1;
  gdr_ipv6_hdr_t ipv6_s1;
  gdr_udp_hdr_t udp_s1;
  gdr_bth_t bth_s1;
  logic [EXT_W-1:0] ext_s1;
  logic [5:0] ext_bytes_s1;
  logic [SUM_W-1:0] ipv4_sum_s1;
  logic [SUM_W-1:0] tp_sum_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else if (in_advance) valid_s1 <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_advance && in_valid) begin
      dst_mac_s1   <= in_desc.peer.dst_mac;
      is_ipv6_s1   <= in_desc.peer.ipv6;
      vlan_en_s1   <= in_desc.peer.vlan_en;
      vlan_tci_s1  <= in_desc.peer.vlan_tci;
      pay_len_s1   <= in_desc.pay_len;
      ipv4_s1      <= ipv4;
      ipv6_s1      <= ipv6;
      udp_s1       <= udp;
      bth_s1       <= bth;
      ext_s1       <= ext;
      ext_bytes_s1 <= ext_bytes;
      ipv4_sum_s1  <= SUM_W'(ipv4_sum);
      tp_sum_s1    <= tp_sum;
    end
  end

  // Stage 2: insert the checksums and lay the bytes out in wire order
  gdr_ipv4_hdr_t ipv4_final;
  gdr_bth_t bth_final;
  logic [V4_BYTES*BYTE-1:0] v4_bits;
  logic [V6_BYTES*BYTE-1:0] v6_bits;
  logic [HDR_BYTES-1:0][7:0] untagged;
  logic [OFFSET_W-1:0] l2_len;

  always_comb begin
    ipv4_final         = ipv4_s1;
    ipv4_final.csum    = fold_invert(ipv4_sum_s1);
    bth_final          = bth_s1;
    bth_final.hdr_csum = fold_invert(tp_sum_s1);
  end

  assign v4_bits = {
    dst_mac_s1, regs_local_mac, ETHERTYPE_IPV4, ipv4_final, udp_s1, bth_final, ext_s1
  };
  assign v6_bits = {dst_mac_s1, regs_local_mac, ETHERTYPE_IPV6, ipv6_s1, udp_s1, bth_final, ext_s1};

  always_comb begin
    untagged = '0;
    for (int k = 0; k < V6_BYTES; k++) begin
      if (is_ipv6_s1) untagged[k] = v6_bits[BYTE*(V6_BYTES-1-k)+:BYTE];
      else if (k < V4_BYTES) untagged[k] = v4_bits[BYTE*(V4_BYTES-1-k)+:BYTE];
    end
  end

  // Insert the tag after the source MAC
  always_comb begin
    for (int k = 0; k < HDR_BYTES; k++) begin
      if (k < TAG_OFFSET || !vlan_en_s1) out_header[k] = untagged[k];
      else if (k == TAG_OFFSET) out_header[k] = ETHERTYPE_VLAN[15:8];
      else if (k == TAG_OFFSET + 1) out_header[k] = ETHERTYPE_VLAN[7:0];
      else if (k == TAG_OFFSET + 2) out_header[k] = vlan_tci_s1[15:8];
      else if (k == TAG_OFFSET + 3) out_header[k] = vlan_tci_s1[7:0];
      else out_header[k] = untagged[k-VLAN_BYTES];
    end
  end

  assign l2_len = vlan_en_s1 ? OFFSET_W'(ETH_BYTES + VLAN_BYTES) : OFFSET_W'(ETH_BYTES);
  assign out_tp_offset = l2_len + (is_ipv6_s1 ? OFFSET_W'(IPV6_BYTES + UDP_BYTES) :
      OFFSET_W'(IPV4_BYTES + UDP_BYTES));
  assign out_hdr_len = out_tp_offset + OFFSET_W'(BTH_BYTES) + OFFSET_W'(ext_bytes_s1);
  assign out_valid = valid_s1;
  assign out_pay_len = pay_len_s1;

endmodule
