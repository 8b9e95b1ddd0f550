// Test library of the two-engine testbench

import "DPI-C" function longint tb_order_count(
  input int engine,
  input int which
);
import "DPI-C" function void tb_order_reset(input int engine);
import "DPI-C" function int tb_link_drop_count(
  input int d,
  input int qpn,
  input int psn
);
import "DPI-C" function void tb_link_drop_stop(
  input int d,
  input int qpn
);
import "DPI-C" function int tb_link_qp_sacked(
  input int engine,
  input int qpn
);
import "DPI-C" function int tb_link_bitmaps_lent(input int engine);
import "DPI-C" function void tb_link_ecn_next(
  input int d,
  input int qpn,
  input int frames
);
import "DPI-C" function void tb_link_inject_forged(
  input int d,
  input longint cycle,
  input int qpn,
  input int psn,
  input int oldest,
  input longint va,
  input int key
);

localparam logic [15:0] REG_RETX_FALLBACKS = 16'h01F8;

// Link counters of the window, pool and marking checks (tb_link.c)
localparam int LINK_MARKED = 6;
localparam int LINK_FORGED = 7;
localparam int LINK_SEQUENCE_NAKS = 23;
localparam int LINK_SELECTIVE_NAKS = 24;
localparam int LINK_BEYOND_WINDOW = 25;
localparam int LINK_RANGES_IGNORED = 26;

// NAKs the link delivered, by syndrome, counted in the direction toward the engine that takes them
localparam int LINK_NAKS_IN = 40;
localparam int LINK_SEQUENCE_NAKS_IN = 41;
localparam int LINK_SELECTIVE_NAKS_IN = 42;
localparam int LINK_RNR_NAKS_IN = 43;

// Pools and their sizes in the specification's limits
typedef enum int {
  POOL_RESPONDER_BITMAPS,
  POOL_REQUESTER_BITMAPS,
  POOL_MESSAGE_ENDS,
  POOL_RECEIVE_WQES,
  POOL_READ_ENTRIES,
  POOLS
} pool_e;

localparam int POOL_SIZE[POOLS] = '{256, 256, 256, 64, 32};
localparam string POOL_NAME[POOLS] = '{
    "responder bitmap",
    "requester bitmap",
    "message-end record",
    "receive WQE buffer",
    "READ response entry"
};

// Window probe at the end of every test, on a pair of its own where no QP is in READY
localparam int PROBE_QPN = 16'hFF00;
localparam int PROBE_PEER_QPN = 16'hFF80;
localparam longint CANARY_OFFSET = 64'h0080_0000_0000;
localparam longint CANARY_BYTES = 64'h4000;
localparam int WINDOW = 256;
localparam int HALF_PSN_SPACE = 24'h800000;

typedef struct {
  int engine;
  int qpn;
  int peer_qpn;
  bit strict;
  bit expect_error;
} qp_entry_t;

qp_entry_t qps[$];
int unsigned sq_producer[ENGINES][int];
int unsigned rq_producer[ENGINES][int];
int data_key[ENGINES];
longint data_next[ENGINES];
longint region_base[ENGINES];
longint region_end[ENGINES];
int expect_dma_error[ENGINES];
longint cq_base[ENGINES];

// Engine that holds the other QP of each pair of engine e
function automatic int peer_engine(input int e);
  return loop_back[e] ? e : 1 - e;
endfunction

// Engine access by index
task automatic reg_write(input int e, input logic [15:0] addr, input logic [31:0] data);
  if (e == 0) g_engine[0].u_host.reg_write(addr, data);
  else g_engine[1].u_host.reg_write(addr, data);
endtask

task automatic reg_read(input int e, input logic [15:0] addr, output logic [31:0] data);
  if (e == 0) g_engine[0].u_host.reg_read(addr, data);
  else g_engine[1].u_host.reg_read(addr, data);
endtask

