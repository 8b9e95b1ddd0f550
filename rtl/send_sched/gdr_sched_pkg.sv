// Send scheduler local definitions

package gdr_sched_pkg;

  import gdr_pkg::*;

  // Each constant is read by some of the scheduler's modules, not by every top that lints
  // this package
  /* verilator lint_off UNUSEDPARAM */

  // WQE buffer
  localparam int unsigned WQE_ENTRIES = 256;
  localparam int unsigned ENTRY_W = 8;
  localparam int unsigned SHARE = 8;  // entries one QP may hold
  localparam int unsigned SHARE_W = 3;
  localparam int unsigned HELD_W = 4;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned WQE_OP_W = 4;
  localparam int unsigned WQE_BYTES = 64;
  localparam int unsigned WQE_SHIFT = 6;

  // Retransmission confirm tags
  localparam int unsigned CONFIRM_TAGS = 8;
  localparam int unsigned CONFIRM_TAG_W = 8;
  localparam int unsigned CONFIRM_TAG_LSB = 32;

  // Latencies of the scheduler, read by the checkers and the bench
  localparam int unsigned SCHED_DB_TO_OP = 1;
  localparam int unsigned SCHED_WB_TO_SEND = 2;
  localparam int unsigned SCHED_EXEC_TO_DESC = 4;

  // Transmit records in flight
  localparam int unsigned TX_RECORDS = 16;
  localparam int unsigned TX_REC_W = 4;
  /* verilator lint_on UNUSEDPARAM */

  // Aux of PB_SEND: the head WQE as the scheduler saw it. Its opcode field carries the WQE
  // opcode in bits 2:0 and the fence flag in bit 3.
  typedef struct packed {
    logic                rsvd;
    logic                rereq;   // missing range of a READ or atomic, the range in rx.ext
    logic [SLOT_W-1:0]   slot;
    logic [ENTRY_W-1:0]  entry;
    logic [7:0]          index;
    logic [WQE_OP_W-1:0] opcode;
    logic [MLEN_W-1:0]   len;
  } send_aux_t;

  // Tell a send turn from a missing range, which is a PB_SEND as well
  /* verilator lint_off UNUSEDSIGNAL */  // only the kind and the rereq flag are read
  function automatic logic send_turn(gdr_pb_op_t op);
    send_aux_t send_aux;
    send_aux = send_aux_t'(op.aux[$bits(send_aux_t)-1:0]);
    return (op.kind == PB_SEND) && !send_aux.rereq;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Aux of PB_SQ_DB
  typedef struct packed {
    logic [27:0]          rsvd;
    logic                 poke;          // no new producer, only refresh the fetch state
    logic                 inline_valid;
    logic [ENTRY_W-1:0]   entry;
    logic [WQE_OP_W-1:0]  opcode;
    logic [5:0]           inline_len;
    logic [WQE_IDX_W-1:0] producer;
  } sq_db_aux_t;

  // WQE summary kept per buffer entry, opcode field as in the PB_SEND aux
  typedef struct packed {
    logic [WQE_OP_W-1:0] opcode;
    logic [MLEN_W-1:0]   len;
  } wqe_summary_t;

  // Head WQE of a slot, as a turn needs it
  typedef struct packed {
    logic [ENTRY_W-1:0]  entry;
    logic [7:0]          index;
    logic [WQE_OP_W-1:0] opcode;
    logic [MLEN_W-1:0]   len;
  } head_t;

  // Per-slot send-queue state. The slot's owner is the QP whose line the cache holds in it,
  // and every event of another QP that names the slot is dropped.
  typedef struct packed {
    logic                          owned;
    logic                          valid;
    logic [GEN_W-1:0]              gen;
    logic [QPN_W-1:0]              qpn;
    logic [WQE_IDX_W-1:0]          base;      // WQE index of the head entry
    logic [WQE_IDX_W-1:0]          producer;
    logic [HELD_W-1:0]             held;      // landed plus fetching
    logic [HELD_W-1:0]             landed;
    logic [SHARE-1:0][ENTRY_W-1:0] entries;   // by WQE index modulo SHARE
  } sq_state_t;

  typedef enum logic [1:0] {
    EV_DB    = 2'd0,
    EV_SEND  = 2'd1,
    EV_LAND  = 2'd2,
    EV_FLUSH = 2'd3
  } sq_ev_kind_e;

  // Event into the send-queue table
  typedef struct packed {
    sq_ev_kind_e                   kind;
    logic [SLOT_W-1:0]             slot;
    logic [SLOT_W-1:0]             origin;        // slot the turn was issued for
    logic [QPN_W-1:0]              qpn;
    logic [WQE_IDX_W-1:0]          producer;
    logic [WQE_IDX_W-1:0]          sq_send;       // before this event
    logic [WQE_IDX_W-1:0]          index;         // inline WQE, or first landed WQE
    logic                          consumed;      // message end of the head WQE
    logic [ADDR_W-1:WQE_SHIFT]     sq_base;
    logic [4:0]                    sq_log_size;
    logic                          inline_valid;
    logic                          inline_drop;   // doorbell ignored, free its entry
    logic                          no_fetch;      // QP in error or a failed read: fetch nothing
    logic                          fast;          // inline WQE is the head, already turned
    logic [ENTRY_W-1:0]            entry;
    logic [GEN_W-1:0]              gen;
    logic [HELD_W-1:0]             count;
    logic                          err;
    logic                          handover;      // flush: the cache gave the slot to qpn
    logic                          owned;         // with handover: the slot holds a line
    logic                          qpn_known;     // flush of an eviction: only qpn's state
    logic [SHARE-1:0][ENTRY_W-1:0] entries;       // landed entries in order
  } sq_ev_t;

  // Flush of one slot's state, for the QP named
  function automatic sq_ev_t slot_flush(logic [SLOT_W-1:0] slot, logic [QPN_W-1:0] qpn);
    sq_ev_t flush;
    flush = '0;
    flush.kind = EV_FLUSH;
    flush.slot = slot;
    flush.origin = slot;
    flush.qpn = qpn;
    return flush;
  endfunction

  // WQE fetch request
  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    logic [QPN_W-1:0]          qpn;
    logic [GEN_W-1:0]          gen;
    logic [WQE_IDX_W-1:0]      first;
    logic [HELD_W-1:0]         count;
    logic [ADDR_W-1:WQE_SHIFT] sq_base;
    logic [4:0]                sq_log_size;
  } fetch_t;

  // Turn ready to issue
  typedef struct packed {
    gdr_pb_kind_e     kind;
    logic [QPN_W-1:0] qpn;
    logic [AUX_W-1:0] aux;
  } turn_t;

  // READ request or atomic fields that the WQE does not hold
  typedef struct packed {
    logic              valid;   // READ request or atomic
    logic              rereq;   // a missing range sent again under its PSN
    logic [RTAG_W-1:0] tag;
    logic [31:0]       len;     // bytes of this READ request
    logic [31:0]       offset;  // range start within the original request
  } rd_fields_t;

  // Packet job with its WQE
  typedef struct packed {
    gdr_tx_job_t   job;
    rd_fields_t    rd;
    gdr_send_wqe_t wqe;
    logic          wqe_err;
  } job_wqe_t;

  // Packet job from the execute stage, before its WQE is read
  typedef struct packed {
    gdr_tx_job_t        job;
    rd_fields_t         rd;
    logic [ENTRY_W-1:0] entry;
    logic               release_entry;  // last packet of the WQE
  } exec_job_t;

  // Job that reads its WQE again: a retransmission, or a READ or atomic range sent again
  typedef struct packed {
    gdr_tx_job_t job;
    rd_fields_t  rd;
  } reread_job_t;

  // Transmit record, in job order
  typedef struct packed {
    gdr_tx_desc_t desc;
    logic         retx;
    logic         inline_data;
    logic [1:0]   pieces;
    logic [6:0]   cells;
    logic         wqe_err;
  } tx_rec_t;

  // Payload of a non-fast inline record
  typedef struct packed {
    logic [3:0]                index;
    logic [INLINE_BYTES*8-1:0] payload;
  } tx_inline_t;

  // Payload read of one piece, in read order
  typedef struct packed {
    logic [3:0] index;
    logic [6:0] beats;
    logic       first;
    logic       last;
    logic [5:0] shift;
    logic [6:0] cells;
  } tx_piece_t;


  // Cell chain to free
  typedef struct packed {
    logic [CELL_W-1:0] head;
    logic [6:0]        cells;
  } free_chain_t;

  // Free and reserve requests of the buffer entries
  function automatic logic [WQE_ENTRIES-1:0] entry_mask(logic [ENTRY_W-1:0] entry, logic enable);
    return enable ? (WQE_ENTRIES'(1) << entry) : '0;
  endfunction

  // Wire opcode of one packet of a WRITE or SEND message
  function automatic logic [7:0] wire_opcode(logic [WQE_OP_W-1:0] wqe_op, logic first, logic last);
    logic [7:0] base;
    logic       imm;
    base = (wqe_op == WQE_OP_W'(WQE_SEND)) || (wqe_op == WQE_OP_W'(WQE_SEND_IMM)) ?
        OP_SEND_FIRST : OP_WRITE_FIRST;
    imm = (wqe_op == WQE_OP_W'(WQE_WRITE_IMM)) || (wqe_op == WQE_OP_W'(WQE_SEND_IMM));
    if (first && last) return base + (imm ? 8'd5 : 8'd4);
    if (first) return base;
    if (last) return base + (imm ? 8'd3 : 8'd2);
    return base + 8'd1;
  endfunction

  // Solicited flag of a message's last packet
  function automatic logic wqe_solicited(logic solicited, logic [7:0] wire_op);
    return solicited && gdr_op_is_last(wire_op) &&
        (gdr_op_has_imm(wire_op) || gdr_op_is_send(wire_op));
  endfunction

  // Opcodes the transmit path builds today
  function automatic logic wqe_op_supported(logic [WQE_OP_W-1:0] wqe_op);
    return (wqe_op == WQE_OP_W'(WQE_WRITE)) || (wqe_op == WQE_OP_W'(WQE_WRITE_IMM)) ||
        (wqe_op == WQE_OP_W'(WQE_SEND)) || (wqe_op == WQE_OP_W'(WQE_SEND_IMM));
  endfunction

  // READ and atomic WQEs, one request packet each without payload
  function automatic logic wqe_op_rd(logic [WQE_OP_W-1:0] wqe_op);
    return (wqe_op == WQE_OP_W'(WQE_READ)) || (wqe_op == WQE_OP_W'(WQE_CMP_SWAP)) ||
        (wqe_op == WQE_OP_W'(WQE_FETCH_ADD));
  endfunction

  function automatic logic wqe_op_atomic(logic [WQE_OP_W-1:0] wqe_op);
    return (wqe_op == WQE_OP_W'(WQE_CMP_SWAP)) || (wqe_op == WQE_OP_W'(WQE_FETCH_ADD));
  endfunction

  function automatic logic [7:0] rd_wire_opcode(logic [WQE_OP_W-1:0] wqe_op);
    if (wqe_op == WQE_OP_W'(WQE_CMP_SWAP)) return OP_CMP_SWAP;
    if (wqe_op == WQE_OP_W'(WQE_FETCH_ADD)) return OP_FETCH_ADD;
    return OP_READ_REQ;
  endfunction

  // The fourth atomic back still waits for its response. Its PSN is known by bits 7:0 only,
  // which is exact while it lies between the oldest unacknowledged PSN and the next PSN. An
  // atomic more than 256 PSNs behind the next PSN can alias into that span, which only
  // delays the next atomic until the oldest PSN moves on.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic atomic_window_closed(gdr_req_t req);
    logic [7:0] ahead;
    logic [PSN_W-1:0] span;
    ahead = req.atomic_psn[31:24] - req.oldest_psn[7:0];
    span  = req.next_psn - req.oldest_psn;
    return req.atomic_valid[3] && (PSN_W'(ahead) < span);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Later producer index modulo 2^16
  function automatic logic producer_newer(logic [WQE_IDX_W-1:0] candidate,
                                          logic [WQE_IDX_W-1:0] current);
    logic [WQE_IDX_W-1:0] d;
    d = candidate - current;
    return (d != '0) && !d[WQE_IDX_W-1];
  endfunction

  // Slot flags of the ready set in groups of 32 slots, one group per value of the slot's upper
  // five bits
  localparam int unsigned SLOT_LOW_W = SLOT_W / 2;
  localparam int unsigned SLOT_HIGH_W = SLOT_W - SLOT_LOW_W;
  localparam int unsigned SLOT_GROUP = 1 << SLOT_LOW_W;
  localparam int unsigned SLOT_GROUPS = SLOTS / SLOT_GROUP;

  typedef struct packed {
    logic [SLOT_GROUP-1:0] wants;
    logic [SLOT_GROUP-1:0] retx;
    logic [SLOT_GROUP-1:0] head_valid;
    logic [SLOT_GROUP-1:0] holds;
    logic [SLOT_GROUP-1:0] inflight;
    logic [SLOT_GROUP-1:0] block;
    logic [SLOT_GROUP-1:0] pinned;
    logic [SLOT_GROUP-1:0] poke_want;
    logic [SLOT_GROUP-1:0] qpn_known;
    logic [SLOT_GROUP-1:0] fence_wait;
    logic [SLOT_GROUP-1:0] timer_wait;
    logic [SLOT_GROUP-1:0] atomic_wait;
    logic [SLOT_GROUP-1:0] rd_wait;
    logic [SLOT_GROUP-1:0] rate_wait;
    logic [SLOT_GROUP-1:0] stopped;  // QP out of READY or in error
    logic [SLOT_GROUP-1:0] give_back;  // stopped while holding WQEs, poke to release them
  } slot_flags_t;

  // Slot indices of the ready set's events, as the one-hot of the lower bits within a group
  typedef struct packed {
    logic [SLOT_GROUP-1:0] wb;
    logic [SLOT_GROUP-1:0] evict;
    logic [SLOT_GROUP-1:0] direct;
    logic [SLOT_GROUP-1:0] turn;
    logic [SLOT_GROUP-1:0] poke_pick;
    logic [SLOT_GROUP-1:0] pin;
    logic [SLOT_GROUP-1:0] fence;
    logic [SLOT_GROUP-1:0] doorbell;
    logic [SLOT_GROUP-1:0] head;
    logic [SLOT_GROUP-1:0] poke;
    logic [SLOT_GROUP-1:0] done;
    logic [SLOT_GROUP-1:0] retx_done;
    logic [SLOT_GROUP-1:0] rate_release;
    logic [SLOT_GROUP-1:0] handover;
    logic [SLOT_GROUP-1:0] stop;
  } slot_select_t;

  // The same events, set where the upper bits name the group. Only the write-back, eviction,
  // direct, fence and pick indices are valid without their event, so reads can use them.
  typedef struct packed {
    logic wb;
    logic evict;
    logic direct;
    logic turn;
    logic poke_pick;
    logic pin;
    logic fence;
    logic doorbell;
    logic head;
    logic poke;
    logic done;
    logic retx_done;
    logic rate_release;
    logic handover;
    logic stop;
  } slot_hit_t;

  // The same events as the one-hot of the upper bits, one bit per group
  typedef struct packed {
    logic [SLOT_GROUPS-1:0] wb;
    logic [SLOT_GROUPS-1:0] evict;
    logic [SLOT_GROUPS-1:0] direct;
    logic [SLOT_GROUPS-1:0] turn;
    logic [SLOT_GROUPS-1:0] poke_pick;
    logic [SLOT_GROUPS-1:0] pin;
    logic [SLOT_GROUPS-1:0] fence;
    logic [SLOT_GROUPS-1:0] doorbell;
    logic [SLOT_GROUPS-1:0] head;
    logic [SLOT_GROUPS-1:0] poke;
    logic [SLOT_GROUPS-1:0] done;
    logic [SLOT_GROUPS-1:0] retx_done;
    logic [SLOT_GROUPS-1:0] rate_release;
    logic [SLOT_GROUPS-1:0] handover;
    logic [SLOT_GROUPS-1:0] stop;
  } slot_group_t;

  // Events and values that update the flags
  typedef struct packed {
    logic wb_valid;
    logic wb_wants;
    logic wb_retx;
    logic wb_poke;
    logic wb_rate_limited;
    logic wb_fence_clear;
    logic wb_atomic_clear;
    logic wb_error;
    logic stop;
    logic head_holds;
    logic head_valid;
    logic flush_take;
    logic repoke_push;
    logic evict_known;
    logic poke_take;
    logic turn_take;
    logic bypass;
    logic direct_take;
    logic fence_valid;
    logic timer_wait_valid;
    logic atomic_wait_valid;
    logic rd_wait_valid;
    logic timer_alloc;
    logic rd_alloc;
    logic pin_valid;
    logic doorbell_pin;
  } slot_event_t;

  // Flags read at one slot, where the group holds it
  typedef struct packed {
    logic wb_idle;
    logic wb_head_open;
    logic wb_atomic_wait;
    logic wb_fence_wait;
    logic wb_holds;
    logic wb_head_valid;
    logic direct_idle;
    logic evict_inflight;
    logic evict_qpn_known;
    logic evict_stopped;
    logic turn_retx;
    logic pin_desired;
    logic wb_pinned;
    logic doorbell_pinned;
  } slot_read_t;

  // One-hot of the lower and the upper bits of a slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_GROUP-1:0] slot_low(logic [SLOT_W-1:0] slot);
    return SLOT_GROUP'(1) << slot[SLOT_LOW_W-1:0];
  endfunction

  function automatic logic [SLOT_GROUPS-1:0] slot_high(logic [SLOT_W-1:0] slot, logic enable);
    return enable ? SLOT_GROUPS'(1) << slot[SLOT_W-1:SLOT_LOW_W] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Hits of one group
  function automatic slot_hit_t slot_hit(slot_group_t groups, logic [SLOT_HIGH_W-1:0] group);
    slot_hit_t hit;
    hit.wb = groups.wb[group];
    hit.evict = groups.evict[group];
    hit.direct = groups.direct[group];
    hit.turn = groups.turn[group];
    hit.poke_pick = groups.poke_pick[group];
    hit.pin = groups.pin[group];
    hit.fence = groups.fence[group];
    hit.doorbell = groups.doorbell[group];
    hit.head = groups.head[group];
    hit.poke = groups.poke[group];
    hit.done = groups.done[group];
    hit.retx_done = groups.retx_done[group];
    hit.rate_release = groups.rate_release[group];
    hit.handover = groups.handover[group];
    hit.stop = groups.stop[group];
    return hit;
  endfunction

  // Slot flags with each bit of write loaded from value
  function automatic logic [SLOT_GROUP-1:0] slot_update(
      logic [SLOT_GROUP-1:0] flags, logic [SLOT_GROUP-1:0] write, logic [SLOT_GROUP-1:0] value);
    return (flags & ~write) | (value & write);
  endfunction

  // Position of a transmit job in the order jobs are made
  typedef struct packed {
    logic [QPN_W-1:0]       qpn;
    logic [ORDER_SEQ_W-1:0] seq;
  } tx_mark_t;

  // Sequence b is later than a within half the sequence space
  function automatic logic order_before(logic [ORDER_SEQ_W-1:0] a, logic [ORDER_SEQ_W-1:0] b);
    logic [ORDER_SEQ_W-1:0] d;
    d = b - a;
    return (d != '0) && !d[ORDER_SEQ_W-1];
  endfunction

endpackage
