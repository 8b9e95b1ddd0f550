// READ and atomic tests of the two-engine testbench

// WQE opcodes and flags, CFG flags and region rights
localparam int WQE_READ = 4;
localparam int WQE_CMP_SWAP = 5;
localparam int WQE_FETCH_ADD = 6;
localparam int WQE_FENCE = 4;
localparam int QP_REMOTE_READ = 8;
localparam int QP_REMOTE_ATOMIC = 16;
localparam int QP_READ_ATOMIC = QP_REMOTE_READ | QP_REMOTE_ATOMIC;
localparam int RIGHT_REMOTE_READ = 8;
localparam int RIGHT_REMOTE_ATOMIC = 16;
localparam int RIGHT_ALL = RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE | RIGHT_REMOTE_READ |
    RIGHT_REMOTE_ATOMIC;

// Completion status codes
localparam int STATUS_FLUSHED = 1;
localparam int STATUS_RETRY = 4;

// Region of 2 MB pages that starts 1 MB below a page boundary
localparam int HUGE_REGION = 6;
localparam longint HUGE_PAGE = 64'h0020_0000;
localparam longint HUGE_BYTES = 64'h0040_0000;

// Counters
localparam logic [15:0] REG_RX_DUPLICATES = 16'h01D4;
localparam logic [15:0] REG_RX_DROP_RESOURCE = 16'h01E0;
localparam logic [15:0] REG_RX_DROP_RNR = 16'h01E4;
localparam logic [15:0] REG_RX_STALE = 16'h01EC;

// Transport opcodes the link rules name
localparam int OP_WRITE_ONLY = 'h0A;
localparam int OP_READ_REQ = 'h0C;
localparam int OP_READ_RESP = 'h0D;
localparam int OP_CMP_SWAP = 'h0E;
localparam int OP_FETCH_ADD = 'h0F;
localparam int OP_ATOMIC_RESP = 'h10;
localparam int OP_ACK = 'h11;

// Directed link actions and the requester's counts of READ traffic (tb_read.c)
localparam int LINK_CLEAR = 0;
localparam int LINK_DROP = 1;
localparam int LINK_DUPLICATE = 2;
localparam int LINK_DELAY = 3;
localparam int LINK_CORRUPT = 4;
localparam int LINK_MAC_ERROR = 5;
localparam int SEEN_READ_REQUESTS = 0;
localparam int SEEN_ATOMICS = 1;
localparam int SEEN_READ_RESPONSES = 2;
localparam int SEEN_ATOMIC_RESPONSES = 3;

import "DPI-C" function void tb_wqe_operands(
  input int engine,
  input int qpn,
  input int index,
  input longint compare,
  input longint swap_add
);
import "DPI-C" function void tb_link_rule(
  input int d,
  input int opcode,
  input int nth,
  input int action,
  input int delay
);
import "DPI-C" function longint tb_link_qp_frames(
  input int d,
  input int qpn
);
import "DPI-C" function longint tb_read_count(
  input int engine,
  input int which
);
import "DPI-C" function void tb_read_cut(
  input int engine,
  input int qpn,
  input int status,
  input int may_complete
);
import "DPI-C" function void tb_read_loosen(
  input int engine,
  input int key,
  input longint va,
  input longint len
);
import "DPI-C" function int tb_mem_byte(
  input int engine,
  input int key,
  input longint va
);
import "DPI-C" function int tb_model_byte(
  input int engine,
  input int key,
  input longint va
);
import "DPI-C" function longint tb_model_value(
  input int engine,
  input int key,
  input longint va
);

int huge_key[ENGINES];
longint huge_next[ENGINES];
longint huge_end[ENGINES];

// Data regions with every right, and the region of 2 MB pages
task automatic setup_read_engines();
  setup_engines();
  for (int e = 0; e < ENGINES; e++) begin
    bit [255:0] words;
    longint base = VA_BASE + 64'h0100_0000_0000 * e + 64'h0090_0000_0000 - HUGE_PAGE / 2;
    region(e, DATA_REGION, RIGHT_ALL, region_base[e], REGION_BYTES, data_key[e]);
    huge_key[e] = tb_region(e, HUGE_REGION, PD, RIGHT_ALL, base, HUGE_BYTES, 1, words);
    table_write(e, 0, HUGE_REGION, words, 8);
    huge_next[e] = base;
    huge_end[e]  = base + HUGE_BYTES;
  end
endtask

// Buffer that starts a given number of bytes below a page boundary
function automatic longint straddle(input int e, input bit huge, input int below, input int len);
  longint page = huge ? HUGE_PAGE : 64'd4096;
  longint next = huge ? huge_next[e] : data_next[e];
  longint va = ((next + below + page - 1) & ~(page - 1)) - below;
  longint after = (va + len + 127) & ~longint'(63);
  if (after > (huge ? huge_end[e] : region_end[e]))
    fail($sformatf("engine %0d region exhausted", e));
  if (huge) huge_next[e] = after;
  else data_next[e] = after;
  return va;
endfunction

// Buffer in the region of 2 MB pages, with a random misalignment
function automatic longint huge_buffer(input int e, input int len);
  longint va = huge_next[e] + longint'($urandom % 64);
  huge_next[e] = (va + len + 127) & ~longint'(63);
  if (huge_next[e] > huge_end[e]) fail($sformatf("engine %0d region of 2 MB pages exhausted", e));
  return va;
endfunction

// Eight-byte slot for an atomic
function automatic longint atomic_slot(input int e);
  return (buffer(e, 16) + 7) & ~longint'(7);
endfunction

task automatic ring_posted(input int e, input int qpn, input ring_e ring,
                           input logic [511:0] record);
  if (ring == RING_INLINE) begin
    void'(tb_ring_sq(e, qpn, int'(sq_producer[e][qpn])));
    db_ring(e, DB_SQ_INLINE, qpn, record);
  end else if (ring == RING_SQ) begin
    ring_sq(e, qpn);
  end
endtask

// Post a READ into laddr on engine e from raddr at the peer
task automatic post_read(input int e, input int qpn, input int len, input longint laddr = -1,
                         input longint raddr = -1, input ring_e ring = RING_SQ, input int flags = 0,
                         input int lkey = -1, input int rkey = -1);
  bit [511:0] record;
  int index = int'(sq_producer[e][qpn] & 16'hFFFF);
  longint target = laddr >= 0 ? laddr : buffer(e, len);
  longint source = raddr >= 0 ? raddr : buffer(peer_engine(e), len);
  void'(tb_wqe(
      e,
      qpn,
      index,
      WQE_READ,
      flags,
      len,
      target,
      source,
      rkey >= 0 ? rkey : data_key[peer_engine(e)],
      lkey >= 0 ? lkey : data_key[e],
      0,
      record
  ));
  sq_producer[e][qpn]++;
  ring_posted(e, qpn, ring, record);
endtask

