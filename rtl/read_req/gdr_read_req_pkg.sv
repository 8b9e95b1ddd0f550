// Outstanding-request table types

package gdr_read_req_pkg;

  import gdr_pkg::*;

  // Some constants are read only by the checker and the bench
  /* verilator lint_off UNUSEDPARAM */

  // Table size and tag layout
  localparam int unsigned ORT_ENTRIES = 2 ** ORT_W;
  localparam int unsigned ORT_GEN_W = 8;
  localparam int unsigned ORT_TAG_USED_W = ORT_GEN_W + ORT_W;

  // Responses of one request, 1 to 256
  localparam int unsigned RESP_IDX_W = 8;
  localparam int unsigned RESP_COUNT_W = RESP_IDX_W + 1;
  localparam int unsigned RESP_MAX = 2 ** RESP_IDX_W;

  // Bytes of one request, at most 256 MTUs of 4 KB
  localparam int unsigned REQ_LEN_W = 21;

  // Placement writes in flight per entry
  localparam int unsigned PENDING_W = 8;

  // Output queues
  localparam int unsigned PLACE_DEPTH = 4;
  localparam int unsigned REPORT_DEPTH = 4;
  localparam int unsigned RANGE_DEPTH = 4;

  // Accepted event to its placement request valid
  localparam int unsigned ORT_EVENT_TO_PLACE = 3;

  // Atomic results are 8 bytes
  localparam int unsigned ATOMIC_BYTES = 8;

  // PSNs from the oldest unacknowledged one that the probe reports
  localparam int unsigned PROBE_PSNS = 4;

  // PSNs a sweep passes in a cycle without an open request
  localparam int unsigned SWEEP_PSNS = 4;

  // Ranges of one entry between the scheduler's take and pipeline B's execute stage
  localparam int unsigned RANGE_FLIGHT_W = 4;

  // Status bits in the aux of PB_RDREQ, above the PSN
  localparam int unsigned RETIRE_STATUS_LSB = 32;

  // WQE opcode bits an entry keeps for its completion (READ 4 to fetch-and-add 6)
  localparam int unsigned ORT_OP_W = 3;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [0:0] {
    ORT_READ   = 1'b0,
    ORT_ATOMIC = 1'b1
  } ort_kind_e;

  // Requester tag of READ and atomic requests
  typedef struct packed {
    logic [RTAG_W-ORT_TAG_USED_W-1:0] rsvd;
    logic [ORT_GEN_W-1:0]             gen;
    logic [ORT_W-1:0]                 entry;
  } ort_tag_t;

  // Entry taken by the send scheduler with a new request
  typedef struct packed {
    logic [QPN_W-1:0]      qpn;
    logic [PSN_W-1:0]      psn;
    logic [WQE_IDX_W-1:0]  wqe_index;
    ort_kind_e             kind;
    logic [7:0]            mtu;         // gdr_mtu_e
    logic [RESP_IDX_W-1:0] last_index;  // responses minus one
    logic [REQ_LEN_W-1:0]  len;         // bytes of this request, 8 for an atomic
    logic [MLEN_W-1:0]     start;       // request start within the WQE
    logic [7:0]            opcode;      // gdr_wqe_op_e of the WQE
    logic                  wqe_last;    // the WQE's last request
  } ort_alloc_t;

  // Local target of an entry, known once the transmit side reads the WQE
  typedef struct packed {
    logic [ORT_W-1:0]  entry;
    logic [ADDR_W-1:0] vaddr;  // WQE laddr plus the request start
    logic [KEY_W-1:0]  lkey;
    logic [PD_W-1:0]   pd;
  } ort_target_t;

  // Static part of an entry, written at allocation
  typedef struct packed {
    logic [WQE_IDX_W-1:0]  wqe_index;
    ort_kind_e             kind;
    logic [3:0]            mtu_shift;
    logic [RESP_IDX_W-1:0] last_index;
    logic [REQ_LEN_W-1:0]  len;
    logic [MLEN_W-1:0]     start;
  } ort_meta_t;

  // Response event after pipeline B, with the QP state it found
  typedef struct packed {
    gdr_rx_kind_e      kind;
    logic              live;        // QP ready and not in error
    logic [QPN_W-1:0]  qpn;
    logic [PSN_W-1:0]  psn;
    logic [7:0]        opcode;
    logic [RTAG_W-1:0] tag;
    logic [31:0]       offset;
    logic [CELL_W-1:0] head_cell;
    logic [5:0]        pay_offset;
    logic [PLEN_W-1:0] pay_len;
    logic              good;        // CRC and MAC status passed, TAIL and FULL
    logic [63:0]       orig;        // atomic result
  } ort_event_t;

  // Request for placement: cells of a READ response, or an atomic result
  typedef struct packed {
    gdr_place_kind_e   kind;
    logic              atomic;      // write data below, no cells
    logic [ORT_W-1:0]  entry;
    logic [QPN_W-1:0]  qpn;
    logic [CELL_W-1:0] head_cell;
    logic [5:0]        pay_offset;
    logic [PLEN_W-1:0] pay_len;
    logic [ADDR_W-1:0] vaddr;
    logic [KEY_W-1:0]  key;
    logic [PD_W-1:0]   pd;
    logic [63:0]       data;
  } ort_place_t;

  // Request retired: its response is complete and written, or it failed
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [PSN_W-1:0] psn;
    logic [7:0]       status;  // gdr_cq_status_e
  } ort_report_t;

  // Open requests of the QP in pipeline B's execute stage. Every open
  // request lies between base and the next PSN, inside one window.
  typedef struct packed {
    logic             live;   // an operation of a live QP, whose acked is current
    logic [QPN_W-1:0] qpn;
    logic [PSN_W-1:0] base;   // oldest unacknowledged PSN
    logic [PSN_W-1:0] job;    // PSN about to be sent again
    logic [PSN_W-1:0] acked;  // cumulative acknowledged PSN plus one
  } ort_probe_t;

  typedef struct packed {
    logic [PROBE_PSNS-1:0] block;    // bit k: PSN base + k is open
    logic                  job;      // the job's PSN is open
    logic                  below;    // an open request lies below acked
    logic                  any;
    logic                  held;     // a retired request waits for its ACK or completion entry
    logic                  walking;  // a lookup of the QP has ranges still to issue
  } ort_probe_hit_t;

  // Completion entry of a WQE, which takes the retired request held for it
  typedef struct packed {
    logic [QPN_W-1:0]     qpn;
    logic [WQE_IDX_W-1:0] wqe_index;
  } ort_cpl_t;

  // Lookup of a request to send again. A sweep looks up every open request of
  // the QP from psn up to sweep_end, in PSN order, and ends with a close lookup,
  // which matches no entry. Every lookup holds a place in the transmit job order.
  typedef struct packed {
    logic                   sweep;
    logic                   close;
    logic [ORDER_SEQ_W-1:0] hold_seq;
    logic [PSN_W-1:0]       sweep_end;
    logic [QPN_W-1:0]       qpn;
    logic [PSN_W-1:0]       psn;
  } ort_lookup_t;

  // Missing range of a request, sent again under its PSN
  typedef struct packed {
    gdr_hold_t            hold;
    logic [QPN_W-1:0]     qpn;
    logic [PSN_W-1:0]     psn;
    logic [RTAG_W-1:0]    tag;
    logic [WQE_IDX_W-1:0] wqe_index;
    ort_kind_e            kind;
    logic [MLEN_W-1:0]    start;      // request start within the WQE
    logic [31:0]          offset;     // range start within the request
    logic [31:0]          len;
  } ort_range_t;

  // Bitmap of one entry with what the range walk needs
  typedef struct packed {
    logic [RESP_MAX-1:0]  have;
    logic [ORT_W-1:0]     entry;
    logic [ORT_GEN_W-1:0] gen;
    logic [QPN_W-1:0]     qpn;
    logic [PSN_W-1:0]     psn;
    ort_meta_t            meta;
  } ort_walk_t;

  function automatic logic [3:0] ort_mtu_shift(logic [7:0] mtu);
    unique case (mtu)
      MTU_1K:  return 4'd10;
      MTU_2K:  return 4'd11;
      default: return 4'd12;
    endcase
  endfunction

  // Lowest set bit of an entry vector
  function automatic logic [ORT_W-1:0] ort_first_entry(logic [ORT_ENTRIES-1:0] bits);
    logic [ORT_W-1:0] index;
    index = '0;
    for (int i = ORT_ENTRIES - 1; i >= 0; i--) begin
      if (bits[i]) index = ORT_W'(i);
    end
    return index;
  endfunction

  function automatic logic [RTAG_W-1:0] ort_tag(logic [ORT_W-1:0] entry, logic [ORT_GEN_W-1:0] gen);
    ort_tag_t tag;
    tag.rsvd  = '0;
    tag.gen   = gen;
    tag.entry = entry;
    return tag;
  endfunction

endpackage
