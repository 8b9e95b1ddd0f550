// Outstanding-request table response check

module gdr_read_req_resp
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rdreq_init_done,

    // Entry taken with a new request, and its local target
    input logic                    alloc_take,
    input logic        [ORT_W-1:0] alloc_entry,
    input ort_meta_t               alloc_meta,
    input logic                    sched_rdreq_target_valid,
    input ort_target_t             sched_rdreq_target,

    // Entry state
    input logic [ORT_ENTRIES-1:0]                   valid_q,
    input logic [ORT_ENTRIES-1:0]                   killed_q,
    input logic [ORT_ENTRIES-1:0]                   failed_q,
    input logic [ORT_ENTRIES-1:0]                   complete_q,
    input logic [ORT_ENTRIES-1:0]                   acked_q,
    input logic [ORT_ENTRIES-1:0]                   held_q,
    input logic [ORT_ENTRIES-1:0]                   resend_q,
    input logic [ORT_ENTRIES-1:0]                   swept_q,
    input logic [ORT_ENTRIES-1:0]                   drawn_q,
    input logic [ORT_ENTRIES-1:0]                   fresh_q,
    input logic [ORT_ENTRIES-1:0][   ORT_GEN_W-1:0] gen_q,
    input logic [ORT_ENTRIES-1:0][       QPN_W-1:0] qpn_q,
    input logic [ORT_ENTRIES-1:0][       PSN_W-1:0] psn_q,
    input logic [ORT_ENTRIES-1:0][RESP_COUNT_W-1:0] committed_q,
    input logic [ORT_ENTRIES-1:0][             3:0] mtu_shift_q,

    // Places in the job order that the entries keep for their ranges
    input logic [ORT_ENTRIES-1:0]                  hold_q,
    input logic [ORT_ENTRIES-1:0][ORDER_SEQ_W-1:0] hold_seq_q,
    input logic [ORT_ENTRIES-1:0][  ORT_GEN_W-1:0] hold_gen_q,

    // Response events from pipeline B, in stream order
    input  logic       retx_rdreq_event_valid,
    output logic       retx_rdreq_event_ready,
    input  ort_event_t retx_rdreq_event,

    // Request to send again, and its entry found by the search
    input  logic                   retx_rdreq_lookup_valid,
    output logic                   retx_rdreq_lookup_ready,
    input  logic [ORDER_SEQ_W-1:0] retx_rdreq_lookup_hold_seq,
    input  logic                   match_look_hit,
    input  logic [      ORT_W-1:0] match_look_entry,

    // Holds of the lookups in the lookup stage and in stage 1
    output logic                   look_hold_valid,
    output logic [ORDER_SEQ_W-1:0] look_hold_seq,
    output logic                   s1_hold_valid,
    output logic                   s1_hold_walk,
    output logic [ORDER_SEQ_W-1:0] s1_hold_seq,

    // Decision of stage 1, for the entry state
    output logic                    s1_commit,
    output logic [       ORT_W-1:0] s1_commit_entry,
    output logic [RESP_COUNT_W-1:0] s1_committed_next,
    output logic                    s1_complete,
    output logic                    s1_have_write,
    output logic                    s1_place_accept,
    output logic [       ORT_W-1:0] s1_entry_q,
    output logic [ ORT_ENTRIES-1:0] open_q,
    output logic                    s1_resend,
    output logic                    s1_drawn,

    // Placement requests, before a killed entry's are cancelled
    output logic       resp_place_valid,
    input  logic       resp_place_ready,
    output ort_place_t resp_place,

    // Missing ranges to request again
    output logic       rdreq_sched_range_valid,
    input  logic       rdreq_sched_range_ready,
    output ort_range_t rdreq_sched_range,

    // Range about to leave: whether its first response has arrived, answered a cycle later
    input  logic              sched_rdreq_check_valid,
    input  logic [RTAG_W-1:0] sched_rdreq_check_tag,
    input  logic [      31:0] sched_rdreq_check_offset,
    output logic              rdreq_sched_check_have,

    output logic rdreq_regs_stale,

    // Entries whose lookup or walk has ranges still to issue
    output logic [ORT_ENTRIES-1:0] resp_walk_pending
);

  localparam int RANGE_PTR_W = $clog2(RANGE_DEPTH);

  // Walks that found the range queue full, by entry and in the order they were deferred
  localparam int REWALK_DEPTH = 2 * ORT_ENTRIES;

  typedef struct packed {
    logic [ORT_W-1:0]     entry;
    logic [ORT_GEN_W-1:0] gen;
  } rewalk_t;

  logic        [          ORT_ENTRIES-1:0]                rewalk_q;
  logic        [          ORT_ENTRIES-1:0][ORT_GEN_W-1:0] rewalk_gen_q;
  logic                                                   rewalk_push;
  rewalk_t                                                rewalk_in;
  logic                                                   rewalk_in_ready;
  logic                                                   rewalk_valid;
  rewalk_t                                                rewalk_head;
  logic                                                   rewalk_pop;
  logic                                                   rewalk_live;
  logic                                                   rewalk_stale;
  logic                                                   rewalk_done;
  logic        [$clog2(REWALK_DEPTH+1)-1:0]               rewalk_count;
  logic                                                   rewalk_almost_full;
  logic        [                ORT_W-1:0]                rewalk_entry;
  logic                                                   rewalk_move;
  logic                                                   s1_rewalk_q;

  // Lookup stage
  logic                                    look_valid_q;
  logic                                    look_hit_q;
  logic        [                ORT_W-1:0] look_entry_q;
  logic        [          ORDER_SEQ_W-1:0] look_hold_seq_q;
  logic                                    look_take;

  // Stage 0, RAM reads
  logic                                    space_ok;
  logic                                    event_take;
  logic                                    look_move;
  logic                                    s0_valid;
  logic        [                ORT_W-1:0] s0_entry;
  ort_tag_t                                event_tag;

  // Stage 1, decision
  logic                                    s1_valid_q;
  logic                                    s1_look_q;
  logic                                    s1_look_hit_q;
  logic                                    s1_hold_q;
  logic        [          ORDER_SEQ_W-1:0] s1_hold_seq_q;
  ort_event_t                              s1_event_q;
  ort_meta_t                               s1_meta;
  ort_target_t                             s1_target;
  logic        [             RESP_MAX-1:0] s1_ram_have;
  logic        [             RESP_MAX-1:0] s1_have;
  ort_tag_t                                s1_tag;
  logic                                    s1_entry_ok;
  logic                                    s1_read;
  logic                                    s1_atomic;
  logic        [                     31:0] s1_index_wide;
  logic                                    s1_aligned;
  logic        [           RESP_IDX_W-1:0] s1_index;
  logic                                    s1_in_range;
  logic        [            REQ_LEN_W-1:0] s1_last_start;
  logic        [               PLEN_W-1:0] s1_expect_len;
  logic                                    s1_shape_ok;
  logic                                    s1_claimed;
  logic                                    s1_usable;
  logic                                    s1_is_head;
  logic                                    s1_is_tail;
  logic                                    s1_is_full;
  logic                                    s1_head_accept;
  logic                                    s1_full_accept;
  logic                                    s1_tail_match;
  logic        [           RESP_IDX_W-1:0] s1_open_index;
  logic                                    s1_tail_commit;
  logic                                    s1_tail_release;
  logic                                    s1_commit_last;
  logic        [             RESP_MAX-1:0] s1_have_next;
  logic        [             RESP_MAX-1:0] s1_needed;
  logic                                    s1_gap;
  logic                                    s1_place;
  logic                                    s1_stale;
  logic                                    s1_look_live;
  logic                                    s1_whole;
  logic                                    s1_walk_want;
  logic                                    s1_walk;
  logic                                    s1_defer;
  ort_place_t                              s1_place_req;
  ort_walk_t                               s1_walk_req;

  // Bitmap write and its forwarding copy
  logic                                    have_wr_valid_q;
  logic        [                ORT_W-1:0] have_wr_entry_q;
  logic        [             RESP_MAX-1:0] have_wr_data_q;
  logic        [             RESP_MAX-1:0] have_rd_data;
  ort_tag_t                                check_tag;
  logic        [             RESP_MAX-1:0] check_ram_have;
  logic        [                ORT_W-1:0] check_entry_q;
  logic        [           RESP_IDX_W-1:0] check_index_q;
  logic                                    check_answer_q;
  logic        [                     31:0] check_index_wide;
  logic        [             RESP_MAX-1:0] check_have;
  logic        [    $bits(ort_meta_t)-1:0] meta_rd_data;
  logic        [  $bits(ort_target_t)-1:0] target_rd_data;

  // Output queues
  logic                                    place_in_ready;
  logic                                    place_almost_full;
  logic                                    walk_in_ready;
  logic                                    walk_almost_full;
  logic                                    walk_out_valid;
  logic                                    walk_out_ready;
  ort_walk_t                               walk_out;
  logic        [$clog2(PLACE_DEPTH+1)-1:0] place_count;
  logic        [$clog2(RANGE_DEPTH+1)-1:0] walk_count;

  // Range walk
  logic        [                ORT_W-1:0] walk_entry;
  logic        [            ORT_GEN_W-1:0] walk_gen;
  logic                                    walk_live;
  logic                                    walker_busy;

  logic                                    stale_q;
  logic                                    unused_bits;

  assign unused_bits = ^{
      s1_target.entry,
      event_tag.gen,
      event_tag.rsvd,
      s1_tag.entry,
      check_tag.gen,
      check_tag.rsvd,
      check_index_wide[31:RESP_IDX_W],
      walk_in_ready,
      place_in_ready,
      place_count,
      walk_count,
      rewalk_count,
      rewalk_almost_full,
      rewalk_in_ready
  };

  // Static fields, local target and bitmap
  gdr_ram_1r1w #(
      .DEPTH(ORT_ENTRIES),
      .WIDTH($bits(ort_meta_t))
  ) u_meta (
      .clk    (clk),
      .wr_en  (alloc_take),
      .wr_addr(alloc_entry),
      .wr_data(alloc_meta),
      .wr_strb(1'b1),
      .rd_en  (s0_valid),
      .rd_addr(s0_entry),
      .rd_data(meta_rd_data)
  );

  gdr_ram_1r1w #(
      .DEPTH(ORT_ENTRIES),
      .WIDTH($bits(ort_target_t))
  ) u_target (
      .clk    (clk),
      .wr_en  (sched_rdreq_target_valid),
      .wr_addr(sched_rdreq_target.entry),
      .wr_data(sched_rdreq_target),
      .wr_strb(1'b1),
      .rd_en  (s0_valid),
      .rd_addr(s0_entry),
      .rd_data(target_rd_data)
  );

  gdr_ram_1r1w #(
      .DEPTH(ORT_ENTRIES),
      .WIDTH(RESP_MAX)
  ) u_have (
      .clk    (clk),
      .wr_en  (s1_have_write),
      .wr_addr(s1_commit_entry),
      .wr_data(s1_have_next),
      .wr_strb(1'b1),
      .rd_en  (s0_valid),
      .rd_addr(s0_entry),
      .rd_data(have_rd_data)
  );

  // Copy of the bitmaps for the range check
  gdr_ram_1r1w #(
      .DEPTH(ORT_ENTRIES),
      .WIDTH(RESP_MAX)
  ) u_have_check (
      .clk    (clk),
      .wr_en  (s1_have_write),
      .wr_addr(s1_commit_entry),
      .wr_data(s1_have_next),
      .wr_strb(1'b1),
      .rd_en  (sched_rdreq_check_valid),
      .rd_addr(check_tag.entry),
      .rd_data(check_ram_have)
  );

  // Take a lookup with the entry found by the search
  assign retx_rdreq_lookup_ready = !look_valid_q || look_move;
  assign look_take = retx_rdreq_lookup_valid && retx_rdreq_lookup_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
    end else if (look_take || look_move) begin
      look_valid_q <= look_take;
    end
  end

  always_ff @(posedge clk) begin
    if (look_take) begin
      look_hit_q <= match_look_hit;
      look_entry_q <= match_look_entry;
      look_hold_seq_q <= retx_rdreq_lookup_hold_seq;
    end
  end

  assign look_hold_valid = look_valid_q;
  assign look_hold_seq = look_hold_seq_q;

  // Stage 0: take a lookup, an event or a deferred walk, and read the entry

  // Only events need room, in the placement queue, for the operation in stage 1 and this one.
  // A walk that finds the range queue full is deferred, so lookups and responses never wait
  // for the scheduler, whose ranges enter pipeline B behind the operations that make lookups.
  assign space_ok = !place_almost_full && rdreq_init_done;
  assign look_move = look_valid_q && rdreq_init_done;
  assign retx_rdreq_event_ready = space_ok && !look_valid_q;
  assign event_take = retx_rdreq_event_valid && retx_rdreq_event_ready;
  assign rewalk_entry = rewalk_head.entry;
  assign rewalk_move = rewalk_live && !s1_rewalk_q && rdreq_init_done && !look_valid_q &&
      !event_take && !walk_almost_full;
  assign s0_valid = look_move || event_take || rewalk_move;
  assign event_tag = ort_tag_t'(retx_rdreq_event.tag);
  assign s0_entry = look_valid_q ? look_entry_q : event_take ? event_tag.entry : rewalk_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      s1_hold_q   <= 1'b0;
      s1_rewalk_q <= 1'b0;
    end else begin
      s1_valid_q  <= s0_valid;
      s1_hold_q   <= look_move;
      s1_rewalk_q <= rewalk_move;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_look_q <= !event_take;
      s1_look_hit_q <= !look_valid_q || look_hit_q;
      s1_entry_q <= s0_entry;
      s1_event_q <= retx_rdreq_event;
      s1_hold_seq_q <= look_hold_seq_q;
    end
  end

  // Stage 1: check the response against its entry

  // Take the newest bitmap. A fresh entry reads as empty.
  assign s1_meta = ort_meta_t'(meta_rd_data);
  assign s1_target = ort_target_t'(target_rd_data);
  assign s1_ram_have = have_rd_data;
  assign s1_have = (have_wr_valid_q && (have_wr_entry_q == s1_entry_q)) ? have_wr_data_q :
      fresh_q[s1_entry_q] ? '0 : s1_ram_have;

  // Match the tag, QPN and PSN
  assign s1_tag = ort_tag_t'(s1_event_q.tag);
  assign s1_entry_ok = valid_q[s1_entry_q] && !killed_q[s1_entry_q] &&
      !failed_q[s1_entry_q] && (gen_q[s1_entry_q] == s1_tag.gen) && (s1_tag.rsvd == '0) &&
      (qpn_q[s1_entry_q] == s1_event_q.qpn) && (psn_q[s1_entry_q] == s1_event_q.psn) &&
      s1_event_q.live;
  assign s1_read = (s1_event_q.opcode == OP_READ_RESP) && (s1_meta.kind == ORT_READ);
  assign s1_atomic = (s1_event_q.opcode == OP_ATOMIC_RESP) && (s1_meta.kind == ORT_ATOMIC);

  // Turn the offset into a response index
  always_comb begin
    unique case (s1_meta.mtu_shift)
      4'd10: begin
        s1_index_wide = s1_event_q.offset >> 10;
        s1_aligned = (s1_event_q.offset[9:0] == '0);
      end
      4'd11: begin
        s1_index_wide = s1_event_q.offset >> 11;
        s1_aligned = (s1_event_q.offset[10:0] == '0);
      end
      default: begin
        s1_index_wide = s1_event_q.offset >> 12;
        s1_aligned = (s1_event_q.offset[11:0] == '0);
      end
    endcase
  end

  assign s1_index = s1_atomic ? '0 : s1_index_wide[RESP_IDX_W-1:0];
  assign s1_in_range = (s1_index_wide[31:RESP_IDX_W] == '0) &&
      (s1_index_wide[RESP_IDX_W-1:0] <= s1_meta.last_index);

  // Every response but the last is one MTU long
  assign s1_last_start = REQ_LEN_W'(s1_meta.last_index) << s1_meta.mtu_shift;
  assign s1_expect_len = (s1_index == s1_meta.last_index) ?
      PLEN_W'(s1_meta.len - s1_last_start) : PLEN_W'(1) << s1_meta.mtu_shift;
  assign s1_shape_ok = s1_read ? (s1_aligned && s1_in_range &&
      (s1_event_q.pay_len == s1_expect_len)) : s1_atomic && (s1_event_q.offset == '0);

  assign s1_claimed = s1_have[s1_index];
  assign s1_usable = s1_entry_ok && s1_shape_ok && !s1_claimed;

  // Decide by event kind
  assign s1_is_head = s1_valid_q && !s1_look_q && (s1_event_q.kind == RXE_HEAD);
  assign s1_is_tail = s1_valid_q && !s1_look_q && (s1_event_q.kind == RXE_TAIL);
  assign s1_is_full = s1_valid_q && !s1_look_q && (s1_event_q.kind == RXE_FULL);
  assign s1_head_accept = s1_is_head && s1_usable && s1_read;
  assign s1_full_accept = s1_is_full && s1_usable && s1_event_q.good;

  // Accepted HEAD awaiting its TAIL, by entry
  logic [ORT_ENTRIES-1:0][RESP_IDX_W-1:0] open_index_q;

  // A TAIL acts on the response its HEAD claimed. Responses of other QPs can come between
  // the two, but never one of the same QP, so an open entry of the TAIL's QP is its own.
  assign s1_open_index = open_index_q[s1_entry_q];
  assign s1_tail_match = s1_is_tail && open_q[s1_entry_q] &&
      (qpn_q[s1_entry_q] == s1_event_q.qpn) && (gen_q[s1_entry_q] == s1_tag.gen) &&
      (s1_tag.rsvd == '0);
  assign s1_tail_commit = s1_tail_match && s1_event_q.good;
  assign s1_tail_release = s1_tail_match && !s1_event_q.good;

  assign s1_commit = s1_full_accept || s1_tail_commit;
  assign s1_commit_entry = s1_entry_q;
  assign s1_commit_last = (s1_is_tail ? s1_open_index : s1_index) == s1_meta.last_index;

  // Claim at HEAD or FULL, release on a bad TAIL
  always_comb begin
    s1_have_next = s1_have;
    if (s1_head_accept || s1_full_accept) s1_have_next[s1_index] = 1'b1;
    if (s1_tail_release) s1_have_next[s1_open_index] = 1'b0;
  end

  assign s1_have_write = s1_head_accept || s1_full_accept || s1_tail_release;
  assign s1_committed_next = committed_q[s1_commit_entry] + 1'b1;

  // A TAIL reads its own tag's entry, which is the open one unless its HEAD
  // was refused, so its bitmap and last index are the entry's
  assign s1_complete = s1_commit && (s1_committed_next == RESP_COUNT_W'(s1_meta.last_index) + 1'b1);
  assign s1_needed = ~((RESP_MAX'(2) << s1_meta.last_index) - 1'b1);
  assign s1_gap = s1_commit && s1_commit_last && !s1_complete && ((s1_have_next | s1_needed) != '1);

  // Place what was accepted and free the cells of the rest
  assign s1_place = (s1_is_head || s1_is_full) && !(s1_is_full && s1_event_q.opcode ==
      OP_ATOMIC_RESP && !s1_full_accept);
  assign s1_place_accept = s1_head_accept || s1_full_accept;
  assign s1_stale = (s1_is_head || (s1_is_full && s1_event_q.good)) && s1_event_q.live &&
      !s1_place_accept;

  always_comb begin
    s1_place_req = '0;
    s1_place_req.kind = s1_place_accept ? PL_PLACE : PL_DROP;
    s1_place_req.atomic = s1_place_accept && s1_atomic;
    s1_place_req.entry = s1_entry_q;
    s1_place_req.qpn = s1_event_q.qpn;
    s1_place_req.head_cell = s1_event_q.head_cell;
    s1_place_req.pay_offset = s1_event_q.pay_offset;
    s1_place_req.pay_len = s1_event_q.pay_len;
    s1_place_req.vaddr = s1_target.vaddr + ADDR_W'(s1_event_q.offset);
    s1_place_req.key = s1_target.lkey;
    s1_place_req.pd = s1_target.pd;
    s1_place_req.data = s1_event_q.orig;
  end

  // Walk the bitmap after a gap or a lookup of an incomplete request, or defer the walk. A
  // lookup of a complete request that no ACK covers yet sends the whole request again, and the
  // responder answers it as a duplicate.
  assign s1_look_live = s1_valid_q && s1_look_q && s1_look_hit_q && valid_q[s1_entry_q] &&
      !killed_q[s1_entry_q] && !failed_q[s1_entry_q];
  assign s1_whole = s1_look_live && complete_q[s1_entry_q] && !acked_q[s1_entry_q] &&
      !held_q[s1_entry_q];
  assign s1_resend = s1_whole;
  assign s1_walk_want = s1_gap || (s1_look_live && !complete_q[s1_entry_q]) || s1_whole;
  // Defer every walk while an earlier deferred walk waits, so walks keep the order of their
  // lookups. A rewalk waits only for room in the queue.
  assign s1_defer = s1_walk_want && (!walk_in_ready || (rewalk_valid && !s1_rewalk_q));
  assign s1_walk = s1_walk_want && !s1_defer;

  // Hand the lookup's hold to the entry it walks, now or later
  assign s1_hold_valid = s1_hold_q;
  assign s1_hold_walk = s1_walk_want;
  assign s1_hold_seq = s1_hold_seq_q;

  // Note the arrival of the last response, which may draw ranges after an ACK
  assign s1_drawn = s1_commit && s1_commit_last;

  // Mark deferred walks. A new request of the entry clears its mark, and a deferral wins
  // over the take of the same entry.
  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_rewalk
    logic defer_here;
    logic clear_here;

    assign defer_here = s1_defer && (s1_commit_entry == ORT_W'(e));
    assign clear_here = (rewalk_done && (s1_entry_q == ORT_W'(e))) ||
        (alloc_take && (alloc_entry == ORT_W'(e)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rewalk_q[e] <= 1'b0;
      end else if (defer_here || clear_here) begin
        rewalk_q[e] <= defer_here;
      end
    end

    always_ff @(posedge clk) begin
      if (rewalk_push && (s1_commit_entry == ORT_W'(e))) rewalk_gen_q[e] <= gen_q[e];
    end
  end

  // Queue each newly deferred walk. An entry taken by a new request leaves a stale copy, which
  // is dropped at the head. The depth allows one stale copy of every entry.
  assign rewalk_push = s1_defer && !rewalk_q[s1_commit_entry];
  assign rewalk_in.entry = s1_commit_entry;
  assign rewalk_in.gen = gen_q[s1_commit_entry];
  assign rewalk_live = rewalk_valid && rewalk_q[rewalk_head.entry] &&
      (rewalk_gen_q[rewalk_head.entry] == rewalk_head.gen);
  assign rewalk_stale = rewalk_valid && !rewalk_live;
  assign rewalk_done = s1_valid_q && s1_rewalk_q && !s1_defer;
  assign rewalk_pop = rewalk_stale ||
      (rewalk_done && rewalk_live && (rewalk_head.entry == s1_entry_q));

  gdr_fifo #(
      .T    (rewalk_t),
      .DEPTH(REWALK_DEPTH)
  ) u_rewalk (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (rewalk_push),
      .in_ready   (rewalk_in_ready),
      .in_data    (rewalk_in),
      .out_valid  (rewalk_valid),
      .out_ready  (rewalk_pop),
      .out_data   (rewalk_head),
      .count      (rewalk_count),
      .almost_full(rewalk_almost_full)
  );

  always_comb begin
    s1_walk_req.have  = (s1_whole ? '0 : s1_have_next) | s1_needed;
    s1_walk_req.entry = s1_commit_entry;
    s1_walk_req.gen   = gen_q[s1_commit_entry];
    s1_walk_req.qpn   = qpn_q[s1_commit_entry];
    s1_walk_req.psn   = psn_q[s1_commit_entry];
    s1_walk_req.meta  = s1_meta;
  end

  gdr_fifo #(
      .T          (ort_place_t),
      .DEPTH      (PLACE_DEPTH),
      .ALMOST_FULL(PLACE_DEPTH - 1)
  ) u_place (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (s1_place),
      .in_ready   (place_in_ready),
      .in_data    (s1_place_req),
      .out_valid  (resp_place_valid),
      .out_ready  (resp_place_ready),
      .out_data   (resp_place),
      .count      (place_count),
      .almost_full(place_almost_full)
  );

  gdr_fifo #(
      .T          (ort_walk_t),
      .DEPTH      (RANGE_DEPTH),
      .ALMOST_FULL(RANGE_DEPTH - 1)
  ) u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (s1_walk),
      .in_ready   (walk_in_ready),
      .in_data    (s1_walk_req),
      .out_valid  (walk_out_valid),
      .out_ready  (walk_out_ready),
      .out_data   (walk_out),
      .count      (walk_count),
      .almost_full(walk_almost_full)
  );

  // Remember an accepted HEAD in its entry until its TAIL
  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_open
    logic open_set;
    logic open_clear;

    assign open_set   = s1_head_accept && (s1_entry_q == ORT_W'(e));
    assign open_clear = s1_tail_match && (s1_entry_q == ORT_W'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[e] <= 1'b0;
      end else if (open_set || open_clear) begin
        open_q[e] <= open_set;
      end
    end

    always_ff @(posedge clk) begin
      if (open_set) open_index_q[e] <= s1_index;
    end
  end

  // Keep the written bitmap for the next read of the entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_wr_valid_q <= 1'b0;
    end else begin
      have_wr_valid_q <= s1_have_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_have_write) begin
      have_wr_entry_q <= s1_commit_entry;
      have_wr_data_q  <= s1_have_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else begin
      stale_q <= s1_stale;
    end
  end

  assign rdreq_regs_stale = stale_q;

  // Range check. A range waits for its WQE to be read again, and a response
  // that was only late can arrive meanwhile, so the first response of the
  // range is looked up once more just before it leaves.
  assign check_tag = ort_tag_t'(sched_rdreq_check_tag);

  // Turn the offset into a response index
  always_comb begin
    unique case (mtu_shift_q[check_tag.entry])
      4'd10:   check_index_wide = sched_rdreq_check_offset >> 10;
      4'd11:   check_index_wide = sched_rdreq_check_offset >> 11;
      default: check_index_wide = sched_rdreq_check_offset >> 12;
    endcase
  end

  always_ff @(posedge clk) begin
    if (sched_rdreq_check_valid) begin
      check_entry_q <= check_tag.entry;
      check_index_q <= check_index_wide[RESP_IDX_W-1:0];
    end
  end

  // Mark the cycle of an answer, so the answer is known after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_answer_q <= 1'b0;
    end else begin
      check_answer_q <= sched_rdreq_check_valid;
    end
  end

  // Take the newest bitmap, as stage 1 does
  assign check_have = (have_wr_valid_q && (have_wr_entry_q == check_entry_q)) ? have_wr_data_q :
      fresh_q[check_entry_q] ? '0 : check_ram_have;
  assign rdreq_sched_check_have = check_answer_q && check_have[check_index_q] &&
      !resend_q[check_entry_q];

  // Stop walking an entry that retired, failed or completed meanwhile, as the open check by tag
  // would drop its ranges
  assign walk_live = valid_q[walk_entry] && (gen_q[walk_entry] == walk_gen) &&
      !killed_q[walk_entry] && !failed_q[walk_entry] && !held_q[walk_entry] &&
      (!complete_q[walk_entry] || resend_q[walk_entry]) && (!acked_q[walk_entry] ||
      (!complete_q[walk_entry] && (swept_q[walk_entry] || drawn_q[walk_entry])));

  // Give each range the place that its entry keeps for the entry's current request
  gdr_hold_t walk_hold;

  assign walk_hold.valid = hold_q[walk_entry] && (hold_gen_q[walk_entry] == walk_gen);
  assign walk_hold.seq   = hold_seq_q[walk_entry];

  gdr_read_req_walk u_range_walk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .walk_in_valid          (walk_out_valid),
      .walk_in_ready          (walk_out_ready),
      .walk_in                (walk_out),
      .walk_entry             (walk_entry),
      .walk_gen               (walk_gen),
      .walk_live              (walk_live),
      .walk_hold              (walk_hold),
      .rdreq_sched_range_valid(rdreq_sched_range_valid),
      .rdreq_sched_range_ready(rdreq_sched_range_ready),
      .rdreq_sched_range      (rdreq_sched_range),
      .walk_busy              (walker_busy)
  );

  // Follow the entries in the walk queue, pushed and popped with it
  logic     [RANGE_DEPTH-1:0][ORT_W-1:0] walk_slot_entry_q;
  logic     [RANGE_DEPTH-1:0]            walk_slot_valid_q;
  logic     [RANGE_PTR_W-1:0]            walk_slot_in_q;
  logic     [RANGE_PTR_W-1:0]            walk_slot_out_q;
  logic                                  walk_slot_push;
  logic                                  walk_slot_pop;
  ort_tag_t                              range_tag;
  logic                                  unused_range_tag;

  assign unused_range_tag = ^{range_tag.gen, range_tag.rsvd};

  assign walk_slot_push = s1_walk;
  assign walk_slot_pop = walk_out_valid && walk_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slot_valid_q <= '0;
      walk_slot_in_q    <= '0;
      walk_slot_out_q   <= '0;
    end else begin
      if (walk_slot_push) walk_slot_in_q <= walk_slot_in_q + 1'b1;
      if (walk_slot_pop) walk_slot_out_q <= walk_slot_out_q + 1'b1;
      for (int i = 0; i < RANGE_DEPTH; i++) begin
        if (walk_slot_push && (walk_slot_in_q == RANGE_PTR_W'(i))) begin
          walk_slot_valid_q[i] <= 1'b1;
        end else if (walk_slot_pop && (walk_slot_out_q == RANGE_PTR_W'(i))) begin
          walk_slot_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_slot_push) walk_slot_entry_q[walk_slot_in_q] <= s1_commit_entry;
  end

  // Mark each entry whose lookup or walk has ranges still to issue, from the lookup stage to
  // the range the scheduler has not yet taken
  assign range_tag = ort_tag_t'(rdreq_sched_range.tag);

  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_pending
    logic queued;

    always_comb begin
      queued = 1'b0;
      for (int i = 0; i < RANGE_DEPTH; i++) begin
        if (walk_slot_valid_q[i] && (walk_slot_entry_q[i] == ORT_W'(e))) queued = 1'b1;
      end
    end

    assign resp_walk_pending[e] = (look_valid_q && look_hit_q && (look_entry_q == ORT_W'(e))) ||
        (s1_valid_q && s1_look_q && s1_look_hit_q && (s1_entry_q == ORT_W'(e))) || queued ||
        rewalk_q[e] || ((walker_busy && (walk_entry == ORT_W'(e))) ||
        (rdreq_sched_range_valid && (range_tag.entry == ORT_W'(e))));
  end

endmodule