task automatic db_ring(input int e, input logic [1:0] kind, input int qpn,
                       input logic [511:0] record);
  if (e == 0) g_engine[0].u_host.db_ring(kind, qpn, record);
  else g_engine[1].u_host.db_ring(kind, qpn, record);
endtask

// Register writes and reads of a list, in order. Every call site of a register task holds a
// copy of the driver task of each engine, so a run of accesses goes through one loop.
task automatic reg_write_list(input int e, input logic [15:0] addresses[$],
                              input logic [31:0] values[$]);
  foreach (addresses[i]) reg_write(e, addresses[i], values[i]);
endtask

task automatic reg_read_list(input int e, input logic [15:0] addresses[$],
                             output logic [31:0] values[$]);
  values = {};
  foreach (addresses[i]) begin
    logic [31:0] value;
    reg_read(e, addresses[i], value);
    values.push_back(value);
  end
endtask

task automatic db_read(input int e, input int beats);
  if (e == 0) g_engine[0].u_host.db_read(beats);
  else g_engine[1].u_host.db_read(beats);
endtask

function automatic longint db_last_cycle(input int e);
  return e == 0 ? g_engine[0].u_host.db_last_cycle : g_engine[1].u_host.db_last_cycle;
endfunction

function automatic int memory_busy(input int e);
  return e == 0 ? g_engine[0].u_mem.busy() : g_engine[1].u_mem.busy();
endfunction

task automatic set_stall(input int e, input int pct);
  if (e == 0) begin
    g_engine[0].u_mem.stall_pct  = pct;
    g_engine[0].u_host.stall_pct = pct;
  end else begin
    g_engine[1].u_mem.stall_pct  = pct;
    g_engine[1].u_host.stall_pct = pct;
  end
endtask

task automatic set_write_latency(input int e, input int cycles);
  if (e == 0) g_engine[0].u_mem.write_latency = cycles;
  else g_engine[1].u_mem.write_latency = cycles;
endtask

task automatic set_read_latency(input int e, input int cycles);
  if (e == 0) g_engine[0].u_mem.read_latency = cycles;
  else g_engine[1].u_mem.read_latency = cycles;
endtask

task automatic wait_cycles(input int count);
  repeat (count) @(posedge clk);
endtask

