// SEND, receive queue, RNR and flush tests of the two-engine testbench

localparam int WQE_SEND = 2;
localparam int WQE_SEND_IMM = 3;
localparam int OP_SEND_LAST_IMM = 'h03;
localparam int OP_SEND_ONLY_IMM = 'h05;

localparam int SYNDROME_RNR = 2;
localparam int SYNDROME_INVALID = 4;

localparam int ETHERTYPE_VLAN = 'h8100;
localparam int ETHERTYPE_IPV6 = 'h86DD;

// SEND completion must not wait a memory round trip for a prefetched receive WQE
localparam int SEND_PREFETCHED_LIMIT = MEMORY_LATENCY / 2;
localparam int SEND_REFILL_SLACK = 100;

// Cycles from an RNR NAK leaving the responder to its wait starting, and from the resend
// leaving the requester to its arrival
localparam int RNR_WAIT_SLACK = 2000;

import "DPI-C" function void tb_rwqe(
  input int engine,
  input int qpn,
  input int index,
  input longint addr,
  input int len,
  input int lkey
);
import "DPI-C" function void tb_wqe_ssn(
  input int engine,
  input int qpn,
  input int index,
  input int ssn
);
import "DPI-C" function void tb_qp_rnr(
  input int engine,
  input int qpn,
  input int limit,
  input int delay
);
import "DPI-C" function void tb_send_give_up(
  input int engine,
  input int qpn
);
import "DPI-C" function void tb_qp_fail(
  input int engine,
  input int qpn
);

int unsigned send_ssn  [ENGINES][int];
int unsigned rq_written[ENGINES][int];

// Post a SEND of len bytes from a buffer of engine e
task automatic post_send(input int e, input int qpn, input int len, input int opcode = WQE_SEND,
                         input ring_e ring = RING_SQ, input int extra_flags = 0);
  bit [511:0] record;
  int index = int'(sq_producer[e][qpn] & 16'hFFFF);
  if (!send_ssn[e].exists(qpn)) send_ssn[e][qpn] = 0;
  void'(tb_wqe(
      e,
      qpn,
      index,
      opcode,
      extra_flags,
      len,
      buffer(
          e, len
      ),
      0,
      0,
      data_key[e],
      int'($urandom),
      record
  ));
  tb_wqe_ssn(e, qpn, index, int'(send_ssn[e][qpn]));
  send_ssn[e][qpn]++;
  sq_producer[e][qpn]++;
  if (ring == RING_SQ) ring_sq(e, qpn);
endtask

// Write a receive WQE for a buffer of engine e, and ring it unless told not to
task automatic post_recv(input int e, input int qpn, input int len, input bit ring = 1,
                         input longint addr = -1);
  int index;
  if (!rq_written[e].exists(qpn)) rq_written[e][qpn] = rq_producer[e][qpn];
  index = int'(rq_written[e][qpn] & 16'hFFFF);
  tb_rwqe(e, qpn, index, addr >= 0 ? addr : buffer(e, len), len, data_key[e]);
  rq_written[e][qpn]++;
  if (ring) ring_recv(e, qpn);
endtask

