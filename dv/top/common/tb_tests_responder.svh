// Responder commit, placement and receive-path tests of the two-engine testbench

import "DPI-C" function void tb_page_invalid(
  input int engine,
  input int key,
  input longint va
);
import "DPI-C" function void tb_link_inject_packet(
  input int d,
  input longint cycle,
  input int opcode,
  input int qpn,
  input int psn,
  input int pay_len,
  input int damage
);
import "DPI-C" function void tb_link_inject_raw(
  input int d,
  input longint cycle,
  input bit [511:0] data,
  input int len
);

// Damage of a bench packet (tb_link.c)
localparam int DAMAGE_NONE = 0;
localparam int DAMAGE_CRC = 1;
localparam int DAMAGE_MAC = 2;
localparam int DAMAGE_SHORT = 3;
localparam int DAMAGE_LONG = 4;

localparam int OP_CNP = 'h12;
localparam int SYNDROME_ACCESS = 3;
localparam int SYNDROME_SELECTIVE = 5;
localparam int STATUS_LOCAL_ACCESS = 2;
localparam int DROP_RUNT = 1;
localparam int STATE_RESET = 0;
localparam int RESPONDER_MTU = 1024;

// Regions the tests build with a page-table hole or without local_write
localparam int HOLE_REGION = 7;
localparam int NO_WRITE_REGION = 8;
localparam longint HOLE_OFFSET = 64'h00A0_0000_0000;
localparam longint NO_WRITE_OFFSET = 64'h00B0_0000_0000;
localparam longint PAGE_BYTES = 64'd4096;

// Receive port of each engine: cycle of the last beat taken, and the beats of the frame in progress
longint port_last_beat[ENGINES];
int port_frame_beats[ENGINES];
int port_last_frame_beats[ENGINES];
longint port_frames[ENGINES];
longint port_beats[ENGINES];

for (genvar e = 0; e < ENGINES; e++) begin : g_port_watch
  always @(posedge clk) begin
    if (rx_tvalid[e] && rx_tready[e]) begin
      port_last_beat[e] <= cycle;
      port_beats[e] <= port_beats[e] + 1;
      if (rx_tlast[e]) begin
        port_last_frame_beats[e] <= port_frame_beats[e] + 1;
        port_frame_beats[e] <= 0;
        port_frames[e] <= port_frames[e] + 1;
      end else begin
        port_frame_beats[e] <= port_frame_beats[e] + 1;
      end
    end
  end
end

// Set the read and write latency ranges of one engine's host memory
task automatic set_memory_latency(input int e, input int read_min, input int read_max,
                                  input int write_min, input int write_max);
  if (e == 0) begin
    g_engine[0].u_mem.read_latency  = read_min;
    g_engine[0].u_mem.read_spread   = read_max - read_min;
    g_engine[0].u_mem.write_latency = write_min;
    g_engine[0].u_mem.write_spread  = write_max - write_min;
  end else begin
    g_engine[1].u_mem.read_latency  = read_min;
    g_engine[1].u_mem.read_spread   = read_max - read_min;
    g_engine[1].u_mem.write_latency = write_min;
    g_engine[1].u_mem.write_spread  = write_max - write_min;
  end
endtask

task automatic restore_memory(input int e);
  set_memory_latency(e, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY);
  set_stall(e, 0);
endtask

task automatic report_port(input int e, input string what);
  $display("tb: %s: engine %0d receive port tready %0b tvalid %0b, %0d beats into a frame, last beat taken at cycle %0d",
           what, e, rx_tready[e], rx_tvalid[e], port_frame_beats[e], port_last_beat[e]);
endtask

// Wait for the model's completions and end the test at the first miss, with the receive port's
// state in the log
task automatic wait_answered_all(input string what, input int limit);
  wait_complete(what, limit);
  if (tb_outstanding(0) + tb_outstanding(1) != 0) begin
    report_port(0, what);
    report_port(1, what);
    $display("tb: stopping after %s, since the later steps build on it", what);
    finish_test();
  end