// Bring-up after reset, as software does it
task automatic engine_start(input int e);
  logic [31:0] value;
  logic [15:0] addresses[$];
  logic [31:0] values[$];
  int polls = 0;
  do begin
    reg_read(e, REG_STATUS, value);
    polls++;
  end while (!value[0] && polls < 100);
  check(value[0], $sformatf("engine %0d STATUS.INIT_DONE set", e));
  reg_read(e, REG_ID, value);
  check(value == 32'h47445241, $sformatf("engine %0d ID 0x%08h", e, value));

  // Program the addresses, the context base and the tick
  addresses = {REG_MAC_LO, REG_MAC_HI, REG_IPV4};
  for (int word = 0; word < 4; word++) addresses.push_back(REG_IPV6_0 + 16'(4 * word));
  foreach (addresses[i]) values.push_back(tb_address_word(e, i));
  addresses = {addresses, REG_QPC_BASE_LO, REG_QPC_BASE_HI, REG_TIMER_TICK};
  values = {values, 32'(tb_qpc_base()), 32'(tb_qpc_base() >> 32), 32'(TICK_CYCLES)};
  reg_write_list(e, addresses, values);
  expect_dma_error[e] = 0;
endtask

task automatic engine_enable(input int e);
  reg_write(e, REG_CONTROL, 32'd1);
endtask

// Register polls of a command before it counts as stuck
localparam int COMMAND_POLLS = 2000;

// Poll a status register until its busy bit clears, at most COMMAND_POLLS times
task automatic poll_busy(input int e, input logic [15:0] addr, output logic [31:0] value);
  int polls = 0;
  do begin
    reg_read(e, addr, value);
    polls++;
  end while (value[0] && polls < COMMAND_POLLS);
endtask

task automatic table_write(input int e, input int table_id, input int index,
                           input logic [255:0] words, input int count);
  logic [31:0] value;
  logic [15:0] addresses[$];
  logic [31:0] values[$];

  // Load the data words, then select, index and command
  for (int word = 0; word < count; word++) begin
    addresses.push_back(REG_TBL_DATA0 + 16'(4 * word));
    values.push_back(words[32*word+:32]);
  end
  addresses = {addresses, REG_TBL_SELECT, REG_TBL_INDEX, REG_TBL_CMD};
  values = {values, 32'(table_id), 32'(index), 32'd2};
  reg_write_list(e, addresses, values);
  poll_busy(e, REG_TBL_STATUS, value);
  check(!value[0] && !value[1], $sformatf("engine %0d table %0d entry %0d written within %0d polls",
                                          e, table_id, index, COMMAND_POLLS));
endtask

task automatic region(input int e, input int index, input int rights, input longint va,
                      input longint length, output int key);
  bit [255:0] words;
  key = tb_region(e, index, PD, rights, va, length, 0, words);
  table_write(e, 0, index, words, 8);
endtask

task automatic completion_queue(input int e, input int cqn, input int log_size, input int vector);
  bit [ 95:0] cq_words;
  bit [127:0] msi_words;
  tb_msi(e, vector, msi_words);
  table_write(e, 2, vector, {128'd0, msi_words}, 4);
  tb_cq(e, cqn, log_size, vector, cq_words);
  table_write(e, 1, cqn, {160'd0, cq_words}, 3);
  cq_base[e] = {cq_words[95:64], cq_words[63:38], 6'd0};
endtask

// Data region, CQ and MSI vector of both engines
task automatic setup_engines(input int tick_cycles = TICK_CYCLES,
                             input longint region_bytes = REGION_BYTES);
  for (int e = 0; e < ENGINES; e++) begin
    region_base[e] = VA_BASE + 64'h0100_0000_0000 * e;
    region_end[e]  = region_base[e] + region_bytes;
    data_next[e]   = region_base[e];
    region(e, DATA_REGION, RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE, region_base[e], region_bytes,
           data_key[e]);
    completion_queue(e, CQN, 12, VECTOR);
    reg_write(e, REG_TIMER_TICK, tick_cycles);
  end
endtask

// Buffer inside the data region, with a random misalignment
function automatic longint buffer(input int e, input int len);
  longint va = data_next[e] + longint'($urandom % 64);
  data_next[e] = (va + len + 127) & ~longint'(63);
  if (data_next[e] > region_end[e]) begin
    fail($sformatf("engine %0d data region exhausted", e));
    data_next[e] = region_base[e];
    va = region_base[e];
  end
  return va;
endfunction

// Connected pair: QP qpn on engine e and peer_qpn on the other engine
task automatic connect(input int e, input int qpn, input int peer_qpn, input int flags,
                       input int mtu_code, input int psn_out = -1, input int psn_in = -1,
                       input int retry_limit = 7, input int peer_flags = -1,
                       input int timeout_ticks = TIMEOUT_TICKS, input int sq_log = 10);
  int out_psn = psn_out >= 0 ? psn_out : int'($urandom & 24'hFFFFFF);
  int in_psn = psn_in >= 0 ? psn_in : int'($urandom & 24'hFFFFFF);
  int remote = peer_engine(e);
  qp_entry_t entry;
  tb_qp(e, qpn, peer_qpn, flags | QP_REMOTE_WRITE, mtu_code, retry_limit, timeout_ticks, PD, CQN,
        CQN, sq_log, 6, out_psn, in_psn, 1);
  tb_qp(remote, peer_qpn, qpn, peer_flags >= 0 ? peer_flags : (flags | QP_REMOTE_WRITE), mtu_code,
        retry_limit, timeout_ticks, PD, CQN, CQN, 10, 6, in_psn, out_psn, 1);
  sq_producer[e][qpn] = 0;
  sq_producer[remote][peer_qpn] = 0;
  rq_producer[e][qpn] = 0;
  rq_producer[remote][peer_qpn] = 0;
  entry.engine = e;
  entry.qpn = qpn;
  entry.peer_qpn = peer_qpn;
  entry.strict = 1;
  entry.expect_error = 0;
  qps.push_back(entry);
  entry.engine = remote;
  entry.qpn = peer_qpn;
  entry.peer_qpn = qpn;
  qps.push_back(entry);
endtask

// Post a WRITE; ring a plain doorbell, an inline one, or leave it for a later ring
typedef enum int {
  RING_NONE,
  RING_SQ,
  RING_INLINE
} ring_e;

task automatic post_write(input int e, input int qpn, input int len, input int opcode = WQE_WRITE,
                          input ring_e ring = RING_SQ, input int rkey = -1,
                          input longint raddr = -1, input int extra_flags = 0);
  bit [511:0] record;
  int index = int'(sq_producer[e][qpn] & 16'hFFFF);
  longint laddr = ring == RING_INLINE ? 0 : buffer(e, len);
  longint target = raddr >= 0 ? raddr : buffer(peer_engine(e), len);
  int flags = (ring == RING_INLINE ? WQE_INLINE : 0) | extra_flags;
  void'(tb_wqe(
      e,
      qpn,
      index,
      opcode,
      flags,
      len,
      laddr,
      target,
      rkey >= 0 ? rkey : data_key[peer_engine(e)],
      data_key[e],
      int'($urandom),
      record
  ));
  sq_producer[e][qpn]++;

  // Ring through one call site, as ring_sq does for a plain doorbell
  if (ring != RING_NONE) begin
    if (ring == RING_SQ) begin
      record = '0;
      record[15:0] = 16'(sq_producer[e][qpn]);
    end
    void'(tb_ring_sq(e, qpn, int'(sq_producer[e][qpn])));
    db_ring(e, ring == RING_INLINE ? DB_SQ_INLINE : DB_SQ, qpn, record);
  end
endtask

task automatic ring_sq(input int e, input int qpn);
  logic [511:0] record = '0;
  record[15:0] = 16'(sq_producer[e][qpn]);
  void'(tb_ring_sq(e, qpn, int'(sq_producer[e][qpn])));
  db_ring(e, DB_SQ, qpn, record);
endtask

task automatic ring_rq(input int e, input int qpn, input int count);
  logic [511:0] record = '0;
  rq_producer[e][qpn] += count;
  record[15:0] = 16'(rq_producer[e][qpn]);
  void'(tb_ring_rq(e, qpn, int'(rq_producer[e][qpn])));
  db_ring(e, DB_RQ, qpn, record);
