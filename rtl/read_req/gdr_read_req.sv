// Outstanding READ and atomic request table

module gdr_read_req
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;
#(
    localparam int FREE_COUNT_W = ORT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Free entry offered to the send scheduler, taken with a new request
    output logic                    rdreq_sched_alloc_valid,
    output logic       [RTAG_W-1:0] rdreq_sched_alloc_tag,
    input  logic                    sched_rdreq_alloc_valid,
    input  ort_alloc_t              sched_rdreq_alloc,

    // Local target of an entry, from the transmit side
    input logic        sched_rdreq_target_valid,
    input ort_target_t sched_rdreq_target,

    // Response events from pipeline B, in stream order
    input  logic       retx_rdreq_event_valid,
    output logic       retx_rdreq_event_ready,
    input  ort_event_t retx_rdreq_event,

    // Request to send again, by QPN and PSN
    input  logic        retx_rdreq_lookup_valid,
    output logic        retx_rdreq_lookup_ready,
    input  ort_lookup_t retx_rdreq_lookup,

    // Open requests of a QP, answered in the same cycle
    input  ort_probe_t     retx_rdreq_probe,
    output ort_probe_hit_t rdreq_retx_probe,

    // Retransmission job of a hole, answered in the same cycle: its PSN is an open request
    input  ort_lookup_t retx_rdreq_job_probe,
    output logic        rdreq_retx_job_open,

    // QP moved to error. With keep, a flush run follows and takes the held requests.
    input logic             retx_rdreq_kill_valid,
    input logic             retx_rdreq_kill_keep,
    input logic [QPN_W-1:0] retx_rdreq_kill_qpn,

    // Completion entry of a WQE: the opcode of the request held for it, freed when taken
    input  logic           retx_rdreq_cpl_valid,
    input  ort_cpl_t       retx_rdreq_cpl,
    output logic           rdreq_retx_cpl_hit,
    output logic     [7:0] rdreq_retx_cpl_opcode,

    // Placement of responses and atomic results, done in any order
    output logic                   rdreq_place_req_valid,
    input  logic                   rdreq_place_req_ready,
    output ort_place_t             rdreq_place_req,
    input  logic                   place_rdreq_done_valid,
    input  logic       [ORT_W-1:0] place_rdreq_done_entry,
    input  logic       [      7:0] place_rdreq_done_status,

    // Retired requests
    output logic        rdreq_retx_report_valid,
    input  logic        rdreq_retx_report_ready,
    output ort_report_t rdreq_retx_report,

    // Missing ranges to request again
    output logic       rdreq_sched_range_valid,
    input  logic       rdreq_sched_range_ready,
    output ort_range_t rdreq_sched_range,

    // Request still waiting for a response, by tag
    input  logic [RTAG_W-1:0] sched_rdreq_open_tag,
    output logic              rdreq_sched_open,

    // Range about to leave: whether its first response has arrived, answered a cycle later
    input  logic              sched_rdreq_check_valid,
    input  logic [RTAG_W-1:0] sched_rdreq_check_tag,
    input  logic [      31:0] sched_rdreq_check_offset,
    output logic              rdreq_sched_check_have,

    output logic                    rdreq_regs_stale,
    output logic [FREE_COUNT_W-1:0] rdreq_free_count,
    output logic                    rdreq_init_done
);

  // Entry state
  logic        [           ORT_ENTRIES-1:0]                   valid_q;
  logic        [           ORT_ENTRIES-1:0][   ORT_GEN_W-1:0] gen_q;
  logic        [           ORT_ENTRIES-1:0][       QPN_W-1:0] qpn_q;
  logic        [           ORT_ENTRIES-1:0][       PSN_W-1:0] psn_q;
  logic        [           ORT_ENTRIES-1:0]                   fresh_q;
  logic        [           ORT_ENTRIES-1:0]                   killed_q;
  logic        [           ORT_ENTRIES-1:0]                   failed_q;
  logic        [           ORT_ENTRIES-1:0]                   complete_q;
  logic        [           ORT_ENTRIES-1:0]                   last_q;
  logic        [           ORT_ENTRIES-1:0]                   held_q;
  logic        [           ORT_ENTRIES-1:0]                   taken_q;
  logic        [           ORT_ENTRIES-1:0][    ORT_OP_W-1:0] op_q;
  logic        [           ORT_ENTRIES-1:0][   WQE_IDX_W-1:0] wqe_q;
  logic        [           ORT_ENTRIES-1:0][             7:0] status_q;
  logic        [           ORT_ENTRIES-1:0][RESP_COUNT_W-1:0] committed_q;
  logic        [           ORT_ENTRIES-1:0][   PENDING_W-1:0] pending_q;
  logic        [           ORT_ENTRIES-1:0][             3:0] mtu_shift_q;

  // Free list and initialization sweep
  logic                                                       init_push;
  logic        [                   ORT_W:0]                   init_count_q;
  logic                                                       free_in_valid;
  logic        [                 ORT_W-1:0]                   free_in_entry;
  logic                                                       free_out_valid;
  logic        [                 ORT_W-1:0]                   free_out_entry;
  logic                                                       free_in_ready;
  logic                                                       free_almost_full;
  logic                                                       alloc_take;
  logic        [                 ORT_W-1:0]                   alloc_entry;

  // Lookup stage
  logic                                                       look_valid_q;
  logic                                                       look_hit_q;
  logic        [                 ORT_W-1:0]                   look_entry_q;
  logic        [           ORT_ENTRIES-1:0]                   look_match;
  logic                                                       look_take;
  logic        [                 ORT_W-1:0]                   look_entry;

  // Stage 0, RAM reads
  logic                                                       space_ok;
  logic                                                       event_take;
  logic                                                       look_move;
  logic                                                       s0_valid;
  logic        [                 ORT_W-1:0]                   s0_entry;
  ort_tag_t                                                   event_tag;

  // Stage 1, decision
  logic                                                       s1_valid_q;
  logic                                                       s1_look_q;
  logic                                                       s1_look_hit_q;
  logic        [                 ORT_W-1:0]                   s1_entry_q;
  ort_event_t                                                 s1_event_q;
  ort_meta_t                                                  s1_meta;
  ort_target_t                                                s1_target;
  logic        [              RESP_MAX-1:0]                   s1_ram_have;
  logic        [              RESP_MAX-1:0]                   s1_have;
  ort_tag_t                                                   s1_tag;
  logic                                                       s1_entry_ok;
  logic                                                       s1_read;
  logic                                                       s1_atomic;
  logic        [                      31:0]                   s1_index_wide;
  logic                                                       s1_aligned;
  logic        [            RESP_IDX_W-1:0]                   s1_index;
  logic                                                       s1_in_range;
  logic        [             REQ_LEN_W-1:0]                   s1_last_start;
  logic        [                PLEN_W-1:0]                   s1_expect_len;
  logic                                                       s1_shape_ok;
  logic                                                       s1_claimed;
  logic                                                       s1_usable;
  logic                                                       s1_is_head;
  logic                                                       s1_is_tail;
  logic                                                       s1_is_full;
  logic                                                       s1_head_accept;
  logic                                                       s1_full_accept;
  logic                                                       s1_tail_commit;
  logic                                                       s1_tail_release;
  logic                                                       s1_commit;
  logic        [                 ORT_W-1:0]                   s1_commit_entry;
  logic                                                       s1_commit_last;
  logic        [              RESP_MAX-1:0]                   s1_have_next;
  logic                                                       s1_have_write;
  logic        [          RESP_COUNT_W-1:0]                   s1_committed_next;
  logic                                                       s1_complete;
  logic        [              RESP_MAX-1:0]                   s1_needed;
  logic                                                       s1_gap;
  logic                                                       s1_place;
  logic                                                       s1_place_accept;
  logic                                                       s1_stale;
  logic                                                       s1_walk;
  ort_place_t                                                 s1_place_req;
  ort_walk_t                                                  s1_walk_req;

  // Open HEAD awaiting its TAIL
  logic                                                       open_valid_q;
  logic                                                       open_accepted_q;
  logic        [                 ORT_W-1:0]                   open_entry_q;
  logic        [            RESP_IDX_W-1:0]                   open_index_q;
  logic                                                       open_last_q;

  // Bitmap write and its forwarding copy
  logic                                                       have_wr_valid_q;
  logic        [                 ORT_W-1:0]                   have_wr_entry_q;
  logic        [              RESP_MAX-1:0]                   have_wr_data_q;
  logic        [              RESP_MAX-1:0]                   have_rd_data;
  ort_tag_t                                                   check_tag;
  logic        [              RESP_MAX-1:0]                   check_ram_have;
  logic        [                 ORT_W-1:0]                   check_entry_q;
  logic        [            RESP_IDX_W-1:0]                   check_index_q;
  logic        [                      31:0]                   check_index_wide;
  logic        [              RESP_MAX-1:0]                   check_have;
  logic        [     $bits(ort_meta_t)-1:0]                   meta_rd_data;
  logic        [   $bits(ort_target_t)-1:0]                   target_rd_data;
  ort_meta_t                                                  alloc_meta;

  // Output queues
  ort_place_t                                                 place_out;
  logic                                                       place_cancel;
  logic                                                       place_cancel_take;
  logic                                                       place_in_ready;
  logic                                                       place_almost_full;
  logic                                                       walk_in_ready;
  logic                                                       walk_almost_full;
  logic                                                       walk_out_valid;
  logic                                                       walk_out_ready;
  ort_walk_t                                                  walk_out;
  logic        [ $clog2(PLACE_DEPTH+1)-1:0]                   place_count;
  logic        [ $clog2(RANGE_DEPTH+1)-1:0]                   walk_count;
  logic        [$clog2(REPORT_DEPTH+1)-1:0]                   report_count;
  logic                                                       report_almost_full;
  logic                                                       report_in_valid;
  logic                                                       report_in_ready;
  ort_report_t                                                report_in;

  // Retirement
  logic        [           ORT_ENTRIES-1:0]                   retire_candidates;
  logic                                                       retire_any;
  logic        [                 ORT_W-1:0]                   retire_entry;
  logic                                                       retire;
  logic                                                       retire_report;
  logic                                                       retire_hold;
  logic        [           ORT_ENTRIES-1:0]                   release_candidates;
  logic                                                       release_any;
  logic        [                 ORT_W-1:0]                   release_entry;
  logic                                                       free_retired;

  // Completion lookup
  logic        [           ORT_ENTRIES-1:0]                   cpl_match;

  // Range walk
  logic        [                 ORT_W-1:0]                   walk_entry;
  logic        [             ORT_GEN_W-1:0]                   walk_gen;
  logic                                                       walk_live;

  logic                                                       stale_q;
  logic                                                       unused_bits;

  function automatic logic [ORT_W-1:0] first_entry(logic [ORT_ENTRIES-1:0] bits);
    logic [ORT_W-1:0] index;
    index = '0;
    for (int i = ORT_ENTRIES - 1; i >= 0; i--) begin
      if (bits[i]) index = ORT_W'(i);
    end
    return index;
  endfunction

  assign unused_bits = ^{
      s1_target.entry,
      event_tag.gen,
      event_tag.rsvd,
      s1_tag.entry,
      check_tag.gen,
      check_tag.rsvd,
      check_index_wide[31:RESP_IDX_W],
      free_almost_full,
      walk_in_ready,
      place_in_ready,
      place_count,
      walk_count,
      report_count,
      report_almost_full
  };

  // ---------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------

  // Fill the free list once after reset
  assign init_push = !init_count_q[ORT_W];
  assign rdreq_init_done = init_count_q[ORT_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q <= '0;
    end else if (init_push && free_in_ready) begin
      init_count_q <= init_count_q + 1'b1;
    end
  end

  assign free_in_valid = init_push || release_any || free_retired;
  assign free_in_entry = init_push ? init_count_q[ORT_W-1:0] : release_any ? release_entry :
      retire_entry;

  gdr_fifo #(
      .T    (logic [ORT_W-1:0]),
      .DEPTH(ORT_ENTRIES)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (free_in_valid),
      .in_ready   (free_in_ready),
      .in_data    (free_in_entry),
      .out_valid  (free_out_valid),
      .out_ready  (alloc_take),
      .out_data   (free_out_entry),
      .count      (rdreq_free_count),
      .almost_full(free_almost_full)
  );

  // Offer the head of the free list
  assign rdreq_sched_alloc_valid = free_out_valid && rdreq_init_done;
  assign rdreq_sched_alloc_tag = ort_tag(free_out_entry, gen_q[free_out_entry]);
  assign alloc_take = sched_rdreq_alloc_valid && rdreq_sched_alloc_valid;
  assign alloc_entry = free_out_entry;

  // Keep the static fields in RAM
  always_comb begin
    alloc_meta.wqe_index = sched_rdreq_alloc.wqe_index;
    alloc_meta.kind = sched_rdreq_alloc.kind;
    alloc_meta.mtu_shift = ort_mtu_shift(sched_rdreq_alloc.mtu);
    alloc_meta.last_index = sched_rdreq_alloc.last_index;
    alloc_meta.len = sched_rdreq_alloc.len;
    alloc_meta.start = sched_rdreq_alloc.start;
  end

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

  // ---------------------------------------------------------------------
  // Lookup by QPN and PSN
  // ---------------------------------------------------------------------

  // Compare every live entry at once
  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_match
    assign look_match[e] = valid_q[e] && !killed_q[e] && (qpn_q[e] == retx_rdreq_lookup.qpn) &&
        (psn_q[e] == retx_rdreq_lookup.psn);
  end

  assign look_entry = first_entry(look_match);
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
      look_hit_q   <= |look_match;
      look_entry_q <= look_entry;
    end
  end

  // ---------------------------------------------------------------------
  // Probe of open requests. A request stays open until it retires or is
  // killed, so the oldest unacknowledged PSN never passes it before its
  // response is complete and written. A held request is no longer open.
  // ---------------------------------------------------------------------

  localparam int DIST_W = WINDOW_W + 1;

  logic [ORT_ENTRIES-1:0]             probe_open;
  logic [ORT_ENTRIES-1:0]             probe_open_any;
  logic [ORT_ENTRIES-1:0]             probe_held;
  logic [ORT_ENTRIES-1:0][DIST_W-1:0] probe_dist;
  logic [     DIST_W-1:0]             probe_job_dist;
  logic [     DIST_W-1:0]             probe_acked_dist;

  // Distances from the base need only the bits of one window
  assign probe_job_dist   = DIST_W'(retx_rdreq_probe.job - retx_rdreq_probe.base);
  assign probe_acked_dist = DIST_W'(retx_rdreq_probe.acked - retx_rdreq_probe.base);

  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_probe
    assign probe_open_any[e] = valid_q[e] && !killed_q[e] && !held_q[e];
    assign probe_open[e] = probe_open_any[e] && (qpn_q[e] == retx_rdreq_probe.qpn);
    assign probe_held[e] = valid_q[e] && !killed_q[e] && held_q[e] &&
        (qpn_q[e] == retx_rdreq_probe.qpn);
    assign probe_dist[e] = DIST_W'(psn_q[e] - retx_rdreq_probe.base);
  end

  always_comb begin
    rdreq_retx_probe = '0;
    for (int e = 0; e < ORT_ENTRIES; e++) begin
      for (int k = 0; k < PROBE_PSNS; k++) begin
        if (probe_open[e] && (probe_dist[e] == DIST_W'(k))) rdreq_retx_probe.block[k] = 1'b1;
      end
      if (probe_open[e] && (probe_dist[e] == probe_job_dist)) rdreq_retx_probe.job = 1'b1;
      if (probe_open[e] && (probe_dist[e] < probe_acked_dist)) rdreq_retx_probe.below = 1'b1;
    end
    rdreq_retx_probe.any  = |probe_open;
    rdreq_retx_probe.held = |probe_held;
  end

  // Compare a job's QPN and PSN with every open entry
  logic [ORT_ENTRIES-1:0] job_match;

  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_job
    assign job_match[e] = probe_open_any[e] && (qpn_q[e] == retx_rdreq_job_probe.qpn) &&
        (psn_q[e] == retx_rdreq_job_probe.psn);
  end

  assign rdreq_retx_job_open = |job_match;

  // ---------------------------------------------------------------------
  // Stage 0: take a lookup or an event and read the entry
  // ---------------------------------------------------------------------

  // Leave room in each queue for the operation in stage 1 and this one
  assign space_ok = !place_almost_full && !walk_almost_full && rdreq_init_done;
  assign look_move = look_valid_q && space_ok;
  assign retx_rdreq_event_ready = space_ok && !look_valid_q;
  assign event_take = retx_rdreq_event_valid && retx_rdreq_event_ready;
  assign s0_valid = look_move || event_take;
  assign event_tag = ort_tag_t'(retx_rdreq_event.tag);
  assign s0_entry = look_valid_q ? look_entry_q : event_tag.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_look_q <= look_valid_q;
      s1_look_hit_q <= look_hit_q;
      s1_entry_q <= s0_entry;
      s1_event_q <= retx_rdreq_event;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 1: check the response against its entry
  // ---------------------------------------------------------------------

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
  assign s1_tail_commit = s1_is_tail && open_accepted_q && s1_event_q.good;
  assign s1_tail_release = s1_is_tail && open_accepted_q && !s1_event_q.good;

  // A TAIL acts on the entry its HEAD claimed
  assign s1_commit = s1_full_accept || s1_tail_commit;
  assign s1_commit_entry = s1_is_tail ? open_entry_q : s1_entry_q;
  assign s1_commit_last = s1_is_tail ? open_last_q : (s1_index == s1_meta.last_index);

  // Claim at HEAD or FULL, release on a bad TAIL
  always_comb begin
    s1_have_next = s1_have;
    if (s1_head_accept || s1_full_accept) s1_have_next[s1_index] = 1'b1;
    if (s1_tail_release) s1_have_next[open_index_q] = 1'b0;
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

  // Walk the bitmap after a gap or a lookup of an incomplete request
  assign s1_walk = s1_gap || (s1_valid_q && s1_look_q && s1_look_hit_q &&
      valid_q[s1_entry_q] && !killed_q[s1_entry_q] && !failed_q[s1_entry_q] &&
      !complete_q[s1_entry_q]);

  always_comb begin
    s1_walk_req.have  = s1_have_next | s1_needed;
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
      .out_valid  (rdreq_place_req_valid),
      .out_ready  (rdreq_place_req_ready),
      .out_data   (place_out),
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

  // Remember the HEAD until its TAIL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_accepted_q <= 1'b0;
    end else if (s1_is_head || s1_is_tail) begin
      open_valid_q <= s1_is_head;
      open_accepted_q <= s1_head_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_head_accept) begin
      open_entry_q <= s1_entry_q;
      open_index_q <= s1_index;
      open_last_q  <= (s1_index == s1_meta.last_index);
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

  // ---------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------

  // Retire an entry once its writes are done, never under an open HEAD
  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_retire
    assign retire_candidates[e] = valid_q[e] && !held_q[e] && (pending_q[e] == '0) &&
        (complete_q[e] || failed_q[e] || killed_q[e]) &&
        !(open_valid_q && open_accepted_q && (open_entry_q == ORT_W'(e)));
    assign release_candidates[e] = valid_q[e] && held_q[e] && (taken_q[e] || killed_q[e]);
  end

  // The last request of a WQE that completed OK stays held for the WQE's completion entry,
  // which reads its opcode. Every other retired entry is freed at once.
  assign retire_any = |retire_candidates;
  assign retire_entry = first_entry(retire_candidates);
  assign retire_report = !killed_q[retire_entry];
  assign retire_hold = retire_report && !failed_q[retire_entry] && last_q[retire_entry];

  // Free held entries first, so retirement waits at most one cycle for the free list
  assign release_any = |release_candidates && !init_push;
  assign release_entry = first_entry(release_candidates);

  assign retire = retire_any && !init_push && !release_any && (report_in_ready || !retire_report);
  assign free_retired = retire && !retire_hold;

  assign report_in_valid = retire && retire_report;
  assign report_in.qpn = qpn_q[retire_entry];
  assign report_in.psn = psn_q[retire_entry];
  assign report_in.status = failed_q[retire_entry] ? status_q[retire_entry] : CQS_OK;

  gdr_fifo #(
      .T    (ort_report_t),
      .DEPTH(REPORT_DEPTH)
  ) u_report (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (report_in_valid),
      .in_ready   (report_in_ready),
      .in_data    (report_in),
      .out_valid  (rdreq_retx_report_valid),
      .out_ready  (rdreq_retx_report_ready),
      .out_data   (rdreq_retx_report),
      .count      (report_count),
      .almost_full(report_almost_full)
  );

  // Turn a queued placement of a killed entry into a drop, so nothing lands
  // after the QP entered the error state. No done comes back for it.
  assign place_cancel = rdreq_place_req_valid && (place_out.kind == PL_PLACE) &&
      killed_q[place_out.entry];
  assign place_cancel_take = place_cancel && rdreq_place_req_ready;

  always_comb begin
    rdreq_place_req = place_out;
    if (place_cancel) begin
      rdreq_place_req.kind   = PL_DROP;
      rdreq_place_req.atomic = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Completion lookup by QPN and WQE index
  // ---------------------------------------------------------------------

  // Compare every held entry at once. Only the last request of a WQE is held, so at most
  // one entry matches.
  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_cpl
    assign cpl_match[e] = valid_q[e] && held_q[e] && !taken_q[e] &&
        (qpn_q[e] == retx_rdreq_cpl.qpn) && (wqe_q[e] == retx_rdreq_cpl.wqe_index);
  end

  always_comb begin
    logic [ORT_OP_W-1:0] op;
    op = '0;
    for (int e = 0; e < ORT_ENTRIES; e++) begin
      if (cpl_match[e]) op = op | op_q[e];
    end
    rdreq_retx_cpl_hit = |cpl_match;
    rdreq_retx_cpl_opcode = 8'(op);
  end

  // ---------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------

  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_entry
    logic alloc_here;
    logic retire_here;
    logic commit_here;
    logic place_here;
    logic done_here;
    logic cancel_here;
    logic kill_here;
    logic free_here;
    logic hold_here;
    logic take_here;

    assign alloc_here = alloc_take && (alloc_entry == ORT_W'(e));
    assign retire_here = retire && (retire_entry == ORT_W'(e));
    assign hold_here = retire_here && retire_hold;
    assign free_here   = (free_retired && (retire_entry == ORT_W'(e))) ||
        (release_any && (release_entry == ORT_W'(e)));
    assign take_here = retx_rdreq_cpl_valid && cpl_match[e];
    assign commit_here = s1_commit && (s1_commit_entry == ORT_W'(e));
    assign place_here = s1_place_accept && (s1_entry_q == ORT_W'(e));
    assign done_here = place_rdreq_done_valid && (place_rdreq_done_entry == ORT_W'(e));
    assign cancel_here = place_cancel_take && (place_out.entry == ORT_W'(e));
    assign kill_here   = retx_rdreq_kill_valid && valid_q[e] && (qpn_q[e] == retx_rdreq_kill_qpn) &&
        !(retx_rdreq_kill_keep && held_q[e]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[e] <= 1'b0;
        gen_q[e] <= '0;
        fresh_q[e] <= 1'b0;
        killed_q[e] <= 1'b0;
        failed_q[e] <= 1'b0;
        complete_q[e] <= 1'b0;
        held_q[e] <= 1'b0;
        taken_q[e] <= 1'b0;
        committed_q[e] <= '0;
        pending_q[e] <= '0;
        status_q[e] <= CQS_OK;
      end else begin
        if (alloc_here || free_here) valid_q[e] <= alloc_here;
        if (free_here) gen_q[e] <= gen_q[e] + 1'b1;
        if (alloc_here || hold_here) held_q[e] <= hold_here;
        if (alloc_here || take_here) taken_q[e] <= take_here;

        if (alloc_here || (s1_have_write && s1_commit_entry == ORT_W'(e))) begin
          fresh_q[e] <= alloc_here;
        end

        if (alloc_here || kill_here) killed_q[e] <= kill_here && !alloc_here;

        if (alloc_here || (done_here && place_rdreq_done_status != CQS_OK)) begin
          failed_q[e] <= !alloc_here;
          status_q[e] <= alloc_here ? CQS_OK : place_rdreq_done_status;
        end

        if (alloc_here || commit_here) begin
          committed_q[e] <= alloc_here ? '0 : s1_committed_next;
          complete_q[e]  <= !alloc_here && s1_complete;
        end

        if (alloc_here) begin
          pending_q[e] <= '0;
        end else if (place_here || done_here || cancel_here) begin
          pending_q[e] <= pending_q[e] + PENDING_W'(place_here) - PENDING_W'(done_here) -
              PENDING_W'(cancel_here);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_here) begin
        qpn_q[e]  <= sched_rdreq_alloc.qpn;
        psn_q[e]  <= sched_rdreq_alloc.psn;
        wqe_q[e]  <= sched_rdreq_alloc.wqe_index;
        op_q[e]   <= ORT_OP_W'(sched_rdreq_alloc.opcode);
        last_q[e] <= sched_rdreq_alloc.wqe_last;
        mtu_shift_q[e] <= ort_mtu_shift(sched_rdreq_alloc.mtu);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Open request by tag, for a range about to be sent again
  // ---------------------------------------------------------------------

  ort_tag_t open_tag;

  assign open_tag = ort_tag_t'(sched_rdreq_open_tag);
  assign rdreq_sched_open = (open_tag.rsvd == '0) && valid_q[open_tag.entry] &&
      (gen_q[open_tag.entry] == open_tag.gen) && !killed_q[open_tag.entry] &&
      !failed_q[open_tag.entry] && !complete_q[open_tag.entry];

  // ---------------------------------------------------------------------
  // Range check. A range waits for its WQE to be read again, and a response
  // that was only late can arrive meanwhile, so the first response of the
  // range is looked up once more just before it leaves.
  // ---------------------------------------------------------------------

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

  // Take the newest bitmap, as stage 1 does
  assign check_have = (have_wr_valid_q && (have_wr_entry_q == check_entry_q)) ? have_wr_data_q :
      fresh_q[check_entry_q] ? '0 : check_ram_have;
  assign rdreq_sched_check_have = check_have[check_index_q];

  // ---------------------------------------------------------------------
  // Range walk
  // ---------------------------------------------------------------------

  // Stop walking an entry that retired or failed meanwhile
  assign walk_live = valid_q[walk_entry] && (gen_q[walk_entry] == walk_gen) &&
      !killed_q[walk_entry] && !failed_q[walk_entry];

  gdr_read_req_walk u_range_walk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .walk_in_valid          (walk_out_valid),
      .walk_in_ready          (walk_out_ready),
      .walk_in                (walk_out),
      .walk_entry             (walk_entry),
      .walk_gen               (walk_gen),
      .walk_live              (walk_live),
      .rdreq_sched_range_valid(rdreq_sched_range_valid),
      .rdreq_sched_range_ready(rdreq_sched_range_ready),
      .rdreq_sched_range      (rdreq_sched_range)
  );

endmodule
