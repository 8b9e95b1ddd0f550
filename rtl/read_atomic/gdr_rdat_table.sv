// READ response entries, held requests and dispatch

module gdr_rdat_table
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
#(
    parameter int HOLD_PERIOD_W = 24
) (
    input logic clk,
    input logic rst_n,

    // Requests and entry count
    input  logic                             rspseq_rdat_req_valid,
    output logic                             rdat_rspseq_req_ready,
    input  gdr_rdat_req_t                    rspseq_rdat_req,
    output logic          [RDAT_COUNT_W-1:0] rdat_rspseq_free_count,

    // Release of held requests
    input  logic              rspseq_rdat_release_valid,
    output logic              rdat_rspseq_release_ready,
    input  gdr_rdat_release_t rspseq_rdat_release,

    // QP reset or error
    input logic             rspseq_rdat_flush_valid,
    input logic [QPN_W-1:0] rspseq_rdat_flush_qpn,

    // Jobs to the engines
    output logic          table_read_job_valid,
    input  logic          read_table_job_ready,
    output logic          table_atomic_job_valid,
    input  logic          atomic_table_job_ready,
    output gdr_rdat_job_t table_job,

    // QPs with an atomic in the atomic engine
    input logic [ATOMIC_SLOTS-1:0]            atomic_table_live,
    input logic [ATOMIC_SLOTS-1:0][QPN_W-1:0] atomic_table_qpn,

    // Entries returned by the engines
    input  logic                    read_table_free_valid,
    input  logic [RDAT_ENTRY_W-1:0] read_table_free_entry,
    input  logic                    atomic_table_free_valid,
    input  logic [RDAT_ENTRY_W-1:0] atomic_table_free_entry,
    input  logic                    event_table_free_valid,
    input  logic [RDAT_ENTRY_W-1:0] event_table_free_entry,
    output logic [RDAT_ENTRIES-1:0] table_entry_dead,

    // Atomics that may still dispatch, by QP and ticket
    output logic [RDAT_ENTRIES-1:0]               table_guard_queued,
    output logic [RDAT_ENTRIES-1:0][   QPN_W-1:0] table_guard_qpn,
    output logic [RDAT_ENTRIES-1:0][TICKET_W-1:0] table_guard_ticket,
    output logic                                  table_guard_scan,
    output logic [       QPN_W-1:0]               table_guard_scan_qpn,
    output logic [    TICKET_W-1:0]               table_guard_scan_ticket,

    // QP whose held requests waited too long for ePSN to move
    output logic             table_expired_valid,
    input  logic             table_expired_ready,
    output logic [QPN_W-1:0] table_expired_qpn
);

  localparam int unsigned REQUEST_W = $bits(gdr_rdat_req_t);
  localparam int unsigned DIST_W = 8;
  localparam int unsigned PICK_LEVELS = $clog2(RDAT_ENTRIES);

  // Entry state
  logic              [RDAT_ENTRIES-1:0]               busy;
  logic              [RDAT_ENTRIES-1:0]               held;
  logic              [RDAT_ENTRIES-1:0]               dead;
  logic              [RDAT_ENTRIES-1:0][   QPN_W-1:0] entry_qpn;
  logic              [RDAT_ENTRIES-1:0][   PSN_W-1:0] entry_psn;
  logic              [RDAT_ENTRIES-1:0][TICKET_W-1:0] entry_ticket;
  logic              [RDAT_ENTRIES-1:0]               entry_atomic;

  logic                                               alloc;
  logic              [RDAT_ENTRY_W-1:0]               alloc_entry;
  logic                                               alloc_any;
  logic              [RDAT_ENTRIES-1:0]               alloc_mask;
  logic              [RDAT_ENTRIES-1:0]               free_mask;
  logic              [RDAT_ENTRIES-1:0]               flush_mask;

  // Release scan
  logic                                               scan_active;
  logic                                               scan_pick_phase;
  gdr_rdat_release_t                                  scan_release;
  logic              [RDAT_ENTRIES-1:0]               scan_hit;
  logic              [RDAT_ENTRIES-1:0][  DIST_W-1:0] scan_dist;
  logic                                               pick_valid;
  logic              [RDAT_ENTRY_W-1:0]               pick_entry;

  // Run queue and dispatch
  logic                                               run_push;
  logic              [RDAT_ENTRY_W-1:0]               run_push_entry;
  logic                                               run_valid;
  logic                                               run_pop;
  logic              [RDAT_ENTRY_W-1:0]               run_entry;
  logic              [RDAT_COUNT_W-1:0]               run_count;
  logic                                               run_in_ready;
  logic                                               run_almost_full;
  logic                                               job_valid;
  logic              [RDAT_ENTRY_W-1:0]               job_entry;
  gdr_rdat_req_t                                      job_req;
  gdr_rdat_req_t                                      job_req_read;
  gdr_rdat_req_t                                      job_req_q;
  logic                                               job_fresh_q;
  logic                                               job_is_read;
  logic                                               job_dead;
  logic                                               job_blocked;
  logic                                               job_leave;
  logic                                               job_drop;

  logic                                               unused_run;

  // Pick a free entry
  always_comb begin
    alloc_entry = '0;
    alloc_any   = 1'b0;
    for (int i = RDAT_ENTRIES - 1; i >= 0; i--) begin
      if (!busy[i]) begin
        alloc_entry = RDAT_ENTRY_W'(i);
        alloc_any   = 1'b1;
      end
    end
  end

  assign rdat_rspseq_req_ready = alloc_any;
  assign alloc = rspseq_rdat_req_valid && alloc_any;
  assign alloc_mask = alloc ? (RDAT_ENTRIES'(1) << alloc_entry) : '0;

  // Mark the entries of a flushed QP; held ones leave at once. The flush
  // arrives registered, so an entry allocated in the cycle before is newer
  // than the flush and is left alone.
  logic [RDAT_ENTRIES-1:0] alloc_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alloc_mask_q <= '0;
    else alloc_mask_q <= alloc_mask;
  end

  always_comb begin
    flush_mask = '0;
    for (int i = 0; i < RDAT_ENTRIES; i++) begin
      flush_mask[i] = rspseq_rdat_flush_valid && busy[i] && !alloc_mask_q[i] &&
          (entry_qpn[i] == rspseq_rdat_flush_qpn);
    end
  end

  // Collect returned entries
  always_comb begin
    free_mask = flush_mask & held;
    if (read_table_free_valid) free_mask[read_table_free_entry] = 1'b1;
    if (atomic_table_free_valid) free_mask[atomic_table_free_entry] = 1'b1;
    if (event_table_free_valid) free_mask[event_table_free_entry] = 1'b1;
    if (job_drop) free_mask[job_entry] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      held <= '0;
      dead <= '0;
    end else begin
      busy <= (busy & ~free_mask) | alloc_mask;
      dead <= ((dead | flush_mask) & ~free_mask) & ~alloc_mask;
      held <= (held & ~free_mask) | (alloc_mask & {RDAT_ENTRIES{rspseq_rdat_req.held}});
      if (pick_valid) held[pick_entry] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      entry_qpn[alloc_entry]    <= rspseq_rdat_req.qpn;
      entry_psn[alloc_entry]    <= rspseq_rdat_req.psn;
      entry_ticket[alloc_entry] <= rspseq_rdat_req.ticket;
      entry_atomic[alloc_entry] <= (rspseq_rdat_req.kind != RDAT_READ);
    end
    if (pick_valid) entry_ticket[pick_entry] <= scan_release.ticket;
  end

  assign table_entry_dead = dead;

  // Count free entries, one cycle behind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdat_rspseq_free_count <= RDAT_COUNT_W'(RDAT_ENTRIES);
    end else begin
      rdat_rspseq_free_count <= RDAT_COUNT_W'(RDAT_ENTRIES) - RDAT_COUNT_W'($countones(busy));
    end
  end

  // Keep each request
  gdr_ram_1r1w #(
      .DEPTH(RDAT_ENTRIES),
      .WIDTH(REQUEST_W)
  ) u_requests (
      .clk    (clk),
      .wr_en  (alloc),
      .wr_addr(alloc_entry),
      .wr_data(rspseq_rdat_req),
      .wr_strb(1'b1),
      .rd_en  (run_pop),
      .rd_addr(run_entry),
      .rd_data(job_req_read)
  );

  // Keep the request while the job waits, since the RAM gives it only in
  // the cycle after the pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_fresh_q <= 1'b0;
    end else begin
      job_fresh_q <= run_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (job_fresh_q) job_req_q <= job_req_read;
  end

  assign job_req = job_fresh_q ? job_req_read : job_req_q;

  // Scan held entries of the released QP, lowest PSN first. A scan takes two
  // cycles per entry: one to match, one to pick the minimum. A release of a
  // QP that holds no entry is taken in one cycle, because every move of
  // ePSN past an out-of-order run sends one.
  logic                    release_holds;
  logic [RDAT_ENTRIES-1:0] release_match;

  always_comb begin
    for (int i = 0; i < RDAT_ENTRIES; i++) begin
      release_match[i] = busy[i] && held[i] && (entry_qpn[i] == rspseq_rdat_release.qpn);
    end
    release_holds = (|release_match) || (alloc && rspseq_rdat_req.held &&
        (rspseq_rdat_req.qpn == rspseq_rdat_release.qpn));
  end

  assign rdat_rspseq_release_ready = !scan_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active     <= 1'b0;
      scan_pick_phase <= 1'b0;
      scan_hit        <= '0;
    end else if (!scan_active) begin
      scan_active     <= rspseq_rdat_release_valid && release_holds;
      scan_pick_phase <= 1'b0;
    end else if (!scan_pick_phase) begin
      scan_pick_phase <= 1'b1;
      for (int i = 0; i < RDAT_ENTRIES; i++) begin
        scan_hit[i] <= busy[i] && held[i] && !dead[i] && !flush_mask[i] &&
            (entry_qpn[i] == scan_release.qpn) &&
            gdr_psn_before(entry_psn[i], scan_release.epsn);
      end
    end else begin
      scan_pick_phase <= 1'b0;
      if (!pick_valid) scan_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!scan_active && rspseq_rdat_release_valid) scan_release <= rspseq_rdat_release;
    if (scan_active && !scan_pick_phase) begin
      for (int i = 0; i < RDAT_ENTRIES; i++) begin
        scan_dist[i] <= DIST_W'(entry_psn[i] - scan_release.epsn);
      end
    end
  end

  // Age held entries in hold periods; a release of their QP, which every
  // move of its ePSN sends, starts them again. An entry that waits a third
  // period reports its QP once, so that a peer that gave up cannot keep
  // entries for good.
  localparam int unsigned AGE_W = 2;

  logic [HOLD_PERIOD_W-1:0]            period_q;
  logic                                period_end;
  logic [ RDAT_ENTRIES-1:0][AGE_W-1:0] age_q;
  logic [ RDAT_ENTRIES-1:0]            reported_q;
  logic [ RDAT_ENTRIES-1:0]            expired;
  logic [ RDAT_ENTRY_W-1:0]            expired_entry;
  logic                                release_taken;

  assign period_end = (period_q == '1);
  assign release_taken = rspseq_rdat_release_valid && rdat_rspseq_release_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q   <= '0;
      age_q      <= '0;
      reported_q <= '0;
    end else begin
      period_q <= period_q + 1'b1;
      for (int i = 0; i < RDAT_ENTRIES; i++) begin
        if (alloc_mask[i] || (release_taken && release_match[i])) begin
          age_q[i] <= '0;
        end else if (period_end && busy[i] && held[i] && (age_q[i] != '1)) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
      reported_q <= (reported_q & ~alloc_mask) |
          ((table_expired_valid && table_expired_ready) ?
           (RDAT_ENTRIES'(1) << expired_entry) : '0);
    end
  end

  always_comb begin
    expired_entry = '0;
    for (int i = 0; i < RDAT_ENTRIES; i++) begin
      expired[i] = busy[i] && held[i] && !dead[i] && !reported_q[i] && (age_q[i] == '1);
    end
    for (int i = RDAT_ENTRIES - 1; i >= 0; i--) begin
      if (expired[i]) expired_entry = RDAT_ENTRY_W'(i);
    end
  end

  assign table_expired_valid = |expired;
  assign table_expired_qpn   = entry_qpn[expired_entry];

  // Pick tree
  logic [PICK_LEVELS:0][RDAT_ENTRIES-1:0]                   pick_tree_valid;
  logic [PICK_LEVELS:0][RDAT_ENTRIES-1:0][      DIST_W-1:0] pick_tree_dist;
  logic [PICK_LEVELS:0][RDAT_ENTRIES-1:0][RDAT_ENTRY_W-1:0] pick_tree_entry;

  // Find the matching entry of lowest PSN in a tree of pairwise minima. On
  // equal distance the lower entry wins.
  always_comb begin
    pick_tree_valid = '0;
    pick_tree_dist  = '0;
    pick_tree_entry = '0;
    for (int i = 0; i < RDAT_ENTRIES; i++) begin
      pick_tree_valid[0][i] = scan_hit[i];
      pick_tree_dist[0][i]  = scan_dist[i];
      pick_tree_entry[0][i] = RDAT_ENTRY_W'(i);
    end
    for (int level = 0; level < PICK_LEVELS; level++) begin
      for (int i = 0; i < (RDAT_ENTRIES >> (level + 1)); i++) begin
        logic take_right;
        take_right = pick_tree_valid[level][2*i+1] &&
            (!pick_tree_valid[level][2*i] ||
             (pick_tree_dist[level][2*i+1] < pick_tree_dist[level][2*i]));
        pick_tree_valid[level+1][i] = pick_tree_valid[level][2*i] || pick_tree_valid[level][2*i+1];
        pick_tree_dist[level+1][i]  = take_right ? pick_tree_dist[level][2*i+1] :
            pick_tree_dist[level][2*i];
        pick_tree_entry[level+1][i] = take_right ? pick_tree_entry[level][2*i+1] :
            pick_tree_entry[level][2*i];
      end
    end
  end

  assign pick_entry = pick_tree_entry[PICK_LEVELS][0];
  assign pick_valid = pick_tree_valid[PICK_LEVELS][0] && scan_active && scan_pick_phase &&
      !flush_mask[pick_entry];

  // Queue runnable entries in dispatch order
  assign run_push = pick_valid || (alloc && !rspseq_rdat_req.held);
  assign run_push_entry = pick_valid ? pick_entry : alloc_entry;

  gdr_fifo #(
      .WIDTH(RDAT_ENTRY_W),
      .DEPTH(RDAT_ENTRIES)
  ) u_run_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (run_push),
      .in_ready   (run_in_ready),
      .in_data    (run_push_entry),
      .out_valid  (run_valid),
      .out_ready  (run_pop),
      .out_data   (run_entry),
      .count      (run_count),
      .almost_full(run_almost_full)
  );

  assign unused_run = ^{run_in_ready, run_almost_full, run_count};

  // Read the request of the next entry, then hand it to its engine. A READ
  // waits while an atomic of its QP is in the atomic engine, so it sees the
  // atomic's result.
  assign run_pop = run_valid && (!job_valid || job_leave);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      job_entry <= '0;
    end else if (run_pop) begin
      job_valid <= 1'b1;
      job_entry <= run_entry;
    end else if (job_leave) begin
      job_valid <= 1'b0;
    end
  end

  assign job_dead = dead[job_entry];
  assign job_is_read = (job_req.kind == RDAT_READ);

  always_comb begin
    job_blocked = 1'b0;
    for (int s = 0; s < ATOMIC_SLOTS; s++) begin
      if (atomic_table_live[s] && (atomic_table_qpn[s] == job_req.qpn)) job_blocked = 1'b1;
    end
  end

  assign table_read_job_valid = job_valid && !job_dead && job_is_read && !job_blocked;
  assign table_atomic_job_valid = job_valid && !job_dead && !job_is_read;
  assign job_drop = job_valid && job_dead;
  assign job_leave = job_drop || (table_read_job_valid && read_table_job_ready) ||
      (table_atomic_job_valid && atomic_table_job_ready);

  // Mark atomics once the atomic engine has taken them
  logic [RDAT_ENTRIES-1:0] dispatched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatched <= '0;
    end else begin
      dispatched <= dispatched & ~alloc_mask;
      if (table_atomic_job_valid && atomic_table_job_ready) dispatched[job_entry] <= 1'b1;
    end
  end

  // Atomics queued to run, and a release still being scanned, which may
  // queue more. An entry turns from held to queued in the cycle its scan
  // picks it, while the scan is still shown.
  always_comb begin
    for (int i = 0; i < RDAT_ENTRIES; i++) begin
      table_guard_queued[i] = busy[i] && entry_atomic[i] && !held[i] && !dead[i] && !dispatched[i];
    end
  end

  assign table_guard_qpn = entry_qpn;
  assign table_guard_ticket = entry_ticket;
  assign table_guard_scan = scan_active;
  assign table_guard_scan_qpn = scan_release.qpn;
  assign table_guard_scan_ticket = scan_release.ticket;

  always_comb begin
    table_job.entry = job_entry;
    table_job.req = job_req;
    table_job.req.ticket = entry_ticket[job_entry];
  end

endmodule
