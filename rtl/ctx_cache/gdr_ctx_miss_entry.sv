// Context cache miss entries

module gdr_ctx_miss_entry
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // New entries and operations joining a list
    input logic                          a_alloc,
    input logic       [      MISS_W-1:0] a_alloc_miss,
    input logic                          a_alloc_cmd,
    input ctx_alloc_e                    a_alloc_mode,
    input logic       [       QPN_W-1:0] a_alloc_qpn,
    input logic       [      SLOT_W-1:0] a_alloc_slot,
    input logic                          b_alloc,
    input logic       [      MISS_W-1:0] b_alloc_miss,
    input logic                          b_alloc_cmd,
    input ctx_alloc_e                    b_alloc_mode,
    input logic       [       QPN_W-1:0] b_alloc_qpn,
    input logic       [      SLOT_W-1:0] b_alloc_slot,
    input logic       [MISS_ENTRIES-1:0] appending,

    // Entries seen by the lookups
    output logic [MISS_ENTRIES-1:0]            e_valid,
    output logic [MISS_ENTRIES-1:0]            e_active,
    output logic [MISS_ENTRIES-1:0][QPN_W-1:0] e_qpn,
    output logic [MISS_ENTRIES-1:0]            e_destroy,

    // Pending pool
    input  logic [MISS_ENTRIES-1:0]             list_drained,
    output logic [MISS_ENTRIES-1:0]             replay_enable,
    output logic [MISS_ENTRIES-1:0]             replay_failed,
    output logic [MISS_ENTRIES-1:0][SLOT_W-1:0] entry_slot,

    // Victim engine
    output logic               [MISS_ENTRIES-1:0]             vic_req_valid,
    output ctx_victim_kind_e   [MISS_ENTRIES-1:0]             vic_req_kind,
    output logic               [MISS_ENTRIES-1:0][ QPN_W-1:0] vic_req_qpn,
    output logic               [MISS_ENTRIES-1:0][SLOT_W-1:0] vic_req_slot,
    input  logic                                              vic_res_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // eviction counts are taken in the victim engine
    input  ctx_victim_result_t                                vic_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [       SLOTS-1:0]             slot_failed,
    input  logic               [       SLOTS-1:0]             slot_reset,
    output logic                                              fail_mark_valid,
    output logic               [      SLOT_W-1:0]             fail_mark_slot,
    output logic                                              fail_mark_set,

    // Fill and write-back engine
    output logic [MISS_ENTRIES-1:0]            rd_want,
    output logic [MISS_ENTRIES-1:0]            rd_whole,
    output logic [MISS_ENTRIES-1:0][QPN_W-1:0] rd_qpn,
    input  logic                               rd_issue,
    input  logic [      MISS_W-1:0]            rd_issue_miss,
    input  logic                               rd_done,
    input  logic [      MISS_W-1:0]            rd_done_miss,
    input  logic                               rd_done_err,
    output logic [MISS_ENTRIES-1:0]            wr_want,
    output logic [MISS_ENTRIES-1:0][QPN_W-1:0] wr_qpn,
    input  logic                               wr_issue,
    input  logic [      MISS_W-1:0]            wr_issue_miss,
    input  logic                               wr_done,
    input  logic [      MISS_W-1:0]            wr_done_miss,
    input  logic                               wr_done_err,
    input  logic                               a_wb_capture,
    input  logic [      MISS_W-1:0]            a_wb_capture_miss,
    input  logic                               b_wb_capture,
    input  logic [      MISS_W-1:0]            b_wb_capture_miss,

    // Internal operations for the pipelines
    input  logic          a_exec_room,
    input  logic          b_release_room,
    output logic          a_internal_valid,
    output ctx_internal_t a_internal,
    input  logic          a_internal_ready,
    output logic          b_internal_valid,
    output ctx_internal_t b_internal,
    input  logic          b_internal_ready,

    // Pins
    output logic [MISS_ENTRIES-1:0]             miss_pin_valid,
    output logic [MISS_ENTRIES-1:0][SLOT_W-1:0] miss_pin_slot,

    // QP commands
    output logic cmd_done,
    output logic cmd_err,

    // Errors
    output logic             dma_err_pulse,
    output logic             fill_err_valid,
    output logic [QPN_W-1:0] fill_err_qpn
);

  // Entry state
  logic [MISS_ENTRIES-1:0] e_cmd;
  logic [MISS_ENTRIES-1:0] e_cfg_only;
  logic [MISS_ENTRIES-1:0][SLOT_W-1:0] e_slot;
  logic [MISS_ENTRIES-1:0] e_slot_valid;
  logic [MISS_ENTRIES-1:0] e_placed;
  logic [MISS_ENTRIES-1:0] e_vic_want;
  ctx_victim_kind_e [MISS_ENTRIES-1:0] e_vic_kind;
  logic [MISS_ENTRIES-1:0] e_read_need;
  logic [MISS_ENTRIES-1:0] e_read_done;
  logic [MISS_ENTRIES-1:0] e_read_err;
  logic [MISS_ENTRIES-1:0] e_release_a_want;
  logic [MISS_ENTRIES-1:0] e_release_b_want;
  logic [MISS_ENTRIES-1:0] e_release_settle;
  logic [MISS_ENTRIES-1:0] e_wb_a_want;
  logic [MISS_ENTRIES-1:0] e_wb_b_want;
  logic [MISS_ENTRIES-1:0] e_wb_a_cap;
  logic [MISS_ENTRIES-1:0] e_wb_b_cap;
  logic [MISS_ENTRIES-1:0] e_wb_busy;
  logic [MISS_ENTRIES-1:0] e_wb_issued;
  logic [MISS_ENTRIES-1:0] e_wb_err;
  logic [MISS_ENTRIES-1:0][QPN_W-1:0] e_wb_qpn;
  logic [MISS_ENTRIES-1:0] e_fill_a_done;
  logic [MISS_ENTRIES-1:0] e_fill_b_done;

  logic [MISS_ENTRIES-1:0] wb_reads_issued;
  logic [MISS_ENTRIES-1:0] fill_a_want, fill_b_want;
  logic [MISS_ENTRIES-1:0] hazard;
  logic [MISS_ENTRIES-1:0] finish;
  logic [MISS_ENTRIES-1:0] destroy_done;
  logic [MISS_ENTRIES-1:0] a_int_req, b_int_req;
  logic [MISS_W-1:0] a_int_miss, b_int_miss;
  logic a_int_take, b_int_take;

  always_comb begin
    for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
      wb_reads_issued[entry] = !e_wb_a_want[entry] && !e_wb_b_want[entry];
      fill_a_want[entry] = e_valid[entry] && e_read_done[entry] && e_placed[entry] &&
          !e_vic_want[entry] && wb_reads_issued[entry] && !e_fill_a_done[entry] &&
          !e_destroy[entry];
      fill_b_want[entry] = e_fill_a_done[entry] && !e_fill_b_done[entry];
      hazard[entry] = 1'b0;
      for (int other = 0; other < MISS_ENTRIES; other++) begin
        if (e_wb_busy[other] && e_wb_qpn[other] == e_qpn[entry]) hazard[entry] = 1'b1;
      end
      destroy_done[entry] = e_destroy[entry] && e_placed[entry] && wb_reads_issued[entry] &&
          !e_wb_busy[entry];
      finish[entry] = e_active[entry] && list_drained[entry] && !appending[entry] &&
          (e_fill_b_done[entry] || destroy_done[entry]);
      rd_want[entry] = e_read_need[entry] && !hazard[entry];
      rd_whole[entry] = !e_cfg_only[entry];
      rd_qpn[entry] = e_qpn[entry];
      wr_want[entry] = e_wb_busy[entry] && e_wb_a_cap[entry] && e_wb_b_cap[entry] &&
          !e_wb_issued[entry];
      wr_qpn[entry] = e_wb_qpn[entry];
      vic_req_valid[entry] = e_vic_want[entry] && !e_release_a_want[entry] &&
          !e_release_b_want[entry] && !e_release_settle[entry];
      vic_req_kind[entry] = e_vic_kind[entry];
      vic_req_qpn[entry] = e_qpn[entry];
      vic_req_slot[entry] = e_slot[entry];
      replay_enable[entry] = e_fill_b_done[entry];
      replay_failed[entry] = e_read_err[entry];
      entry_slot[entry] = e_slot[entry];
      miss_pin_valid[entry] = e_slot_valid[entry];
      miss_pin_slot[entry] = e_slot[entry];
      a_int_req[entry] = (e_release_a_want[entry] && a_exec_room) || e_wb_a_want[entry] ||
          (fill_a_want[entry] && (a_exec_room || !e_cfg_only[entry]));
      b_int_req[entry] = (e_release_b_want[entry] && b_release_room) || e_wb_b_want[entry] ||
          fill_b_want[entry];
    end
  end

  // Internal operations, write-back reads ahead of fills. A release, and a CFG reload whose
  // new state flushes the QP's READ and receive work, are requested only while their execute
  // stage has room. Such an entry holds nothing else to send, and other entries are not held.
  gdr_rr_arb #(
      .N(MISS_ENTRIES)
  ) u_a_int_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (a_int_req),
      .grant_en   (a_internal_ready),
      .grant_valid(a_internal_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // the index is enough
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(a_int_miss)
  );

  gdr_rr_arb #(
      .N(MISS_ENTRIES)
  ) u_b_int_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (b_int_req),
      .grant_en   (b_internal_ready),
      .grant_valid(b_internal_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // the index is enough
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(b_int_miss)
  );

  assign a_internal.action = e_release_a_want[a_int_miss] ? ACT_RELEASE :
      e_wb_a_want[a_int_miss] ? ACT_WB_READ : e_cfg_only[a_int_miss] ? ACT_FILL_CFG : ACT_FILL;
  assign a_internal.qpn = e_qpn[a_int_miss];
  assign a_internal.slot = e_slot[a_int_miss];
  assign a_internal.miss = a_int_miss;
  assign b_internal.action = e_release_b_want[b_int_miss] ? ACT_RELEASE :
      e_wb_b_want[b_int_miss] ? ACT_WB_READ : e_cfg_only[b_int_miss] ? ACT_FILL_CFG : ACT_FILL;
  assign b_internal.qpn = e_qpn[b_int_miss];
  assign b_internal.slot = e_slot[b_int_miss];
  assign b_internal.miss = b_int_miss;
  assign a_int_take = a_internal_valid && a_internal_ready;
  assign b_int_take = b_internal_valid && b_internal_ready;

  // Command completions
  logic [MISS_ENTRIES-1:0] cmd_done_vec;
  logic [MISS_ENTRIES-1:0] cmd_err_vec;

  always_comb begin
    for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
      cmd_err_vec[entry] = e_cmd[entry] && ((rd_done && rd_done_err &&
          rd_done_miss == MISS_W'(entry)) || (destroy_done[entry] && e_wb_err[entry]));
      cmd_done_vec[entry] = e_cmd[entry] && (cmd_err_vec[entry] || destroy_done[entry] ||
          (b_int_take && b_int_miss == MISS_W'(entry) && !e_wb_b_want[entry] &&
          !e_release_b_want[entry]));
    end
  end

  assign cmd_done = cmd_done_vec != '0;
  assign cmd_err = cmd_err_vec != '0;
  assign dma_err_pulse = (rd_done && rd_done_err) || (wr_done && wr_done_err);
  assign fill_err_valid = rd_done && rd_done_err;
  assign fill_err_qpn = e_qpn[rd_done_miss];

  // Mark the slot when pipeline B takes the fill, its last write of the line
  assign fail_mark_valid = b_int_take && !e_wb_b_want[b_int_miss] &&
      !e_release_b_want[b_int_miss];
  assign fail_mark_slot = e_slot[b_int_miss];
  assign fail_mark_set = e_read_err[b_int_miss];

  // Entry updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid <= '0;
      e_active <= '0;
      e_qpn <= '0;
      e_cmd <= '0;
      e_cfg_only <= '0;
      e_destroy <= '0;
      e_slot <= '0;
      e_slot_valid <= '0;
      e_placed <= '0;
      e_vic_want <= '0;
      e_vic_kind <= {MISS_ENTRIES{VIC_SEARCH}};
      e_read_need <= '0;
      e_read_done <= '0;
      e_read_err <= '0;
      e_release_a_want <= '0;
      e_release_b_want <= '0;
      e_release_settle <= '0;
      e_wb_a_want <= '0;
      e_wb_b_want <= '0;
      e_wb_a_cap <= '0;
      e_wb_b_cap <= '0;
      e_wb_busy <= '0;
      e_wb_issued <= '0;
      e_wb_err <= '0;
      e_wb_qpn <= '0;
      e_fill_a_done <= '0;
      e_fill_b_done <= '0;
    end else begin
      for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
        logic a_alloc_here;
        logic b_alloc_here;
        logic alloc_cmd;
        ctx_alloc_e alloc_mode;
        logic [SLOT_W-1:0] hit_slot;
        a_alloc_here = a_alloc && a_alloc_miss == MISS_W'(entry);
        b_alloc_here = b_alloc && b_alloc_miss == MISS_W'(entry);
        alloc_cmd = a_alloc_here ? a_alloc_cmd : b_alloc_cmd;
        alloc_mode = a_alloc_here ? a_alloc_mode : b_alloc_mode;
        hit_slot = a_alloc_here ? a_alloc_slot : b_alloc_slot;

        if (a_alloc_here || b_alloc_here) begin
          // Open a new entry
          e_valid[entry] <= 1'b1;
          e_active[entry] <= 1'b1;
          e_qpn[entry] <= a_alloc_here ? a_alloc_qpn : b_alloc_qpn;
          e_cmd[entry] <= alloc_cmd;
          // A MODIFY out of RESET reads the whole line, which software has written again
          e_cfg_only[entry] <= alloc_mode == ALLOC_MODIFY && !slot_failed[hit_slot] &&
              !slot_reset[hit_slot];
          e_destroy[entry] <= alloc_mode == ALLOC_DESTROY;
          e_slot[entry] <= hit_slot;
          e_slot_valid[entry] <= alloc_mode != ALLOC_FILL;
          e_placed[entry] <= alloc_mode == ALLOC_MODIFY;
          e_vic_want[entry] <= alloc_mode != ALLOC_MODIFY;
          e_vic_kind[entry] <= (alloc_mode == ALLOC_DESTROY) ? VIC_EVICT : VIC_SEARCH;
          e_read_need[entry] <= alloc_mode != ALLOC_DESTROY;
          e_release_a_want[entry] <= alloc_mode == ALLOC_DESTROY;
          e_release_b_want[entry] <= alloc_mode == ALLOC_DESTROY;
          e_release_settle[entry] <= 1'b0;
          e_read_done[entry] <= 1'b0;
          e_read_err[entry] <= 1'b0;
          e_wb_a_cap[entry] <= 1'b0;
          e_wb_b_cap[entry] <= 1'b0;
          e_wb_issued[entry] <= 1'b0;
          e_wb_err[entry] <= 1'b0;
          e_fill_a_done[entry] <= 1'b0;
          e_fill_b_done[entry] <= 1'b0;
        end else begin
          // Victim decided
          if (vic_res_valid && vic_res.miss == MISS_W'(entry)) begin
            e_vic_want[entry] <= 1'b0;
            e_placed[entry] <= 1'b1;
            e_slot[entry] <= vic_res.slot;
            e_slot_valid[entry] <= 1'b1;
            if (vic_res.writeback) begin
              e_wb_a_want[entry] <= 1'b1;
              e_wb_b_want[entry] <= 1'b1;
              e_wb_busy[entry] <= 1'b1;
              e_wb_qpn[entry] <= vic_res.old_qpn;
            end
          end

          // Line read
          if (rd_issue && rd_issue_miss == MISS_W'(entry)) e_read_need[entry] <= 1'b0;
          if (rd_done && rd_done_miss == MISS_W'(entry)) begin
            e_read_done[entry] <= 1'b1;
            e_read_err[entry]  <= rd_done_err;
          end

          // Internal operations issued
          if (a_int_take && a_int_miss == MISS_W'(entry)) begin
            if (e_release_a_want[entry]) e_release_a_want[entry] <= 1'b0;
            else if (e_wb_a_want[entry]) e_wb_a_want[entry] <= 1'b0;
            else e_fill_a_done[entry] <= 1'b1;
          end
          if (b_int_take && b_int_miss == MISS_W'(entry)) begin
            if (e_release_b_want[entry]) e_release_b_want[entry] <= 1'b0;
            else if (e_wb_b_want[entry]) e_wb_b_want[entry] <= 1'b0;
            else e_fill_b_done[entry] <= 1'b1;
          end

          // Keep the victim request back for one more cycle, while a release
          // sits in stage 1 where no pin covers the slot yet
          e_release_settle[entry] <=
              (a_int_take && a_int_miss == MISS_W'(entry) && e_release_a_want[entry]) ||
              (b_int_take && b_int_miss == MISS_W'(entry) && e_release_b_want[entry]);

          // Write-back
          if (a_wb_capture && a_wb_capture_miss == MISS_W'(entry)) e_wb_a_cap[entry] <= 1'b1;
          if (b_wb_capture && b_wb_capture_miss == MISS_W'(entry)) e_wb_b_cap[entry] <= 1'b1;
          if (wr_issue && wr_issue_miss == MISS_W'(entry)) e_wb_issued[entry] <= 1'b1;
          if (wr_done && wr_done_miss == MISS_W'(entry)) begin
            e_wb_busy[entry] <= 1'b0;
            e_wb_a_cap[entry] <= 1'b0;
            e_wb_b_cap[entry] <= 1'b0;
            e_wb_issued[entry] <= 1'b0;
            e_wb_err[entry] <= wr_done_err;
          end

          // A destroyed slot is free once its write-back reads are issued
          if (e_destroy[entry] && e_placed[entry] && wb_reads_issued[entry]) begin
            e_slot_valid[entry] <= 1'b0;
          end

          if (cmd_done_vec[entry]) e_cmd[entry] <= 1'b0;

          // Leave the lookup path, or refill for events that came during a DESTROY
          if (finish[entry]) begin
            e_active[entry] <= 1'b0;
            e_slot_valid[entry] <= 1'b0;
            e_destroy[entry] <= 1'b0;
          end else if (destroy_done[entry]) begin
            e_destroy[entry] <= 1'b0;
            e_placed[entry] <= 1'b0;
            e_slot_valid[entry] <= 1'b0;
            e_vic_want[entry] <= 1'b1;
            e_vic_kind[entry] <= VIC_SEARCH;
            e_read_need[entry] <= 1'b1;
          end

          // Free the entry after its last write response
          if (e_valid[entry] && !e_active[entry] && !e_wb_busy[entry]) e_valid[entry] <= 1'b0;
        end
      end
    end
  end

endmodule