endtask

// Wait until the model expects no more completions
task automatic wait_complete(input string what, input int limit = 400000);
  int waited = 0;
  while (tb_outstanding(
      0
  ) + tb_outstanding(
      1
  ) != 0 && waited < limit) begin
    wait_cycles(100);
    waited += 100;
  end
  check(tb_outstanding(0) + tb_outstanding(1) == 0, $sformatf(
        "%s: every expected completion written within %0d cycles", what, limit));
  if (tb_outstanding(0) + tb_outstanding(1) != 0) begin
    tb_outstanding_report(0);
    tb_outstanding_report(1);
  end
  $display("tb: %s complete at cycle %0d", what, cycle);
endtask

// Wait until the links, streams and memories have been quiet for a while
task automatic quiesce(input int quiet = 3000, input int limit = 400000);
  int still = 0;
  int waited = 0;
  while (still < quiet && waited < limit) begin
    @(posedge clk);
    waited++;
    if (tb_link_busy(
            0
        ) || tb_link_busy(
            1
        ) || tx_tvalid[0] || tx_tvalid[1] || memory_busy(
            0
        ) != 0 || memory_busy(
            1
        ) != 0) begin
      still = 0;
    end else begin
      still++;
    end
  end
  check(still >= quiet, $sformatf("links and memories quiet for %0d cycles within %0d cycles",
                                  quiet, limit));
