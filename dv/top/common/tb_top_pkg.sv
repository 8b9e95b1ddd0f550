// Top-level testbench definitions

package tb_top_pkg;

  // Latency totals of the derivation tables in the architecture document
  localparam int INLINE_SEND_LATENCY = 26;
  localparam int RECEIVE_LATENCY = 32;
  localparam int INLINE_SEND_TARGET = 48;
  localparam int RECEIVE_TARGET = 32;

  // Reset and memory model
  localparam int INIT_DONE_LIMIT = 1280;
  localparam int MEMORY_LATENCY = 400;

  // Registers
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CONTROL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_MAC_LO = 16'h0010;
  localparam logic [15:0] REG_MAC_HI = 16'h0014;
  localparam logic [15:0] REG_IPV4 = 16'h0018;
  localparam logic [15:0] REG_IPV6_0 = 16'h0020;
  localparam logic [15:0] REG_UDP_PORT = 16'h0030;
  localparam logic [15:0] REG_QPC_BASE_LO = 16'h0040;
  localparam logic [15:0] REG_QPC_BASE_HI = 16'h0044;
  localparam logic [15:0] REG_QP_CMD = 16'h0048;
  localparam logic [15:0] REG_QP_CMD_STATUS = 16'h004C;
  localparam logic [15:0] REG_ACK_COUNT = 16'h0050;
  localparam logic [15:0] REG_ACK_TIME = 16'h0054;
  localparam logic [15:0] REG_TIMER_TICK = 16'h005C;
  localparam logic [15:0] REG_TBL_SELECT = 16'h0080;
  localparam logic [15:0] REG_TBL_INDEX = 16'h0084;
  localparam logic [15:0] REG_TBL_CMD = 16'h0088;
  localparam logic [15:0] REG_TBL_STATUS = 16'h008C;
  localparam logic [15:0] REG_TBL_DATA0 = 16'h0090;
  localparam logic [15:0] REG_RX_DROP_BASE = 16'h0100;
  localparam logic [15:0] REG_RX_PACKETS = 16'h0180;
  localparam logic [15:0] REG_RX_BYTES_LO = 16'h0184;
  localparam logic [15:0] REG_RX_BYTES_HI = 16'h0188;
  localparam logic [15:0] REG_TX_PACKETS = 16'h018C;
  localparam logic [15:0] REG_TX_BYTES_LO = 16'h0190;
  localparam logic [15:0] REG_TX_BYTES_HI = 16'h0194;
  localparam logic [15:0] REG_ACK_TX = 16'h0198;
  localparam logic [15:0] REG_NAK_TX = 16'h019C;
  localparam logic [15:0] REG_RETX_PACKETS = 16'h01B0;
  localparam logic [15:0] REG_TIMEOUTS = 16'h01B4;
  localparam logic [15:0] REG_CACHE_DROP_POOL = 16'h01C8;
  localparam logic [15:0] REG_CACHE_DROP_MISS = 16'h01CC;
  localparam logic [15:0] REG_RX_DROP_WINDOW = 16'h01D0;
  localparam logic [15:0] REG_RX_DUPLICATES = 16'h01D4;
  localparam logic [15:0] REG_RX_DROP_QP_STATE = 16'h01D8;
  localparam logic [15:0] REG_RX_DROP_NO_BITMAP = 16'h01DC;
  localparam logic [15:0] REG_RX_STALE = 16'h01EC;
  localparam logic [15:0] REG_RX_ACCESS_ERRORS = 16'h01E8;
  localparam logic [15:0] REG_CQ_OVERFLOWS = 16'h01F0;
  localparam logic [15:0] REG_QP_ERRORS = 16'h01F4;

  localparam int DROP_REASONS = 17;
  localparam int DROP_MAC_ERR = 0;
  localparam int DROP_DST_MAC = 3;
  localparam int DROP_CRC = 14;

  // Doorbell kinds
  localparam logic [1:0] DB_SQ = 2'd0;
  localparam logic [1:0] DB_SQ_INLINE = 2'd1;
  localparam logic [1:0] DB_RQ = 2'd2;
  localparam logic [1:0] DB_CQ = 2'd3;

  // QP commands
  localparam int QP_LOAD = 0;
  localparam int QP_MODIFY = 1;
  localparam int QP_DESTROY = 2;

  // WQE opcodes and flags
  localparam int WQE_WRITE = 0;
  localparam int WQE_WRITE_IMM = 1;
  localparam int WQE_INLINE = 1;

  // CFG flags
  localparam int QP_IPV6 = 1;
  localparam int QP_VLAN = 2;
  localparam int QP_REMOTE_WRITE = 4;

  // Region rights
  localparam int RIGHT_LOCAL_WRITE = 2;
  localparam int RIGHT_REMOTE_WRITE = 4;

  // Link counters (tb_link.c)
  localparam int LINK_SENT = 0;
  localparam int LINK_DELIVERED = 1;
  localparam int LINK_DROPPED = 2;
  localparam int LINK_CUT = 9;
  localparam int LINK_DELIVERED_BAD_CRC = 10;
  localparam int LINK_DELIVERED_MAC_ERROR = 11;
  localparam int LINK_DELIVERED_FORGED = 12;
  localparam int LINK_DATA_SENT = 13;
  localparam int LINK_BYTES_SENT = 14;
  localparam int LINK_BYTES_DELIVERED = 15;
  localparam int LINK_DATA_BYTES = 16;
  localparam int LINK_RETX_FRAMES = 17;
  localparam int LINK_RETX_BYTES = 18;
  localparam int LINK_DROPPED_DATA = 19;
  localparam int LINK_DROPPED_BYTES = 20;
  localparam int LINK_SACK_ACKS = 21;
  localparam int LINK_HELD = 22;

  // Host side (tb_host.c)
  import "DPI-C" function void tb_init(input int seed);
  import "DPI-C" function int tb_address_word(
    input int engine,
    input int word
  );
  import "DPI-C" function longint tb_qpc_base();
  import "DPI-C" function void tb_engine_reset(input int engine);
  import "DPI-C" function void tb_mem_error_range(
    input int engine,
    input longint addr,
    input longint len
  );
  import "DPI-C" function int tb_mem_error(
    input int engine,
    input longint addr
  );
  import "DPI-C" function void tb_mem_error_once(
    input int engine,
    input longint addr,
    input longint len
  );
  import "DPI-C" function int tb_mem_read_error(
    input int engine,
    input longint addr
  );
  import "DPI-C" function void tb_mem_read(
    input int engine,
    input longint addr,
    output bit [511:0] data
  );
  import "DPI-C" function int tb_mem_write(
    input int engine,
    input longint addr,
    input bit [511:0] data,
    input bit [63:0] strobe
  );
  import "DPI-C" function int tb_msi_seen(
    input int engine,
    input int vector
  );
  import "DPI-C" function int tb_mem_compare(input int engine);
  import "DPI-C" function int tb_region(
    input int engine,
    input int index,
    input int pd,
    input int rights,
    input longint va,
    input longint length,
    input int page_2m,
    output bit [255:0] words
  );
  import "DPI-C" function void tb_cq(
    input int engine,
    input int cqn,
    input int log_size,
    input int vector,
    output bit [95:0] words
  );
  import "DPI-C" function void tb_msi(
    input int engine,
    input int vector,
    output bit [127:0] words
  );
  import "DPI-C" function void tb_qp(
    input int engine,
    input int qpn,
    input int remote_qpn,
    input int flags,
    input int mtu_code,
    input int retry_limit,
    input int timeout_ticks,
    input int pd,
    input int sq_cqn,
    input int rq_cqn,
    input int sq_log,
    input int rq_log,
    input int send_psn,
    input int recv_psn,
    input int state
  );
  import "DPI-C" function void tb_qp_state(
    input int engine,
    input int qpn,
    input int state
  );
  import "DPI-C" function longint tb_qp_field(
    input int engine,
    input int qpn,
    input int offset,
    input int count
  );
  import "DPI-C" function int tb_wqe(
    input int engine,
    input int qpn,
    input int index,
    input int opcode,
    input int flags,
    input int len,
    input longint laddr,
    input longint raddr,
    input int rkey,
    input int lkey,
    input int imm,
    output bit [511:0] record
  );
  import "DPI-C" function int tb_ring_sq(
    input int engine,
    input int qpn,
    input int producer
  );
  import "DPI-C" function int tb_ring_rq(
    input int engine,
    input int qpn,
    input int producer
  );
  import "DPI-C" function int tb_outstanding(input int engine);
  import "DPI-C" function int tb_cq_written(
    input int engine,
    input int cqn
  );
  import "DPI-C" function void tb_outstanding_report(input int engine);
  import "DPI-C" function int tb_model_next_psn(
    input int engine,
    input int qpn
  );
  import "DPI-C" function int tb_model_epsn(
    input int engine,
    input int qpn
  );
  import "DPI-C" function int tb_model_error(
    input int engine,
    input int qpn
  );
  import "DPI-C" function void tb_lenient(
    input int engine,
    input int qpn
  );
  import "DPI-C" function int tb_checks_passed();
  import "DPI-C" function int tb_checks_failed();

  // Link (tb_link.c)
  import "DPI-C" function void tb_link_config(
    input int d,
    input int drop,
    input int duplicate,
    input int reorder,
    input int corrupt,
    input int mac_error,
    input int ecn,
    input int forge,
    input int ready_pct,
    input int gap_pct,
    input int pace,
    input int delay
  );
  import "DPI-C" function void tb_link_canary(
    input int engine,
    input int key,
    input longint va
  );
  import "DPI-C" function longint tb_link_count(
    input int d,
    input int which
  );
  import "DPI-C" function void tb_link_tx_beat(
    input int d,
    input longint cycle,
    input bit [511:0] data,
    input bit [63:0] keep,
    input int last,
    input longint idle
  );
  import "DPI-C" function int tb_link_cycle(input int d);
  import "DPI-C" function void tb_link_tx_taken(
    input int d,
    input int bytes
  );
  import "DPI-C" function int tb_link_rx_beat(
    input int d,
    input longint cycle,
    output bit [511:0] data,
    output bit [63:0] keep,
    output int last,
    output int user
  );
  import "DPI-C" function void tb_link_rx_taken(
    input int d,
    input longint idle
  );
  import "DPI-C" function void tb_link_engine_reset(input int engine);
  import "DPI-C" function void tb_link_inject_foreign(
    input int d,
    input longint cycle
  );
  import "DPI-C" function int tb_link_busy(input int d);
  import "DPI-C" function void tb_link_stops(
    input int d,
    input int rate,
    input int min,
    input int max
  );
  import "DPI-C" function void tb_link_seed(
    input int d,
    input int seed
  );
  import "DPI-C" function void tb_link_loopback(
    input int engine,
    input int on
  );
  import "DPI-C" function void tb_link_ecn_qp(
    input int d,
    input int qpn,
    input int ecn
  );
  import "DPI-C" function longint tb_link_qp_bytes(
    input int d,
    input int qpn
  );
  import "DPI-C" function longint tb_link_data_bytes(input int d);
  import "DPI-C" function void tb_link_drop_psn(
    input int d,
    input int qpn,
    input int psn,
    input int copies
  );
  import "DPI-C" function void tb_link_drop_clear(input int d);
  import "DPI-C" function void tb_link_hold_acks(
    input int d,
    input int qpn,
    input int psn
  );
  import "DPI-C" function int tb_link_held(input int d);
  import "DPI-C" function void tb_link_release(
    input int d,
    input longint at
  );
  import "DPI-C" function void tb_capture_flush();

  // Bench checks
  int sv_passed;
  int sv_failed;

  function automatic void check(input bit condition, input string text);
    if (condition) begin
      sv_passed++;
    end else begin
      sv_failed++;
      if (sv_failed <= 200) $display("ERROR: %s", text);
    end
  endfunction

  function automatic void fail(input string text);
    check(1'b0, text);
  endfunction

endpackage