task automatic ring_recv(input int e, input int qpn);
  ring_rq(e, qpn, int'(rq_written[e][qpn] - rq_producer[e][qpn]));
endtask

// Post a SEND with a receive buffer at the peer a little longer than the message
task automatic post_send_recv(input int e, input int qpn, input int peer_qpn, input int len,
                              input int opcode = WQE_SEND, input ring_e ring = RING_SQ);
  post_recv(peer_engine(e), peer_qpn, len + int'($urandom % 200));
  post_send(e, qpn, len, opcode, ring);
endtask

// Random mix of SEND, SEND with immediate, WRITE and WRITE with immediate
task automatic post_mixed(input int e, input int qpn, input int peer_qpn, input int max_len,
                          input ring_e ring = RING_NONE);
  int len = 1 + int'($urandom % max_len);
  case ($urandom % 4)
    0: post_send_recv(e, qpn, peer_qpn, len, WQE_SEND, ring);
    1: post_send_recv(e, qpn, peer_qpn, len, WQE_SEND_IMM, ring);
    2: post_write(e, qpn, len, WQE_WRITE, ring);
    default: post_write(e, qpn, len, WQE_WRITE_IMM, ring);
  endcase
endtask

function automatic longint counter_delta(input logic [31:0] later, input logic [31:0] earlier);
  return longint'(later - earlier);
endfunction

// Counters a SEND test reads before and after a step
typedef struct {
  logic [31:0] rnr;
  logic [31:0] resource;
  logic [31:0] nak_tx;
  logic [31:0] timeouts;
  logic [31:0] access;
  logic [31:0] qp_state;
  logic [31:0] qp_errors;
} send_counters_t;

task automatic read_send_counters(input int responder, output send_counters_t value);
  reg_read(responder, REG_RX_DROP_RNR, value.rnr);
  reg_read(responder, REG_RX_DROP_RESOURCE, value.resource);
  reg_read(responder, REG_NAK_TX, value.nak_tx);
  reg_read(peer_engine(responder), REG_TIMEOUTS, value.timeouts);
  reg_read(responder, REG_RX_ACCESS_ERRORS, value.access);
  reg_read(responder, REG_RX_DROP_QP_STATE, value.qp_state);
  reg_read(responder, REG_QP_ERRORS, value.qp_errors);
endtask

task automatic report_send_counters(input string what, input send_counters_t earlier,
                                    input send_counters_t later);
  $display("tb: %s: RX_DROP_RNR +%0d, RX_DROP_RESOURCE +%0d, NAK_TX +%0d, TIMEOUTS +%0d", what,
           counter_delta(later.rnr, earlier.rnr), counter_delta(later.resource, earlier.resource),
           counter_delta(later.nak_tx, earlier.nak_tx), counter_delta(later.timeouts,
                                                                      earlier.timeouts));
endtask

task automatic test_send_basic();
  int mtu_code[3] = '{0, 1, 2};
  int pair_flags[3] = '{0, QP_IPV6 | QP_VLAN, QP_VLAN};
  send_counters_t earlier;
  send_counters_t later;
  reset_both();
  setup_engines();
  large_regions(64'h0020_0000);
  for (int pair = 0; pair < 3; pair++) begin
    connect(0, 16'h0061 + pair, 16'h0161 + pair, pair_flags[pair], mtu_code[pair]);
  end
  connect(1, 16'h0164, 16'h0064, 0, 0, 24'hFFFFFE);
  engine_enable(0);
  engine_enable(1);
  read_send_counters(1, earlier);

  $display("tb: SENDs of 1 byte to several MTUs, with and without immediate");
  for (int pair = 0; pair < 3; pair++) begin
    int mtu = mtu_bytes(mtu_code[pair]);
    int lengths[$] = '{1, 7, 64, mtu - 1, mtu, mtu + 1, 2 * mtu + 7, 3 * mtu + 5};
    foreach (lengths[i])
    post_send_recv(0, 16'h0061 + pair, 16'h0161 + pair, lengths[i],
                   i % 2 ? WQE_SEND_IMM : WQE_SEND);
  end
  wait_step("SEND lengths");

  $display("tb: receive buffers across 4 KB pages, message as long as the buffer");
  for (int pair = 0; pair < 3; pair++) begin
    int lengths[3] = '{3000, 5000, 9000};
    foreach (lengths[i]) begin
      int below = 1 + int'($urandom % 4000);
      post_recv(1, 16'h0161 + pair, lengths[i], 1, straddle(1, 0, below, lengths[i]));
      post_send(0, 16'h0061 + pair, lengths[i], i == 2 ? WQE_SEND_IMM : WQE_SEND);
    end
  end
  wait_step("buffers across pages");

  $display("tb: SENDs mixed with WRITEs on one QP under one doorbell");
  for (int pair = 0; pair < 3; pair++) begin
    for (int i = 0; i < 16; i++) post_mixed(0, 16'h0061 + pair, 16'h0161 + pair, 9000);
    ring_sq(0, 16'h0061 + pair);
  end
  wait_step("mixed SENDs and WRITEs");

  $display("tb: SENDs the other way, across the PSN wrap");
  for (int i = 0; i < 6; i++) begin
    post_send_recv(1, 16'h0164, 16'h0064, 1 + int'($urandom % 4000),
                   i % 3 == 2 ? WQE_SEND_IMM : WQE_SEND);
  end
  wait_step("reverse SENDs");

  $display("tb: empty SEND and SEND with immediate");
  post_send_recv(0, 16'h0061, 16'h0161, 0);
  post_send_recv(0, 16'h0062, 16'h0162, 0, WQE_SEND_IMM);
  wait_step("empty SENDs");

  // Receive WQEs were posted ahead of every SEND on a lossless link
  read_send_counters(1, later);
  report_send_counters("lossless SENDs", earlier, later);
  check(
      later.rnr == earlier.rnr && later.resource == earlier.resource && later.nak_tx ==
        earlier.nak_tx,
      "no SEND refused, and no NAK, with every receive WQE posted in time");
  final_checks();
endtask
`TB_REGISTER_TEST(send_basic)

task automatic test_send_loss();
  localparam int PAIRS = 4;
  int mtu_code[PAIRS] = '{0, 1, 2, 0};
  reset_both();
  setup_engines();
  large_regions(64'h0040_0000);
  for (int pair = 0; pair < PAIRS; pair++) begin
    connect(pair % 2, 16'h0E00 + pair, 16'h0F00 + pair, pair == 1 ? QP_IPV6 : 0, mtu_code[pair]);
  end
  for (int d = 0; d < ENGINES; d++) begin
    tb_link_config(d, 10, 10, 30, 5, 3, 0, 0, 80, 10, 0, 40);
    set_stall(d, 10);
  end
  engine_enable(0);
  engine_enable(1);

  $display("tb: SENDs of 1 byte to 3 MTU + 5 between WRITEs on each QP, impaired link");
  for (int pair = 0; pair < PAIRS; pair++) begin
    int mtu = mtu_bytes(mtu_code[pair]);
    int lengths[$] = '{1, mtu - 1, mtu, mtu + 1, 3 * mtu + 5};
    foreach (lengths[i]) begin
      post_send_recv(pair % 2, 16'h0E00 + pair, 16'h0F00 + pair, lengths[i],
                     i % 2 ? WQE_SEND_IMM : WQE_SEND, RING_NONE);
      post_write(pair % 2, 16'h0E00 + pair, lengths[i], i % 2 ? WQE_WRITE : WQE_WRITE_IMM,
                 RING_NONE);
    end
    ring_sq(pair % 2, 16'h0E00 + pair);
  end
  wait_step("SEND lengths under loss", 600000);

  $display("tb: SENDs and WRITEs on %0d QPs both ways with loss, reordering and duplication",
           2 * PAIRS);
  for (int round = 0; round < 3; round++) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int i = 0; i < 8; i++) post_mixed(pair % 2, 16'h0E00 + pair, 16'h0F00 + pair, 10000);
      ring_sq(pair % 2, 16'h0E00 + pair);
    end
    wait_cycles(3000);
  end
  wait_step("impaired SEND traffic", 600000);
  link_report("impaired SEND traffic");
  for (int d = 0; d < ENGINES; d++) begin
    tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
    set_stall(d, 0);
  end
  final_checks();
endtask
`TB_REGISTER_TEST(send_loss)

// Frames of one stream at the responder: arrival of each SEND and the ACKs that leave
bit     stream_on;
int     stream_beats     [2];
logic [1023:0] stream_head[2];
int     stream_rx_psn;
longint stream_arrival  [int];
longint stream_send_cycle[$];
int     stream_send_psn  [$];
longint stream_ack_cycle[$];
int     stream_ack_psn  [$];
int     stream_ack_nak  [$];

function automatic int frame_field(input logic [1023:0] head, input int first, input int bytes);
  int value = 0;
  for (int i = 0; i < bytes; i++) value = (value << 8) | int'(head[8*(first+i)+:8]);
  return value;
endfunction

// Keep the first two beats of a frame, which hold every header
function automatic void stream_keep_beat(input int side, input logic [511:0] data);
  if (stream_beats[side] == 0) stream_head[side] = '0;
  if (stream_beats[side] < 2) stream_head[side][512*stream_beats[side]+:512] = data;
  stream_beats[side]++;
endfunction

// Find the transport header from the tag and the EtherType
function automatic int transport_start(input logic [1023:0] head);
  int ip_start = frame_field(head, 12, 2) == ETHERTYPE_VLAN ? 18 : 14;
  return ip_start + (frame_field(head, ip_start - 2, 2) == ETHERTYPE_IPV6 ? 40 : 20) + 8;
endfunction

// Decode each frame at its last beat, because an ACK extension crosses the first beat boundary
// in every layout (nak_psn is bytes 63 to 65 of an untagged IPv4 frame)
always @(posedge clk) begin
  if (rx_tvalid[1] && rx_tready[1]) begin
    stream_keep_beat(0, rx_tdata[1]);
    if (rx_tlast[1]) begin
      automatic int start = transport_start(stream_head[0]);
      stream_rx_psn = frame_field(stream_head[0], start + 9, 3);
      if (stream_on && frame_field(stream_head[0], start, 1) <= OP_SEND_ONLY_IMM) begin
        if (!stream_arrival.exists(stream_rx_psn)) stream_arrival[stream_rx_psn] = cycle;
        stream_send_cycle.push_back(cycle);
        stream_send_psn.push_back(stream_rx_psn);
      end
      stream_beats[0] = 0;
    end
  end

  if (tx_tvalid[1] && tx_tready[1]) begin
    stream_keep_beat(1, tx_tdata[1]);
    if (tx_tlast[1]) begin
      automatic int start = transport_start(stream_head[1]);
      if (stream_on && frame_field(stream_head[1], start, 1) == OP_ACK) begin
        stream_ack_cycle.push_back(cycle);
        stream_ack_psn.push_back(frame_field(stream_head[1], start + 17, 3));
        stream_ack_nak.push_back(frame_field(stream_head[1], start + 16, 1) << 24 |
                                 frame_field(stream_head[1], start + 21, 3));
      end
      stream_beats[1] = 0;
    end
  end
end

// First ACK whose cumulative PSN covers a PSN, or -1
function automatic longint stream_acked(input int psn);
  foreach (stream_ack_psn[i]) begin
    if (((stream_ack_psn[i] - psn) & 24'hFFFFFF) < 24'h800000) return stream_ack_cycle[i];
  end
  return -1;
endfunction

task automatic test_send_stream();
  localparam int QP = 16'h0081;
  localparam int PEER = 16'h0181;
  localparam int SENDS = 32;
  localparam int LENGTH = 4096;
  localparam int FIRST_PSN = 24'h000100;
  longint arrival[SENDS];
  longint acked[SENDS];
  longint worst_wait = 0;
  logic [31:0] retransmitted;
  send_counters_t earlier;
  send_counters_t later;
  reset_both();
  setup_engines();
  large_regions(64'h0040_0000);
  connect(0, QP, PEER, 0, 2, FIRST_PSN);
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 1, 40);
  engine_enable(0);
  engine_enable(1);

  // Warm both contexts with one SEND
  post_send_recv(0, QP, PEER, 64);
  wait_step("warm-up SEND");
  quiesce();

  $display("tb: %0d receive WQEs posted, then %0d back-to-back %0d-byte SENDs at line rate", SENDS,
           SENDS, LENGTH);
  for (int i = 0; i < SENDS; i++) post_recv(1, PEER, LENGTH, 0);
  ring_recv(1, PEER);
  quiesce();
  read_send_counters(1, earlier);
  stream_on = 1'b1;
  for (int i = 0; i < SENDS; i++) post_send(0, QP, LENGTH, WQE_SEND, RING_NONE);
  ring_sq(0, QP);
  wait_step("SEND stream");
  quiesce();
  stream_on = 1'b0;
  read_send_counters(1, later);
  report_send_counters("SEND stream", earlier, later);
  reg_read(0, REG_RETX_PACKETS, retransmitted);
  check(retransmitted == 0 && later.nak_tx == earlier.nak_tx && later.rnr == earlier.rnr, $sformatf(
        "stream sent once, without a NAK (%0d resent, %0d NAKs)",
        retransmitted,
        counter_delta(
            later.nak_tx, earlier.nak_tx
        )
        ));

  // A SEND is acknowledged as soon as it is committed, so the ACK shows when it had its WQE
  for (int i = 0; i < SENDS; i++) begin
    int psn = (FIRST_PSN + 1 + i) & 24'hFFFFFF;
    arrival[i] = stream_arrival.exists(psn) ? stream_arrival[psn] : -1;
    acked[i]   = stream_acked(psn);
    if (arrival[i] < 0 || acked[i] < 0) begin
      fail($sformatf(
           "SEND %0d (PSN 0x%06h) arrived at %0d and was acknowledged at %0d",
           i,
           psn,
           arrival[i],
           acked[i]
           ));
      continue;
    end
    if (acked[i] - arrival[i] > worst_wait) worst_wait = acked[i] - arrival[i];
  end
  for (int i = 0; i < SENDS; i++) begin
    longint bound = arrival[i] + SEND_PREFETCHED_LIMIT;
    if (i >= 4 && acked[i-4] + MEMORY_LATENCY + SEND_REFILL_SLACK > bound)
      bound = acked[i-4] + MEMORY_LATENCY + SEND_REFILL_SLACK;
    if (i >= 1 && acked[i-1] + SEND_REFILL_SLACK > bound) bound = acked[i-1] + SEND_REFILL_SLACK;
    check(acked[i] <= bound, $sformatf(
          "SEND %0d acknowledged %0d cycles after it arrived, %0d after the fourth SEND before it, bound %0d",
          i,
          acked[i] - arrival[i],
          i >= 4 ? acked[i] - acked[i-4] : 0,
          bound - arrival[i]
          ));
  end
  $display(
      "tb: SEND stream: %0d SENDs acknowledged over %0d cycles (%0.1f payload bytes a cycle), longest wait %0d cycles",
      SENDS, acked[SENDS-1] - arrival[0],
      real'(SENDS * LENGTH) / real'(acked[SENDS-1] - arrival[0]), worst_wait);
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  final_checks();
endtask
`TB_REGISTER_TEST(send_stream)

// Poll a responder counter until it passes a value
task automatic wait_counter(input int e, input logic [15:0] addr, input logic [31:0] above,
                            input int limit, output logic [31:0] value);
  int waited = 0;
  do begin
    wait_cycles(100);
    waited += 100;
    reg_read(e, addr, value);
  end while (value <= above && waited < limit);
endtask

// NAKs of one syndrome naming a PSN, as seen leaving engine 1
function automatic int naks_seen(input int syndrome, input int psn);
  int count = 0;
  foreach (stream_ack_nak[i]) if (stream_ack_nak[i] == (syndrome << 24 | psn)) count++;
  return count;
endfunction

// Copies of a SEND packet that reached engine 1
function automatic int sends_seen(input int psn);
  int count = 0;
  foreach (stream_send_psn[i]) if (stream_send_psn[i] == psn) count++;
  return count;
endfunction

// Each RNR NAK naming psn is followed by the PSN again no sooner than the delay and no later
// than the larger of the delay and 256 ticks
task automatic check_rnr_waits(input int psn, input int delay);
  longint earliest = longint'(delay - 1) * TICK_CYCLES;
  longint latest = longint'((delay > 256 ? delay : 256) + 1) * TICK_CYCLES + RNR_WAIT_SLACK;
  int naks = 0;
  int waits = 0;
  foreach (stream_ack_nak[i]) begin
    longint again = -1;
    if (stream_ack_nak[i] != (SYNDROME_RNR << 24 | psn)) continue;
    naks++;
    foreach (stream_send_psn[j]) begin
      if (stream_send_psn[j] == psn && stream_send_cycle[j] > stream_ack_cycle[i]) begin
        again = stream_send_cycle[j];
        break;
      end
    end
    if (again < 0) continue;
    waits++;
    check(again - stream_ack_cycle[i] >= earliest && again - stream_ack_cycle[i] <= latest,
          $sformatf(
          "PSN 0x%06h sent again %0d cycles after its RNR NAK, expected %0d to %0d",
          psn,
          again - stream_ack_cycle[i],
          earliest,
          latest
          ));
  end

  // Fail on nothing captured, and allow only the last NAK to go without a resend
  check(waits > 0 && waits >= naks - 1, $sformatf(
        "PSN 0x%06h resent after %0d of its %0d RNR NAKs", psn, waits, naks));
endtask

task automatic test_send_rnr();
  localparam int LATE_QP = 16'h0091;
  localparam int LATE_PEER = 16'h0191;
  localparam int LIMIT_QP = 16'h0092;
  localparam int LIMIT_PEER = 16'h0192;
  localparam int LATE_PSN = 24'h000700;
  localparam int LIMIT_PSN = 24'h000900;
  localparam int LATE_LIMIT = 7;
  localparam int RNR_LIMIT = 2;
  localparam int RNR_DELAY = 32;
  send_counters_t earlier;
  send_counters_t later;
  int written[ENGINES];
  int waited = 0;
  reset_both();
  setup_engines();
  connect(0, LATE_QP, LATE_PEER, 0, 0, LATE_PSN);
  connect(0, LIMIT_QP, LIMIT_PEER, 0, 0, LIMIT_PSN);
  tb_qp_rnr(0, LATE_QP, LATE_LIMIT, RNR_DELAY);
  tb_qp_rnr(0, LIMIT_QP, RNR_LIMIT, RNR_DELAY);
  engine_enable(0);
  engine_enable(1);
  stream_on = 1'b1;

  $display("tb: SEND with no receive WQE, a WRITE with immediate behind it, RNR delay %0d ticks",
           RNR_DELAY);
  read_send_counters(1, earlier);
  for (int e = 0; e < ENGINES; e++) written[e] = tb_cq_written(e, CQN);
  post_send(0, LATE_QP, 1500);
  post_write(0, LATE_QP, 300, WQE_WRITE_IMM);

  // Post the receive WQE once the SEND has been refused after a wait
  while (naks_seen(SYNDROME_RNR, LATE_PSN) < 2 && waited < 60000) begin
    wait_cycles(50);
    waited += 50;
  end
  check(naks_seen(SYNDROME_RNR, LATE_PSN) >= 2, $sformatf(
        "SEND refused again after its RNR wait (%0d RNR NAKs for PSN 0x%06h)",
        naks_seen(
            SYNDROME_RNR, LATE_PSN
        ),
        LATE_PSN
        ));
  for (int e = 0; e < ENGINES; e++) begin
    check(tb_cq_written(e, CQN) == written[e], $sformatf(
          "engine %0d wrote no completion while the receive WQE was missing (%0d written)",
          e,
          tb_cq_written(
              e, CQN
          ) - written[e]
          ));
  end
  post_recv(1, LATE_PEER, 1600);
  wait_step("SEND after its late receive WQE", 100000);
  read_send_counters(1, later);
  report_send_counters("late receive WQE", earlier, later);
  check(counter_delta(later.rnr, earlier.rnr) >= 2 && later.timeouts == earlier.timeouts,
        $sformatf(
        "SEND resent after RNR waits, not by timeouts (RX_DROP_RNR +%0d, TIMEOUTS +%0d)",
        counter_delta(
            later.rnr, earlier.rnr
        ),
        counter_delta(
            later.timeouts, earlier.timeouts
        )
        ));
  check_rnr_waits(LATE_PSN, RNR_DELAY);
  quiesce();

  $display("tb: SEND whose receive WQE never comes, RNR retry limit %0d", RNR_LIMIT);
  read_send_counters(1, earlier);
  post_send(0, LIMIT_QP, 200);
  tb_send_give_up(0, LIMIT_QP);
  wait_step("SEND at the RNR retry limit", 200000);
  post_write(0, LIMIT_QP, 100);
  post_send(0, LIMIT_QP, 100);
  wait_step("WQEs after the RNR retry limit");
  quiesce();
  read_send_counters(1, later);
  report_send_counters("RNR retry limit", earlier, later);
  check(counter_delta(later.rnr, earlier.rnr) == RNR_LIMIT + 1 && naks_seen(
        SYNDROME_RNR, LIMIT_PSN) == RNR_LIMIT + 1 && sends_seen(LIMIT_PSN) == RNR_LIMIT + 1,
        $sformatf(
        "SEND sent %0d times and refused %0d times with %0d RNR NAKs, expected %0d each",
        sends_seen(
            LIMIT_PSN
        ),
        counter_delta(
            later.rnr, earlier.rnr
        ),
        naks_seen(
            SYNDROME_RNR, LIMIT_PSN
        ),
        RNR_LIMIT + 1
        ));
  check(later.timeouts == earlier.timeouts, $sformatf(
        "RNR waits are not timeouts (TIMEOUTS +%0d)", counter_delta(
        later.timeouts, earlier.timeouts)));
  check_rnr_waits(LIMIT_PSN, RNR_DELAY);
  stream_on = 1'b0;
  final_checks();
endtask
`TB_REGISTER_TEST(send_rnr)

task automatic test_send_msg_end();
  localparam int QP = 16'h00B1;
  localparam int PEER = 16'h01B1;
  localparam int SEND_QP = 16'h00B2;
  localparam int SEND_PEER = 16'h01B2;
  localparam int POOL_QPS_FULL = 40;
  localparam int POOL_QPS_CI = 33;
  localparam int MESSAGES = 9;
  localparam int FIRST_PSN = 24'h000400;
  localparam int TICK = 256;
  int pool_qps = $test$plusargs("ci") ? POOL_QPS_CI : POOL_QPS_FULL;
  int holes[$];
  int peers[$];
  longint selective_naks;
  send_counters_t earlier;
  send_counters_t later;
  reset_both();
  check_pool_registers();

  // Ticks of 256 cycles, so the held holes cost few retries
  setup_engines(TICK);
  connect(0, QP, PEER, 0, 0, FIRST_PSN);
  connect(0, SEND_QP, SEND_PEER, 0, 0, FIRST_PSN);
  for (int i = 0; i < pool_qps; i++) connect(0, 16'h0C00 + i, 16'h0D00 + i, 0, 0, FIRST_PSN);
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d single-packet WRITEs with immediate, the first lost", MESSAGES);
  read_send_counters(1, earlier);
  tb_link_drop_psn(0, PEER, FIRST_PSN, 1);
  for (int i = 0; i < MESSAGES; i++) post_write(0, QP, 64, WQE_WRITE_IMM, RING_NONE);
  ring_sq(0, QP);
  wait_step("message ends behind a lost one");
  read_send_counters(1, later);
  report_send_counters("message ends behind a lost one", earlier, later);
  check(later.resource == earlier.resource && later.timeouts == earlier.timeouts, $sformatf(
        "eight out-of-order message ends held and the lost one resent at once (%0d refused, %0d timeouts)",
        counter_delta(
            later.resource, earlier.resource
        ),
        counter_delta(
            later.timeouts, earlier.timeouts
        )
        ));
  quiesce();

  $display("tb: %0d single-packet SENDs, the first lost", MESSAGES);
  tb_link_drop_psn(0, SEND_PEER, FIRST_PSN, 1);
  for (int i = 0; i < MESSAGES; i++) begin
    post_recv(1, SEND_PEER, 100, 0);
    post_send(0, SEND_QP, 64, i % 2 ? WQE_SEND_IMM : WQE_SEND, RING_NONE);
  end
  ring_recv(1, SEND_PEER);
  ring_sq(0, SEND_QP);
  wait_step("SENDs behind a lost one");
  quiesce();

  $display("tb: message-end pool full: %0d QPs with %0d WRITEs with immediate behind a held hole",
           pool_qps, MESSAGES - 1);
  read_send_counters(1, earlier);
  selective_naks = tb_link_count(1, LINK_SELECTIVE_NAKS);
  for (int i = 0; i < pool_qps; i++) begin
    holes.push_back(FIRST_PSN);
    peers.push_back(16'h0D00 + i);
    tb_link_drop_psn(0, 16'h0D00 + i, FIRST_PSN, -1);
    for (int j = 0; j < MESSAGES; j++)
    post_write(0, 16'h0C00 + i, 32 + j, WQE_WRITE_IMM, RING_NONE);
  end
  for (int i = 0; i < pool_qps; i++) ring_sq(0, 16'h0C00 + i);
  wait_holes(0, peers, holes, MESSAGES);
  wait_cycles(3000);
  read_send_counters(1, later);
  report_send_counters("message-end pool full", earlier, later);
  selective_naks = tb_link_count(1, LINK_SELECTIVE_NAKS) - selective_naks;
  $display("tb: message-end pool full: %0d selective NAKs", selective_naks);
  check(later.resource != earlier.resource, $sformatf(
        "%0d out-of-order message ends exceed the pool less its kept record, so some are refused (%0d)",
        pool_qps * (MESSAGES - 1),
        counter_delta(
            later.resource, earlier.resource
        )
        ));
  check(selective_naks == counter_delta(later.resource, earlier.resource), $sformatf(
        "one selective NAK for each refused message end (%0d NAKs, %0d refused)", selective_naks,
        counter_delta(
            later.resource, earlier.resource
        )
        ));
  check(later.qp_errors == earlier.qp_errors, "no QP error while the record pool is full");
  check_pool_free(1, POOL_MESSAGE_ENDS, 1, "message-end pool full");

  $display("tb: open the holes");
  tb_link_drop_clear(0);
  wait_step("message-end pool drained", 400000);
  quiesce();
  check_pools_full("after the message ends");
  final_checks();
endtask
`TB_REGISTER_TEST(send_msg_end)

task automatic test_send_flush();
  localparam int MODIFY_QP = 16'h00A1;
  localparam int MODIFY_PEER = 16'h01A1;
  localparam int LONG_QP = 16'h00A2;
  localparam int LONG_PEER = 16'h01A2;
  localparam int DEAD_QP = 16'h00A3;
  localparam int DEAD_PEER = 16'h01A3;
  localparam int SPARE_QP = 16'h00A4;
  localparam int SPARE_PEER = 16'h01A4;
  send_counters_t earlier;
  send_counters_t later;
  reset_both();
  setup_engines();
  connect(0, MODIFY_QP, MODIFY_PEER, 0, 0);
  connect(0, LONG_QP, LONG_PEER, 0, 1);
  connect(0, DEAD_QP, DEAD_PEER, 0, 0, -1, -1, 2);

  // Every responder QP of the test ends in error, so an idle pair stays READY for the window probe
  connect(0, SPARE_QP, SPARE_PEER, 0, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: responder QP moved to error with receive WQEs posted");
  for (int i = 0; i < 5; i++) post_recv(1, MODIFY_PEER, 1000, 0);
  ring_recv(1, MODIFY_PEER);
  post_send(0, MODIFY_QP, 700);
  post_send(0, MODIFY_QP, 1000, WQE_SEND_IMM);
  post_write(1, MODIFY_PEER, 500);
  wait_step("SENDs before the error");
  quiesce();
  read_send_counters(1, earlier);

  // Expect the flush before MODIFY starts, since its entries can be written before it returns
  tb_qp_fail(1, MODIFY_PEER);
  modify_state(1, MODIFY_PEER, 2);
  wait_step("receive WQEs flushed by MODIFY");

  $display("tb: send and receive WQEs posted after the error");
  post_write(1, MODIFY_PEER, 200, WQE_WRITE, RING_NONE);
  post_send(1, MODIFY_PEER, 300, WQE_SEND, RING_NONE);
  post_write(1, MODIFY_PEER, 400, WQE_WRITE_IMM);
  post_recv(1, MODIFY_PEER, 500, 0);
  post_recv(1, MODIFY_PEER, 500);
  wait_step("WQEs posted after the error");
  read_send_counters(1, later);
  check(counter_delta(later.qp_errors, earlier.qp_errors) == 1, $sformatf(
        "MODIFY to ERROR counted once in QP_ERRORS (%0d)",
        counter_delta(
            later.qp_errors, earlier.qp_errors
        )
        ));
  quiesce();

  $display("tb: SEND longer than its receive buffer");
  read_send_counters(1, earlier);
  for (int i = 0; i < 3; i++) post_recv(1, LONG_PEER, 500);
  post_send(0, LONG_QP, 1000);
  wait_step("SEND longer than its buffer");
  post_write(0, LONG_QP, 100);
  wait_step("WQE after the invalid request");
  read_send_counters(1, later);
  check(counter_delta(later.access, earlier.access) == 1, $sformatf(
        "one invalid-request NAK counted in RX_ACCESS_ERRORS (%0d)",
        counter_delta(
            later.access, earlier.access
        )
        ));
  quiesce();

  $display("tb: SEND to a responder QP already in error");
  read_send_counters(1, earlier);
  post_recv(1, DEAD_PEER, 100, 0);
  post_recv(1, DEAD_PEER, 100);
  tb_qp_fail(1, DEAD_PEER);
  modify_state(1, DEAD_PEER, 2);
  post_send(0, DEAD_QP, 100);
  wait_step("SEND to a QP in error", 200000);
  post_send(0, DEAD_QP, 100);
  wait_step("SEND after the retry limit");
  read_send_counters(1, later);
  check(later.qp_state != earlier.qp_state && later.nak_tx == earlier.nak_tx, $sformatf(
        "responder in error dropped the SEND without a NAK (%0d dropped, %0d NAKs)",
        counter_delta(
            later.qp_state, earlier.qp_state
        ),
        counter_delta(
            later.nak_tx, earlier.nak_tx
        )
        ));
  final_checks();
endtask
`TB_REGISTER_TEST(send_flush)

import "DPI-C" function int tb_send_inject(
  input int d,
  input int qpn,
  input int psn,
  input int opcode,
  input int ssn,
  input int imm,
  input int key,
  input longint va,
  input int len,
  input int first,
  input int count,
  input longint cycle,
  input int place
);

// SEND that the bench sends for a silent engine-0 QP, packet range and model expectation chosen
int unsigned bench_psn[int];
int unsigned bench_ssn[int];

task automatic bench_send(input int qpn, input int len, input int opcode = WQE_SEND,
                          input bit place = 1, input int first = 0, input int count = 1 << 20,
                          input bit advance = 1);
  longint va = buffer(0, len);
  int packets = tb_send_inject(
      0,
      qpn,
      int'(bench_psn[qpn]),
      opcode,
      int'(bench_ssn[qpn]),
      int'($urandom),
      data_key[0],
      va,
      len,
      first,
      count,
      cycle,
      int'(place)
  );
  if (advance) begin
    bench_psn[qpn] += packets;
    bench_ssn[qpn]++;
  end
endtask

task automatic test_send_recv();
  localparam int QP = 16'h00C1;
  localparam int PEER = 16'h01C1;
  localparam int FLUSH_QP = 16'h00C2;
  localparam int FLUSH_PEER = 16'h01C2;
  localparam int SPARE_QP = 16'h00C3;
  localparam int SPARE_PEER = 16'h01C3;
  localparam int FIRST_PSN = 24'h000500;
  int lengths[$] = '{1, 7, 64, 1023, 1024, 1025, 2055, 3077};
  send_counters_t earlier;
  send_counters_t later;
  logic [31:0] duplicates;
  logic [31:0] duplicates_after;
  int written;
  reset_both();
  setup_engines();
  connect(0, QP, PEER, 0, 0, FIRST_PSN);
  connect(0, FLUSH_QP, FLUSH_PEER, 0, 0, FIRST_PSN);
  connect(0, SPARE_QP, SPARE_PEER, 0, 0);

  // The bench sends in place of engine 0's QPs, which stay in RESET and drop the ACKs, so
  // only the idle pair is left READY on both engines for the window probe
  tb_qp_state(0, QP, 0);
  tb_qp_state(0, FLUSH_QP, 0);
  relax(0, QP);
  relax(0, FLUSH_QP);
  bench_psn[QP] = FIRST_PSN;
  bench_ssn[QP] = 0;
  engine_enable(0);
  engine_enable(1);
  stream_on = 1'b1;
  read_send_counters(1, earlier);

  $display("tb: SENDs of 1 byte to 3 MTU + 5 from the bench, with and without immediate");
  foreach (lengths[i]) begin
    post_recv(1, PEER, lengths[i] + int'($urandom % 100));
    bench_send(QP, lengths[i], i % 2 ? WQE_SEND_IMM : WQE_SEND);
  end
  post_recv(1, PEER, 5000, 1, straddle(1, 0, 1111, 5000));
  bench_send(QP, 5000, WQE_SEND_IMM);
  wait_step("bench SENDs");
  read_send_counters(1, later);
  check(
      later.nak_tx == earlier.nak_tx && later.rnr == earlier.rnr && later.resource ==
        earlier.resource,
      "no bench SEND refused or NAKed");

  $display("tb: two SENDs arriving in reverse order, then a duplicate");
  post_recv(1, PEER, 600, 0);
  post_recv(1, PEER, 600);
  wait_cycles(1000);
  begin
    int psn = int'(bench_psn[QP]);
    int ssn = int'(bench_ssn[QP]);
    longint first_va = buffer(0, 500);
    longint second_va = buffer(0, 400);
    void'(tb_send_inject(0, QP, psn, WQE_SEND, ssn, 0, data_key[0], first_va, 500, 0, 0, cycle, 1));
    void'(tb_send_inject(
        0, QP, psn + 1, WQE_SEND_IMM, ssn + 1, 77, data_key[0], second_va, 400, 0, 1, cycle, 1
    ));
    wait_cycles(200);
    void'(tb_send_inject(0, QP, psn, WQE_SEND, ssn, 0, data_key[0], first_va, 500, 0, 1, cycle, 0));
    bench_psn[QP] += 2;
    bench_ssn[QP] += 2;
    wait_step("SENDs in reverse order");
    reg_read(1, REG_RX_DUPLICATES, duplicates);
    void'(tb_send_inject(
        0, QP, psn + 1, WQE_SEND_IMM, ssn + 1, 77, data_key[0], second_va, 400, 0, 1, cycle, 0
    ));
    wait_cycles(1000);
    reg_read(1, REG_RX_DUPLICATES, duplicates_after);
    check(duplicates_after == duplicates + 1, $sformatf(
          "duplicate SEND counted once and not placed again (RX_DUPLICATES +%0d)",
          duplicates_after - duplicates
          ));
  end

  $display("tb: SEND with no receive WQE posted, sent again once the WQE is posted");
  read_send_counters(1, earlier);
  written = tb_cq_written(1, CQN);
  bench_send(QP, 300, WQE_SEND, 0, 0, 1 << 20, 0);
  wait_cycles(2000);
  read_send_counters(1, later);
  check(later.rnr == earlier.rnr + 1 && later.nak_tx == earlier.nak_tx + 1 && naks_seen(
        SYNDROME_RNR, int'(bench_psn[QP])) != 0, $sformatf(
        "receiver-not-ready NAK for PSN 0x%06h (RX_DROP_RNR +%0d, NAK_TX +%0d)",
        bench_psn[QP],
        counter_delta(
            later.rnr, earlier.rnr
        ),
        counter_delta(
            later.nak_tx, earlier.nak_tx
        )
        ));
  check(tb_cq_written(1, CQN) == written, "no receive completion for the refused SEND");
  post_recv(1, PEER, 300);
  wait_cycles(1000);
  bench_send(QP, 300);
  wait_step("SEND after its receive WQE");

  $display("tb: SEND longer than its receive buffer, then receive WQEs flushed");
  read_send_counters(1, earlier);
  post_recv(1, PEER, 500, 0);
  post_recv(1, PEER, 500, 0);
  post_recv(1, PEER, 500);
  wait_cycles(1000);
  bench_send(QP, 900);
  wait_step("SEND longer than its buffer");
  post_recv(1, PEER, 500);
  wait_step("receive WQE posted after the error");
  read_send_counters(1, later);
  check(later.access == earlier.access + 1 && naks_seen(SYNDROME_INVALID, int'(bench_psn[QP]) - 1) != 0,
        $sformatf(
        "invalid-request NAK for the long SEND (RX_ACCESS_ERRORS +%0d)",
        counter_delta(
            later.access, earlier.access
        )
        ));

  $display("tb: responder QP moved to error by MODIFY with receive WQEs posted");
  for (int i = 0; i < 4; i++) post_recv(1, FLUSH_PEER, 100, 0);
  ring_recv(1, FLUSH_PEER);
  wait_cycles(1000);
  tb_qp_fail(1, FLUSH_PEER);
  modify_state(1, FLUSH_PEER, 2);
  wait_step("receive WQEs flushed by MODIFY");
  post_recv(1, FLUSH_PEER, 100);
  wait_step("receive WQE posted after MODIFY");
  stream_on = 1'b0;
  final_checks();
endtask
`TB_REGISTER_TEST(send_recv)