endtask

// Frame and byte counts against the engines' counters, the received bytes only when no frame
// was dropped
task automatic check_counters(input int e, input bit exact_drops = 1);
  logic [15:0] addresses[$];
  logic [31:0] values[$];
  longint received = 0;
  longint dropped = 0;
  logic [31:0] drops[DROP_REASONS];
  logic [63:0] tx_bytes;
  logic [63:0] rx_bytes;
  logic [31:0] window_drops;
  int remote = peer_engine(e);
  longint delivered = tb_link_count(remote, LINK_DELIVERED);
  longint bytes;
  int next;

  // Read the receive and drop counts, then the transmit counts
  addresses = {REG_RX_PACKETS};
  for (int reason = 0; reason < DROP_REASONS; reason++) begin
    addresses.push_back(REG_RX_DROP_BASE + 16'(4 * reason));
  end
  addresses = {addresses, REG_TX_PACKETS, REG_TX_BYTES_LO, REG_TX_BYTES_HI};
  reg_read_list(e, addresses, values);
  received = values[0];
  for (int reason = 0; reason < DROP_REASONS; reason++) begin
    drops[reason] = values[1+reason];
    dropped += drops[reason];
  end
  received += dropped;
  tx_bytes = {values[DROP_REASONS+3], values[DROP_REASONS+2]};
  check(received == delivered, $sformatf(
        "engine %0d RX_PACKETS plus drops %0d equals frames delivered %0d", e, received, delivered
        ));
  check(values[DROP_REASONS+1] == 32'(tb_link_count(e, LINK_SENT)), $sformatf(
        "engine %0d TX_PACKETS %0d equals frames sent %0d", e, values[DROP_REASONS+1],
        tb_link_count(e, LINK_SENT)));
  bytes = tb_link_count(e, LINK_BYTES_SENT);
  check(tx_bytes == 64'(bytes), $sformatf(
        "engine %0d TX_BYTES %0d equals bytes sent %0d", e, tx_bytes, bytes));

  // Read the received bytes, the window drops and the end state
  addresses = {};
  if (dropped == 0) addresses = {REG_RX_BYTES_LO, REG_RX_BYTES_HI};
  if (exact_drops) addresses.push_back(REG_RX_DROP_WINDOW);
  addresses = {addresses, REG_STATUS, REG_QP_CMD_STATUS, REG_TBL_STATUS, REG_RETX_PACKETS};
  reg_read_list(e, addresses, values);
  next = 0;
  if (dropped == 0) begin
    rx_bytes = {values[1], values[0]};
    next = 2;
    bytes = tb_link_count(remote, LINK_BYTES_DELIVERED);
    check(rx_bytes == 64'(bytes), $sformatf(
          "engine %0d RX_BYTES %0d equals bytes delivered %0d", e, rx_bytes, bytes));
  end
  if (exact_drops) begin
    window_drops = values[next];
    next++;
    check(drops[DROP_MAC_ERR] == 32'(tb_link_count(remote, LINK_DELIVERED_MAC_ERROR)), $sformatf(
          "engine %0d RX_DROP_MAC_ERR %0d equals MAC errors delivered %0d",
          e,
          drops[DROP_MAC_ERR],
          tb_link_count(
              remote, LINK_DELIVERED_MAC_ERROR
          )
          ));
    check(drops[DROP_CRC] == 32'(tb_link_count(remote, LINK_DELIVERED_BAD_CRC)), $sformatf(
          "engine %0d RX_DROP_CRC %0d equals corrupted frames delivered %0d",
          e,
          drops[DROP_CRC],
          tb_link_count(
              remote, LINK_DELIVERED_BAD_CRC
          )
          ));
    check(window_drops == 32'(tb_link_count(remote, LINK_DELIVERED_FORGED)), $sformatf(
          "engine %0d RX_DROP_WINDOW %0d equals frames forged beyond the window %0d",
          e,
          window_drops,
          tb_link_count(
              remote, LINK_DELIVERED_FORGED
          )
          ));
  end
  check(values[next][0] && values[next][1] == 1'(expect_dma_error[e]), $sformatf(
        "engine %0d STATUS 0x%0h at the end", e, values[next]));
  check(!values[next+1][0], $sformatf("engine %0d no QP command running at the end", e));
  check(!values[next+2][0], $sformatf("engine %0d no table command running at the end", e));
  $display("tb: engine %0d sent %0d frames, %0d retransmitted; received %0d", e, tb_link_count(
           e, LINK_SENT), values[next+3], delivered);
