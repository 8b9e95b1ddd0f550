// Responder tracking definitions

package gdr_rsp_pkg;

  import gdr_pkg::*;

  // Every constant is read by some of the unit's modules, not by every top
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned BITMAPS = 256;
  localparam int unsigned MAP_W = WINDOW;  // one bit per PSN of the window
  localparam int unsigned POS_W = WINDOW_W;  // bit position, PSN bits 7:0
  localparam int unsigned GROUP_W = 16;  // find-first groups
  localparam int unsigned GROUPS = MAP_W / GROUP_W;

  // Message-end records: a shared pool, eight slots per bitmap
  localparam int unsigned END_RECORDS = 256;
  localparam int unsigned END_INDEX_W = 8;
  localparam int unsigned END_COUNT_W = END_INDEX_W + 1;
  localparam int unsigned END_SLOTS = 8;

  // Stages after the execute stage: mark, find, then one per SACK range
  localparam int unsigned TRACK_STAGES = 2 + SACK_RANGES;

  // Aux field of PA_ADVANCE
  localparam int unsigned ADV_TARGET_LSB = 0;
  localparam int unsigned ADV_HANDLE_LSB = 24;
  localparam int unsigned ADV_RELEASE = 32;
  localparam int unsigned ADV_PROBE = 33;  // only look at the bitmap again

  // Aux bits of an error event. The first marks an event that came from
  // pipeline B and is not sent back there. The second marks an error of the
  // send side, which the peer is not told about with an access NAK.
  localparam int unsigned ERR_AUX_FROM_B = 8;
  localparam int unsigned ERR_AUX_SEND_SIDE = 9;

  // Aux fields of the error event of a failed translation, whose access NAK
  // names the packet's PSN
  localparam int unsigned ERR_AUX_NAMES_PSN = 10;
  localparam int unsigned ERR_AUX_PSN_LSB = 16;

  // Tickets between the Mark stage and the join, and the QPs whose
  // translation failed, kept until their error event has passed the ACK and
  // completion queues. A HEAD takes a ticket only while the list keeps an
  // entry for every ticket not yet known, so FAIL_SLACK covers the tickets
  // taken between the registered room and the ticket of the HEAD.
  localparam int unsigned TICKET_TABLE = 64;
  localparam int unsigned TICKET_TABLE_W = $clog2(TICKET_TABLE);
  localparam int unsigned FAIL_ENTRIES = TICKET_TABLE;
  localparam int unsigned FAIL_COUNT_W = $clog2(FAIL_ENTRIES + 1);
  localparam int unsigned FAIL_SLACK = 2;
  /* verilator lint_on UNUSEDPARAM */

  // Slot of a message end held ahead of ePSN. The end of a SEND also
  // completes a receive WQE, which an advance does for one at a time.
  typedef struct packed {
    logic                   valid;
    logic                   wqe;
    logic [POS_W-1:0]       position;
    logic [END_INDEX_W-1:0] index;
  } end_slot_t;

  // Slots of one bitmap, and whether its last split HEAD was refused
  typedef struct packed {
    logic                      head_refused;
    end_slot_t [END_SLOTS-1:0] slot;
  } end_row_t;

  // Completion fields a record keeps until ePSN passes its PSN
  typedef struct packed {
    logic [7:0]  opcode;
    logic        imm_valid;
    logic [15:0] wqe_index;
    logic [31:0] byte_len;
    logic [31:0] imm;
  } end_record_t;

  // Completions in PSN order: the records an operation passed, in the
  // order of their PSNs, then the operation's own completion
  typedef struct packed {
    logic                                  marker;  // the own completion only ends a failure
    gdr_cpl_req_t                          cpl;
    logic [$clog2(END_SLOTS+1)-1:0]        count;
    logic [$clog2(END_SLOTS+1)-1:0]        last;
    logic [END_SLOTS-1:0][END_INDEX_W-1:0] order;
  } end_job_t;

  // Work left after the execute stage for one operation
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [PSN_W-1:0] psn;             // PSN of the request
    logic [PSN_W-1:0] epsn_before;     // ePSN seen by the execute stage
    logic [PSN_W-1:0] epsn_after;      // ePSN written by it
    logic             tracked;         // the QP holds a bitmap, or borrowed one here
    logic             fresh;           // the bitmap was borrowed here and starts empty
    logic [BMP_W-1:0] handle;
    logic             verdict;         // HEAD or FULL accepted pending the duplicate check
    logic             mark;            // commit of a tracked packet inside the window
    logic             split_tail;      // the mark comes from a TAIL whose HEAD was checked
    logic             end_ahead;       // a message end ahead of ePSN, which needs a record
    logic             end_tail;        // TAIL of a message end whose HEAD was accepted
    logic             end_wqe;         // the message end is that of a SEND
    logic             still;           // PA_ADVANCE that left ePSN where it was
    logic             probe;           // PA_ADVANCE that only looks at the bitmap again
    logic             moved;           // PA_ADVANCE moved ePSN
    logic             whole;           // by a whole window
    logic             release_map;     // the QP gave its bitmap back here
    logic             place;
    gdr_place_req_t   place_req;
    logic             cpl;
    gdr_cpl_req_t     cpl_req;
    logic             ack;
    gdr_ack_req_t     ack_req;
    logic             names_epsn;      // nak_psn is ePSN and follows the marked run
    logic             marker;          // error event of a failed translation
    logic             drop_window;
    logic             duplicate;
    logic             drop_qp_state;
    logic             drop_no_bitmap;
    logic             drop_resource;
    logic             drop_rnr;
    logic             access_err;
    logic             qp_error;
  } rsp_post_t;

  // Entry of the error queue to pipeline B. A release asks pipeline B to
  // give back the requester bitmap of a QP that a MODIFY moved to RESET.
  typedef struct packed {
    logic           release_req;
    logic           send_side;
    gdr_err_event_t error;
  } rsp_err_entry_t;

  // ACK request on its way through the SACK search
  typedef struct packed {
    logic                ack;
    gdr_ack_req_t        ack_req;
    logic                tracked;     // cum_psn follows the marked run
    logic                ranges;      // search the bitmap for ranges
    logic                names_epsn;
    logic                marker;
    logic [TICKET_W-1:0] bound;       // tickets handed out up to the operation
    logic [PSN_W-1:0]    base;        // PSN of bit position base[7:0]
    logic [PSN_W-1:0]    cum;         // base minus one, formed in the first range stage
    logic                run_end;     // the run at ePSN has an end to skip
    logic [POS_W-1:0]    first_zero;
    logic [MAP_W-1:0]    starts;
    logic [MAP_W-1:0]    ends;
  } sack_work_t;

  // ACK request waiting for the translations of every ticket before its
  // bound. A marker ends the failure of its QP and is sent only when it is a
  // NAK to be sent now.
  typedef struct packed {
    logic                marker;
    logic [TICKET_W-1:0] bound;
    gdr_ack_req_t        req;
  } ack_entry_t;

  // Completion waiting for the translations of every ticket before its own
  typedef struct packed {
    logic         marker;
    gdr_cpl_req_t req;
  } cpl_entry_t;

  // Lowest set bit in a 16-bit group, 0 when none is set
  function automatic logic [3:0] lowest_in_group(logic [GROUP_W-1:0] bits);
    logic [3:0] found;
    found = '0;
    for (int i = GROUP_W - 1; i >= 0; i--) begin
      if (bits[i]) found = 4'(i);
    end
    return found;
  endfunction

  // Lowest set bit of the map, as found and position; two levels of groups
  function automatic logic [POS_W:0] lowest_set(logic [MAP_W-1:0] bits);
    logic [ GROUPS-1:0] any;
    logic [        3:0] group;
    logic [GROUP_W-1:0] slice;
    for (int g = 0; g < GROUPS; g++) any[g] = |bits[g*GROUP_W+:GROUP_W];
    group = lowest_in_group(any);
    slice = bits[group*GROUP_W+:GROUP_W];
    return {|any, group, lowest_in_group(slice)};
  endfunction

  // Bits at and above a position
  function automatic logic [MAP_W-1:0] at_or_above(logic [POS_W-1:0] position);
    logic [MAP_W-1:0] mask;
    for (int i = 0; i < MAP_W; i++) mask[i] = (POS_W'(i) >= position);
    return mask;
  endfunction

  // First set bit at or after a position, wrapping round the map
  function automatic logic [POS_W:0] first_from(logic [MAP_W-1:0] bits, logic [POS_W-1:0] position);
    logic [POS_W:0] upper;
    logic [POS_W:0] any;
    upper = lowest_set(bits & at_or_above(position));
    any   = lowest_set(bits);
    return upper[POS_W] ? upper : any;
  endfunction

  // PSN of a found position at or after base, or base plus a whole window
  // when none was found. The block of 256 PSNs is chosen without a 24-bit
  // add after the search.
  function automatic logic [PSN_W-1:0] run_target(logic [PSN_W-1:0] base, logic [POS_W:0] found);
    logic [PSN_W-1:POS_W] block;
    logic                 wrapped;
    block   = base[PSN_W-1:POS_W];
    wrapped = !found[POS_W] || (found[POS_W-1:0] < base[POS_W-1:0]);
    return {wrapped ? block + 1'b1 : block, found[POS_W] ? found[POS_W-1:0] : base[POS_W-1:0]};
  endfunction

  // Positions from first up to but not including last, wrapping round
  function automatic logic [MAP_W-1:0] span(logic [POS_W-1:0] first, logic [POS_W-1:0] last,
                                            logic whole);
    logic [MAP_W-1:0] from_first;
    logic [MAP_W-1:0] below_last;
    from_first = at_or_above(first);
    below_last = ~at_or_above(last);
    if (whole) return '1;
    if (first == last) return '0;
    return (first < last) ? (from_first & below_last) : (from_first | below_last);
  endfunction

endpackage
