// Register file definitions

// Each unit uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
package gdr_regs_pkg;

  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;

  // Register addresses
  localparam logic [REG_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_CONTROL = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_MAC_LO = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_MAC_HI = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_IPV4 = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] REG_IPV6_0 = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_IPV6_1 = 16'h0024;
  localparam logic [REG_ADDR_W-1:0] REG_IPV6_2 = 16'h0028;
  localparam logic [REG_ADDR_W-1:0] REG_IPV6_3 = 16'h002C;
  localparam logic [REG_ADDR_W-1:0] REG_UDP_PORT = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] REG_QPC_BASE_LO = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_QPC_BASE_HI = 16'h0044;
  localparam logic [REG_ADDR_W-1:0] REG_QP_CMD = 16'h0048;
  localparam logic [REG_ADDR_W-1:0] REG_QP_CMD_STATUS = 16'h004C;
  localparam logic [REG_ADDR_W-1:0] REG_ACK_COUNT = 16'h0050;
  localparam logic [REG_ADDR_W-1:0] REG_ACK_TIME = 16'h0054;
  localparam logic [REG_ADDR_W-1:0] REG_CNP_INTERVAL = 16'h0058;
  localparam logic [REG_ADDR_W-1:0] REG_TIMER_TICK = 16'h005C;
  localparam logic [REG_ADDR_W-1:0] REG_RL_CUT = 16'h0060;
  localparam logic [REG_ADDR_W-1:0] REG_RL_STEP = 16'h0064;
  localparam logic [REG_ADDR_W-1:0] REG_RL_PERIOD = 16'h0068;
  localparam logic [REG_ADDR_W-1:0] REG_RL_MAX_RATE = 16'h006C;
  localparam logic [REG_ADDR_W-1:0] REG_RL_BURST = 16'h0070;
  localparam logic [REG_ADDR_W-1:0] REG_CTX_ERR_QPN = 16'h0074;
  localparam logic [REG_ADDR_W-1:0] REG_CTX_ERR_STATUS = 16'h0078;
  localparam logic [REG_ADDR_W-1:0] REG_CTX_ERR_VECTOR = 16'h007C;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_SELECT = 16'h0080;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_INDEX = 16'h0084;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_CMD = 16'h0088;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_STATUS = 16'h008C;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_DATA0 = 16'h0090;
  localparam logic [REG_ADDR_W-1:0] REG_RX_DROP0 = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] REG_RX_PACKETS = 16'h0180;
  localparam logic [REG_ADDR_W-1:0] REG_RX_BYTES_LO = 16'h0184;
  localparam logic [REG_ADDR_W-1:0] REG_RX_BYTES_HI = 16'h0188;
  localparam logic [REG_ADDR_W-1:0] REG_TX_PACKETS = 16'h018C;
  localparam logic [REG_ADDR_W-1:0] REG_TX_BYTES_LO = 16'h0190;
  localparam logic [REG_ADDR_W-1:0] REG_TX_BYTES_HI = 16'h0194;
  localparam logic [REG_ADDR_W-1:0] REG_STAT0 = 16'h0198;
  localparam logic [REG_ADDR_W-1:0] REG_FREE_RSP_BITMAPS = 16'h0200;
  localparam logic [REG_ADDR_W-1:0] REG_FREE_REQ_BITMAPS = 16'h0204;
  localparam logic [REG_ADDR_W-1:0] REG_FREE_MSG_ENDS = 16'h0208;
  localparam logic [REG_ADDR_W-1:0] REG_FREE_RECV_WQES = 16'h020C;
  localparam logic [REG_ADDR_W-1:0] REG_FREE_READ_RSPS = 16'h0210;

  // Reset values
  localparam logic [31:0] ID_VALUE = 32'h4744_5241;
  localparam logic [15:0] VERSION_MAJOR = 16'h0001;
  localparam logic [7:0] VERSION_MINOR = 8'h00;
  localparam logic [7:0] ACK_COUNT_RESET = 8'd8;
  localparam logic [15:0] ACK_TIME_RESET = 16'd2;
  localparam logic [15:0] CNP_INTERVAL_RESET = 16'd50;
  localparam logic [15:0] TIMER_TICK_RESET = 16'd533;
  localparam logic [7:0] RL_CUT_RESET = 8'd128;
  localparam logic [31:0] RL_STEP_RESET = 32'd512;
  localparam logic [4:0] RL_PERIOD_RESET = 5'd6;
  localparam logic [31:0] RL_MAX_RATE_RESET = 32'd25000;
  localparam logic [31:0] RL_BURST_RESET = 32'd16384;

  // Indirect tables
  typedef enum logic [1:0] {
    TBL_REGION = 2'd0,
    TBL_CQ     = 2'd1,
    TBL_MSI    = 2'd2
  } gdr_tbl_select_e;

  typedef enum logic [1:0] {
    TBL_CMD_READ  = 2'd1,
    TBL_CMD_WRITE = 2'd2
  } gdr_tbl_cmd_e;

  localparam int unsigned TBL_WORDS = 8;
  localparam int unsigned TBL_INDEX_W = 10;

  // Entry words as TBL_DATA0 to TBL_DATA7 show them, word 0 in bits 31:0
  typedef logic [TBL_WORDS-1:0][REG_DATA_W-1:0] gdr_tbl_words_t;

  // Event counters at 0x198 + 4 * code. Each has two pulse inputs, so two
  // units (or both context pipelines) can count one event in one cycle.
  typedef enum logic [4:0] {
    STAT_ACK_TX            = 5'd0,
    STAT_NAK_TX            = 5'd1,
    STAT_CNP_TX            = 5'd2,
    STAT_ACK_RX            = 5'd3,
    STAT_NAK_RX            = 5'd4,
    STAT_CNP_RX            = 5'd5,
    STAT_RETX_PACKETS      = 5'd6,
    STAT_TIMEOUTS          = 5'd7,
    STAT_CACHE_HITS        = 5'd8,
    STAT_CACHE_MISSES      = 5'd9,
    STAT_CACHE_EVICTIONS   = 5'd10,
    STAT_CACHE_WRITEBACKS  = 5'd11,
    STAT_CACHE_DROP_POOL   = 5'd12,
    STAT_CACHE_DROP_MISS   = 5'd13,
    STAT_RX_DROP_WINDOW    = 5'd14,
    STAT_RX_DUPLICATES     = 5'd15,
    STAT_RX_DROP_QP_STATE  = 5'd16,
    STAT_RX_DROP_NO_BITMAP = 5'd17,
    STAT_RX_DROP_RESOURCE  = 5'd18,
    STAT_RX_DROP_RNR       = 5'd19,
    STAT_RX_ACCESS_ERRORS  = 5'd20,
    STAT_RX_STALE          = 5'd21,
    STAT_CQ_OVERFLOWS      = 5'd22,
    STAT_QP_ERRORS         = 5'd23,
    STAT_RETX_FALLBACKS    = 5'd24
  } gdr_stat_e;

  localparam int unsigned STAT_EVENTS = 25;
  localparam int unsigned STAT_SOURCES = 2;

  // Free entries of the pools, read back at 0x200 to 0x210
  localparam int unsigned POOL_COUNT_W = 16;

  typedef struct packed {
    logic [POOL_COUNT_W-1:0] rsp_bitmaps;
    logic [POOL_COUNT_W-1:0] req_bitmaps;
    logic [POOL_COUNT_W-1:0] msg_ends;
    logic [POOL_COUNT_W-1:0] recv_wqes;
    logic [POOL_COUNT_W-1:0] read_rsps;
  } gdr_pool_free_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
