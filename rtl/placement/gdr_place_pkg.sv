// Placement engine local types

package gdr_place_pkg;

  import gdr_pkg::*;

  localparam int unsigned LANE_W = 6;
  localparam int unsigned PAGE_W = 12;

  // Atomic results are written as 8 bytes
  localparam int unsigned RESULT_BYTES = 8;
  localparam int unsigned ATOMIC_WORD_SHIFT = 3;

  // Slots of the responder's atomic engine, atomics queued in its table and
  // events in the sequence tracker's hand-over queue
  localparam int unsigned GUARD_SLOTS = 4;
  localparam int unsigned GUARD_QUEUED = 32;
  localparam int unsigned GUARD_HANDOVER = 32;

  // Atomics that later placements of their QP wait for, each named by its
  // QP so that no other QP waits. A hand-over event carries no ticket: it
  // leaves its queue whatever placement does, so a wait on one that came
  // after the packet only lasts a few cycles.
  typedef struct packed {
    logic [GUARD_SLOTS-1:0]                             slot_valid;      // write not yet answered
    logic [GUARD_SLOTS-1:0]                             slot_known;      // word translated
    logic [GUARD_SLOTS-1:0][QPN_W-1:0]                  slot_qpn;
    logic [GUARD_SLOTS-1:0][TICKET_W-1:0]               slot_ticket;
    logic [GUARD_SLOTS-1:0][ADDR_W-1:ATOMIC_WORD_SHIFT] slot_word;
    logic [GUARD_QUEUED-1:0]                            queued_valid;    // not yet in a slot
    logic [GUARD_QUEUED-1:0][QPN_W-1:0]                 queued_qpn;
    logic [GUARD_QUEUED-1:0][TICKET_W-1:0]              queued_ticket;
    logic                                               scan_valid;      // release being scanned
    logic [QPN_W-1:0]                                   scan_qpn;
    logic [TICKET_W-1:0]                                scan_ticket;
    logic [GUARD_HANDOVER-1:0]                          handover_valid;  // atomic or release
    logic [GUARD_HANDOVER-1:0][QPN_W-1:0]               handover_qpn;
  } gdr_place_guard_t;

  // Request of the outstanding-request table, beside its packet
  typedef struct packed {
    logic             rdreq;   // one done per request, no ticket
    logic             atomic;  // write data, walk the cells only to free them
    logic [ORT_W-1:0] entry;
    logic [63:0]      data;
  } gdr_place_side_t;

  // Packet waiting for its translations, with its page split
  typedef struct packed {
    gdr_place_req_t    req;
    gdr_place_side_t   side;
    logic [PLEN_W-1:0] write_len;
    logic [1:0]        pieces;     // translations, zero when nothing is written
    logic [PLEN_W-1:0] first_len;  // bytes in the first page
  } gdr_place_wait_t;

  // Packet with its translations, from the join stage to the mover
  typedef struct packed {
    logic drop;  // free the cells only
    logic ticketed;  // a placement ticket retires with it
    logic reported;  // its failed translation was reported at the join, not at retirement
    logic [TICKET_W-1:0] ticket;
    gdr_place_side_t side;
    logic [QPN_W-1:0] qpn;
    logic [CELL_W-1:0] head_cell;
    logic [BEAT_IDX_W-1:0] cells;  // cells in the chain, at least one
    logic [BEAT_IDX_W-1:0] beats;  // host beats, zero when nothing is written
    logic [BEAT_IDX_W-1:0] split;  // host beats of the first piece
    logic [LANE_W-1:0] shift;  // host lane minus cell lane of every byte
    logic late_start;  // the first host beat needs the second cell
    logic [LANE_W-1:0] first_lane;
    logic [LANE_W-1:0] end_lane;  // lane after the last byte, zero for a full beat
    logic [1:0] pieces;
    logic [1:0] failed;  // piece failed its translation
    logic [1:0] write;  // piece written: every piece translated, the QP not failed
    logic [1:0][7:0] status;  // gdr_cq_status_e of a failed piece
    logic [1:0][ADDR_W-1:0] paddr;
    logic [1:0][PLEN_W-1:0] len;
    logic [1:0][PAGE_W-1:ATOMIC_WORD_SHIFT] last_word;  // in the page, of the piece's last byte
  } gdr_place_job_t;

  // Realignment of one packet
  typedef struct packed {
    logic [BEAT_IDX_W-1:0] cells;
    logic [BEAT_IDX_W-1:0] beats;
    logic [BEAT_IDX_W-1:0] split;
    logic [LANE_W-1:0]     shift;
    logic                  late_start;
    logic [LANE_W-1:0]     first_lane;
    logic [LANE_W-1:0]     end_lane;
    logic [1:0]            write;
    logic                  atomic;
    logic [63:0]           data;
  } gdr_place_align_t;

  // One piece in write-response order
  typedef struct packed {
    logic             wait_done;  // a DMA write answers this entry
    logic             retire;     // last entry of its packet
    logic             rdreq;      // the packet has a table entry, not a ticket
    logic [ORT_W-1:0] entry;
    logic             failed;     // translation failed with the status below
    logic [7:0]       status;
    logic [QPN_W-1:0] qpn;
  } gdr_place_track_t;

endpackage