endtask

task automatic qp_command(input int e, input int qpn, input int command);
  logic [31:0] value;
  reg_write(e, REG_QP_CMD, {14'd0, 2'(command), 16'(qpn)});
  poll_busy(e, REG_QP_CMD_STATUS, value);
  check(!value[0] && !value[1], $sformatf(
        "engine %0d QP %0d command %0d done without error within %0d polls", e, qpn, command,
        COMMAND_POLLS));
endtask

// Write every QP back and check the state it leaves in host memory
task automatic check_lines();
  foreach (qps[i]) begin
    int e = qps[i].engine;
    int qpn = qps[i].qpn;
    longint rsp_flags;
    longint req_flags;
    qp_command(e, qpn, QP_DESTROY);
    rsp_flags = tb_qp_field(e, qpn, 68, 1);
    req_flags = tb_qp_field(e, qpn, 160, 1);
    if (!qps[i].strict) continue;
    if (tb_model_error(e, qpn) != 0) begin
      check(rsp_flags[0] && req_flags[0], $sformatf(
            "engine %0d QP %0d in error at both sides (RSP 0x%0h, REQ 0x%0h)",
            e,
            qpn,
            rsp_flags,
            req_flags
            ));
      continue;
    end
    check(tb_qp_field(e, qpn, 64, 3) == longint'(tb_model_epsn(e, qpn)), $sformatf(
          "engine %0d QP %0d epsn 0x%06h, expected 0x%06h",
          e,
          qpn,
          tb_qp_field(
              e, qpn, 64, 3
          ),
          tb_model_epsn(
              e, qpn
          )
          ));
    check(tb_qp_field(e, qpn, 128, 3) == longint'(tb_model_next_psn(e, qpn)) && tb_qp_field(
          e, qpn, 132, 3) == longint'(tb_model_next_psn(e, qpn)) && tb_qp_field(e, qpn, 136, 3
          ) == longint'(tb_model_next_psn(e, qpn)), $sformatf(
          "engine %0d QP %0d next, acknowledged and oldest PSN 0x%06h 0x%06h 0x%06h, expected 0x%06h",
          e,
          qpn,
          tb_qp_field(
              e, qpn, 128, 3
          ),
          tb_qp_field(
              e, qpn, 132, 3
          ),
          tb_qp_field(
              e, qpn, 136, 3
          ),
          tb_model_next_psn(
              e, qpn
          )
          ));
    // Pools given back: no bitmap, no message-end record, nothing outstanding or owed
    check(rsp_flags[1:0] == 2'b00 && tb_qp_field(e, qpn, 90, 1
          ) == 0 && req_flags[2:0] == 3'b000 && req_flags[5:4] == 2'b00, $sformatf(
          "engine %0d QP %0d idle (RSP flags 0x%0h, message ends %0d, REQ flags 0x%0h)",
          e,
          qpn,
          rsp_flags,
          tb_qp_field(
              e, qpn, 90, 1
          ),
          req_flags
          ));
  end
endtask

localparam logic [15:0] REG_FREE_BASE = 16'h0200;
localparam int FREE_COUNT_BITS = 16;

// Set when an engine's free-count registers read the full pools after reset
bit pool_registers[ENGINES];