// Post a compare-and-swap or fetch-and-add on the peer's slot
task automatic post_atomic(input int e, input int qpn, input int opcode, input longint raddr,
                           input longint compare, input longint swap_add,
                           input ring_e ring = RING_SQ, input int flags = 0);
  bit [511:0] record;
  int index = int'(sq_producer[e][qpn] & 16'hFFFF);
  longint laddr = atomic_slot(e);
  int remote = peer_engine(e);
  void'(tb_wqe(
      e, qpn, index, opcode, flags, 8, laddr, raddr, data_key[remote], data_key[e], 0, record
  ));
  tb_wqe_operands(e, qpn, index, compare, swap_add);
  record[447:384] = compare;
  record[511:448] = swap_add;
  sq_producer[e][qpn]++;
  ring_posted(e, qpn, ring, record);
endtask

// Directed impairment of the nth frame of an opcode leaving engine d
task automatic impair(input int d, input int opcode, input int nth, input int action = LINK_DROP,
                      input int delay = 0);
  tb_link_rule(d, opcode, nth, action, delay);
endtask

// Drop every rule and let the link drain
task automatic settle();
  tb_link_rule(0, 0, 0, LINK_CLEAR, 0);
  tb_link_rule(1, 0, 0, LINK_CLEAR, 0);
  quiesce();
endtask

// Keep only the order of a QP's entries in the final checks
task automatic relax(input int e, input int qpn);
  foreach (qps[i]) if (qps[i].engine == e && qps[i].qpn == qpn) qps[i].strict = 0;
endtask

