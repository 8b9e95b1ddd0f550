// Receive queue definitions

package gdr_recv_pkg;

  import gdr_pkg::*;

  // Every constant is read by some of the unit's modules, not by every top
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned RQ_ENTRIES = 64;
  localparam int unsigned RQ_HANDLE_W = 6;
  localparam int unsigned RQ_PER_QP = 4;
  localparam int unsigned RQ_SLOT_W = 2;
  localparam int unsigned RQ_FREE_LANES = RQ_PER_QP + 1;  // a flush and a stale return
  localparam int unsigned RQ_COUNT_W = 3;  // WQEs in one fetch, 1 to 4
  localparam int unsigned RWQE_BYTES = 64;
  localparam int unsigned RWQE_SHIFT = 6;
  localparam int unsigned RQ_LOG_W = 4;  // rq_log_size, 0 to 15

  // Aux field of PA_RWQE
  localparam int unsigned RWQE_AUX_INDEX_LSB = 0;
  localparam int unsigned RWQE_AUX_HANDLE_LSB = 16;
  localparam int unsigned RWQE_AUX_ERR = 24;  // the read failed, the handle is already free
  localparam int unsigned RWQE_AUX_FLUSH = 25;  // no WQE, a command took the QP out of READY
  localparam int unsigned RWQE_AUX_RECLAIM = 26;  // no WQE, give back unused entries if idle

  // Lanes that hold the packets of a QP whose SEND waits for its receive WQE
  localparam int unsigned PARK_LANES = 8;
  localparam int unsigned PARK_LANE_W = 3;
  localparam int unsigned PARK_DEPTH = 32;
  localparam int unsigned PARK_PTR_W = 6;  // one bit above the entry index, for full and empty

  // Aux field of a PA_RX replayed from its lane
  localparam int unsigned PARK_AUX_ENTRY_LSB = 40;
  localparam int unsigned PARK_AUX_LANE_LSB = 48;
  localparam int unsigned PARK_AUX_REPLAY = 63;

  /* verilator lint_on UNUSEDPARAM */

  // Fetch of consecutive receive WQEs of one QP
  typedef struct packed {
    logic [QPN_W-1:0]      qpn;
    logic [ADDR_W-1:0]     base;
    logic [RQ_LOG_W-1:0]   log_size;
    logic [WQE_IDX_W-1:0]  first;
    logic [RQ_COUNT_W-1:0] count;
  } rq_fetch_t;

  // Buffered part of a receive WQE
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [KEY_W-1:0]  lkey;
    logic [MLEN_W-1:0] len;
  } rq_wqe_t;

  // A fetched WQE on its way back into pipeline A
  typedef struct packed {
    logic [QPN_W-1:0]       qpn;
    logic [WQE_IDX_W-1:0]   index;
    logic [RQ_HANDLE_W-1:0] handle;
    logic                   err;
  } rq_return_t;

  // Receive-queue fields of RSP that the execute stage writes
  typedef struct packed {
    logic [RQ_PER_QP-1:0]                  end_held;
    logic [RQ_PER_QP-1:0][PSN_W-1:0]       end_psn;
    logic [MLEN_W-1:0]                     expected_ssn;
    logic [WQE_IDX_W-1:0]                  consumer;
    logic [WQE_IDX_W-1:0]                  prefetch;
    logic [RQ_PER_QP-1:0]                  loaded;
    logic [RQ_PER_QP-1:0][RQ_HANDLE_W-1:0] handles;
  } rq_state_t;

  // Posted receive WQEs of a QP in error, completed as flushed
  typedef struct packed {
    logic [QPN_W-1:0]     qpn;
    logic [CQN_W-1:0]     cqn;
    logic [WQE_IDX_W-1:0] first;
    logic [WQE_IDX_W-1:0] last;          // one past the last
    logic [7:0]           first_status;  // gdr_cq_status_e of the first entry
  } rq_flush_t;

  // Packet event kept in a lane
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    gdr_rx_event_t    rx;
    gdr_prot_t        prot;
  } park_entry_t;

endpackage