// Read every free count of an idle engine. A register that does not read its full pool makes
// every later pool check of the engine fail, rather than pass on a value that means nothing.
task automatic check_pool_registers();
  for (int e = 0; e < ENGINES; e++) begin
    pool_registers[e] = 1'b1;
    for (int pool = 0; pool < POOLS; pool++) begin
      logic [31:0] value;
      reg_read(e, REG_FREE_BASE + 16'(4 * pool), value);
      if (value[FREE_COUNT_BITS-1:0] != 16'(POOL_SIZE[pool])) pool_registers[e] = 1'b0;
      check(value[FREE_COUNT_BITS-1:0] == 16'(POOL_SIZE[pool]), $sformatf(
            "engine %0d %s pool free count reads %0d after reset, expected %0d", e,
            POOL_NAME[pool], value[FREE_COUNT_BITS-1:0], POOL_SIZE[pool]));
    end
  end
endtask

// Free count of one pool, known only where the registers passed their check after reset
task automatic read_pool_free(input int e, input pool_e pool, output int free, output bit known);
  logic [31:0] value;
  reg_read(e, REG_FREE_BASE + 16'(4 * int'(pool)), value);
  free  = int'(value[FREE_COUNT_BITS-1:0]);
  known = pool_registers[e];
endtask

task automatic check_pool_free(input int e, input pool_e pool, input int expected,
                               input string what);
  int free;
  bit known;
  read_pool_free(e, pool, free, known);
  if (!known) begin
    fail($sformatf("%s: engine %0d %s pool free count cannot be read, its register failed after reset",
                   what, e, POOL_NAME[pool]));
  end else begin
    check(free == expected, $sformatf("%s: engine %0d %s pool has %0d free, expected %0d", what,
                                      e, POOL_NAME[pool], free, expected));
  end
endtask