endtask

// Region of 4 KB pages on engine e with the given rights, one page of it unmapped when hole_page
// is 0 or more
task automatic region_with_hole(input int e, input int index, input int rights, input longint va,
                                input int pages, input int hole_page, output int key);
  bit [255:0] words;
  key = tb_region(e, index, PD, rights, va, PAGE_BYTES * pages, 0, words);
  if (hole_page >= 0) tb_page_invalid(e, key, va + PAGE_BYTES * hole_page);
  table_write(e, 0, index, words, 8);
endtask

// Atomic whose result goes to a chosen local buffer and key
task automatic post_atomic_into(input int e, input int qpn, input int opcode, input longint raddr,
                                input longint compare, input longint swap_add,
                                input longint laddr, input int lkey, input ring_e ring = RING_SQ);
  bit [511:0] record;
  int index = int'(sq_producer[e][qpn] & 16'hFFFF);
  void'(tb_wqe(e, qpn, index, opcode, 0, 8, laddr, raddr, data_key[1-e], lkey, 0, record));
  tb_wqe_operands(e, qpn, index, compare, swap_add);
  record[447:384] = compare;
  record[511:448] = swap_add;
  sq_producer[e][qpn]++;
  ring_posted(e, qpn, ring, record);
endtask

// ACK-opcode frames engine 1 sent since a mark: ACKs whose cumulative PSN is psn, and NAKs of a
// syndrome that name psn
function automatic int acks_covering(input int mark, input int psn);
  int count = 0;
  for (int i = mark; i < stream_ack_nak.size(); i++) begin
    if ((stream_ack_nak[i] >> 24) == 0 && stream_ack_psn[i] == (psn & 24'hFFFFFF)) count++;
  end
  return count;
endfunction

function automatic int naks_since(input int mark, input int syndrome, input int psn);
  int count = 0;
  for (int i = mark; i < stream_ack_nak.size(); i++) begin
    if (stream_ack_nak[i] == (syndrome << 24 | (psn & 24'hFFFFFF))) count++;
  end
  return count;
endfunction

// Responder QPs of WRITEs, fetch-and-adds and compare-and-swaps on words of their own region
localparam int GATE_QP = 16'h0300;
localparam int GATE_PEER = 16'h0400;
localparam int GATE_SLOTS = 4;

longint gate_slots[int][$];

task automatic gate_rounds(input string what, input int qp_count, input int rounds);
  for (int round = 0; round < rounds; round++) begin
    int messages = 0;
    for (int q = 0; q < qp_count; q++) begin
      int count = 1 + int'($urandom % 6);
      for (int m = 0; m < count; m++) begin
        longint slot = gate_slots[q][$urandom%GATE_SLOTS];
        longint value = tb_model_value(1, data_key[1], slot);
        case ($urandom % 4)
          0: post_write(0, GATE_QP + q, 1 + int'($urandom % (3 * RESPONDER_MTU)), WQE_WRITE, RING_NONE);
          1: post_write(0, GATE_QP + q, 1 + int'($urandom % (3 * RESPONDER_MTU)), WQE_WRITE_IMM, RING_NONE);
          2: post_atomic(0, GATE_QP + q, WQE_FETCH_ADD, slot, 0, longint'($urandom), RING_NONE);
          default: post_atomic(0, GATE_QP + q, WQE_CMP_SWAP, slot, $urandom % 2 ? value : value + 1,
                               {$urandom, $urandom}, RING_NONE);
        endcase
        messages++;
      end
    end
    for (int q = 0; q < qp_count; q++) ring_sq(0, GATE_QP + q);
    $display("tb: %s, round %0d: %0d WRITEs and atomics on %0d QPs", what, round, messages,
             qp_count);
    wait_answered_all($sformatf("%s, round %0d", what, round), 300000);
  end
endtask

// WRITEs and atomics at line rate must never stop the responder's receive port
task automatic test_rsp_atomic_gate();
  int qp_count = sized(24, 3);
  reset_both();
  setup_read_engines();
  for (int q = 0; q < qp_count; q++) begin
    connect(0, GATE_QP + q, GATE_PEER + q, QP_READ_ATOMIC, 0);
    for (int s = 0; s < GATE_SLOTS; s++) gate_slots[q].push_back(atomic_slot(1));
  end
  engine_enable(0);
  engine_enable(1);

  // Run fast memory at line rate in the full form only
  if (!ci_form) begin
    set_memory_latency(1, 20, 30, 20, 30);
    gate_rounds("memory at 20 to 30 cycles", qp_count, 6);
    quiesce();
  end

  // Slow memory with gaps, and a stalling transmit port, on three QPs
  set_memory_latency(1, 100, 400, 100, 400);
  set_stall(1, 20);
  tb_link_config(1, 0, 0, 0, 0, 0, 0, 0, 60, 0, 0, 40);
  gate_rounds("memory at 100 to 400 cycles with gaps", 3, sized(8, 4));
  restore_memory(1);
  tb_link_config(1, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  final_checks();
endtask
`TB_REGISTER_TEST(rsp_atomic_gate)

// A SEND_LAST refused for want of a message-end record must still be placed later
localparam int REFUSE_QP = 16'h0310;
localparam int REFUSE_PEER = 16'h0410;
localparam int QP_MESSAGE_ENDS = 8;

task automatic test_send_end_refused();
  int rounds = sized(6, 2);
  reset_both();
  setup_engines();
  connect(0, REFUSE_QP, REFUSE_PEER, 0, 0);
  engine_enable(0);
  engine_enable(1);
  for (int r = 0; r < rounds; r++) post_recv(1, REFUSE_PEER, 3 * RESPONDER_MTU);
  wait_cycles(3000);
  stream_on = 1'b1;

  for (int round = 0; round < rounds; round++) begin
    int first_psn = tb_model_next_psn(0, REFUSE_QP);
    int last_psn = (first_psn + QP_MESSAGE_ENDS + 2) & 24'hFFFFFF;
    int mark = stream_ack_nak.size();

    // Lose the WRITE at epsn and its first resend, so eight WRITEs with immediate hold every
    // message-end record the QP may take, and the SEND behind them arrives out of order
    $display("tb: round %0d: WRITE at PSN 0x%06h lost twice, %0d WRITEs with immediate, then a SEND of two packets",
             round, first_psn, QP_MESSAGE_ENDS);
    tb_link_drop_psn(0, REFUSE_PEER, first_psn, 2);
    post_write(0, REFUSE_QP, 64, WQE_WRITE, RING_NONE);
    for (int i = 0; i < QP_MESSAGE_ENDS; i++) post_write(0, REFUSE_QP, 8 + i, WQE_WRITE_IMM, RING_NONE);
    post_send(0, REFUSE_QP, RESPONDER_MTU + 1 + int'($urandom % (RESPONDER_MTU - 1)), WQE_SEND,
              RING_NONE);
    ring_sq(0, REFUSE_QP);
    wait_answered_all($sformatf("SEND behind held message ends, round %0d", round), 200000);
    $display("tb: round %0d: %0d selective NAKs named the SEND_LAST at PSN 0x%06h", round,
             naks_since(mark, SYNDROME_SELECTIVE, last_psn), last_psn);
    quiesce();
  end
  stream_on = 1'b0;
  final_checks();
endtask
`TB_REGISTER_TEST(send_end_refused)

// A WRITE into a page whose page-table entry is not valid must be refused with an access NAK
localparam int HOLE_QP = 16'h0320;
localparam int HOLE_PEER = 16'h0420;

task automatic test_write_page_invalid();
  int qp_count = sized(6, 2);
  longint hole_va = VA_BASE + 64'h0100_0000_0000 + HOLE_OFFSET;
  int hole_key;
  reset_both();
  setup_engines();
  region_with_hole(1, HOLE_REGION, RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE, hole_va, 4, 2, hole_key);
  for (int q = 0; q < qp_count; q++) connect(0, HOLE_QP + q, HOLE_PEER + q, 0, 0);
  engine_enable(0);
  engine_enable(1);
  stream_on = 1'b1;

  for (int q = 0; q < qp_count; q++) begin
    int len = 1 + int'($urandom % 500);
    longint target = hole_va + 2 * PAGE_BYTES + longint'($urandom % (PAGE_BYTES - len));
    int bad_psn;
    int mark;

    // Open the QP with a WRITE to a mapped page of the region
    post_write(0, HOLE_QP + q, 100, WQE_WRITE, RING_SQ, hole_key, hole_va + 64 * q);
    wait_answered_all($sformatf("QP 0x%04h WRITE to a mapped page", HOLE_QP + q), 100000);
    quiesce(1000);

    bad_psn = tb_model_next_psn(0, HOLE_QP + q);
    mark = stream_ack_nak.size();
    $display("tb: QP 0x%04h WRITE of %0d bytes at PSN 0x%06h into the unmapped page, then a WRITE after it",
             HOLE_QP + q, len, bad_psn);
    post_write(0, HOLE_QP + q, len, WQE_WRITE, RING_NONE, hole_key, target);
    post_write(0, HOLE_QP + q, 100);
    wait_answered_all($sformatf("QP 0x%04h WRITE into the unmapped page", HOLE_QP + q), 100000);
    quiesce(1000);
    check(acks_covering(mark, bad_psn) == 0, $sformatf(
          "QP 0x%04h: no ACK covers the refused WRITE at PSN 0x%06h (%0d seen)", HOLE_QP + q, bad_psn,
          acks_covering(mark, bad_psn)));
    check(naks_since(mark, SYNDROME_ACCESS, bad_psn) != 0, $sformatf(
          "QP 0x%04h: access NAK names the WRITE's PSN 0x%06h (NAKs naming the next PSN: %0d)",
          HOLE_QP + q, bad_psn, naks_since(mark, SYNDROME_ACCESS, bad_psn + 1)));
  end
  stream_on = 1'b0;
  final_checks();
endtask
`TB_REGISTER_TEST(write_page_invalid)

// READ and atomic results that fail their translation complete with a local access error
localparam int RESULT_QP = 16'h0330;
localparam int RESULT_PEER = 16'h0430;

task automatic test_read_result_access();
  int qp_count = sized(8, 4);
  longint no_write_va = VA_BASE + NO_WRITE_OFFSET;
  longint hole_va = VA_BASE + HOLE_OFFSET;
  int no_write_key;
  int hole_key;
  reset_both();
  setup_read_engines();
  region_with_hole(0, NO_WRITE_REGION, RIGHT_REMOTE_READ, no_write_va, 8, -1, no_write_key);
  region_with_hole(0, HOLE_REGION, RIGHT_LOCAL_WRITE, hole_va, 2, 1, hole_key);
  for (int q = 0; q < 2 * qp_count; q++) begin
    connect(0, RESULT_QP + q, RESULT_PEER + q, QP_READ_ATOMIC, 0);
    relax(1, RESULT_PEER + q);
  end
  engine_enable(0);
  engine_enable(1);

  // Case 1: READs into a region without local_write, each followed by a WRITE
  $display("tb: %0d READs of 1 to 2 MTU into a region without local_write, each followed by a WRITE",
           qp_count);
  for (int q = 0; q < qp_count; q++) begin
    int len = RESPONDER_MTU + int'($urandom % (RESPONDER_MTU + 1));
    post_read(0, RESULT_QP + q, len, no_write_va + 64'(q) * 2 * RESPONDER_MTU + longint'($urandom % 64),
              -1, RING_NONE, 0, no_write_key);
    post_write(0, RESULT_QP + q, 200, WQE_WRITE, RING_NONE);
  end
  for (int q = 0; q < qp_count; q++) ring_sq(0, RESULT_QP + q);
  wait_answered_all("READs into a region without local_write", 200000);

  // Case 2: after a WRITE, a fetch-and-add whose result page is unmapped
  $display("tb: %0d fetch-and-adds whose result page is unmapped, each after a WRITE", qp_count);
  for (int q = qp_count; q < 2 * qp_count; q++) post_write(0, RESULT_QP + q, 300);
  wait_answered_all("WRITEs ahead of the atomics", 200000);
  for (int q = qp_count; q < 2 * qp_count; q++) begin
    post_atomic_into(0, RESULT_QP + q, WQE_FETCH_ADD, atomic_slot(1), 0, 64'h10 + q,
                     hole_va + PAGE_BYTES + 64'(8 * q), hole_key, RING_NONE);
    post_write(0, RESULT_QP + q, 200, WQE_WRITE, RING_NONE);
  end
  for (int q = qp_count; q < 2 * qp_count; q++) ring_sq(0, RESULT_QP + q);
  wait_answered_all("fetch-and-adds into an unmapped result page", 200000);
  final_checks();
endtask
`TB_REGISTER_TEST(read_result_access)

// READs and atomics that read the responder's RAMs a cycle or more after they were addressed
localparam int RAM_QP = 16'h0340;
localparam int RAM_PEER = 16'h0440;

task automatic check_qp_errors(input string what);
  for (int e = 0; e < ENGINES; e++) begin
    logic [31:0] value;
    reg_read(e, REG_QP_ERRORS, value);
    check(value == 0, $sformatf("%s: engine %0d QP_ERRORS %0d, expected 0", what, e, value));
  end
endtask

task automatic test_ram_read_data();
  int batches = sized(4, 2);
  longint shared_target;
  reset_both();
  setup_read_engines();
  for (int q = 0; q < 3; q++) connect(0, RAM_QP + q, RAM_PEER + q, QP_READ_ATOMIC, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: READs of 1 byte to 3 MTU on one QP, at most 4 unanswered");
  for (int b = 0; b < batches; b++) begin
    for (int i = 0; i < 4; i++) post_read(0, RAM_QP, 1 + int'($urandom % (3 * RESPONDER_MTU)), -1,
                                        -1, RING_NONE);
    ring_sq(0, RAM_QP);
    wait_answered_all($sformatf("READ batch %0d", b), 100000);
  end
  check_qp_errors("READs on one QP");

  $display("tb: 16 READs on two QPs at once");
  for (int i = 0; i < 16; i++) post_read(0, RAM_QP + 1 + i % 2, 1 + int'($urandom % (3 * RESPONDER_MTU)),
                                         -1, -1, RING_NONE);
  ring_sq(0, RAM_QP + 1);
  ring_sq(0, RAM_QP + 2);
  wait_answered_all("READs on two QPs", 200000);
  check_qp_errors("READs on two QPs");

  $display("tb: 8 fetch-and-adds and compare-and-swaps, all unanswered at once");
  for (int b = 0; b < batches / 2; b++) begin
    for (int i = 0; i < 8; i++) begin
      longint slot = atomic_slot(1);
      if (i % 2) post_atomic(0, RAM_QP, WQE_CMP_SWAP, slot, tb_model_value(1, data_key[1], slot),
                             64'h5A5A_0000 + i, RING_NONE);
      else post_atomic(0, RAM_QP, WQE_FETCH_ADD, slot, 0, 64'h100 + i, RING_NONE);
    end
    ring_sq(0, RAM_QP);
    wait_answered_all($sformatf("atomic batch %0d", b), 100000);
  end
  check_qp_errors("atomics");

  // A READ held ahead of epsn behind a lost WRITE to the same bytes runs once the WRITE lands
  $display("tb: READ held behind a lost WRITE to the same bytes");
  shared_target = buffer(1, 600);
  tb_link_drop_psn(0, RAM_PEER, tb_model_next_psn(0, RAM_QP), 1);
  post_write(0, RAM_QP, 512, WQE_WRITE, RING_NONE, -1, shared_target);
  post_read(0, RAM_QP, 512, -1, shared_target, RING_NONE);
  ring_sq(0, RAM_QP);
  wait_answered_all("READ behind a lost WRITE", 100000);
  tb_link_drop_clear(0);
  check_qp_errors("READ behind a lost WRITE");
  final_checks();
endtask
`TB_REGISTER_TEST(ram_read_data)

// Frames for a QP in RESET: damaged short ones leave no trace, a whole packet counts once
localparam int RESET_QP = 16'h0350;
localparam int RESET_PEER = 16'h0450;

task automatic injected_drop(input string what, input int opcode, input int pay_len,
                             input int damage, input int expected);
  logic [31:0] old_count;
  logic [31:0] new_count;
  reg_read(0, REG_RX_DROP_QP_STATE, old_count);
  tb_link_inject_packet(1, cycle, opcode, RESET_QP, 24'h000100, pay_len, damage);
  wait_cycles(400);
  reg_read(0, REG_RX_DROP_QP_STATE, new_count);
  check(new_count - old_count == 32'(expected), $sformatf(
        "%s for a QP in RESET moves RX_DROP_QP_STATE by %0d, expected %0d", what, new_count - old_count,
        expected));
endtask

task automatic test_drop_qp_state_count();
  int opcodes[4] = '{OP_ACK, OP_CNP, OP_READ_RESP, OP_ATOMIC_RESP};
  string names[4] = '{"ACK", "CNP", "READ response", "atomic response"};
  string damages[5] = '{"", "bad CRC", "MAC error", "short of its IP length", "past its IP length"};
  reset_both();
  setup_read_engines();
  connect(0, RESET_QP, RESET_PEER, QP_READ_ATOMIC, 0);
  engine_enable(0);
  engine_enable(1);
  modify_state(0, RESET_QP, STATE_RESET);
  relax(0, RESET_QP);
  relax(1, RESET_PEER);

  foreach (opcodes[i]) begin
    int pay_len = opcodes[i] == OP_READ_RESP ? 100 : 0;
    for (int damage = DAMAGE_CRC; damage <= DAMAGE_LONG; damage++) begin
      injected_drop($sformatf("%s with %s", names[i], damages[damage]), opcodes[i], pay_len, damage,
                    0);
    end
  end
  injected_drop("ACK", OP_ACK, 0, DAMAGE_NONE, 1);
  injected_drop("READ response of 3 beats", OP_READ_RESP, 100, DAMAGE_NONE, 1);
  injected_drop("READ response of 6 beats", OP_READ_RESP, 256, DAMAGE_NONE, 1);
  injected_drop("READ response of 17 beats", OP_READ_RESP, RESPONDER_MTU, DAMAGE_NONE, 1);
  final_checks();
endtask
`TB_REGISTER_TEST(drop_qp_state_count)

// Frames that end inside their headers are runts, whatever their IP length says
function automatic bit [511:0] put_bytes(input bit [511:0] frame, input int offset,
                                         input longint value, input int count);
  for (int i = 0; i < count; i++) frame[8*(offset+i)+:8] = 8'(value >> (8 * (count - 1 - i)));
  return frame;
endfunction

function automatic bit [511:0] ethernet_header(input int e, input bit vlan, input int ethertype);
  bit [511:0] frame = '0;
  longint mac = {32'(tb_address_word(e, 1)), 32'(tb_address_word(e, 0))};
  longint peer_mac = {32'(tb_address_word(1 - e, 1)), 32'(tb_address_word(1 - e, 0))};
  frame = put_bytes(frame, 0, mac, 6);
  frame = put_bytes(frame, 6, peer_mac, 6);
  if (vlan) begin
    frame = put_bytes(frame, 12, ETHERTYPE_VLAN, 2);
    frame = put_bytes(frame, 14, 5, 2);
  end
  frame = put_bytes(frame, vlan ? 16 : 12, ethertype, 2);
  return frame;
endfunction

function automatic bit [511:0] ipv4_frame(input int e, input int total_length);
  bit [511:0] frame = ethernet_header(e, 0, 'h0800);
  int sum = 0;
  frame = put_bytes(frame, 14, 'h45, 1);
  frame = put_bytes(frame, 16, total_length, 2);
  frame = put_bytes(frame, 20, 'h4000, 2);
  frame = put_bytes(frame, 22, 64, 1);
  frame = put_bytes(frame, 23, 17, 1);
  frame = put_bytes(frame, 26, tb_address_word(1 - e, 2), 4);
  frame = put_bytes(frame, 30, tb_address_word(e, 2), 4);
  for (int i = 0; i < 20; i += 2) sum += {frame[8*(14+i)+:8], frame[8*(15+i)+:8]};
  while (sum > 'hFFFF) sum = (sum & 'hFFFF) + (sum >> 16);
  return put_bytes(frame, 24, ~sum & 'hFFFF, 2);
endfunction

function automatic bit [511:0] ipv6_frame(input int e, input bit vlan, input int payload_length);
  bit [511:0] frame = ethernet_header(e, vlan, ETHERTYPE_IPV6);
  int ip = vlan ? 18 : 14;
  frame = put_bytes(frame, ip, 'h60, 1);
  frame = put_bytes(frame, ip + 4, payload_length, 2);
  frame = put_bytes(frame, ip + 6, 17, 1);
  frame = put_bytes(frame, ip + 7, 64, 1);
  for (int word = 0; word < 4; word++) begin
    frame = put_bytes(frame, ip + 8 + 4 * word, tb_address_word(1 - e, 6 - word), 4);
    frame = put_bytes(frame, ip + 24 + 4 * word, tb_address_word(e, 6 - word), 4);
  end
  return frame;
endfunction

task automatic runt_drop(input string what, input bit [511:0] frame, input int len);
  logic [15:0] addresses[$];
  logic [31:0] old_counts[$];
  logic [31:0] new_counts[$];
  for (int reason = 0; reason < DROP_REASONS; reason++)
    addresses.push_back(REG_RX_DROP_BASE + 16'(4 * reason));
  addresses.push_back(REG_RX_PACKETS);
  reg_read_list(0, addresses, old_counts);
  tb_link_inject_raw(1, cycle, frame, len);
  wait_cycles(300);
  reg_read_list(0, addresses, new_counts);
  foreach (addresses[i]) begin
    logic [31:0] expected = old_counts[i] + (i == DROP_RUNT ? 1 : 0);
    check(new_counts[i] == expected, $sformatf(
          "%s of %0d bytes: counter 0x%03h moved by %0d, expected %0d", what, len, addresses[i],
          new_counts[i] - old_counts[i], expected - old_counts[i]));
  end
endtask

task automatic test_drop_runt_bound();
  reset_both();
  setup_engines();
  engine_enable(0);
  engine_enable(1);
  runt_drop("IPv4 frame ending after its IP header, total length 20", ipv4_frame(0, 20), 34);
  runt_drop("IPv4 frame ending inside its UDP header, total length 24", ipv4_frame(0, 24), 38);
  runt_drop("IPv4 frame one byte short of the base header, total length 43", ipv4_frame(0, 43), 57);
  runt_drop("vlan IPv6 frame with payload length 0", ipv6_frame(0, 1, 0), 61);
  runt_drop("IPv6 frame one byte short of the base header, payload length 23", ipv6_frame(0, 0, 23),
            63);
  final_checks();
endtask
`TB_REGISTER_TEST(drop_runt_bound)

// CONTROL.ENABLE cleared during a long frame: the frame is taken to its end, then nothing
localparam int ENABLE_QP = 16'h0360;
localparam int ENABLE_PEER = 16'h0460;
localparam int ENABLE_MTU_CODE = 2;
localparam int ENABLE_PAUSE = 2000;

task automatic test_enable_receive();
  int rounds = sized(4, 2);
  reset_both();
  setup_engines();
  connect(0, ENABLE_QP, ENABLE_PEER, 0, ENABLE_MTU_CODE);
  engine_enable(0);
  engine_enable(1);

  for (int round = 0; round < rounds; round++) begin
    longint frames = port_frames[1];
    int waited = 0;
    int beat_at_write;
    longint frames_at_write;
    longint beats_after_frame;
    int last_frame_beats;

    // Clear ENABLE at the responder a few beats into a WRITE of one 4 KB packet
    post_write(0, ENABLE_QP, 4096);
    while (!(port_frame_beats[1] >= 1 + round && port_frames[1] == frames) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    reg_write(1, REG_CONTROL, 32'd0);
    beat_at_write = port_frame_beats[1];
    frames_at_write = port_frames[1];
    $display("tb: round %0d: CONTROL written to 0 with the responder %0d beats into the WRITE frame",
             round, beat_at_write);
    wait_cycles(ENABLE_PAUSE / 2);
    last_frame_beats = port_last_frame_beats[1];
    check(port_frames[1] == frames_at_write + 1 && port_frame_beats[1] == 0, $sformatf(
          "round %0d: the frame in progress is taken to its last beat with ENABLE 0 (%0d beats into it, %0d frames ended)",
          round, port_frame_beats[1], port_frames[1] - frames_at_write));
    check(last_frame_beats > 60, $sformatf("round %0d: the finished frame has %0d beats", round,
                                           last_frame_beats));
    beats_after_frame = port_beats[1];
    wait_cycles(ENABLE_PAUSE / 2);
    check(port_beats[1] == beats_after_frame && !rx_tready[1], $sformatf(
          "round %0d: no beat taken after the frame while ENABLE is 0 (%0d taken, tready %0b)",
          round, port_beats[1] - beats_after_frame, rx_tready[1]));
    engine_enable(1);
    wait_answered_all($sformatf("WRITE of round %0d", round), 100000);
    quiesce(1000);
  end
  final_checks();
endtask
`TB_REGISTER_TEST(enable_receive)

// SENDs waiting in a receive-WQE lane while later packets and atomics of the QP join it
localparam int LANE_QP = 16'h0370;
localparam int LANE_PEER = 16'h0470;

task automatic test_lane_head_order();
  int rounds = sized(8, 3);
  int sends = 12;
  reset_both();
  setup_read_engines();
  connect(0, LANE_QP, LANE_PEER, QP_READ_ATOMIC, 0);
  engine_enable(0);
  engine_enable(1);

  // Slow reads at the responder, so each receive WQE past the prefetched ones loads late
  set_memory_latency(1, 300, 600, 50, 150);
  for (int round = 0; round < rounds; round++) begin
    $display("tb: round %0d: %0d SENDs of 1 to 3 packets with atomics and WRITEs between, receive WQEs posted with them",
             round, sends);
    for (int i = 0; i < sends; i++) post_recv(1, LANE_PEER, 3 * RESPONDER_MTU, 0);
    ring_recv(1, LANE_PEER);
    for (int i = 0; i < sends; i++) begin
      post_send(0, LANE_QP, 1 + int'($urandom % (3 * RESPONDER_MTU)), $urandom % 2 ? WQE_SEND :
                WQE_SEND_IMM, RING_NONE);
      if ($urandom % 2) post_atomic(0, LANE_QP, WQE_FETCH_ADD, atomic_slot(1), 0, i, RING_NONE);
      if ($urandom % 3 == 0) post_write(0, LANE_QP, 1 + int'($urandom % 2000), WQE_WRITE, RING_NONE);
    end
    ring_sq(0, LANE_QP);
    wait_answered_all($sformatf("SENDs in the lane, round %0d", round), 300000);
  end
  restore_memory(1);
  final_checks();
endtask
`TB_REGISTER_TEST(lane_head_order)
