// READ and atomic responder types

package gdr_rdat_pkg;
  import gdr_pkg::*;

  // Each unit takes only the constants it needs
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned RDAT_ENTRIES = 32;
  localparam int unsigned RDAT_ENTRY_W = 5;
  localparam int unsigned RDAT_COUNT_W = 6;
  localparam int unsigned ATOMIC_SLOTS = gdr_place_pkg::GUARD_SLOTS;
  localparam int unsigned ATOMIC_SLOT_W = 2;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned RDAT_RECORDS = 16;
  localparam int unsigned RDAT_RECORD_W = 4;
  localparam int unsigned RDAT_PIECE_W = 13;
  localparam int unsigned RDAT_CELLS_W = 7;
  localparam int unsigned RDAT_QUEUE_DEPTH = 8;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [1:0] {
    RDAT_READ      = 2'd0,
    RDAT_CMP_SWAP  = 2'd1,
    RDAT_FETCH_ADD = 2'd2
  } gdr_rdat_kind_e;

  // Request from the sequence tracker; a held request waits for its release
  typedef struct packed {
    gdr_rdat_kind_e      kind;
    logic                held;
    logic [QPN_W-1:0]    qpn;
    logic [PSN_W-1:0]    psn;
    logic [RTAG_W-1:0]   tag;
    logic [ADDR_W-1:0]   vaddr;
    logic [MLEN_W-1:0]   len;
    logic [MLEN_W-1:0]   offset;
    logic [KEY_W-1:0]    rkey;
    logic [PD_W-1:0]     pd;
    logic [7:0]          mtu;
    gdr_peer_t           peer;
    logic [63:0]         swap_add;
    logic [63:0]         compare;
    logic [TICKET_W-1:0] ticket;
  } gdr_rdat_req_t;

  // ePSN of a QP passed every held request before it
  typedef struct packed {
    logic [QPN_W-1:0]    qpn;
    logic [PSN_W-1:0]    epsn;
    logic [TICKET_W-1:0] ticket;
  } gdr_rdat_release_t;

  // Request as the engines see it once it runs
  typedef struct packed {
    logic [RDAT_ENTRY_W-1:0] entry;
    gdr_rdat_req_t           req;
  } gdr_rdat_job_t;

  // Translation work of one READ response, one or two pieces
  typedef struct packed {
    logic [RDAT_RECORD_W-1:0] record;
    logic [ADDR_W-1:0]        vaddr;
    logic [RDAT_PIECE_W-1:0]  first_len;
    logic [PLEN_W-1:0]        pay_len;
    logic                     two_pieces;
    logic [KEY_W-1:0]         rkey;
    logic [PD_W-1:0]          pd;
  } gdr_rdat_work_t;

  // Beats expected from one DMA read of a READ response
  typedef struct packed {
    logic [RDAT_RECORD_W-1:0] record;
    logic [RDAT_CELLS_W-1:0]  beats;
    logic                     first;
    logic [5:0]               shift;
  } gdr_rdat_plan_t;

  // Static part of a READ response record, read when it retires
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [PSN_W-1:0]  psn;
    logic [RTAG_W-1:0] tag;
    logic [MLEN_W-1:0] offset;
    logic [PLEN_W-1:0] pay_len;
    gdr_peer_t         peer;
  } gdr_rdat_resp_info_t;

  // State of a READ response record as it retires
  typedef struct packed {
    logic                    marker;   // no response, the end of a stopped READ
    logic                    last;     // the READ's last record
    logic                    failed;
    logic [7:0]              status;
    logic [RDAT_ENTRY_W-1:0] entry;
    logic [RDAT_CELLS_W-1:0] written;
    logic [CELL_W-1:0]       head;
  } gdr_rdat_retire_t;

  // Event of an engine for pipeline A. Its table entry stays busy until the
  // event leaves, so a queue of one event per entry never fills.
  typedef struct packed {
    logic                    failed;  // QP error with status, else an atomic result
    logic [RDAT_ENTRY_W-1:0] entry;
    logic [QPN_W-1:0]        qpn;
    logic [PSN_W-1:0]        psn;
    logic [7:0]              status;
    logic [63:0]             value;
  } gdr_rdat_event_t;

  // Translation status as a completion status
  function automatic logic [7:0] gdr_rdat_xlate_status(gdr_xlate_status_e status);
    return (status == XS_DMA) ? 8'(CQS_DMA_ERROR) : 8'(CQS_REMOTE_ACCESS);
  endfunction

endpackage