task automatic check_pools_full(input string what);
  for (int e = 0; e < ENGINES; e++) begin
    for (int pool = 0; pool < POOLS; pool++) begin
      check_pool_free(e, pool_e'(pool), POOL_SIZE[pool], what);
    end
  end
endtask

// Forge two WRITEs at the edges of the span beyond a QP's window; both pass the parser, so they
// count in RX_PACKETS, and both must be dropped in RX_DROP_WINDOW unanswered
task automatic probe_window(input int e);
  int remote = peer_engine(e);
  int qpn = -1;
  int key;
  int epsn;
  longint va = VA_BASE + 64'h0100_0000_0000 * e + CANARY_OFFSET;
  logic [31:0] window_before;
  logic [31:0] window_after;
  logic [31:0] acks_before;
  logic [31:0] acks_after;
  logic [31:0] naks_before;
  logic [31:0] naks_after;
  logic [31:0] received_before;
  logic [31:0] received_after;
  logic [15:0] counters[$] = {REG_RX_DROP_WINDOW, REG_ACK_TX, REG_NAK_TX, REG_RX_PACKETS};
  logic [31:0] values[$];
  // Pick a QP that takes IPv4 frames without a tag, as the forged ones are
  foreach (qps[i]) begin
    if (qpn < 0 && qps[i].engine == e && qps[i].strict && tb_model_error(e, qps[i].qpn) == 0 &&
        (tb_qp_field(e, qps[i].qpn, 1, 1) & longint'(QP_IPV6 | QP_VLAN)) == 0) begin
      qpn = qps[i].qpn;
    end
  end
  if (qpn < 0) begin
    $display("tb: engine %0d has no QP in READY, so the probe connects QP 0x%0h of its own", e,
             PROBE_QPN + e);
    connect(e, PROBE_QPN + e, PROBE_PEER_QPN + e, 0, 0);
    qpn = PROBE_QPN + e;
  end
  region(e, CANARY_REGION, RIGHT_REMOTE_WRITE, va, CANARY_BYTES, key);
  epsn = tb_model_epsn(e, qpn);
  reg_read_list(e, counters, values);
  {window_before, acks_before, naks_before, received_before} = {values[0], values[1], values[2],
                                                                values[3]};

  // Send the first PSN past the window and the last one before the older half
  tb_link_inject_forged(remote, cycle, qpn, (epsn + WINDOW) & 24'hFFFFFF, epsn, va + 64, key);
  tb_link_inject_forged(remote, cycle, qpn, (epsn + HALF_PSN_SPACE) & 24'hFFFFFF, epsn, va + 256,
                        key);
  quiesce(1000);
  reg_read_list(e, counters, values);
  {window_after, acks_after, naks_after, received_after} = {values[0], values[1], values[2],
                                                            values[3]};
  check(window_after - window_before == 2 && acks_after == acks_before &&
        naks_after == naks_before && received_after - received_before == 2, $sformatf(
        "engine %0d QP %0d drops WRITEs at epsn + %0d and epsn + 0x%0h unanswered (RX_DROP_WINDOW +%0d, ACK_TX +%0d, NAK_TX +%0d, RX_PACKETS +%0d)",
        e, qpn, WINDOW, HALF_PSN_SPACE, window_after - window_before, acks_after - acks_before,
        naks_after - naks_before, received_after - received_before));
endtask

task automatic finish_test();
  int passed;
  int failed;
  tb_capture_flush();
  passed = sv_passed + tb_checks_passed();
  failed = sv_failed + tb_checks_failed();
  $display("%s: %0d passed, %0d failed", test_name, passed, failed);
  if (failed != 0) $fatal(1, "%0d checks failed", failed);
  $finish;
endtask

// Compare the rounds taken as a timeout's with the timeouts the engine counted
task automatic check_timeout_rounds(input int e);
  logic [31:0] timeouts;
  $display(
      "tb: engine %0d transmit order: %0d rounds started by a NAK or SACK range, %0d taken as a timeout's, %0d READ re-requests, %0d READ or atomic passes taken as a timeout's",
      e, tb_order_count(e, 0), tb_order_count(e, 1), tb_order_count(e, 2), tb_order_count(e, 3));
  reg_read(e, REG_TIMEOUTS, timeouts);
  check(tb_order_count(e, 1) <= longint'(timeouts) && tb_order_count(e, 3) <= longint'(timeouts),
        $sformatf(
        "engine %0d TIMEOUTS %0d covers the %0d go-back rounds and %0d READ or atomic passes taken as a timeout's",
        e, timeouts, tb_order_count(e, 1), tb_order_count(e, 3)));
endtask

// End of every test: quiet, counters, memory, lines
task automatic final_checks(input bit exact_drops = 1);
  quiesce();
  for (int e = 0; e < ENGINES; e++) begin
    check_counters(e, exact_drops);
    void'(tb_mem_compare(e));
  end
  for (int e = 0; e < ENGINES; e++) check_timeout_rounds(e);
  $display("tb: probe the window of one QP on each engine with forged WRITEs");
  for (int e = 0; e < ENGINES; e++) probe_window(e);
  check_lines();
  for (int e = 0; e < ENGINES; e++) void'(tb_mem_compare(e));
endtask

// Check the counters, memory and lines when one engine carried the traffic alone
task automatic final_checks_engine(input int e);
  quiesce();
  check_counters(e, 1);
  void'(tb_mem_compare(e));
  check_timeout_rounds(e);
  probe_window(e);
  check_lines();
  void'(tb_mem_compare(e));
endtask

task automatic reset_both();
  rst_n[0] = 1'b0;
  rst_n[1] = 1'b0;
  tb_order_reset(0);
  tb_order_reset(1);
  wait_cycles(8);
  @(posedge clk);
  rst_n[0] <= 1'b1;
  rst_n[1] <= 1'b1;
  fork
    engine_start(0);
    engine_start(1);
  join
endtask

// Register test_NAME to run when the bench is started with +test=NAME
`define TB_REGISTER_TEST(NAME) \
  initial begin \
    wait (test_started); \
    if (test_name == `"NAME`") begin \
      test_found = 1'b1; \
      test_``NAME(); \
      finish_test(); \
    end \
  end