task automatic wait_seen(input int e, input int which, input longint count, input int limit);
  int waited = 0;
  while (tb_read_count(
      e, which
  ) < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(tb_read_count(e, which) >= count, $sformatf(
        "engine %0d saw %0d READ or atomic frames of kind %0d, waited for %0d",
        e,
        tb_read_count(
            e, which
        ),
        which,
        count
        ));
endtask

// Wait for the model's completions, and end the test at the first step that misses them
task automatic wait_step(input string what, input int limit = 400000);
  wait_complete(what, limit);
  if (tb_outstanding(0) + tb_outstanding(1) != 0) begin
    $display("tb: stopping after %s, since the later steps build on it", what);
    finish_test();
  end
endtask

// Move a QP to error or reset through MODIFY, as software does
task automatic modify_state(input int e, input int qpn, input int state);
  tb_qp_state(e, qpn, state);
  qp_command(e, qpn, QP_MODIFY);
endtask

task automatic test_read_basic();
  int mtu_code  [3] = '{0, 1, 2};
  int pair_flags[3] = '{0, QP_IPV6 | QP_VLAN, QP_VLAN};
  reset_both();
  setup_read_engines();
  for (int pair = 0; pair < 3; pair++) begin
    connect(0, 16'h0031 + pair, 16'h0131 + pair, pair_flags[pair] | QP_READ_ATOMIC, mtu_code[pair]);
  end
  connect(1, 16'h0134, 16'h0034, QP_READ_ATOMIC, 0, 24'hFFFFFE);
  connect(0, 16'h0035, 16'h0135, QP_READ_ATOMIC, 0, -1, -1, 7, -1, 64 * TIMEOUT_TICKS);
  engine_enable(0);
  engine_enable(1);

  $display("tb: READs around the MTU, unaligned at both ends");
  for (int pair = 0; pair < 3; pair++) begin
    int mtu = mtu_bytes(mtu_code[pair]);
    int lengths[$] = '{1, 7, 64, mtu - 1, mtu, mtu + 1, 3 * mtu + 5};
    foreach (lengths[i]) post_read(0, 16'h0031 + pair, lengths[i]);
  end
  post_read(1, 16'h0134, 2500, -1, -1, RING_INLINE);
  post_read(1, 16'h0134, 1, -1, -1, RING_INLINE);
  post_read(1, 16'h0134, 5000);
  wait_step("READ lengths");

  $display("tb: READs across 4 KB and 2 MB page boundaries");
  post_read(0, 16'h0031, 5000, straddle(0, 0, 37, 5000), straddle(1, 0, 1000, 5000));
  post_read(0, 16'h0032, 9000, straddle(0, 0, 4000, 9000), straddle(1, 1, 3001, 9000), RING_SQ, 0,
            -1, huge_key[1]);
  post_read(0, 16'h0033, 12000, straddle(0, 1, 2049, 12000), straddle(1, 1, 11, 12000), RING_SQ, 0,
            huge_key[0], huge_key[1]);
  post_read(1, 16'h0134, 3000, straddle(1, 0, 1, 3000), straddle(0, 0, 4095, 3000));
  wait_step("page boundaries");

  $display("tb: compare-and-swap hit and miss, fetch-and-add with carry");
  begin
    longint slot = atomic_slot(1);
    longint value = tb_model_value(1, data_key[1], slot);
    post_atomic(0, 16'h0031, WQE_CMP_SWAP, slot, value, 64'h0123_4567_89AB_CDEF, RING_NONE);
    post_atomic(0, 16'h0031, WQE_CMP_SWAP, slot, value, 64'h5555_5555_5555_5555, RING_NONE);
    post_atomic(0, 16'h0031, WQE_FETCH_ADD, slot, 0, 64'hFFFF_FFFF_FFFF_FFFF, RING_NONE);
    post_atomic(0, 16'h0031, WQE_FETCH_ADD, slot, 0, 64'h0000_0001_0000_0001);
    slot = atomic_slot(0);
    post_atomic(1, 16'h0134, WQE_FETCH_ADD, slot, 0, 64'h8000_0000_0000_0000, RING_INLINE);
    post_atomic(1, 16'h0134, WQE_CMP_SWAP, slot, tb_model_value(0, data_key[0], slot), 7,
                RING_INLINE);
  end
  wait_step("atomics");

  $display("tb: WRITE, then fetch-and-add and READ of the same bytes");
  for (int pair = 0; pair < 3; pair++) begin
    longint target = atomic_slot(1);
    post_write(0, 16'h0031 + pair, 96, WQE_WRITE, RING_NONE, -1, target);
    post_atomic(0, 16'h0031 + pair, WQE_FETCH_ADD, target + 8, 0, 3, RING_NONE);
    post_read(0, 16'h0031 + pair, 96, -1, target);
  end
  wait_step("WRITE then atomic");

  $display("tb: fenced WRITE over the bytes a READ takes");
  begin
    longint source = buffer(1, 3000);
    post_read(0, 16'h0032, 3000, -1, source, RING_NONE);
    post_write(0, 16'h0032, 3000, WQE_WRITE, RING_SQ, -1, source, WQE_FENCE);
    post_atomic(0, 16'h0032, WQE_FETCH_ADD, atomic_slot(1), 0, 9, RING_SQ, WQE_FENCE);
  end
  wait_step("fenced WRITE");

  $display("tb: mixed READs, atomics and WRITEs under one doorbell");
  for (int i = 0; i < 24; i++) begin
    case (i % 3)
      0: post_read(0, 16'h0033, 1 + int'($urandom % 9000), -1, -1, RING_NONE);
      1:
      post_atomic(0, 16'h0033, $urandom % 2 ? WQE_FETCH_ADD : WQE_CMP_SWAP, atomic_slot(1), 0,
                  longint'($urandom), RING_NONE);
      default: post_write(0, 16'h0033, 1 + int'($urandom % 6000), WQE_WRITE, RING_NONE);
    endcase
  end
  ring_sq(0, 16'h0033);
  wait_step("mixed work");

  // A long timeout keeps re-requests out of the counts
  $display("tb: READs of 256 MTUs and of one byte more");
  begin
    longint requests = tb_read_count(0, SEEN_READ_REQUESTS);
    longint responses = tb_read_count(0, SEEN_READ_RESPONSES);
    for (int extra = 0; extra < 2; extra++) begin
      int len = 256 * 1024 + extra;
      post_read(0, 16'h0035, len, huge_buffer(0, len), huge_buffer(1, len), RING_SQ, 0,
                huge_key[0], huge_key[1]);
    end
    wait_step("READs at the split");
    check(tb_read_count(0, SEEN_READ_REQUESTS) - requests == 3 &&
              tb_read_count(0, SEEN_READ_RESPONSES) - responses == 513, $sformatf(
          "READs of 256 MTUs and one byte more: %0d requests and %0d responses, expected 3 and 513",
          tb_read_count(0, SEEN_READ_REQUESTS) - requests,
          tb_read_count(0, SEEN_READ_RESPONSES) - responses));
  end
  final_checks();
endtask
`TB_REGISTER_TEST(read_basic)

task automatic test_read_loss();
  localparam int QP = 16'h0051;
  localparam int PEER = 16'h0151;
  localparam int LONG_QP = 16'h0053;
  longint requests;
  reset_both();
  setup_read_engines();
  connect(0, QP, PEER, QP_READ_ATOMIC, 0);
  connect(0, LONG_QP, 16'h0153, QP_READ_ATOMIC, 0, -1, -1, 7, -1, 4 * TIMEOUT_TICKS);
  engine_enable(0);
  engine_enable(1);

  $display("tb: lost READ request");
  impair(0, OP_READ_REQ, 0);
  post_read(0, QP, 3000);
  wait_step("lost READ request");
  settle();

  $display("tb: lost READ request and its first retransmission");
  requests = tb_read_count(0, SEEN_READ_REQUESTS);
  impair(0, OP_READ_REQ, 0);
  impair(0, OP_READ_REQ, 1);
  post_read(0, QP, 2500);
  wait_step("READ request lost twice");
  settle();
  check(tb_read_count(0, SEEN_READ_REQUESTS) - requests >= 3, $sformatf(
        "READ request lost twice sent at least three times (%0d)",
        tb_read_count(0, SEEN_READ_REQUESTS) - requests));

  $display("tb: lost first, middle and last READ responses");
  for (int nth = 0; nth < 5; nth += 2) begin
    impair(1, OP_READ_RESP, nth);
    post_read(0, QP, 5 * 1024 - 100);
    wait_step($sformatf("lost READ response %0d of 5", nth));
    settle();
  end

  $display("tb: two separate READ responses lost");
  impair(1, OP_READ_RESP, 1);
  impair(1, OP_READ_RESP, 3);
  post_read(0, QP, 5 * 1024);
  wait_step("READ responses 1 and 3 of 5 lost");
  settle();

  $display("tb: lost READ response whose re-request is lost too");
  requests = tb_read_count(0, SEEN_READ_REQUESTS);
  impair(1, OP_READ_RESP, 2);
  impair(0, OP_READ_REQ, 1);
  post_read(0, QP, 4 * 1024 + 9);
  wait_step("lost re-request");
  settle();
  check(tb_read_count(0, SEEN_READ_REQUESTS) - requests >= 3, $sformatf(
        "READ with a lost re-request sent at least three times (%0d)",
        tb_read_count(0, SEEN_READ_REQUESTS) - requests));

  $display("tb: reordered and duplicated READ responses");
  impair(1, OP_READ_RESP, 0, LINK_DELAY, 3000);
  post_read(0, QP, 4 * 1024);
  wait_step("reordered READ responses");
  settle();
  impair(1, OP_READ_RESP, 1, LINK_DUPLICATE, 100);
  impair(1, OP_READ_RESP, 3, LINK_DUPLICATE, 2000);
  post_read(0, QP, 4 * 1024 - 1);
  wait_step("duplicated READ responses");
  settle();

  // The copy arrives while the next READ, which may reuse the tag, is outstanding
  $display("tb: late copy of a READ response while a newer READ is outstanding");
  begin
    logic [31:0] stale;
    logic [31:0] stale_after;
    reg_read(0, REG_RX_STALE, stale);
    impair(1, OP_READ_RESP, 0, LINK_DUPLICATE, 1200);
    post_read(0, QP, 800);
    wait_step("READ whose response is copied");
    post_read(0, QP, 800);
    wait_step("READ after the copied response");
    settle();
    reg_read(0, REG_RX_STALE, stale_after);
    check(stale_after - stale == 1, $sformatf(
          "late copy of a READ response counted in RX_STALE (%0d)", stale_after - stale));
  end

  $display("tb: READ longer than 256 MTUs under random loss");
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 10, 5, 10, 5, 0, 0, 0, 100, 0, 0, 40);
  post_read(0, LONG_QP, 300 * 1024 + 77, huge_buffer(0, 300 * 1024 + 77), huge_buffer(
            1, 300 * 1024 + 77), RING_SQ, 0, huge_key[0], huge_key[1]);
  post_read(0, LONG_QP, 700, -1, -1, RING_SQ);
  wait_step("long READ under loss", 2000000);
  for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  $display("tb: requester sent %0d READ requests and received %0d responses",
           tb_read_count(0, SEEN_READ_REQUESTS), tb_read_count(0, SEEN_READ_RESPONSES));
  final_checks();
endtask
`TB_REGISTER_TEST(read_loss)

// Bytes of a READ target that differ from the source's bytes before a later WRITE or atomic
function automatic int changed_bytes(input int e, input longint target, input byte unsigned old[],
                                     input int from);
  int changed = 0;
  for (int i = from; i < old.size(); i++)
    if (tb_mem_byte(e, data_key[e], target + i) != int'(old[i])) changed++;
  return changed;
endfunction

task automatic test_read_order();
  localparam int QP = 16'h0057;
  localparam int PEER = 16'h0157;
  reset_both();
  setup_read_engines();
  connect(0, QP, PEER, QP_READ_ATOMIC, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: duplicate of a held READ before the missing WRITE ahead of it is repaired");
  begin
    longint target = buffer(1, 600);
    impair(0, OP_WRITE_ONLY, 0);
    impair(0, OP_READ_REQ, 0, LINK_DUPLICATE, 100);
    post_write(0, QP, 600, WQE_WRITE, RING_NONE, -1, target);
    post_read(0, QP, 600, -1, target);
    wait_step("held READ duplicate");
    settle();
  end

  // With the ACKs that mark the held READ lost, the timeout sends the READ again
  $display("tb: re-request of a held READ before the missing WRITE ahead of it is repaired");
  begin
    longint target = buffer(1, 900);
    longint requests = tb_read_count(0, SEEN_READ_REQUESTS);
    logic [31:0] duplicates;
    logic [31:0] duplicates_after;
    reg_read(1, REG_RX_DUPLICATES, duplicates);
    impair(0, OP_WRITE_ONLY, 0);
    impair(0, OP_WRITE_ONLY, 1);
    impair(1, OP_ACK, 0);
    impair(1, OP_ACK, 1);
    post_write(0, QP, 900, WQE_WRITE, RING_NONE, -1, target);
    post_read(0, QP, 900, -1, target);
    wait_step("held READ re-requested");
    settle();
    reg_read(1, REG_RX_DUPLICATES, duplicates_after);
    check(tb_read_count(0, SEEN_READ_REQUESTS) - requests >= 2 && duplicates_after != duplicates,
          $sformatf("held READ sent %0d times, %0d duplicates counted",
                    tb_read_count(0, SEEN_READ_REQUESTS) - requests, duplicates_after - duplicates
          ));
  end

  $display("tb: 33 READs with the first lost");
  impair(0, OP_READ_REQ, 0);
  for (int i = 0; i < 33; i++) post_read(0, QP, 100 + 37 * i, -1, -1, RING_NONE);
  ring_sq(0, QP);
  wait_step("33 READs");
  settle();

  $display("tb: lost READ response while later WRITEs close the window");
  impair(1, OP_READ_RESP, 1);
  post_read(0, QP, 4 * 1024, -1, -1, RING_NONE);
  for (int i = 0; i < 300; i++) post_write(0, QP, 1 + int'($urandom % 32), WQE_WRITE, RING_NONE);
  ring_sq(0, QP);
  wait_step("window closed behind a READ");
  settle();

  $display("tb: fenced WRITE after a READ whose first response is lost");
  begin
    longint source = buffer(1, 2048);
    impair(1, OP_READ_RESP, 0);
    post_read(0, QP, 2048, -1, source, RING_NONE);
    post_write(0, QP, 2048, WQE_WRITE, RING_SQ, -1, source, WQE_FENCE);
    wait_step("fenced WRITE under loss");
    settle();
  end

  // The model lets each byte hold the data from before or after the WRITE
  $display("tb: unfenced WRITE after a READ whose first response is lost");
  begin
    longint source = buffer(1, 2048);
    longint target = buffer(0, 2048);
    byte unsigned old_bytes[] = new[2048];
    for (int i = 0; i < 2048; i++) old_bytes[i] = 8'(tb_model_byte(1, data_key[1], source + i));
    impair(1, OP_READ_RESP, 0);
    post_read(0, QP, 2048, target, source, RING_NONE);
    post_write(0, QP, 2048, WQE_WRITE, RING_SQ, -1, source);
    wait_step("unfenced WRITE under loss");
    settle();
    $display("tb: %0d bytes of the unfenced READ hold the WRITE's data, %0d of them in the second response",
             changed_bytes(0, target, old_bytes, 0), changed_bytes(0, target, old_bytes, 1024));
  end

  $display("tb: fenced and unfenced fetch-and-add on a word a READ takes, first response lost");
  for (int fenced = 1; fenced >= 0; fenced--) begin
    longint source = buffer(1, 2048 + 8);
    longint target = buffer(0, 2048);
    longint word = (source + 256 + 7) & ~longint'(7);
    byte unsigned old_bytes[] = new[2048];
    for (int i = 0; i < 2048; i++) old_bytes[i] = 8'(tb_model_byte(1, data_key[1], source + i));
    impair(1, OP_READ_RESP, 0);
    post_read(0, QP, 2048, target, source, RING_NONE);
    post_atomic(0, QP, WQE_FETCH_ADD, word, 0, 64'h0101_0101_0101_0101, RING_SQ,
                fenced ? WQE_FENCE : 0);
    wait_step(fenced ? "fenced atomic under loss" : "unfenced atomic under loss");
    settle();
    $display("tb: %0d bytes of the READ hold the %s atomic's result", changed_bytes(
             0, target, old_bytes, 0), fenced ? "fenced" : "unfenced");
  end
  final_checks();
endtask
`TB_REGISTER_TEST(read_order)

task automatic test_atomic_loss();
  localparam int QP = 16'h0055;
  localparam int PEER = 16'h0155;
  localparam int WRAP_QP = 16'h0056;
  longint slot;
  logic [31:0] duplicates;
  logic [31:0] duplicates_after;
  logic [31:0] stale;
  logic [31:0] stale_after;
  reset_both();
  setup_read_engines();
  connect(0, QP, PEER, QP_READ_ATOMIC, 0);
  connect(0, WRAP_QP, 16'h0156, QP_READ_ATOMIC, 0, 24'hFFFFFF);
  engine_enable(0);
  engine_enable(1);

  $display("tb: lost atomic response answered from the replay record");
  slot = atomic_slot(1);
  reg_read(1, REG_RX_DUPLICATES, duplicates);
  impair(1, OP_ATOMIC_RESP, 0);
  post_atomic(0, QP, WQE_FETCH_ADD, slot, 0, 5);
  wait_step("lost atomic response");
  settle();
  reg_read(1, REG_RX_DUPLICATES, duplicates_after);
  check(duplicates_after != duplicates, $sformatf(
        "resent atomic counted as a duplicate at the responder (%0d)", duplicates_after - duplicates
        ));
  post_atomic(0, QP, WQE_CMP_SWAP, slot, tb_model_value(1, data_key[1], slot), 11);
  wait_step("atomic after the replay");
  settle();

  $display("tb: compare-and-swap hit and miss, each with its response lost");
  impair(1, OP_ATOMIC_RESP, 0);
  post_atomic(0, QP, WQE_CMP_SWAP, slot, tb_model_value(1, data_key[1], slot), 64'h77, RING_SQ);
  wait_step("compare-and-swap hit, response lost");
  settle();
  impair(1, OP_ATOMIC_RESP, 0);
  post_atomic(0, QP, WQE_CMP_SWAP, slot, 64'h76, 64'h88, RING_SQ);
  wait_step("compare-and-swap miss, response lost");
  settle();

  $display("tb: duplicate atomics made by the link, after and during the execution");
  impair(0, OP_FETCH_ADD, 0, LINK_DUPLICATE, 1500);
  impair(0, OP_CMP_SWAP, 0, LINK_DUPLICATE, 1500);
  post_atomic(0, QP, WQE_FETCH_ADD, slot, 0, 1, RING_NONE);
  post_atomic(0, QP, WQE_CMP_SWAP, slot, 0, 12);
  wait_step("duplicate atomics after their execution");
  settle();
  impair(0, OP_FETCH_ADD, 0, LINK_DUPLICATE, 20);
  post_atomic(0, QP, WQE_FETCH_ADD, slot, 0, 2);
  wait_step("duplicate atomic during its execution");
  settle();

  // The fifth atomic may leave only once the first one's response is complete
  $display("tb: five atomics under one doorbell, the first response lost");
  impair(1, OP_ATOMIC_RESP, 0);
  for (int i = 0; i < 5; i++) post_atomic(0, QP, WQE_FETCH_ADD, slot, 0, 64'h10 << i, RING_NONE);
  ring_sq(0, QP);
  wait_step("five atomics");
  settle();

  $display("tb: late copy of an atomic response while a newer atomic is outstanding");
  reg_read(0, REG_RX_STALE, stale);
  impair(1, OP_ATOMIC_RESP, 0, LINK_DUPLICATE, 1200);
  post_atomic(0, QP, WQE_FETCH_ADD, slot, 0, 64'h4_0000);
  wait_step("atomic whose response is copied");
  post_atomic(0, QP, WQE_FETCH_ADD, slot, 0, 64'h8_0000);
  wait_step("atomic after the copied response");
  settle();
  reg_read(0, REG_RX_STALE, stale_after);
  check(stale_after - stale == 1, $sformatf(
        "late copy of an atomic response counted in RX_STALE (%0d)", stale_after - stale));

  $display("tb: atomic held behind a lost READ request, duplicated while held");
  impair(0, OP_READ_REQ, 0);
  impair(0, OP_FETCH_ADD, 0, LINK_DUPLICATE, 20);
  post_read(0, QP, 1500, -1, -1, RING_NONE);
  post_atomic(0, QP, WQE_FETCH_ADD, slot, 0, 64'h1000);
  wait_step("held atomic duplicated");
  settle();

  $display("tb: READ and atomic whose ACKs are lost while their responses arrive");
  for (int nth = 0; nth < 4; nth++) impair(1, OP_ACK, nth);
  post_write(0, QP, 200, WQE_WRITE, RING_NONE);
  post_read(0, QP, 2000, -1, -1, RING_NONE);
  post_atomic(0, QP, WQE_FETCH_ADD, slot, 0, 64'h2000);
  wait_step("ACKs lost behind responses");
  settle();

  $display("tb: atomics on each side of the PSN wrap, the second duplicated");
  slot = atomic_slot(1);
  impair(1, OP_ATOMIC_RESP, 0);
  impair(0, OP_FETCH_ADD, 1, LINK_DUPLICATE, 300);
  post_atomic(0, WRAP_QP, WQE_FETCH_ADD, slot, 0, 3, RING_NONE);
  post_atomic(0, WRAP_QP, WQE_FETCH_ADD, slot, 0, 4);
  wait_step("atomics across the PSN wrap");
  settle();
  $display("tb: requester sent %0d atomics and received %0d responses", tb_read_count(
           0, SEEN_ATOMICS), tb_read_count(0, SEEN_ATOMIC_RESPONSES));
  final_checks();
endtask
`TB_REGISTER_TEST(atomic_loss)

task automatic test_atomic_replay();
  localparam int SET_QPS = 8;
  localparam int IDLE_QPS = 64;
  longint slots[SET_QPS];
  reset_both();
  setup_read_engines();

  // Responder QPs of one cache set, so the atomics meet evictions
  for (int i = 0; i < SET_QPS; i++)
    connect(0, 16'h0061 + i, 256 * (i + 1) + 16'h21, QP_READ_ATOMIC, 0);
  for (int i = 0; i < IDLE_QPS; i++) connect(0, 16'h0800 + i, 16'h0900 + i, QP_READ_ATOMIC, 0);
  connect(0, 16'h0070, 16'h0170, QP_READ_ATOMIC, 0);
  engine_enable(0);
  engine_enable(1);

  $display("tb: atomics of %0d QPs in one cache set, every third response lost", SET_QPS);

  // Slow the responder's memory so atomics are still on AXI when their slot is evicted
  set_stall(1, 30);
  for (int k = 0; k < 16; k++) impair(1, OP_ATOMIC_RESP, 3 * k);
  for (int i = 0; i < SET_QPS; i++) slots[i] = atomic_slot(1);
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < SET_QPS; i++) begin
      post_atomic(0, 16'h0061 + i, round % 2 ? WQE_CMP_SWAP : WQE_FETCH_ADD, slots[i],
                  tb_model_value(1, data_key[1], slots[i]), 64'h100 + i);
    end
  end
  wait_step("atomics with evictions", sized(1000000, 200000));
  set_stall(1, 0);
  settle();

  $display("tb: %0d QPs each run one atomic and go idle", IDLE_QPS);
  for (int i = 0; i < IDLE_QPS; i++)
    post_atomic(0, 16'h0800 + i, WQE_FETCH_ADD, atomic_slot(1), 0, i);
  wait_step("one atomic per QP", sized(1000000, 200000));

  $display("tb: another QP's atomics after them");
  for (int i = 0; i < 8; i++)
    post_atomic(0, 16'h0070, WQE_FETCH_ADD, atomic_slot(1), 0, i, RING_NONE);
  ring_sq(0, 16'h0070);
  wait_step("atomics after the idle QPs", sized(1000000, 200000));
  final_checks();
endtask
`TB_REGISTER_TEST(atomic_replay)

task automatic test_read_error();
  localparam int MTU_4K = 2;
  longint baseline;
  reset_both();
  setup_read_engines();
  connect(0, 16'h0071, 16'h0171, QP_READ_ATOMIC, MTU_4K);
  connect(0, 16'h0072, 16'h0172, QP_READ_ATOMIC, MTU_4K, -1, -1, 2);
  connect(0, 16'h0073, 16'h0173, QP_READ_ATOMIC, 0, 24'h001000, -1, 1, -1, 4 * TIMEOUT_TICKS);
  connect(0, 16'h0074, 16'h0174, QP_READ_ATOMIC, 0);
  engine_enable(0);
  engine_enable(1);

  // A WRITE behind the READ keeps the requester's payload reads on AXI at the cut
  $display(
      "tb: requester QP moved to error while READ responses are placed and WRITE payload is read");
  baseline = tb_read_count(0, SEEN_READ_RESPONSES);
  post_read(0, 16'h0071, 128 * 1024, huge_buffer(0, 128 * 1024), huge_buffer(1, 128 * 1024),
            RING_NONE, 0, huge_key[0], huge_key[1]);
  post_write(0, 16'h0071, 64 * 1024);
  wait_seen(0, SEEN_READ_RESPONSES, baseline + 1, 100000);
  modify_state(0, 16'h0071, 2);
  tb_read_cut(0, 16'h0071, STATUS_FLUSHED, 1);
  relax(1, 16'h0171);
  post_read(0, 16'h0071, 100);
  wait_step("requester cut");
  quiesce();

  $display("tb: responder QP moved to error while its READ data is read");
  set_stall(1, 40);
  baseline = tb_read_count(0, SEEN_READ_RESPONSES);
  post_read(0, 16'h0072, 128 * 1024, huge_buffer(0, 128 * 1024), huge_buffer(1, 128 * 1024),
            RING_SQ, 0, huge_key[0], huge_key[1]);
  wait_seen(0, SEEN_READ_RESPONSES, baseline + 1, 100000);
  modify_state(1, 16'h0172, 2);
  tb_read_cut(1, 16'h0172, STATUS_FLUSHED, 1);
  tb_read_cut(0, 16'h0072, STATUS_RETRY, 1);
  set_stall(1, 0);
  wait_step("responder cut", 400000);
  quiesce();

  $display("tb: responder QP reset with READs held");

  // Drop every copy of the first READ, so the later ones stay held. The requester may resend
  // it as soon as an ACK shows the hole, between its first requests.
  tb_link_drop_psn(0, 16'h0173, int'(tb_model_next_psn(0, 16'h0073)), -1);
  baseline = tb_read_count(0, SEEN_READ_REQUESTS);
  for (int i = 0; i < 32; i++) post_read(0, 16'h0073, 500, -1, -1, RING_NONE);
  ring_sq(0, 16'h0073);
  wait_seen(0, SEEN_READ_REQUESTS, baseline + 32, 100000);
  wait_cycles(1500);
  modify_state(1, 16'h0173, 0);
  tb_read_cut(0, 16'h0073, STATUS_RETRY, 0);
  relax(1, 16'h0173);
  wait_step("responder reset", 400000);
  tb_link_drop_clear(0);
  settle();

  // Every entry is free after the reset, and one QP's share of them, 8 READs behind a lost
  // one, is held with none refused
  $display("tb: READ response entries free again after the reset");
  begin
    localparam int QP_HELD_READS = 8;
    logic [31:0] refused;
    logic [31:0] refused_after;
    logic [31:0] free_entries;
    reg_read(1, REG_FREE_BASE + 16'(4 * POOL_READ_ENTRIES), free_entries);
    check(free_entries[FREE_COUNT_BITS-1:0] == 16'(POOL_SIZE[POOL_READ_ENTRIES]), $sformatf(
          "engine 1 frees every READ response entry after the reset (%0d free)",
          free_entries[FREE_COUNT_BITS-1:0]));
    reg_read(1, REG_RX_DROP_RESOURCE, refused);
    impair(0, OP_READ_REQ, 0);
    for (int i = 0; i <= QP_HELD_READS; i++) post_read(0, 16'h0074, 64 + i, -1, -1, RING_NONE);
    ring_sq(0, 16'h0074);
    wait_step("READs after the reset");
    settle();
    reg_read(1, REG_RX_DROP_RESOURCE, refused_after);
    check(refused_after == refused, $sformatf(
          "no READ refused for want of a response entry after the reset (%0d refused)",
          refused_after - refused
          ));
  end
  final_checks();
endtask
`TB_REGISTER_TEST(read_error)

// Target bytes that differ from the model image
function automatic int model_mismatches(input int e, input longint va, input int len,
                                        input int key = -1);
  int mismatches = 0;
  int region_key = key >= 0 ? key : data_key[e];
  for (int i = 0; i < len; i++)
    if (tb_mem_byte(e, region_key, va + i) != tb_model_byte(e, region_key, va + i)) mismatches++;
  return mismatches;
endfunction

// Eight bytes of host memory as the engine left them, little endian
function automatic longint mem_value(input int e, input longint va);
  longint value = 0;
  for (int i = 7; i >= 0; i--) value = (value << 8) | longint'(tb_mem_byte(e, data_key[e], va + i) & 255);
  return value;
endfunction

// READ whose chosen responses the link damages, so it completes only through re-requests
task automatic damaged_read(input int qpn, input int len, input int damaged[$], input int action,
                            input string what);
  longint target = buffer(0, len);
  longint requests = tb_read_count(0, SEEN_READ_REQUESTS);
  foreach (damaged[i]) impair(1, OP_READ_RESP, damaged[i], action);
  post_read(0, qpn, len, target);
  wait_step(what);
  settle();
  check(tb_read_count(0, SEEN_READ_REQUESTS) - requests >= 2, $sformatf(
        "%s: damaged response re-requested (%0d requests)", what,
        tb_read_count(0, SEEN_READ_REQUESTS) - requests));
  check(model_mismatches(0, target, len) == 0, $sformatf(
        "%s: READ target equals the model (%0d bytes differ)", what,
        model_mismatches(0, target, len)));
endtask

task automatic test_read_corrupt();
  localparam int QP = 16'h0081;
  localparam int PEER = 16'h0181;
  localparam int WIDE_QP = 16'h0082;
  reset_both();
  setup_read_engines();
  connect(0, QP, PEER, QP_READ_ATOMIC, 0);
  connect(0, WIDE_QP, 16'h0182, QP_READ_ATOMIC | QP_IPV6 | QP_VLAN, 2);
  engine_enable(0);
  engine_enable(1);

  $display("tb: READ responses with a bad CRC, first, middle and last of five");
  for (int nth = 0; nth < 5; nth += 2)
    damaged_read(QP, 5 * 1024 - 100, '{nth}, LINK_CORRUPT, $sformatf("bad CRC on response %0d", nth));

  // The changed byte carries a good CRC, so only the MAC error keeps it from being committed
  $display("tb: READ responses with a MAC error over changed payload");
  damaged_read(QP, 5 * 1024 - 3, '{1, 3}, LINK_MAC_ERROR, "MAC errors on responses 1 and 3");
  damaged_read(WIDE_QP, 3 * 4096 + 11, '{0, 2}, LINK_MAC_ERROR, "MAC errors at 4 KB MTU");

  $display("tb: one-response READs of up to three beats, damaged");
  damaged_read(QP, 40, '{0}, LINK_CORRUPT, "bad CRC on a 40-byte READ");
  damaged_read(QP, 100, '{0}, LINK_MAC_ERROR, "MAC error on a 100-byte READ");

  $display("tb: a damaged response whose re-request is damaged too, and damaged first and last");
  damaged_read(WIDE_QP, 4 * 4096, '{1, 2, 4}, LINK_CORRUPT, "bad CRC on a response and its re-request");
  damaged_read(QP, 4 * 1024 + 500, '{0, 4}, LINK_MAC_ERROR, "MAC errors on first and last");

  $display("tb: atomic responses with a bad CRC and a MAC error");
  begin
    longint slot = atomic_slot(1);
    logic [31:0] duplicates;
    logic [31:0] duplicates_after;
    reg_read(1, REG_RX_DUPLICATES, duplicates);
    impair(1, OP_ATOMIC_RESP, 0, LINK_CORRUPT);
    post_atomic(0, QP, WQE_FETCH_ADD, slot, 0, 64'h0000_0100_0000_0001);
    wait_step("atomic response with a bad CRC");
    settle();
    impair(1, OP_ATOMIC_RESP, 0, LINK_MAC_ERROR);
    post_atomic(0, QP, WQE_CMP_SWAP, slot, tb_model_value(1, data_key[1], slot), 64'h1234);
    wait_step("atomic response with a MAC error");
    settle();
    reg_read(1, REG_RX_DUPLICATES, duplicates_after);
    check(duplicates_after - duplicates >= 2, $sformatf(
          "both resent atomics counted as duplicates at the responder (%0d)",
          duplicates_after - duplicates));
    check(mem_value(1, slot) == tb_model_value(1, data_key[1], slot), $sformatf(
          "atomic slot 0x%016h after one execution each, expected 0x%016h", mem_value(1, slot),
          tb_model_value(1, data_key[1], slot)));
  end
  final_checks();
endtask
`TB_REGISTER_TEST(read_corrupt)

// Time for frames already queued at a QP's cut to leave
localparam int CUT_MARGIN = 2000;

// What a QP cut by an error sends after the margin must be nothing until the end of the test
task automatic check_silent(input int d, input int peer_qpn, input longint frames,
                            input string what);
  check(tb_link_qp_frames(d, peer_qpn) == frames, $sformatf(
        "%s: engine %0d sent %0d frames for the cut QP after the error", what, d,
        tb_link_qp_frames(d, peer_qpn) - frames));
endtask

task automatic test_read_flush();
  localparam int ATOMIC_QP = 16'h0091;
  localparam int ATOMIC_PEER = 16'h0191;
  localparam int LATE_QP = 16'h0092;
  localparam int LATE_PEER = 16'h0192;
  localparam int HELD_QP = 16'h0093;
  localparam int HELD_PEER = 16'h0193;
  localparam int STREAM_QP = 16'h0094;
  localparam int STREAM_PEER = 16'h0194;
  localparam int SPARE_QP = 16'h0095;
  localparam int ERROR_STATE = 2;
  longint baseline;
  longint silent_requester[4];
  longint silent_responder[4];
  reset_both();
  setup_read_engines();
  connect(0, ATOMIC_QP, ATOMIC_PEER, QP_READ_ATOMIC, 0);
  connect(0, LATE_QP, LATE_PEER, QP_READ_ATOMIC, 0, -1, -1, 7, -1, 64 * TIMEOUT_TICKS);
  connect(0, HELD_QP, HELD_PEER, QP_READ_ATOMIC, 0, -1, -1, 2);
  connect(0, STREAM_QP, STREAM_PEER, QP_READ_ATOMIC, 0, -1, -1, 2);
  connect(0, SPARE_QP, 16'h0195, QP_READ_ATOMIC, 0);
  engine_enable(0);
  engine_enable(1);

  // The requester's memory is slow, so atomic results are still being written at the cut
  $display("tb: requester QP moved to error while atomic results are written");
  set_stall(0, 70);
  baseline = tb_read_count(0, SEEN_ATOMICS);
  for (int i = 0; i < 4; i++)
    post_atomic(0, ATOMIC_QP, i % 2 ? WQE_CMP_SWAP : WQE_FETCH_ADD, atomic_slot(1), 0,
                64'h0101 << i, RING_NONE);
  post_read(0, ATOMIC_QP, 3000, -1, -1, RING_NONE);
  post_write(0, ATOMIC_QP, 500, WQE_WRITE, RING_NONE);
  ring_sq(0, ATOMIC_QP);
  wait_seen(0, SEEN_ATOMICS, baseline + 4, 100000);
  baseline = tb_read_count(0, SEEN_ATOMIC_RESPONSES);
  wait_seen(0, SEEN_ATOMIC_RESPONSES, baseline + 1, 100000);
  modify_state(0, ATOMIC_QP, ERROR_STATE);
  $display("tb: %0d of 4 atomic responses had arrived when the MODIFY was done",
           tb_read_count(0, SEEN_ATOMIC_RESPONSES) - baseline);
  tb_read_cut(0, ATOMIC_QP, STATUS_FLUSHED, 1);
  relax(1, ATOMIC_PEER);
  wait_cycles(CUT_MARGIN);
  silent_requester[0] = tb_link_qp_frames(0, ATOMIC_PEER);
  set_stall(0, 0);
  post_atomic(0, ATOMIC_QP, WQE_FETCH_ADD, atomic_slot(1), 0, 1);
  wait_step("requester cut with atomics");
  quiesce();

  // Responses past the cut are held back by the link and must be dropped on arrival
  $display("tb: requester QP moved to error with READ responses still to arrive");
  begin
    localparam int LEN = 8 * 1024;
    longint target = buffer(0, LEN);
    byte unsigned old_bytes[] = new[LEN];
    int changed = 0;
    for (int i = 0; i < LEN; i++) old_bytes[i] = 8'(tb_mem_byte(0, data_key[0], target + i));
    for (int nth = 4; nth < 8; nth++) impair(1, OP_READ_RESP, nth, LINK_DELAY, 40000);
    baseline = tb_read_count(0, SEEN_READ_RESPONSES);
    post_read(0, LATE_QP, LEN, target);
    wait_seen(0, SEEN_READ_RESPONSES, baseline + 4, 100000);
    modify_state(0, LATE_QP, ERROR_STATE);
    tb_read_cut(0, LATE_QP, STATUS_FLUSHED, 0);
    relax(1, LATE_PEER);
    wait_cycles(CUT_MARGIN);
    silent_requester[1] = tb_link_qp_frames(0, LATE_PEER);
    wait_step("requester cut before late responses");
    wait_seen(0, SEEN_READ_RESPONSES, baseline + 8, 100000);
    settle();
    for (int i = 4 * 1024; i < LEN; i++)
      if (tb_mem_byte(0, data_key[0], target + i) != int'(old_bytes[i])) changed++;
    check(changed == 0, $sformatf(
          "READ responses that arrive after the cut are not placed (%0d bytes changed)", changed));
  end

  // The responder's memory is slow, so the atomics are on AXI at the cut
  $display("tb: responder QP moved to error while atomics execute");
  begin
    longint slots[4];
    longint earlier[4];
    longint later[4];
    longint responses = tb_read_count(0, SEEN_ATOMIC_RESPONSES);
    set_stall(1, 70);
    baseline = tb_read_count(0, SEEN_ATOMICS);
    for (int i = 0; i < 4; i++) begin
      slots[i] = atomic_slot(1);
      earlier[i] = tb_model_value(1, data_key[1], slots[i]);
      post_atomic(0, HELD_QP, i % 2 ? WQE_CMP_SWAP : WQE_FETCH_ADD, slots[i], earlier[i],
                  64'h0F0F_0000 + i);
      later[i] = tb_model_value(1, data_key[1], slots[i]);
      tb_read_loosen(1, data_key[1], slots[i], 8);
    end
    wait_seen(0, SEEN_ATOMICS, baseline + 4, 100000);
    wait_cycles(100);
    modify_state(1, HELD_PEER, ERROR_STATE);
    $display("tb: %0d of 4 atomic responses had arrived when the MODIFY was done",
             tb_read_count(0, SEEN_ATOMIC_RESPONSES) - responses);
    tb_read_cut(1, HELD_PEER, STATUS_FLUSHED, 1);
    tb_read_cut(0, HELD_QP, STATUS_RETRY, 1);
    wait_cycles(CUT_MARGIN);
    silent_responder[2] = tb_link_qp_frames(1, HELD_QP);
    set_stall(1, 0);
    wait_step("responder cut with atomics");
    quiesce();
    foreach (slots[i])
      check(mem_value(1, slots[i]) == earlier[i] || mem_value(1, slots[i]) == later[i], $sformatf(
            "atomic %0d cut at the responder ran once or not at all (0x%016h, expected 0x%016h or 0x%016h)",
            i, mem_value(1, slots[i]), earlier[i], later[i]));
  end

  $display("tb: responder QP moved to error while a long READ streams");
  set_stall(1, 70);
  baseline = tb_read_count(0, SEEN_READ_RESPONSES);
  post_read(0, STREAM_QP, 256 * 1024, huge_buffer(0, 256 * 1024), huge_buffer(1, 256 * 1024),
            RING_SQ, 0, huge_key[0], huge_key[1]);
  wait_seen(0, SEEN_READ_RESPONSES, baseline + 1, 100000);
  modify_state(1, STREAM_PEER, ERROR_STATE);
  $display("tb: %0d of 256 READ responses had arrived when the MODIFY was done",
           tb_read_count(0, SEEN_READ_RESPONSES) - baseline);
  tb_read_cut(1, STREAM_PEER, STATUS_FLUSHED, 1);
  tb_read_cut(0, STREAM_QP, STATUS_RETRY, 1);
  wait_cycles(CUT_MARGIN);
  silent_responder[3] = tb_link_qp_frames(1, STREAM_QP);
  set_stall(1, 0);
  wait_step("responder cut while streaming");
  quiesce();

  // Let any timeout of the cut QPs come due before the frame counts are taken
  $display("tb: nothing sent for the cut QPs, and another QP's READ and atomic");
  wait_cycles(3 * TIMEOUT_TICKS * TICK_CYCLES);
  check_silent(0, ATOMIC_PEER, silent_requester[0], "requester cut with atomics");
  check_silent(0, LATE_PEER, silent_requester[1], "requester cut before late responses");
  check_silent(1, HELD_QP, silent_responder[2], "responder cut with atomics");
  check_silent(1, STREAM_QP, silent_responder[3], "responder cut while streaming");
  post_read(0, SPARE_QP, 3000);
  post_atomic(0, SPARE_QP, WQE_FETCH_ADD, atomic_slot(1), 0, 77);
  wait_step("READ and atomic after the cuts");
  final_checks();
endtask
`TB_REGISTER_TEST(read_flush)

task automatic test_read_progress();
  localparam int QP = 16'h00A1;
  localparam int PEER = 16'h01A1;
  localparam int LEN = 256 * 1024;
  localparam int SHORT_TIMEOUT = TIMEOUT_TICKS / 2;
  longint requests;
  logic [31:0] timeouts;
  logic [31:0] timeouts_after;
  reset_both();
  setup_read_engines();
  connect(0, QP, PEER, QP_READ_ATOMIC, 0, -1, -1, 1, -1, SHORT_TIMEOUT);
  engine_enable(0);
  engine_enable(1);

  $display("tb: short READ to load both contexts");
  post_read(0, QP, 64);
  wait_step("short READ");

  // Each READ streams for longer than two timeouts at line rate, with responses arriving all the while
  $display("tb: two READs of 256 MTUs, each longer than the QP's timeout, nothing lost");
  reg_read(0, REG_TIMEOUTS, timeouts);
  requests = tb_read_count(0, SEEN_READ_REQUESTS);
  for (int i = 0; i < 2; i++)
    post_read(0, QP, LEN, huge_buffer(0, LEN), huge_buffer(1, LEN), RING_NONE, 0, huge_key[0],
              huge_key[1]);
  ring_sq(0, QP);
  wait_step("READs longer than the timeout", 1000000);
  reg_read(0, REG_TIMEOUTS, timeouts_after);
  $display("tb: %0d requests and %0d timeouts for two READs of %0d bytes",
           tb_read_count(0, SEEN_READ_REQUESTS) - requests, timeouts_after - timeouts, LEN);
  check(timeouts_after == timeouts && tb_read_count(0, SEEN_READ_REQUESTS) - requests == 2,
        $sformatf("READs that keep receiving responses time out %0d times and send %0d requests, expected none and 2",
                  timeouts_after - timeouts, tb_read_count(0, SEEN_READ_REQUESTS) - requests));
  final_checks();
endtask
`TB_REGISTER_TEST(read_progress)

// Several READs of one QP lose responses and the last READ, answered whole, acknowledges them all.
// One timeout must re-request every incomplete READ below the acknowledged PSN.
task automatic test_read_timeout_many();
  localparam int RETRY_TIMEOUT = 60;
  int trials = sized(12, 4);
  reset_both();
  setup_read_engines();
  engine_enable(0);
  engine_enable(1);

  for (int trial = 0; trial < trials; trial++) begin
    int qpn = 16'h00B1 + trial;
    int peer = 16'h01B1 + trial;
    int mtu_code = int'($urandom % 3);
    int mtu = 1024 << mtu_code;
    int reads = 4 + int'($urandom % 4);
    int lost_reads = 2 + int'($urandom % ((reads - 1 < 5 ? reads - 1 : 5) - 1));
    int length[$];
    bit lost[$];
    bit whole[$];
    int frame = 0;
    int picked = 0;
    longint requests;
    logic [31:0] timeouts;
    logic [31:0] timeouts_after;
    string what;

    // Choose the READs and which of them lose responses
    for (int i = 0; i < reads; i++) begin
      length.push_back(1 + int'($urandom % (3 * mtu)));
      lost.push_back(1'b0);
      whole.push_back($urandom % 2 == 0);
    end
    while (picked < lost_reads) begin
      int i = int'($urandom % (reads - 1));
      if (!lost[i]) begin
        lost[i] = 1'b1;
        picked++;
      end
    end
    what = $sformatf("trial %0d, QP 0x%04h, MTU %0d, %0d READs, %0d with lost responses", trial,
                     qpn, mtu, reads, lost_reads);

    // Drop the chosen responses of the first answer, which comes in PSN order
    for (int i = 0; i < reads; i++) begin
      int packets = (length[i] + mtu - 1) / mtu;
      if (lost[i]) begin
        for (int p = whole[i] ? 0 : packets - 1; p < packets; p++) impair(1, OP_READ_RESP, frame + p);
        $display("tb: %s: READ %0d of %0d bytes loses %s", what, i, length[i],
                 whole[i] ? "every response" : "its last response");
      end
      frame += packets;
    end

    // Ring every READ with one doorbell
    connect(0, qpn, peer, QP_READ_ATOMIC, mtu_code, -1, -1, 7, -1, RETRY_TIMEOUT);
    reg_read(0, REG_TIMEOUTS, timeouts);
    requests = tb_read_count(0, SEEN_READ_REQUESTS);
    for (int i = 0; i < reads; i++) begin
      post_read(0, qpn, length[i], huge_buffer(0, length[i]), huge_buffer(1, length[i]),
                RING_NONE, 0, huge_key[0], huge_key[1]);
    end
    ring_sq(0, qpn);
    wait_step(what, 200000);
    settle();

    // Check that one timeout recovered every READ
    reg_read(0, REG_TIMEOUTS, timeouts_after);
    $display("tb: %s: TIMEOUTS +%0d, %0d READ requests sent", what, timeouts_after - timeouts,
             tb_read_count(0, SEEN_READ_REQUESTS) - requests);
    check(timeouts_after - timeouts == 1, $sformatf(
          "%s: one timeout re-requests every incomplete READ (TIMEOUTS +%0d)", what,
          timeouts_after - timeouts));
    check(tb_read_count(0, SEEN_READ_REQUESTS) - requests == longint'(reads + lost_reads),
          $sformatf("%s: %0d READ requests sent, expected %0d and one re-request a READ", what,
                    tb_read_count(0, SEEN_READ_REQUESTS) - requests, reads + lost_reads));
  end
  final_checks();
endtask
`TB_REGISTER_TEST(read_timeout_many)
