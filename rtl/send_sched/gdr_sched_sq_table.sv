// Send-queue table of the scheduler

module gdr_sched_sq_table
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    parameter int EXEC_DEPTH = 16,
    parameter int EXEC_SLACK = 10
) (
    input logic clk,
    input logic rst_n,

    // Events from the execute stage, no ready: the exec stage holds its ready low near full
    input  logic   exec_ev_valid,
    input  sq_ev_t exec_ev,
    output logic   table_exec_full,

    // Landed fetches
    input  logic   fetch_land_valid,
    output logic   fetch_land_ready,
    input  sq_ev_t fetch_land,

    // Flush of an evicted slot
    input  logic   ready_flush_valid,
    output logic   ready_flush_ready,
    input  sq_ev_t ready_flush,

    // Slots that change hands in the cache, no ready: taken ahead of every other event
    input logic              ctx_sched_slot_valid,
    input logic [SLOT_W-1:0] ctx_sched_slot,
    input logic              ctx_sched_slot_owned,
    input logic [ QPN_W-1:0] ctx_sched_slot_qpn,

    // WQE fetch requests
    output logic   table_fetch_valid,
    input  logic   fetch_table_space,
    output fetch_t table_fetch,

    // WQE buffer entries
    input logic [HELD_W-1:0] buf_table_avail,  // unreserved free entries, capped
    output logic [HELD_W-1:0] table_buf_reserve,
    output logic [WQE_ENTRIES-1:0] table_buf_free_mask,
    output logic [4:0] table_buf_free_count,
    output logic table_buf_summary_en,
    output logic [ENTRY_W-1:0] table_buf_summary_entry,
    input wqe_summary_t buf_table_summary,

    // Slot state for the ready set
    output logic               table_ready_valid,
    output logic  [SLOT_W-1:0] table_ready_slot,
    output logic               table_ready_holds,
    output logic               table_ready_head_valid,
    output head_t              table_ready_head,
    output logic               table_ready_done_valid,
    output logic  [SLOT_W-1:0] table_ready_done_slot,
    output logic               table_ready_poke_valid,
    output logic  [SLOT_W-1:0] table_ready_poke_slot
);

  // FIFO status not needed here, the pushes are bounded by credits
  logic exec_q_in_ready;
  logic handover_q_in_ready;
  logic handover_q_almost_full;
  logic unused_fifo_status;

  localparam int HANDOVER_DEPTH = 4;
  localparam int HANDOVER_W = $clog2(HANDOVER_DEPTH + 1);

  localparam int STATE_W = $bits(sq_state_t);
  localparam int EXEC_COUNT_W = $clog2(EXEC_DEPTH + 1);
  localparam int SHARE_CAP = SHARE;

  // Hand-overs
  logic                             handover_q_valid;
  logic                             handover_q_ready;
  sq_ev_t                           handover_in;
  sq_ev_t                           handover_q;
  logic        [    HANDOVER_W-1:0] handover_q_count;

  // Event queues
  logic                             exec_q_valid;
  logic                             exec_q_ready;
  sq_ev_t                           exec_q;
  logic        [  EXEC_COUNT_W-1:0] exec_q_count;
  logic                             land_q_valid;
  logic                             land_q_ready;
  sq_ev_t                           land_q;
  logic                             unused_counts;

  // Stages
  logic                             issue_s0;
  sq_ev_t                           ev_s0;
  logic                             valid_s1;
  sq_ev_t                           ev_s1;
  logic                             valid_s2;
  sq_ev_kind_e                      kind_s2;
  logic        [        SLOT_W-1:0] slot_s2;
  logic        [        SLOT_W-1:0] origin_s2;
  logic        [ADDR_W-1:WQE_SHIFT] sq_base_s2;
  logic        [               4:0] sq_log_size_s2;
  logic                             no_fetch_s2;
  logic                             foreign_s2;
  sq_state_t                        state_s2;
  logic        [   WQE_ENTRIES-1:0] free_mask_s2;
  logic        [               4:0] free_count_s2;
  logic                             valid_s3;
  logic        [        SLOT_W-1:0] slot_s3;
  logic                             holds_s3;
  logic                             head_valid_s3;
  logic        [       ENTRY_W-1:0] head_entry_s3;
  logic        [               7:0] head_index_s3;
  logic                             done_s3;
  logic        [        SLOT_W-1:0] origin_s3;
  logic                             poke_s3;

  logic                             hazard_handover;
  logic                             hazard_flush;
  logic                             hazard_land;
  logic                             hazard_exec;
  logic                             take_handover;
  logic                             take_flush;
  logic                             take_land;
  logic                             take_exec;

  sq_state_t                        state_rd_s1;
  logic        [         SLOTS-1:0] slot_valid;
  logic                             slot_valid_s1;
  logic                             foreign_s1;
  sq_state_t                        state_s1;
  logic        [   WQE_ENTRIES-1:0] free_mask_s1;
  logic        [               4:0] free_count_s1;

  sq_state_t                        state_final_s2;
  logic                             fetch_s2;
  logic                             poke_s2;
  logic        [        HELD_W-1:0] fetch_count_s2;

  assign unused_counts = ^exec_q_count;

  gdr_fifo #(
      .T          (sq_ev_t),
      .DEPTH      (EXEC_DEPTH),
      .ALMOST_FULL(EXEC_DEPTH - EXEC_SLACK)
  ) u_exec_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (exec_ev_valid),
      .in_ready   (exec_q_in_ready),
      .in_data    (exec_ev),
      .out_valid  (exec_q_valid),
      .out_ready  (exec_q_ready),
      .out_data   (exec_q),
      .count      (exec_q_count),
      .almost_full(table_exec_full)
  );

  // Queue the cache's hand-overs as flushes that name the new owner
  always_comb begin
    handover_in = slot_flush(ctx_sched_slot, ctx_sched_slot_qpn);
    handover_in.handover = 1'b1;
    handover_in.owned = ctx_sched_slot_owned;
  end

  gdr_fifo #(
      .T    (sq_ev_t),
      .DEPTH(HANDOVER_DEPTH)
  ) u_handover_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (ctx_sched_slot_valid),
      .in_ready   (handover_q_in_ready),
      .in_data    (handover_in),
      .out_valid  (handover_q_valid),
      .out_ready  (handover_q_ready),
      .out_data   (handover_q),
      .count      (handover_q_count),
      .almost_full(handover_q_almost_full)
  );

  assign land_q_valid = fetch_land_valid;
  assign land_q = fetch_land;
  assign fetch_land_ready = land_q_ready;

  // Pick one event a cycle, never one whose slot is still being written. A hand-over goes
  // first, so the new owner's first event finds the slot flushed.
  function automatic logic slot_busy(logic [SLOT_W-1:0] slot);
    return (valid_s1 && (ev_s1.slot == slot)) || (valid_s2 && (slot_s2 == slot));
  endfunction

  assign hazard_handover = slot_busy(handover_q.slot);
  assign hazard_flush = slot_busy(ready_flush.slot);
  assign hazard_land = slot_busy(land_q.slot);
  assign hazard_exec = slot_busy(exec_q.slot);
  assign take_handover = handover_q_valid && !hazard_handover;
  assign take_flush = !handover_q_valid && ready_flush_valid && !hazard_flush;
  assign take_land = !handover_q_valid && !take_flush && land_q_valid && !hazard_land;
  assign take_exec = !handover_q_valid && !take_flush && !take_land && exec_q_valid && !hazard_exec;
  assign handover_q_ready = take_handover;
  assign ready_flush_ready = take_flush;
  assign land_q_ready = take_land;
  assign exec_q_ready = take_exec;
  assign issue_s0 = take_handover || take_flush || take_land || take_exec;
  assign ev_s0 = take_handover ? handover_q : take_flush ? ready_flush : take_land ? land_q :
      exec_q;

  gdr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(STATE_W)
  ) u_state (
      .clk    (clk),
      .wr_en  (valid_s2),
      .wr_addr(slot_s2),
      .wr_data(state_final_s2),
      .wr_strb(1'b1),
      .rd_en  (issue_s0),
      .rd_addr(ev_s0.slot),
      .rd_data(state_rd_s1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= issue_s0;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_s0) ev_s1 <= ev_s0;
  end

  // The state RAM is not cleared at reset, so a reset bit per slot qualifies its owner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_valid_s1 <= 1'b0;
    end else begin
      if (valid_s2) slot_valid[slot_s2] <= state_final_s2.owned;
      if (issue_s0) slot_valid_s1 <= slot_valid[ev_s0.slot];
    end
  end

  // Apply the event to the slot state
  always_comb begin
    logic                      reinit;
    logic      [WQE_IDX_W-1:0] tail;
    logic      [  SHARE_W-1:0] position;
    logic                      owner;
    logic                      land_match;
    logic                      land_keep;
    logic                      restart;
    sq_state_t                 st;

    st = state_rd_s1;
    st.owned = state_rd_s1.owned && slot_valid_s1;
    st.valid = state_rd_s1.valid && st.owned;
    state_s1 = st;
    tail = '0;
    position = '0;
    free_mask_s1 = '0;
    free_count_s1 = '0;
    reinit = 1'b0;
    owner = st.owned && (st.qpn == ev_s1.qpn);
    land_match = st.valid && (st.gen == ev_s1.gen) && (st.qpn == ev_s1.qpn);
    land_keep = land_match && !ev_s1.err && (ev_s1.index == st.base + WQE_IDX_W'(st.landed));
    restart = !st.valid || (st.base != ev_s1.sq_send) || ev_s1.fast || ev_s1.no_fetch;

    // Drop an event of a QP that no longer owns the slot. Its line left the cache after the
    // event was made, and the hand-over has already flushed what the QP held here.
    foreign_s1 = (ev_s1.kind != EV_FLUSH) && !owner;

    unique case (ev_s1.kind)
      EV_FLUSH: reinit = ev_s1.handover || owner || !ev_s1.qpn_known;
      EV_LAND:  reinit = 1'b0;
      default:  reinit = owner && restart;
    endcase

    // Release the landed entries of a replaced state. A QP out of READY or in error keeps no
    // valid state, so neither its own events nor a late landing start a fetch for it.
    if (reinit) begin
      for (int k = 0; k < SHARE; k++) begin
        position = st.base[SHARE_W-1:0] + SHARE_W'(k);
        if (st.valid && (HELD_W'(k) < st.landed)) begin
          free_mask_s1 |= entry_mask(st.entries[position], 1'b1);
          free_count_s1 += 5'd1;
        end
      end
      state_s1.valid = (ev_s1.kind != EV_FLUSH) && !ev_s1.no_fetch;
      state_s1.gen   = st.gen + 1'b1;
      if (ev_s1.handover) begin
        state_s1.owned = ev_s1.owned;
        state_s1.qpn   = ev_s1.qpn;
      end
      state_s1.base   = ev_s1.sq_send;
      state_s1.held   = '0;
      state_s1.landed = '0;
    end

    if (((ev_s1.kind == EV_DB) || (ev_s1.kind == EV_SEND)) && !foreign_s1) begin
      state_s1.producer = ev_s1.producer;
    end

    // Insert an inline WQE when it is the next one to buffer
    if ((ev_s1.kind == EV_DB) && ev_s1.inline_valid) begin
      tail = state_s1.base + WQE_IDX_W'(state_s1.held);
      if (!ev_s1.inline_drop && !foreign_s1 && (ev_s1.index == tail) &&
          (state_s1.held == state_s1.landed) &&
          (state_s1.held < HELD_W'(SHARE))) begin
        state_s1.entries[tail[SHARE_W-1:0]] = ev_s1.entry;
        state_s1.held = state_s1.held + 1'b1;
        state_s1.landed = state_s1.landed + 1'b1;
      end else begin
        free_mask_s1 |= entry_mask(ev_s1.entry, 1'b1);
        free_count_s1 += 5'd1;
      end
    end

    // Retire the head WQE at its message end
    if ((ev_s1.kind == EV_SEND) && ev_s1.consumed && !foreign_s1) begin
      state_s1.base = state_s1.base + 1'b1;
      if (state_s1.landed != '0) begin
        state_s1.held   = state_s1.held - 1'b1;
        state_s1.landed = state_s1.landed - 1'b1;
      end
    end

    // Land a fetch, or drop it when its slot moved on
    if (ev_s1.kind == EV_LAND) begin
      if (land_keep) begin
        for (int k = 0; k < SHARE; k++) begin
          position = ev_s1.index[SHARE_W-1:0] + SHARE_W'(k);
          if (HELD_W'(k) < ev_s1.count) state_s1.entries[position] = ev_s1.entries[k];
        end
        state_s1.landed = st.landed + ev_s1.count;
      end else begin
        for (int k = 0; k < SHARE; k++) begin
          if (HELD_W'(k) < ev_s1.count) begin
            free_mask_s1 |= entry_mask(ev_s1.entries[k], 1'b1);
            free_count_s1 += 5'd1;
          end
        end
        if (land_match) state_s1.held = st.held - ev_s1.count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      kind_s2 <= ev_s1.kind;
      slot_s2 <= ev_s1.slot;
      origin_s2 <= ev_s1.origin;
      sq_base_s2 <= ev_s1.sq_base;
      sq_log_size_s2 <= ev_s1.sq_log_size;
      no_fetch_s2 <= ev_s1.no_fetch || foreign_s1;
      foreign_s2 <= foreign_s1;
      state_s2 <= state_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_mask_s2  <= '0;
      free_count_s2 <= '0;
    end else begin
      free_mask_s2  <= valid_s1 ? free_mask_s1 : '0;
      free_count_s2 <= valid_s1 ? free_count_s1 : '0;
    end
  end

  assign table_buf_free_mask  = free_mask_s2;
  assign table_buf_free_count = free_count_s2;

  // Decide the next fetch: bounded by the producer, the QP's share, the ring end, the 4 KB
  // page and the free entries
  always_comb begin
    logic [WQE_IDX_W-1:0] want;
    logic [WQE_IDX_W-1:0] next_index;
    logic [WQE_IDX_W-1:0] ring_mask;
    logic [WQE_IDX_W-1:0] ring_pos;
    logic [WQE_IDX_W-1:0] ring_left_m1;
    logic [          5:0] page_pos;
    logic [          6:0] page_left;
    logic [   HELD_W-1:0] limit;

    next_index = state_s2.base + WQE_IDX_W'(state_s2.held);
    want = state_s2.producer - next_index;
    ring_mask = (sq_log_size_s2 >= 5'd16) ? '1 : WQE_IDX_W'((17'd1 << sq_log_size_s2) - 17'd1);
    ring_pos = next_index & ring_mask;
    ring_left_m1 = ring_mask - ring_pos;
    page_pos = sq_base_s2[11:6] + ring_pos[5:0];
    page_left = 7'd64 - 7'(page_pos);

    limit = (want >= WQE_IDX_W'(SHARE_CAP)) ? HELD_W'(SHARE_CAP) : HELD_W'(want);
    if (HELD_W'(SHARE_CAP) - state_s2.held < limit) limit = HELD_W'(SHARE_CAP) - state_s2.held;
    if (ring_left_m1 < WQE_IDX_W'(limit)) limit = HELD_W'(ring_left_m1) + 1'b1;
    if (page_left < 7'(limit)) limit = HELD_W'(page_left);
    poke_s2 = 1'b0;
    fetch_count_s2 = '0;
    // Fetch what the free entries allow, the landing asks for the rest. With no entry free,
    // a poke retries once some are released.
    if (valid_s2 && state_s2.valid && !no_fetch_s2 && (limit != '0)) begin
      if ((buf_table_avail == '0) || !fetch_table_space) begin
        poke_s2 = 1'b1;
      end else begin
        fetch_count_s2 = (buf_table_avail < limit) ? buf_table_avail : limit;
      end
    end
    fetch_s2 = (fetch_count_s2 != '0);

    state_final_s2 = state_s2;
    state_final_s2.held = state_s2.held + fetch_count_s2;
  end

  assign table_fetch_valid = fetch_s2;
  assign table_fetch.slot = slot_s2;
  assign table_fetch.qpn = state_s2.qpn;
  assign table_fetch.gen = state_s2.gen;
  assign table_fetch.first = state_s2.base + WQE_IDX_W'(state_s2.held);
  assign table_fetch.count = fetch_count_s2;
  assign table_fetch.sq_base = sq_base_s2;
  assign table_fetch.sq_log_size = sq_log_size_s2;
  assign table_buf_reserve = fetch_count_s2;

  // Read the head WQE summary
  assign table_buf_summary_en = valid_s2;
  assign table_buf_summary_entry = state_final_s2.entries[state_final_s2.base[SHARE_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      slot_s3 <= slot_s2;
      holds_s3 <= state_final_s2.valid && (state_final_s2.held != '0);
      head_valid_s3 <= state_final_s2.valid && (state_final_s2.landed != '0);
      head_entry_s3 <= table_buf_summary_entry;
      head_index_s3 <= state_final_s2.base[7:0];
      done_s3 <= (kind_s2 == EV_SEND) && !foreign_s2;
      origin_s3 <= origin_s2;
      poke_s3 <= poke_s2;
    end
  end

  assign table_ready_head.entry = head_entry_s3;
  assign table_ready_head.index = head_index_s3;
  assign table_ready_head.opcode = buf_table_summary.opcode;
  assign table_ready_head.len = buf_table_summary.len;

  assign table_ready_valid = valid_s3;
  assign table_ready_slot = slot_s3;
  assign table_ready_holds = holds_s3;
  assign table_ready_head_valid = head_valid_s3;
  assign table_ready_done_valid = valid_s3 && done_s3;
  assign table_ready_done_slot = origin_s3;
  assign table_ready_poke_valid = valid_s3 && poke_s3;
  assign table_ready_poke_slot = slot_s3;



  assign unused_fifo_status = ^{
    exec_q_in_ready, handover_q_in_ready, handover_q_almost_full, handover_q_count
  };

endmodule
