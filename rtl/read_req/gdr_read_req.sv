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
    output logic                   rdreq_place_req_cancel,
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

    // Request still waiting for a response, by tag, for the range check and for the framer
    input  logic [RTAG_W-1:0] sched_rdreq_open_tag,
    output logic              rdreq_sched_open,
    input  logic [RTAG_W-1:0] framer_rdreq_open_tag,
    output logic              rdreq_framer_open,

    // Range about to leave: whether its first response has arrived, answered a cycle later
    input  logic              sched_rdreq_check_valid,
    input  logic [RTAG_W-1:0] sched_rdreq_check_tag,
    input  logic [      31:0] sched_rdreq_check_offset,
    output logic              rdreq_sched_check_have,

    // A lookup of the job probe's QP has ranges still to issue
    output logic rdreq_retx_job_busy,

    // Range that reached pipeline B's execute stage, by entry
    input logic             retx_rdreq_range_done_valid,
    input logic [ORT_W-1:0] retx_rdreq_range_done_entry,

    // Place in the job order that a lookup held, now free
    output logic                   rdreq_sched_hold_done_valid,
    output logic [ORDER_SEQ_W-1:0] rdreq_sched_hold_done_seq,

    output logic                    rdreq_regs_stale,
    output logic [FREE_COUNT_W-1:0] rdreq_free_count,
    output logic                    rdreq_init_done
);

  // Entry state
  logic        [           ORT_ENTRIES-1:0]                     valid_q;
  logic        [           ORT_ENTRIES-1:0][     ORT_GEN_W-1:0] gen_q;
  logic        [           ORT_ENTRIES-1:0][         QPN_W-1:0] qpn_q;
  logic        [           ORT_ENTRIES-1:0][         PSN_W-1:0] psn_q;
  logic        [           ORT_ENTRIES-1:0]                     fresh_q;
  logic        [           ORT_ENTRIES-1:0]                     killed_q;
  logic        [           ORT_ENTRIES-1:0]                     failed_q;
  logic        [           ORT_ENTRIES-1:0]                     complete_q;
  logic        [           ORT_ENTRIES-1:0]                     last_q;
  logic        [           ORT_ENTRIES-1:0]                     held_q;
  logic        [           ORT_ENTRIES-1:0]                     taken_q;
  logic        [           ORT_ENTRIES-1:0]                     reported_q;
  logic        [           ORT_ENTRIES-1:0]                     waiting_q;
  logic        [           ORT_ENTRIES-1:0]                     acked_q;
  logic        [           ORT_ENTRIES-1:0]                     resend_q;
  logic        [           ORT_ENTRIES-1:0]                     swept_q;
  logic        [           ORT_ENTRIES-1:0]                     drawn_q;
  logic        [           ORT_ENTRIES-1:0][      ORT_OP_W-1:0] op_q;
  logic        [           ORT_ENTRIES-1:0][     WQE_IDX_W-1:0] wqe_q;
  logic        [           ORT_ENTRIES-1:0][               7:0] status_q;
  logic        [           ORT_ENTRIES-1:0][  RESP_COUNT_W-1:0] committed_q;
  logic        [           ORT_ENTRIES-1:0][     PENDING_W-1:0] pending_q;
  logic        [           ORT_ENTRIES-1:0][               3:0] mtu_shift_q;

  // Free list and initialization sweep
  logic                                                         init_push;
  logic        [                   ORT_W:0]                     init_count_q;
  logic                                                         free_in_valid;
  logic        [                 ORT_W-1:0]                     free_in_entry;
  logic                                                         free_out_valid;
  logic        [                 ORT_W-1:0]                     free_out_entry;
  logic                                                         free_in_ready;
  logic                                                         free_almost_full;
  logic                                                         alloc_take;
  logic        [                 ORT_W-1:0]                     alloc_entry;

  ort_meta_t                                                    alloc_meta;

  // Searches
  logic                                                         look_hit;
  logic        [                 ORT_W-1:0]                     look_entry;
  logic        [           ORT_ENTRIES-1:0]                     cpl_match;
  logic        [           ORT_ENTRIES-1:0]                     match_acked;
  logic        [           ORT_ENTRIES-1:0]                     walk_pending;

  // Lookups after the sweep
  logic                                                         look_valid;
  logic                                                         look_ready;
  ort_lookup_t                                                  look;
  logic                                                         sweep_busy;
  logic        [                 QPN_W-1:0]                     sweep_qpn;
  logic        [           ORDER_SEQ_W-1:0]                     sweep_hold_seq;
  logic                                                         sweep_take;

  // Holds of the job order
  logic                                                         look_hold_valid;
  logic        [           ORDER_SEQ_W-1:0]                     look_hold_seq;
  logic                                                         s1_hold_valid;
  logic                                                         s1_hold_walk;
  logic        [           ORDER_SEQ_W-1:0]                     s1_hold_seq;
  logic        [           ORT_ENTRIES-1:0]                     hold_q;
  logic        [           ORT_ENTRIES-1:0][   ORDER_SEQ_W-1:0] hold_seq_q;
  logic        [           ORT_ENTRIES-1:0][     ORT_GEN_W-1:0] hold_gen_q;
  logic        [           ORT_ENTRIES-1:0][RANGE_FLIGHT_W-1:0] range_flight_q;
  ort_tag_t                                                     walk_range_tag;
  logic                                                         range_take;
  logic                                                         unused_flight;

  // Response check
  logic                                                         s1_commit;
  logic        [                 ORT_W-1:0]                     s1_commit_entry;
  logic        [          RESP_COUNT_W-1:0]                     s1_committed_next;
  logic                                                         s1_complete;
  logic                                                         s1_have_write;
  logic                                                         s1_place_accept;
  logic        [                 ORT_W-1:0]                     s1_entry_q;
  logic        [           ORT_ENTRIES-1:0]                     open_q;
  logic                                                         s1_resend;
  logic                                                         s1_drawn;

  // Placement and reports
  ort_place_t                                                   place_out;
  logic                                                         place_cancel;
  logic                                                         place_cancel_take;
  logic        [$clog2(REPORT_DEPTH+1)-1:0]                     report_count;
  logic                                                         report_almost_full;
  logic                                                         report_in_valid;
  logic                                                         report_in_ready;
  ort_report_t                                                  report_in;

  // Retirement
  logic        [           ORT_ENTRIES-1:0]                     retire_candidates;
  logic                                                         retire_any;
  logic        [                 ORT_W-1:0]                     retire_entry;
  logic                                                         retire;
  logic                                                         retire_report;
  logic                                                         retire_hold;
  logic                                                         retire_keep;
  logic                                                         retire_wait;
  logic        [           ORT_ENTRIES-1:0]                     release_candidates;
  logic                                                         release_any;
  logic        [                 ORT_W-1:0]                     release_entry;
  logic                                                         free_retired;

  logic                                                         unused_bits;

  assign unused_bits = ^{free_almost_full, report_count, report_almost_full};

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

  // Split a timeout's sweep into lookups of its open requests
  gdr_read_req_sweep u_sweep (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .valid_q                (valid_q),
      .killed_q               (killed_q),
      .failed_q               (failed_q),
      .complete_q             (complete_q),
      .held_q                 (held_q),
      .waiting_q              (waiting_q),
      .qpn_q                  (qpn_q),
      .psn_q                  (psn_q),
      .retx_sweep_lookup_valid(retx_rdreq_lookup_valid),
      .retx_sweep_lookup_ready(retx_rdreq_lookup_ready),
      .retx_sweep_lookup      (retx_rdreq_lookup),
      .sweep_resp_lookup_valid(look_valid),
      .sweep_resp_lookup_ready(look_ready),
      .sweep_resp_lookup      (look),
      .sweep_busy             (sweep_busy),
      .sweep_qpn              (sweep_qpn),
      .sweep_hold_seq         (sweep_hold_seq)
  );

  // Mark each entry that a sweep looks up, whose ranges may leave after an ACK
  assign sweep_take = look_valid && look_ready && look.sweep && look_hit;

  // Follow each range the scheduler takes to the execute stage
  assign walk_range_tag = ort_tag_t'(rdreq_sched_range.tag);
  assign range_take = rdreq_sched_range_valid && rdreq_sched_range_ready;

  gdr_read_req_hold u_hold (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .gen_q                      (gen_q),
      .sweep_hold_busy            (sweep_busy),
      .sweep_hold_seq             (sweep_hold_seq),
      .look_hold_valid            (look_hold_valid),
      .look_hold_seq              (look_hold_seq),
      .s1_hold_valid              (s1_hold_valid),
      .s1_hold_walk               (s1_hold_walk),
      .s1_hold_entry              (s1_entry_q),
      .s1_hold_seq                (s1_hold_seq),
      .walk_pending               (walk_pending),
      .range_take                 (range_take),
      .range_take_entry           (walk_range_tag.entry),
      .retx_rdreq_range_done_valid(retx_rdreq_range_done_valid),
      .retx_rdreq_range_done_entry(retx_rdreq_range_done_entry),
      .hold_q                     (hold_q),
      .hold_seq_q                 (hold_seq_q),
      .hold_gen_q                 (hold_gen_q),
      .rdreq_sched_hold_done_valid(rdreq_sched_hold_done_valid),
      .rdreq_sched_hold_done_seq  (rdreq_sched_hold_done_seq),
      .range_flight_q             (range_flight_q)
  );

  assign unused_flight = ^{range_flight_q, walk_range_tag.rsvd, walk_range_tag.gen};

  // Searches of the entry state
  gdr_read_req_match u_match (
      .valid_q              (valid_q),
      .killed_q             (killed_q),
      .failed_q             (failed_q),
      .complete_q           (complete_q),
      .held_q               (held_q),
      .taken_q              (taken_q),
      .waiting_q            (waiting_q),
      .resend_q             (resend_q),
      .acked_q              (acked_q),
      .swept_q              (swept_q),
      .drawn_q              (drawn_q),
      .gen_q                (gen_q),
      .qpn_q                (qpn_q),
      .psn_q                (psn_q),
      .wqe_q                (wqe_q),
      .op_q                 (op_q),
      .walk_pending         (walk_pending),
      .sweep_busy           (sweep_busy),
      .sweep_qpn            (sweep_qpn),
      .retx_rdreq_lookup    (look),
      .match_look_hit       (look_hit),
      .match_look_entry     (look_entry),
      .retx_rdreq_probe     (retx_rdreq_probe),
      .rdreq_retx_probe     (rdreq_retx_probe),
      .match_acked          (match_acked),
      .retx_rdreq_job_probe (retx_rdreq_job_probe),
      .rdreq_retx_job_open  (rdreq_retx_job_open),
      .rdreq_retx_job_busy  (rdreq_retx_job_busy),
      .retx_rdreq_cpl       (retx_rdreq_cpl),
      .match_cpl_hit        (cpl_match),
      .rdreq_retx_cpl_hit   (rdreq_retx_cpl_hit),
      .rdreq_retx_cpl_opcode(rdreq_retx_cpl_opcode),
      .sched_rdreq_open_tag (sched_rdreq_open_tag),
      .rdreq_sched_open     (rdreq_sched_open),
      .framer_rdreq_open_tag(framer_rdreq_open_tag),
      .rdreq_framer_open    (rdreq_framer_open)
  );

  // Responses, lookups and range checks
  gdr_read_req_resp u_resp (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .rdreq_init_done           (rdreq_init_done),
      .alloc_take                (alloc_take),
      .alloc_entry               (alloc_entry),
      .alloc_meta                (alloc_meta),
      .sched_rdreq_target_valid  (sched_rdreq_target_valid),
      .sched_rdreq_target        (sched_rdreq_target),
      .valid_q                   (valid_q),
      .killed_q                  (killed_q),
      .failed_q                  (failed_q),
      .complete_q                (complete_q),
      .acked_q                   (acked_q),
      .held_q                    (held_q),
      .resend_q                  (resend_q),
      .swept_q                   (swept_q),
      .drawn_q                   (drawn_q),
      .fresh_q                   (fresh_q),
      .gen_q                     (gen_q),
      .qpn_q                     (qpn_q),
      .psn_q                     (psn_q),
      .committed_q               (committed_q),
      .mtu_shift_q               (mtu_shift_q),
      .hold_q                    (hold_q),
      .hold_seq_q                (hold_seq_q),
      .hold_gen_q                (hold_gen_q),
      .retx_rdreq_event_valid    (retx_rdreq_event_valid),
      .retx_rdreq_event_ready    (retx_rdreq_event_ready),
      .retx_rdreq_event          (retx_rdreq_event),
      .retx_rdreq_lookup_valid   (look_valid),
      .retx_rdreq_lookup_ready   (look_ready),
      .retx_rdreq_lookup_hold_seq(look.hold_seq),
      .match_look_hit            (look_hit),
      .match_look_entry          (look_entry),
      .s1_commit                 (s1_commit),
      .s1_commit_entry           (s1_commit_entry),
      .s1_committed_next         (s1_committed_next),
      .s1_complete               (s1_complete),
      .s1_have_write             (s1_have_write),
      .s1_place_accept           (s1_place_accept),
      .s1_entry_q                (s1_entry_q),
      .open_q                    (open_q),
      .s1_resend                 (s1_resend),
      .s1_drawn                  (s1_drawn),
      .look_hold_valid           (look_hold_valid),
      .look_hold_seq             (look_hold_seq),
      .s1_hold_valid             (s1_hold_valid),
      .s1_hold_walk              (s1_hold_walk),
      .s1_hold_seq               (s1_hold_seq),
      .resp_place_valid          (rdreq_place_req_valid),
      .resp_place_ready          (rdreq_place_req_ready),
      .resp_place                (place_out),
      .rdreq_sched_range_valid   (rdreq_sched_range_valid),
      .rdreq_sched_range_ready   (rdreq_sched_range_ready),
      .rdreq_sched_range         (rdreq_sched_range),
      .sched_rdreq_check_valid   (sched_rdreq_check_valid),
      .sched_rdreq_check_tag     (sched_rdreq_check_tag),
      .sched_rdreq_check_offset  (sched_rdreq_check_offset),
      .rdreq_sched_check_have    (rdreq_sched_check_have),
      .rdreq_regs_stale          (rdreq_regs_stale),
      .resp_walk_pending         (walk_pending)
  );

  // ---------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------

  // Retire an entry once its writes are done, never under an open HEAD. A failed entry that
  // has reported retires again, without a report, once its QP's error kills it.
  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_retire
    assign retire_candidates[e] = valid_q[e] && !held_q[e] && (pending_q[e] == '0) &&
        (complete_q[e] || failed_q[e] || killed_q[e]) && !open_q[e] && !waiting_q[e] &&
        !(reported_q[e] && !killed_q[e]);
    assign release_candidates[e] = valid_q[e] && ((held_q[e] && (taken_q[e] || killed_q[e])) ||
        (waiting_q[e] && (killed_q[e] || (acked_q[e] && !last_q[e]))));
  end

  // A request that completed OK waits for the ACK that covers its PSN, so a recovery round
  // can send it again whole. The last request of a WQE is then held for the WQE's completion
  // entry, which reads its opcode. A failed request stays open until pipeline B has taken its
  // report and killed it with the QP, so the completion walk never passes it. A killed entry
  // is freed at once.
  assign retire_any = |retire_candidates;
  assign retire_entry = ort_first_entry(retire_candidates);
  assign retire_report = !killed_q[retire_entry];
  assign retire_wait = retire_report && !failed_q[retire_entry] && !acked_q[retire_entry];
  assign retire_hold = retire_report && !failed_q[retire_entry] && acked_q[retire_entry] &&
      last_q[retire_entry];
  assign retire_keep = retire_report && failed_q[retire_entry];

  // Free held entries first, so retirement waits at most one cycle for the free list
  assign release_any = |release_candidates && !init_push;
  assign release_entry = ort_first_entry(release_candidates);

  assign retire = retire_any && !init_push && !release_any && (report_in_ready || !retire_report);
  assign free_retired = retire && !retire_hold && !retire_keep && !retire_wait;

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

  // Flag a queued placement of a killed entry, and placement takes it as a
  // drop, so nothing lands after the QP entered the error state. The request
  // itself holds until taken. No done comes back for a cancelled one.
  assign place_cancel = rdreq_place_req_valid && (place_out.kind == PL_PLACE) &&
      killed_q[place_out.entry];
  assign place_cancel_take = place_cancel && rdreq_place_req_ready;
  assign rdreq_place_req = place_out;
  assign rdreq_place_req_cancel = place_cancel;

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
    logic keep_here;
    logic wait_here;
    logic acked_here;
    logic take_here;

    assign alloc_here = alloc_take && (alloc_entry == ORT_W'(e));
    assign retire_here = retire && (retire_entry == ORT_W'(e));
    assign hold_here = retire_here && retire_hold;
    assign keep_here = retire_here && retire_keep;
    assign wait_here = retire_here && retire_wait;
    assign acked_here = waiting_q[e] && acked_q[e] && last_q[e] && !killed_q[e];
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
        reported_q[e] <= 1'b0;
        waiting_q[e] <= 1'b0;
        acked_q[e] <= 1'b0;
        resend_q[e] <= 1'b0;
        swept_q[e] <= 1'b0;
        drawn_q[e] <= 1'b0;
        committed_q[e] <= '0;
        pending_q[e] <= '0;
        status_q[e] <= CQS_OK;
      end else begin
        if (alloc_here || free_here) valid_q[e] <= alloc_here;
        if (free_here) gen_q[e] <= gen_q[e] + 1'b1;
        if (alloc_here || hold_here || acked_here) held_q[e] <= !alloc_here;
        if (alloc_here || wait_here || acked_here || free_here) waiting_q[e] <= wait_here;
        if (alloc_here || match_acked[e]) acked_q[e] <= !alloc_here;
        if (alloc_here || (s1_resend && (s1_entry_q == ORT_W'(e)))) resend_q[e] <= !alloc_here;
        if (alloc_here || (sweep_take && (look_entry == ORT_W'(e)))) swept_q[e] <= !alloc_here;
        if (alloc_here || (s1_drawn && (s1_commit_entry == ORT_W'(e)))) drawn_q[e] <= !alloc_here;
        if (alloc_here || take_here) taken_q[e] <= take_here;
        if (alloc_here || keep_here) reported_q[e] <= keep_here;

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
        qpn_q[e] <= sched_rdreq_alloc.qpn;
        psn_q[e] <= sched_rdreq_alloc.psn;
        wqe_q[e] <= sched_rdreq_alloc.wqe_index;
        op_q[e] <= ORT_OP_W'(sched_rdreq_alloc.opcode);
        last_q[e] <= sched_rdreq_alloc.wqe_last;
        mtu_shift_q[e] <= ort_mtu_shift(sched_rdreq_alloc.mtu);
      end
    end
  end

endmodule
