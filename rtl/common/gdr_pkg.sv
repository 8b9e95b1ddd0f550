// Geldrop-RDMA shared definitions

package gdr_pkg;

  // Each unit uses a subset of the shared constants, so unused ones are
  // expected in any one top.
  /* verilator lint_off UNUSEDPARAM */

  // Sizes
  localparam int unsigned DATA_W = 512;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned QPN_W = 16;
  localparam int unsigned HDR_QPN_W = 24;
  localparam int unsigned PSN_W = 24;
  localparam int unsigned WINDOW = 256;
  localparam int unsigned WINDOW_W = 8;
  localparam int unsigned SLOTS = 1024;
  localparam int unsigned SLOT_W = 10;
  localparam int unsigned SETS = 256;
  localparam int unsigned SET_W = 8;
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned CELLS = 1024;
  localparam int unsigned CELL_W = 10;
  localparam int unsigned PLEN_W = 13;  // payload bytes, 0 to 4,096
  localparam int unsigned MLEN_W = 32;  // message bytes
  localparam int unsigned KEY_W = 32;
  localparam int unsigned PD_W = 16;
  localparam int unsigned CQN_W = 8;
  localparam int unsigned VEC_W = 8;
  localparam int unsigned MR_W = 10;
  localparam int unsigned BMP_W = 8;  // bitmap handle, 256 bitmaps per pool
  localparam int unsigned WQE_IDX_W = 16;
  localparam int unsigned TICK_W = 32;
  localparam int unsigned TMR_W = 12;  // timer entry handle, 4,096 entries
  localparam int unsigned RTAG_W = 32;  // requester tag of READ and atomics
  localparam int unsigned ORT_W = 6;  // outstanding request table, 64 entries
  localparam int unsigned ORDER_SEQ_W = 12;  // transmit job number
  localparam int unsigned HOLD_DEPTH = 128;  // places held in the transmit job order
  localparam int unsigned DMA_ID_W = 4;
  localparam int unsigned DMA_LEN_W = 13;  // bytes per client request, 1 to 4,096
  localparam int unsigned BEAT_IDX_W = 7;  // beats of one frame, up to 72
  localparam int unsigned LINE_BYTES = 512;
  localparam int unsigned FRAME_BYTES_W = 13;  // bytes of an accepted frame, up to 4,202
  localparam int unsigned KEEP_COUNT_W = $clog2(KEEP_W) + 1;

  // Place of a READ or atomic range in its QP's transmit job order
  typedef struct packed {
    logic                   valid;  // the range was asked for by a lookup that holds a place
    logic [ORDER_SEQ_W-1:0] seq;
  } gdr_hold_t;

  // Ethernet and IP constants
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [15:0] UDP_PORT_DEFAULT = 16'h4744;
  localparam logic [3:0] TRANSPORT_VERSION = 4'd1;
  localparam logic [1:0] ECN_NOT_ECT = 2'b00;
  localparam logic [1:0] ECN_ECT0 = 2'b10;
  localparam logic [1:0] ECN_CE = 2'b11;

  // Wire headers, network byte order: the first byte on the wire is the
  // most significant byte of each struct.
  typedef struct packed {
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [15:0] ethertype;
  } gdr_eth_hdr_t;

  typedef struct packed {
    logic [2:0]  pcp;
    logic        dei;
    logic [11:0] vid;
    logic [15:0] ethertype;
  } gdr_vlan_tag_t;

  typedef struct packed {
    logic [3:0]  version;
    logic [3:0]  ihl;
    logic [5:0]  dscp;
    logic [1:0]  ecn;
    logic [15:0] total_len;
    logic [15:0] ident;
    logic        flag_rsvd;
    logic        flag_df;
    logic        flag_mf;
    logic [12:0] frag_off;
    logic [7:0]  ttl;
    logic [7:0]  proto;
    logic [15:0] csum;
    logic [31:0] src_ip;
    logic [31:0] dst_ip;
  } gdr_ipv4_hdr_t;

  typedef struct packed {
    logic [3:0]   version;
    logic [5:0]   dscp;
    logic [1:0]   ecn;
    logic [19:0]  flow_label;
    logic [15:0]  payload_len;
    logic [7:0]   next_hdr;
    logic [7:0]   hop_limit;
    logic [127:0] src_ip;
    logic [127:0] dst_ip;
  } gdr_ipv6_hdr_t;

  typedef struct packed {
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [15:0] len;
    logic [15:0] csum;
  } gdr_udp_hdr_t;

  // Transport opcodes
  typedef enum logic [7:0] {
    OP_SEND_FIRST     = 8'h00,
    OP_SEND_MIDDLE    = 8'h01,
    OP_SEND_LAST      = 8'h02,
    OP_SEND_LAST_IMM  = 8'h03,
    OP_SEND_ONLY      = 8'h04,
    OP_SEND_ONLY_IMM  = 8'h05,
    OP_WRITE_FIRST    = 8'h06,
    OP_WRITE_MIDDLE   = 8'h07,
    OP_WRITE_LAST     = 8'h08,
    OP_WRITE_LAST_IMM = 8'h09,
    OP_WRITE_ONLY     = 8'h0A,
    OP_WRITE_ONLY_IMM = 8'h0B,
    OP_READ_REQ       = 8'h0C,
    OP_READ_RESP      = 8'h0D,
    OP_CMP_SWAP       = 8'h0E,
    OP_FETCH_ADD      = 8'h0F,
    OP_ATOMIC_RESP    = 8'h10,
    OP_ACK            = 8'h11,
    OP_CNP            = 8'h12
  } gdr_opcode_e;

  // Base transport header, 16 bytes
  typedef struct packed {
    logic [7:0]  opcode;
    logic        ack_req;
    logic        solicited;
    logic [1:0]  flags_rsvd;
    logic [3:0]  version;
    logic [15:0] hdr_csum;
    logic [7:0]  qpn_rsvd;
    logic [23:0] dst_qpn;
    logic [7:0]  psn_rsvd;
    logic [23:0] psn;
    logic [7:0]  oldest_rsvd;
    logic [23:0] oldest_psn;
  } gdr_bth_t;

  localparam int unsigned BTH_BYTES = 16;
  localparam int unsigned EXT_MAX_BYTES = 32;
  localparam int unsigned EXT_W = EXT_MAX_BYTES * 8;

  // Extension views, each padded to 32 bytes at the end (least significant
  // bits). Only the opcode's extension length is on the wire.
  typedef struct packed {
    logic [63:0] raddr;
    logic [31:0] rkey;
    logic [31:0] msg_len;
    logic [31:0] imm;
    logic [95:0] pad;
  } gdr_ext_write_t;  // 16 bytes, 20 with immediate

  typedef struct packed {
    logic [31:0]  ssn;
    logic [31:0]  offset;
    logic [31:0]  imm;
    logic [159:0] pad;
  } gdr_ext_send_t;  // 8 bytes, 12 with immediate

  typedef struct packed {
    logic [63:0] raddr;
    logic [31:0] rkey;
    logic [31:0] len;
    logic [31:0] tag;
    logic [31:0] offset;
    logic [63:0] pad;
  } gdr_ext_read_req_t;  // 24 bytes

  typedef struct packed {
    logic [31:0]  tag;
    logic [31:0]  offset;
    logic [191:0] pad;
  } gdr_ext_read_resp_t;  // 8 bytes

  typedef struct packed {
    logic [63:0] raddr;
    logic [31:0] rkey;
    logic [31:0] tag;
    logic [63:0] swap_add;
    logic [63:0] compare;
  } gdr_ext_atomic_t;  // 32 bytes

  typedef struct packed {
    logic [31:0]  tag;
    logic [63:0]  orig;
    logic [159:0] pad;
  } gdr_ext_atomic_resp_t;  // 12 bytes

  typedef enum logic [7:0] {
    SYN_ACK         = 8'h00,
    SYN_NAK_SEQ     = 8'h01,
    SYN_NAK_RNR     = 8'h02,
    SYN_NAK_ACCESS  = 8'h03,
    SYN_NAK_INVALID = 8'h04,
    SYN_NAK_SEL     = 8'h05
  } gdr_syndrome_e;

  localparam int unsigned SACK_RANGES = 4;

  // SACK range: PSNs start to start + len_m1, modulo 2^24
  typedef struct packed {
    logic [7:0]  len_m1;
    logic [23:0] start;
  } gdr_sack_range_t;

  typedef struct packed {
    logic [7:0]                        syndrome;
    logic [23:0]                       cum_psn;
    logic [7:0]                        sack_count;
    logic [23:0]                       nak_psn;
    gdr_sack_range_t [SACK_RANGES-1:0] sack;        // sack[3] is the first range on the wire
    logic [63:0]                       pad;
  } gdr_ext_ack_t;  // 24 bytes

  typedef union packed {
    logic [EXT_W-1:0]     raw;
    gdr_ext_write_t       write;
    gdr_ext_send_t        send;
    gdr_ext_read_req_t    read_req;
    gdr_ext_read_resp_t   read_resp;
    gdr_ext_atomic_t      atomic;
    gdr_ext_atomic_resp_t atomic_resp;
    gdr_ext_ack_t         ack;
  } gdr_ext_u;

  // Bytes of a beat
  function automatic logic [KEEP_COUNT_W-1:0] gdr_keep_count(logic [KEEP_W-1:0] keep);
    logic [KEEP_COUNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < KEEP_W; i++) count = count + KEEP_COUNT_W'(keep[i]);
    return count;
  endfunction

  // Opcode classes
  function automatic logic gdr_op_valid(logic [7:0] opcode);
    return opcode <= OP_CNP;
  endfunction

  function automatic logic gdr_op_is_send(logic [7:0] opcode);
    return opcode <= OP_SEND_ONLY_IMM;
  endfunction

  function automatic logic gdr_op_is_write(logic [7:0] opcode);
    return (opcode >= OP_WRITE_FIRST) && (opcode <= OP_WRITE_ONLY_IMM);
  endfunction

  function automatic logic gdr_op_has_imm(logic [7:0] opcode);
    return (opcode == OP_SEND_LAST_IMM) || (opcode == OP_SEND_ONLY_IMM) ||
        (opcode == OP_WRITE_LAST_IMM) || (opcode == OP_WRITE_ONLY_IMM);
  endfunction

  function automatic logic gdr_op_is_first(logic [7:0] opcode);
    return (opcode == OP_SEND_FIRST) || (opcode == OP_SEND_ONLY) ||
        (opcode == OP_SEND_ONLY_IMM) || (opcode == OP_WRITE_FIRST) ||
        (opcode == OP_WRITE_ONLY) || (opcode == OP_WRITE_ONLY_IMM);
  endfunction

  function automatic logic gdr_op_is_last(logic [7:0] opcode);
    return (opcode == OP_SEND_LAST) || (opcode == OP_SEND_LAST_IMM) ||
        (opcode == OP_SEND_ONLY) || (opcode == OP_SEND_ONLY_IMM) ||
        (opcode == OP_WRITE_LAST) || (opcode == OP_WRITE_LAST_IMM) ||
        (opcode == OP_WRITE_ONLY) || (opcode == OP_WRITE_ONLY_IMM);
  endfunction

  // Requests travel in pipeline A at the responder; responses, ACKs and CNPs
  // travel in pipeline B at the requester.
  function automatic logic gdr_op_is_request(logic [7:0] opcode);
    return (opcode <= OP_FETCH_ADD) && (opcode != OP_READ_RESP);
  endfunction

  function automatic logic gdr_op_has_payload(logic [7:0] opcode);
    return (opcode <= OP_READ_RESP) && (opcode != OP_READ_REQ);
  endfunction

  function automatic logic [5:0] gdr_ext_bytes(logic [7:0] opcode);
    logic [5:0] bytes;
    unique case (opcode) inside
      [OP_SEND_FIRST : OP_SEND_ONLY_IMM]:   bytes = 6'd8;
      [OP_WRITE_FIRST : OP_WRITE_ONLY_IMM]: bytes = 6'd16;
      OP_READ_REQ:                          bytes = 6'd24;
      OP_READ_RESP:                         bytes = 6'd8;
      OP_CMP_SWAP, OP_FETCH_ADD:            bytes = 6'd32;
      OP_ATOMIC_RESP:                       bytes = 6'd12;
      OP_ACK:                               bytes = 6'd24;
      default:                              bytes = 6'd0;
    endcase
    return bytes + (gdr_op_has_imm(opcode) ? 6'd4 : 6'd0);
  endfunction

  // Path MTU
  typedef enum logic [7:0] {
    MTU_1K = 8'd0,
    MTU_2K = 8'd1,
    MTU_4K = 8'd2
  } gdr_mtu_e;

  function automatic logic [PLEN_W-1:0] gdr_mtu_bytes(logic [7:0] mtu);
    unique case (mtu)
      MTU_1K:  return PLEN_W'(1024);
      MTU_2K:  return PLEN_W'(2048);
      default: return PLEN_W'(4096);
    endcase
  endfunction

  // QP state set by software in the configuration part
  typedef enum logic [7:0] {
    QPS_RESET = 8'd0,
    QPS_READY = 8'd1,
    QPS_ERROR = 8'd2
  } gdr_qp_state_e;

  // Context line in host memory, 256 bytes at QPC_BASE + QPN * 256. Byte k
  // of the line is bits [8k+7:8k] of the line, multi-byte fields are little
  // endian, so the last member of each struct is at the lowest address.
  typedef struct packed {
    logic [63:0]  rq_base;          // bytes 56..63
    logic [63:0]  sq_base;          // bytes 48..55
    logic [127:0] remote_ip;        // bytes 32..47, IPv4 in bytes 32..35
    logic [15:0]  rnr_delay;        // bytes 30..31, ticks waited after an RNR NAK
    logic [47:0]  remote_mac;       // bytes 24..29
    logic [7:0]   rsvd_23;          // byte 23
    logic [7:0]   rnr_retry_limit;  // byte 22
    logic [7:0]   hop_limit;        // byte 21
    logic [7:0]   dscp;             // byte 20
    logic [7:0]   rq_log_size;      // byte 19
    logic [7:0]   sq_log_size;      // byte 18
    logic [7:0]   rq_cqn;           // byte 17
    logic [7:0]   sq_cqn;           // byte 16
    logic [15:0]  pd;               // bytes 14..15
    logic [15:0]  udp_src_port;     // bytes 12..13
    logic [31:0]  remote_qpn;       // bytes 8..11
    logic [15:0]  vlan_tci;         // bytes 6..7
    logic [15:0]  timeout_ticks;    // bytes 4..5
    logic [7:0]   retry_limit;      // byte 3
    logic [7:0]   mtu;              // byte 2, gdr_mtu_e
    logic [2:0]   flags_rsvd;       // byte 1 bits 7..5
    logic         remote_atomic;    // byte 1 bit 4
    logic         remote_read;      // byte 1 bit 3
    logic         remote_write;     // byte 1 bit 2
    logic         vlan_en;          // byte 1 bit 1
    logic         ipv6;             // byte 1 bit 0
    logic [7:0]   state;            // byte 0, gdr_qp_state_e
  } gdr_cfg_t;  // line bytes 0..63

  typedef struct packed {
    logic [119:0] rsvd_49;        // bytes 49..63
    logic [3:0]   rq_end_rsvd;    // byte 48 bits 7..4
    logic [3:0]   rq_end_held;    // byte 48 bits 3..0, slot k's SEND ends ahead of ePSN
    logic [95:0]  rq_end_psn;     // bytes 36..47, PSN of that end in bits 24k+23..24k
    logic [31:0]  msn;            // bytes 32..35, completed receive messages
    logic [3:0]   rq_slots_rsvd;  // byte 31 bits 7..4
    logic [3:0]   rq_loaded;      // byte 31 bits 3..0, receive WQE slot k is in the buffer
    logic [23:0]  rq_handles;     // bytes 28..30, buffer entry of slot k in bits 6k+5..6k
    logic         park_valid;     // byte 27 bit 7, packets wait in a lane
    logic [3:0]   park_rsvd;      // byte 27 bits 6..3
    logic [2:0]   park_lane;      // byte 27 bits 2..0
    logic [7:0]   msg_end_used;   // byte 26, message-end records held
    logic [15:0]  rq_prefetch;    // bytes 24..25, next receive WQE to fetch
    logic [15:0]  rq_producer;    // bytes 22..23
    logic [15:0]  rq_consumer;    // bytes 20..21
    logic [31:0]  expected_ssn;   // bytes 16..19
    logic [31:0]  cnp_time;       // bytes 12..15
    logic [31:0]  ack_time;       // bytes 8..11, tick of the oldest unacknowledged arrival
    logic [7:0]   rsvd_7;         // byte 7
    logic [7:0]   ack_count;      // byte 6, packets since the last ACK
    logic [7:0]   bitmap;         // byte 5, bitmap handle
    logic [1:0]   flags_rsvd;     // byte 4 bits 7..6
    logic         recv_wait;      // byte 4 bit 5, a SEND waits for its receive WQE
    logic         head_accepted;  // byte 4 bit 4, the last HEAD was accepted and waits for its TAIL
    logic         ack_pending;    // byte 4 bit 3
    logic         nak_sent;       // byte 4 bit 2
    logic         bitmap_valid;   // byte 4 bit 1
    logic         error;          // byte 4 bit 0
    logic [7:0]   epsn_rsvd;      // byte 3
    logic [23:0]  epsn;           // bytes 0..2
  } gdr_rsp_t;  // line bytes 64..127

  typedef struct packed {
    logic [63:0]  sel_notes;          // bytes 120..127, bit i: PSN[5:0] = i resent this round
    logic [31:0]  rsvd_116;           // bytes 116..119
    logic [7:0]   rnr_psn_rsvd;       // byte 115
    logic [23:0]  rnr_psn;            // bytes 112..114, PSN sent again after the RNR wait
    logic [15:0]  rsvd_110;           // bytes 110..111
    logic [6:0]   rnr_flags_rsvd;     // byte 109 bits 7..1
    logic         rnr_wait;           // byte 109 bit 0, waiting after an RNR NAK
    logic [3:0]   atomic_rsvd;        // byte 108 bits 7..4
    logic [3:0]   atomic_valid;       // byte 108 bits 3..0, atomic_psn byte k is valid
    logic [31:0]  atomic_psn;         // bytes 104..107, PSN[7:0] of the last four atomics
    logic [7:0]   sack_end_rsvd;      // byte 103
    logic [23:0]  sack_end;           // bytes 100..102, one past the highest marked PSN
    logic [7:0]   sel_rsvd;           // byte 99
    logic [23:0]  sel_psn;            // bytes 96..98, PSN last resent for a selective NAK
    logic [255:0] start_ring;         // bytes 64..95, bit i: a message starts at PSN[7:0] = i
    logic [31:0]  rate_time;          // bytes 60..63, tick of the last CNP or rate step
    logic [7:0]   round_end_rsvd;     // byte 59
    logic [23:0]  round_end;          // bytes 56..58, end of the recovery round
    logic [31:0]  refill_time;        // bytes 52..55
    logic [31:0]  rate;               // bytes 48..51
    logic [31:0]  tokens;             // bytes 44..47
    logic [31:0]  deadline;           // bytes 40..43, timer ticks
    logic [15:0]  charge;             // bytes 38..39, payload charged since the last refill
    logic [15:0]  timer;              // bytes 36..37, timer entry handle
    logic [7:0]   rnr_count;          // byte 35, RNR NAKs since the acknowledged PSN moved
    logic [7:0]   retry_count;        // byte 34
    logic [7:0]   bitmap;             // byte 33, retransmission bitmap handle
    logic         round_valid;        // byte 32 bit 7, round_end ends a real round
    logic         sel_valid;          // byte 32 bit 6, sel_psn holds a resent PSN
    logic         go_back;            // byte 32 bit 5
    logic         outstanding;        // byte 32 bit 4
    logic         timer_valid;        // byte 32 bit 3
    logic         bitmap_valid;       // byte 32 bit 2
    logic         retx_active;        // byte 32 bit 1
    logic         error;              // byte 32 bit 0
    logic [7:0]   cursor_rsvd;        // byte 31
    logic [23:0]  cursor;             // bytes 28..30, retransmission cursor
    logic [31:0]  wqe_offset;         // bytes 24..27, bytes of the current WQE sent
    logic [6:0]   rate_flags_rsvd;    // byte 23 bits 7..1
    logic         rate_cut;           // byte 23 bit 0, a CNP waits to cut the rate
    logic [7:0]   rate_seq;           // byte 22, bucket version
    logic [15:0]  sq_send;            // bytes 20..21, WQE being sent
    logic [15:0]  sq_producer;        // bytes 18..19
    logic [15:0]  oldest_wqe;         // bytes 16..17, WQE of the oldest unacknowledged PSN
    logic [7:0]   oldest_start_rsvd;  // byte 15
    logic [23:0]  oldest_start;       // bytes 12..14, first PSN of that WQE
    logic [7:0]   oldest_rsvd;        // byte 11
    logic [23:0]  oldest_psn;         // bytes 8..10, oldest unacknowledged PSN
    logic [7:0]   acked_rsvd;         // byte 7
    logic [23:0]  acked_psn;          // bytes 4..6, cumulative acknowledged PSN plus one
    logic [7:0]   next_rsvd;          // byte 3
    logic [23:0]  next_psn;           // bytes 0..2
  } gdr_req_t;  // line bytes 128..255

  // Atomic replay record, 12 bytes
  typedef struct packed {
    logic [5:0]  flags_rsvd;  // byte 11 bits 7..2
    logic        done;        // byte 11 bit 1, result holds the original value
    logic        valid;       // byte 11 bit 0
    logic [23:0] psn;         // bytes 8..10
    logic [63:0] result;      // bytes 0..7
  } gdr_replay_rec_t;

  localparam int unsigned REPLAY_RECORDS = 4;
  localparam int unsigned REPLAY_REC_W = 2;

  typedef struct packed {
    logic [119:0]                         rsvd_49;      // bytes 49..63
    logic [5:0]                           next_rsvd;    // byte 48 bits 7..2
    logic [REPLAY_REC_W-1:0]              next_record;  // byte 48 bits 1..0
    gdr_replay_rec_t [REPLAY_RECORDS-1:0] record;       // bytes 0..47, record k at 12k
  } gdr_rec_t;  // line bytes 256..319

  localparam int unsigned CFG_W = $bits(gdr_cfg_t);
  localparam int unsigned RSP_W = $bits(gdr_rsp_t);
  localparam int unsigned REQ_W = $bits(gdr_req_t);
  localparam int unsigned REC_W = $bits(gdr_rec_t);

  // Work queue entries, 64 bytes, little endian in host memory
  typedef enum logic [7:0] {
    WQE_WRITE     = 8'd0,
    WQE_WRITE_IMM = 8'd1,
    WQE_SEND      = 8'd2,
    WQE_SEND_IMM  = 8'd3,
    WQE_READ      = 8'd4,
    WQE_CMP_SWAP  = 8'd5,
    WQE_FETCH_ADD = 8'd6
  } gdr_wqe_op_e;

  typedef struct packed {
    logic [63:0] swap_add;     // bytes 56..63
    logic [63:0] compare;      // bytes 48..55
    logic [63:0] rsvd_40;      // bytes 40..47
    logic [31:0] ssn;          // bytes 36..39, SEND sequence number
    logic [31:0] imm;          // bytes 32..35
    logic [31:0] lkey;         // bytes 28..31
    logic [31:0] rkey;         // bytes 24..27
    logic [63:0] raddr;        // bytes 16..23
    logic [63:0] laddr;        // bytes 8..15
    logic [31:0] len;          // bytes 4..7
    logic [15:0] index;        // bytes 2..3, send-queue index of this WQE
    logic [3:0]  flags_rsvd;   // byte 1 bits 7..4
    logic        solicited;    // byte 1 bit 3
    logic        fence;        // byte 1 bit 2
    logic        signaled;     // byte 1 bit 1
    logic        inline_data;  // byte 1 bit 0
    logic [7:0]  opcode;       // byte 0, gdr_wqe_op_e
  } gdr_send_wqe_t;

  // With inline_data set, bytes 32..63 hold the payload (len at most 32)
  localparam int unsigned INLINE_BYTES = 32;

  typedef struct packed {
    logic [319:0] rsvd_24;  // bytes 24..63
    logic [47:0]  rsvd_18;  // bytes 18..23
    logic [15:0]  index;    // bytes 16..17
    logic [31:0]  lkey;     // bytes 12..15
    logic [31:0]  len;      // bytes 8..11
    logic [63:0]  addr;     // bytes 0..7
  } gdr_recv_wqe_t;

  // Completion entry, 64 bytes
  typedef enum logic [7:0] {
    CQS_OK             = 8'd0,
    CQS_FLUSHED        = 8'd1,
    CQS_LOCAL_ACCESS   = 8'd2,
    CQS_REMOTE_ACCESS  = 8'd3,
    CQS_RETRY_EXCEEDED = 8'd4,
    CQS_REMOTE_INVALID = 8'd5,
    CQS_DMA_ERROR      = 8'd6,
    CQS_RNR_EXCEEDED   = 8'd7
  } gdr_cq_status_e;

  typedef struct packed {
    logic [351:0] rsvd_20;     // bytes 20..63
    logic [31:0]  imm;         // bytes 16..19
    logic [31:0]  byte_len;    // bytes 12..15
    logic [15:0]  rsvd_10;     // bytes 10..11
    logic [15:0]  wqe_index;   // bytes 8..9
    logic [31:0]  qpn;         // bytes 4..7
    logic [6:0]   owner_rsvd;  // byte 3 bits 7..1
    logic         phase;       // byte 3 bit 0
    logic [5:0]   flags_rsvd;  // byte 2 bits 7..2
    logic         recv;        // byte 2 bit 1, responder completion
    logic         imm_valid;   // byte 2 bit 0
    logic [7:0]   status;      // byte 1, gdr_cq_status_e
    logic [7:0]   opcode;      // byte 0, gdr_wqe_op_e
  } gdr_cqe_t;

  // Region table entry and page-table entry
  typedef struct packed {
    logic [63:0] pt_base;        // page table, 8-byte entries
    logic [63:0] length;
    logic [63:0] base;           // first virtual address
    logic [21:0] key_tag;        // key bits 31..10, key bits 9..0 index the table
    logic [15:0] pd;
    logic        page_2m;
    logic        remote_atomic;
    logic        remote_read;
    logic        remote_write;
    logic        local_write;
    logic        valid;
  } gdr_region_t;

  typedef struct packed {
    logic [51:0] frame;  // physical address bits 63..12
    logic [10:0] rsvd;
    logic        valid;
  } gdr_pte_t;

  // DMA clients, one AXI ID each
  typedef enum logic [DMA_ID_W-1:0] {
    DMA_CTX    = 4'd0,  // context fill and write-back
    DMA_WQE    = 4'd1,  // send WQE fetch
    DMA_TXPAY  = 4'd2,  // transmit payload
    DMA_PLACE  = 4'd3,  // receive placement
    DMA_PTE    = 4'd4,  // page-table reads
    DMA_CPL    = 4'd5,  // completion entries and MSI
    DMA_RWQE   = 4'd6,  // receive WQE fetch
    DMA_RDRSP  = 4'd7,  // READ responder
    DMA_ATOMIC = 4'd8   // atomic read and write
  } gdr_dma_client_e;

  localparam int unsigned DMA_CLIENTS = 9;

  // Read data comes back in bus-aligned beats: byte k of a beat is host byte
  // (addr & ~63) + k. Writes take bus-aligned beats with byte strobes.
  typedef struct packed {
    logic [ADDR_W-1:0]    addr;
    logic [DMA_LEN_W-1:0] len;
  } gdr_dma_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
    logic              err;
  } gdr_dma_rdata_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic              last;
  } gdr_dma_wdata_t;

  // Receive drop reasons, one counter each. CRC and MAC errors of packets
  // whose HEAD already left are counted here and discarded at their TAIL.
  typedef enum logic [4:0] {
    DROP_MAC_ERR   = 5'd0,
    DROP_RUNT      = 5'd1,   // frame ends inside the headers or before its IP length
    DROP_ETHERTYPE = 5'd2,
    DROP_DST_MAC   = 5'd3,
    DROP_DST_IP    = 5'd4,
    DROP_IPV4_HDR  = 5'd5,   // version, IHL other than 5, protocol other than UDP
    DROP_IPV4_CSUM = 5'd6,
    DROP_IPV4_FRAG = 5'd7,   // MF set or fragment offset not zero
    DROP_IPV6_NEXT = 5'd8,   // version or next header other than UDP
    DROP_UDP_PORT  = 5'd9,
    DROP_LENGTH    = 5'd10,  // IP, UDP and frame lengths disagree
    DROP_VERSION   = 5'd11,  // transport version
    DROP_OPCODE    = 5'd12,
    DROP_HDR_CSUM  = 5'd13,
    DROP_CRC       = 5'd14,
    DROP_QPN_RANGE = 5'd15,
    DROP_BUF_FULL  = 5'd16
  } gdr_drop_reason_e;

  localparam int unsigned N_DROP_REASONS = 17;

  // Receive events from the parser
  typedef enum logic [1:0] {
    RXE_HEAD = 2'd0,
    RXE_TAIL = 2'd1,
    RXE_FULL = 2'd2
  } gdr_rx_kind_e;

  typedef struct packed {
    gdr_rx_kind_e      kind;
    logic [CELL_W-1:0] head_cell;   // first cell of the packet, also its identifier
    logic [5:0]        pay_offset;  // payload's first byte within the first cell
    logic [PLEN_W-1:0] pay_len;
    logic [7:0]        opcode;
    logic              ack_req;
    logic              solicited;
    logic              ecn_ce;
    logic [QPN_W-1:0]  qpn;
    logic [PSN_W-1:0]  psn;
    logic [PSN_W-1:0]  oldest_psn;
    gdr_ext_u          ext;
    logic              crc_ok;      // TAIL and FULL
    logic              mac_ok;      // TAIL and FULL
  } gdr_rx_event_t;

  // Parser progress, so placement never reads a cell before it is written
  typedef struct packed {
    logic [CELL_W-1:0]     head_cell;  // packet being written
    logic [BEAT_IDX_W-1:0] beats;      // beats written so far from the first payload cell
    logic                  done;
  } gdr_rx_progress_t;

  // Region check of a request's rkey, done before pipeline A; the domain
  // is compared with the QP's own in the execute stage
  typedef struct packed {
    logic            checked;    // the opcode carries an rkey
    logic            key_ok;     // region valid and key tag matches
    logic            bounds_ok;  // whole byte range inside the region
    logic            rights_ok;  // remote write, read or atomic as the opcode needs
    logic [PD_W-1:0] pd;
  } gdr_prot_t;

  // Receive event with the region check of its rkey, into the context cache
  typedef struct packed {
    gdr_rx_event_t ev;
    gdr_prot_t     prot;
  } gdr_rx_checked_t;

  // Context pipeline operations
  typedef enum logic [3:0] {
    PA_RX          = 4'd0,  // request packet event
    PA_RQ_DB       = 4'd1,  // receive doorbell, aux = producer index
    PA_RWQE        = 4'd2,  // receive WQE returned, aux = WQE index
    PA_ERROR       = 4'd3,  // error event from pipeline B, aux = status
    PA_CMD         = 4'd4,  // QP command, aux = command
    PA_ACK_FLUSH   = 4'd5,  // coalescing time reached, send the owed ACK
    PA_ADVANCE     = 4'd6,  // move ePSN over a marked run, aux = gdr_rsp_pkg advance
    PA_ATOMIC_DONE = 4'd7,  // atomic result for its replay record, rx.psn = PSN, aux = result
    PA_RELEASE     = 4'd8   // QP destroyed, give back every pool entry the line names
  } gdr_pa_kind_e;

  typedef enum logic [3:0] {
    PB_RX      = 4'd0,  // ACK, NAK, CNP or response event
    PB_SEND    = 4'd1,  // next packet of the QP
    PB_RETX    = 4'd2,  // next retransmission of the QP
    PB_CONFIRM = 4'd3,  // retransmission payload ready, aux = PSN
    PB_TIMER   = 4'd4,  // timer expiry, aux = entry handle
    PB_SQ_DB   = 4'd5,  // send doorbell, aux = producer index
    PB_ERROR   = 4'd6,  // error event from pipeline A, aux = status
    PB_CMD     = 4'd7,  // QP command, aux = command
    PB_RDREQ   = 4'd8,  // READ or atomic retired, aux = status and PSN
    PB_RELEASE = 4'd9   // QP destroyed or reset, give back the requester bitmap
  } gdr_pb_kind_e;

  typedef enum logic [1:0] {
    QPC_LOAD    = 2'd0,
    QPC_MODIFY  = 2'd1,
    QPC_DESTROY = 2'd2
  } gdr_qp_cmd_e;

  localparam int unsigned AUX_W = 64;

  // Aux bit of a PA_ERROR whose NAK is sent only while the ACK queue has room. Placement's write
  // errors carry it, because the ACK queue drains only as placement retires its writes.
  localparam int unsigned ERR_AUX_NAK_SPARE = 11;

  typedef struct packed {
    gdr_pa_kind_e     kind;
    logic [QPN_W-1:0] qpn;
    gdr_rx_event_t    rx;
    gdr_prot_t        prot;
    logic [AUX_W-1:0] aux;
  } gdr_pa_op_t;

  typedef struct packed {
    gdr_pb_kind_e     kind;
    logic [QPN_W-1:0] qpn;
    gdr_rx_event_t    rx;
    logic [AUX_W-1:0] aux;
  } gdr_pb_op_t;

  // Operation with its context at the execute stage
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    gdr_pa_op_t        op;
    gdr_cfg_t          cfg;
    gdr_rsp_t          rsp;
  } gdr_pa_exec_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    gdr_pb_op_t        op;
    gdr_cfg_t          cfg;
    gdr_req_t          req;
  } gdr_pb_exec_t;

  // Peer addressing, copied from the configuration part
  typedef struct packed {
    logic [HDR_QPN_W-1:0] dst_qpn;
    logic                 ipv6;
    logic                 vlan_en;
    logic [15:0]          vlan_tci;
    logic [7:0]           dscp;
    logic [7:0]           hop_limit;
    logic [47:0]          dst_mac;
    logic [127:0]         dst_ip;
    logic [15:0]          udp_src_port;
  } gdr_peer_t;

  // Reads a few fields of a whole context part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gdr_peer_t gdr_peer_from_cfg(gdr_cfg_t cfg);
    gdr_peer_t peer;
    peer.dst_qpn = cfg.remote_qpn[HDR_QPN_W-1:0];
    peer.ipv6 = cfg.ipv6;
    peer.vlan_en = cfg.vlan_en;
    peer.vlan_tci = cfg.vlan_tci;
    peer.dscp = cfg.dscp;
    peer.hop_limit = cfg.hop_limit;
    peer.dst_mac = cfg.remote_mac;
    peer.dst_ip = cfg.remote_ip;
    peer.udp_src_port = cfg.udp_src_port;
    return peer;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Placement tickets are handed out in pipeline A order; a completion, READ
  // or atomic waits until every ticket before its own has its write responses
  localparam int unsigned TICKET_W = 16;

  typedef enum logic [0:0] {
    PL_PLACE = 1'b0,  // write the payload, then free the cells
    PL_DROP  = 1'b1   // free the cells only
  } gdr_place_kind_e;

  typedef struct packed {
    gdr_place_kind_e     kind;
    logic [QPN_W-1:0]    qpn;
    logic [CELL_W-1:0]   head_cell;
    logic [5:0]          pay_offset;
    logic [PLEN_W-1:0]   pay_len;
    logic [ADDR_W-1:0]   vaddr;
    logic [KEY_W-1:0]    key;
    logic [PD_W-1:0]     pd;
    logic [TICKET_W-1:0] ticket;
    logic                local_write;  // a SEND: translate with the lkey's local-write right
  } gdr_place_req_t;

  // ACK, NAK and CNP requests from pipeline A to the ACK generator
  typedef struct packed {
    logic                              now;         // send at once, else arm the coalescing timer
    logic [7:0]                        opcode;      // OP_ACK or OP_CNP
    logic [QPN_W-1:0]                  qpn;
    logic [7:0]                        syndrome;
    logic [PSN_W-1:0]                  cum_psn;
    logic [PSN_W-1:0]                  nak_psn;
    logic [7:0]                        sack_count;
    gdr_sack_range_t [SACK_RANGES-1:0] sack;
    gdr_peer_t                         peer;
  } gdr_ack_req_t;

  // Completion requests
  typedef struct packed {
    logic [CQN_W-1:0]    cqn;
    gdr_cqe_t            cqe;     // phase is filled in by the completion writer
    logic [TICKET_W-1:0] ticket;  // placement ticket to wait for
    logic                fenced;  // wait for the ticket
  } gdr_cpl_req_t;

  // Error event between the pipelines
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [7:0]       status;  // gdr_cq_status_e
  } gdr_err_event_t;

  // Doorbells
  typedef enum logic [1:0] {
    DB_SQ        = 2'd0,  // send-queue producer index
    DB_SQ_INLINE = 2'd1,  // record is the WQE itself
    DB_RQ        = 2'd2,  // receive-queue producer index
    DB_CQ        = 2'd3   // completion-queue consumer index and arm
  } gdr_db_kind_e;

  typedef struct packed {
    logic [QPN_W-1:0]     qpn;
    logic [WQE_IDX_W-1:0] producer;
    logic                 has_wqe;
    gdr_send_wqe_t        wqe;
  } gdr_sq_db_t;

  typedef struct packed {
    logic [QPN_W-1:0]     qpn;
    logic [WQE_IDX_W-1:0] producer;
  } gdr_rq_db_t;

  typedef struct packed {
    logic [CQN_W-1:0] cqn;
    logic [15:0]      consumer;
    logic             arm;
  } gdr_cq_db_t;

  // Address translation, one request per piece within one 4 KB page
  typedef enum logic [1:0] {
    ACC_LOCAL_READ  = 2'd0,
    ACC_LOCAL_WRITE = 2'd1,
    ACC_REMOTE_READ = 2'd2,
    ACC_ATOMIC      = 2'd3
  } gdr_access_e;

  typedef struct packed {
    logic [ADDR_W-1:0]   vaddr;
    logic [12:0]         len;    // 1 to 4,096, within one 4 KB page
    logic [KEY_W-1:0]    key;
    logic [PD_W-1:0]     pd;
    gdr_access_e access;
  } gdr_xlate_req_t;

  typedef enum logic [2:0] {
    XS_OK     = 3'd0,
    XS_KEY    = 3'd1,  // no valid region or key tag mismatch
    XS_BOUNDS = 3'd2,
    XS_RIGHTS = 3'd3,
    XS_PD     = 3'd4,
    XS_PTE    = 3'd5,  // page-table entry not valid
    XS_DMA    = 3'd6   // page-table read error
  } gdr_xlate_status_e;

  typedef struct packed {
    gdr_xlate_status_e status;
    logic [ADDR_W-1:0] paddr;
  } gdr_xlate_rsp_t;

  // Transmit descriptors to the framer
  typedef enum logic [1:0] {
    TXC_ACK  = 2'd0,  // ACK, NAK and CNP
    TXC_RESP = 2'd1,  // READ and atomic responses
    TXC_RETX = 2'd2,  // retransmissions
    TXC_NEW  = 2'd3   // new packets
  } gdr_tx_class_e;

  typedef struct packed {
    gdr_tx_class_e     tx_class;
    logic [QPN_W-1:0]  qpn;         // local QP
    logic [7:0]        opcode;
    logic              ack_req;
    logic              solicited;
    logic [PSN_W-1:0]  psn;
    logic [PSN_W-1:0]  oldest_psn;
    gdr_peer_t         peer;
    gdr_ext_u          ext;
    logic [PLEN_W-1:0] pay_len;     // 0: no payload
    logic [CELL_W-1:0] head_cell;   // first payload cell; payload starts at its byte 0
  } gdr_tx_desc_t;

  // Packet job from the execute stage of pipeline B to the transmit side
  typedef struct packed {
    logic                 retx;
    logic [QPN_W-1:0]     qpn;
    logic [SLOT_W-1:0]    slot;
    logic [7:0]           opcode;       // wire opcode
    logic                 ack_req;
    logic                 solicited;
    logic [PSN_W-1:0]     psn;
    logic [PSN_W-1:0]     oldest_psn;
    logic [WQE_IDX_W-1:0] wqe_index;
    logic [MLEN_W-1:0]    msg_offset;   // bytes of the message before this packet
    logic [PLEN_W-1:0]    pay_len;
    gdr_peer_t            peer;
    logic [PD_W-1:0]      pd;
    logic [ADDR_W-1:0]    sq_base;
    logic [7:0]           sq_log_size;
  } gdr_tx_job_t;

  // A requester QP wants a turn of the scheduler
  // Reads a few fields of a whole context part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic gdr_req_window_open(gdr_req_t req);
    logic [PSN_W-1:0] used;
    used = req.next_psn - req.oldest_psn;
    return used < PSN_W'(WINDOW);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Reads a few fields of a whole context part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic gdr_req_wants_turn(gdr_req_t req);
    return !req.error && (req.retx_active ||
        ((req.sq_send != req.sq_producer) && gdr_req_window_open(req)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PSN arithmetic modulo 2^24
  function automatic logic [PSN_W-1:0] gdr_psn_diff(logic [PSN_W-1:0] a, logic [PSN_W-1:0] b);
    return a - b;
  endfunction

  // a is before b when b - a is in 1 .. 2^23 - 1
  function automatic logic gdr_psn_before(logic [PSN_W-1:0] a, logic [PSN_W-1:0] b);
    logic [PSN_W-1:0] d;
    d = b - a;
    return (d != '0) && !d[PSN_W-1];
  endfunction

  // Placement tickets modulo 2^16: a has reached b when a - b is below 2^15
  function automatic logic gdr_ticket_reached(logic [TICKET_W-1:0] a, logic [TICKET_W-1:0] b);
    logic [TICKET_W-1:0] d;
    d = a - b;
    return !d[TICKET_W-1];
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
