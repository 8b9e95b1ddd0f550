// Context cache tags, LRU, pins and victim choice

module gdr_ctx_victim
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // Tag writes to every copy
    output logic                  tag_wr_en,
    output logic [     SET_W-1:0] tag_wr_set,
    output logic [SET_TAGS_W-1:0] tag_wr_data,

    // Set held still while its tags are decided
    output logic             freeze_valid,
    output logic [SET_W-1:0] freeze_set,

    // Requests of the miss entries
    input logic             [MISS_ENTRIES-1:0]             req_valid,
    input ctx_victim_kind_e [MISS_ENTRIES-1:0]             req_kind,
    input logic             [MISS_ENTRIES-1:0][ QPN_W-1:0] req_qpn,
    /* verilator lint_off UNUSEDSIGNAL */  // the set comes with the QPN
    input logic             [MISS_ENTRIES-1:0][SLOT_W-1:0] req_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic               res_valid,
    output ctx_victim_result_t res,

    // Pins
    input logic [             4:0]             a_pin_valid,
    input logic [             4:0][SLOT_W-1:0] a_pin_slot,
    input logic [             4:0]             b_pin_valid,
    input logic [             4:0][SLOT_W-1:0] b_pin_slot,
    input logic [MISS_ENTRIES-1:0]             miss_pin_valid,
    input logic [MISS_ENTRIES-1:0][SLOT_W-1:0] miss_pin_slot,
    input logic                                open_valid,
    input logic [       QPN_W-1:0]             open_qpn,

    input logic              sched_ctx_pin_valid,
    input logic [SLOT_W-1:0] sched_ctx_pin_slot,
    input logic              sched_ctx_pin_set,

    output logic              ctx_sched_evict_req_valid,
    input  logic              ctx_sched_evict_req_ready,
    output logic [SLOT_W-1:0] ctx_sched_evict_req_slot,

    // Slot given to a new line, or given up
    output logic              ctx_sched_slot_valid,
    output logic [SLOT_W-1:0] ctx_sched_slot,
    output logic              ctx_sched_slot_owned,
    output logic [ QPN_W-1:0] ctx_sched_slot_qpn,

    // Accesses for the LRU and the dirty bits
    input logic              a_touch_valid,
    input logic [SLOT_W-1:0] a_touch_slot,
    input logic              b_touch_valid,
    input logic [SLOT_W-1:0] b_touch_slot,
    input logic              a_dirty_valid,
    input logic [SLOT_W-1:0] a_dirty_slot,
    input logic              b_dirty_valid,
    input logic [SLOT_W-1:0] b_dirty_slot,

    // Lines placed after a failed read, kept until MODIFY or DESTROY
    input  logic              fail_mark_valid,
    input  logic [SLOT_W-1:0] fail_mark_slot,
    input  logic              fail_mark_set,
    output logic [ SLOTS-1:0] slot_failed,

    output logic evict_pulse,
    output logic writeback_pulse
);

  typedef enum logic [2:0] {
    V_INIT,
    V_IDLE,
    V_HOLD,
    V_DECIDE
  } victim_state_e;

  typedef logic [WAYS-1:0][WAY_W-1:0] lru_order_t;  // [0] most recent, [3] least

  localparam int BLOCK_PERIOD_W = 5;
  localparam int PIPE_PINS = 5;
  localparam int RELEASE_WATCH_W = 8;

  victim_state_e state;
  logic [SET_W-1:0] sweep_set;

  logic [SET_TAGS_W-1:0] tags_rd;
  logic [SET_TAGS_W-1:0] tags_q;
  logic tags_rd_en;

  logic [MISS_ENTRIES-1:0] eligible;
  logic [MISS_ENTRIES-1:0] blocked;
  logic [BLOCK_PERIOD_W-1:0] block_timer;
  logic release_wait;
  logic release_seen;
  logic [RELEASE_WATCH_W-1:0] release_watch;
  logic pick_valid;
  logic [MISS_W-1:0] pick_index;

  logic [MISS_W-1:0] cur_miss;
  ctx_victim_kind_e cur_kind;
  logic [QPN_W-1:0] cur_qpn;
  logic [WAY_W-1:0] cur_way;

  logic [SLOTS-1:0] sched_pin;
  logic [SLOTS-1:0] dirty;
  lru_order_t lru[SETS];

  logic [WAYS-1:0] way_valid;
  logic [WAYS-1:0][CTX_TAG_W-1:0] way_tag;
  logic [WAYS-1:0] way_pinned;
  logic [WAYS-1:0] way_sched_only;
  logic [WAYS-1:0] way_failed;
  logic decide;
  logic found;
  logic [WAY_W-1:0] found_way;
  logic evict_candidate_valid;
  logic [WAY_W-1:0] evict_candidate_way;
  logic [SLOT_W-1:0] found_slot;
  logic [SET_TAGS_W-1:0] tags_new;
  lru_order_t cur_lru;

  // Move a way to the front of the order
  function automatic lru_order_t lru_touch(lru_order_t order, logic [WAY_W-1:0] way);
    lru_order_t result;
    logic seen;
    result = order;
    seen   = 1'b0;
    for (int pos = WAYS - 1; pos > 0; pos--) begin
      if (order[pos] == way) seen = 1'b1;
      if (seen) result[pos] = order[pos-1];
    end
    result[0] = way;
    return result;
  endfunction

  function automatic lru_order_t lru_reset_value();
    lru_order_t order;
    for (int pos = 0; pos < WAYS; pos++) order[pos] = WAY_W'(pos);
    return order;
  endfunction

  // Victim copy of the tags
  assign tags_rd_en = (state == V_IDLE) && pick_valid;

  gdr_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(SET_TAGS_W)
  ) u_tags (
      .clk    (clk),
      .wr_en  (tag_wr_en),
      .wr_addr(tag_wr_set),
      .wr_data(tag_wr_data),
      .wr_strb(1'b1),
      .rd_en  (tags_rd_en),
      .rd_addr(ctx_set(req_qpn[pick_index])),
      .rd_data(tags_rd)
  );

  // Pick a waiting entry, skipping ones that just found their set pinned
  assign eligible   = req_valid & ~blocked;
  assign pick_valid = eligible != '0;

  gdr_rr_arb #(
      .N(MISS_ENTRIES)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .grant_en   (tags_rd_en),
      /* verilator lint_off PINCONNECTEMPTY */  // the index is enough
      .grant_valid(),
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(pick_index)
  );

  // Sequence one decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= V_INIT;
      sweep_set <= '0;
      freeze_valid <= 1'b0;
      freeze_set <= '0;
      cur_miss <= '0;
      cur_kind <= VIC_SEARCH;
      cur_qpn <= '0;
      cur_way <= '0;
    end else begin
      unique case (state)
        V_INIT: begin
          sweep_set <= sweep_set + 1'b1;
          if (sweep_set == SET_W'(SETS - 1)) state <= V_IDLE;
        end
        V_IDLE: begin
          if (pick_valid) begin
            state <= V_HOLD;
            freeze_valid <= 1'b1;
            freeze_set <= ctx_set(req_qpn[pick_index]);
            cur_miss <= pick_index;
            cur_kind <= req_kind[pick_index];
            cur_qpn <= req_qpn[pick_index];
            cur_way <= req_slot[pick_index][WAY_W-1:0];
          end
        end
        V_HOLD: begin
          state <= V_DECIDE;
        end
        default: begin
          state <= V_IDLE;
          freeze_valid <= 1'b0;
        end
      endcase
    end
  end

  assign init_done = (state != V_INIT);

  always_ff @(posedge clk) begin
    if (state == V_HOLD) tags_q <= tags_rd;
  end

  // Retry a pinned set after a pause, so its freezes stay rare, and at once when the scheduler
  // lets go of the slot it was asked for, before the QP can win its pin back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked <= '0;
      block_timer <= '0;
    end else begin
      block_timer <= block_timer + 1'b1;
      if ((block_timer == '1) || release_seen) begin
        blocked <= '0;
      end else if (decide && !found) begin
        blocked[cur_miss] <= 1'b1;
      end
    end
  end

  // Ways of the set and their pins
  assign decide  = (state == V_DECIDE);
  assign cur_lru = lru[ctx_set(cur_qpn)];

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic [SLOT_W-1:0] slot;
      logic other_pin;
      slot = ctx_slot(ctx_set(cur_qpn), WAY_W'(way));
      way_valid[way] = tags_q[way*WAY_TAG_W+CTX_TAG_W];
      way_tag[way] = tags_q[way*WAY_TAG_W+:CTX_TAG_W];
      other_pin = 1'b0;
      for (int stage = 0; stage < PIPE_PINS; stage++) begin
        if (a_pin_valid[stage] && a_pin_slot[stage] == slot) other_pin = 1'b1;
        if (b_pin_valid[stage] && b_pin_slot[stage] == slot) other_pin = 1'b1;
      end
      for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
        if (miss_pin_valid[entry] && miss_pin_slot[entry] == slot &&
            MISS_W'(entry) != cur_miss) begin
          other_pin = 1'b1;
        end
      end
      if (open_valid && way_valid[way] && open_qpn == {way_tag[way], ctx_set(cur_qpn)}) begin
        other_pin = 1'b1;
      end
      way_pinned[way] = other_pin || sched_pin[slot];
      way_failed[way] = way_valid[way] && slot_failed[slot];
      way_sched_only[way] = !other_pin && sched_pin[slot] && way_valid[way];
    end
  end

  // Choose the way
  always_comb begin
    found = 1'b0;
    found_way = '0;
    evict_candidate_valid = 1'b0;
    evict_candidate_way = '0;
    unique case (cur_kind)
      VIC_SEARCH: begin
        for (int pos = 0; pos < WAYS; pos++) begin
          if (!way_pinned[cur_lru[pos]] && !way_failed[cur_lru[pos]]) begin
            found = 1'b1;
            found_way = cur_lru[pos];
          end
          if (way_sched_only[cur_lru[pos]]) begin
            evict_candidate_valid = 1'b1;
            evict_candidate_way   = cur_lru[pos];
          end
        end
        for (int way = WAYS - 1; way >= 0; way--) begin
          if (!way_valid[way] && !way_pinned[way]) begin
            found = 1'b1;
            found_way = WAY_W'(way);
          end
        end
      end
      default: begin
        found_way = cur_way;
        found = !way_pinned[found_way];
        evict_candidate_valid = way_sched_only[found_way];
        evict_candidate_way = found_way;
      end
    endcase
  end

  assign found_slot = ctx_slot(ctx_set(cur_qpn), found_way);

  always_comb begin
    tags_new = tags_q;
    tags_new[found_way*WAY_TAG_W+:WAY_TAG_W] = (cur_kind == VIC_SEARCH) ? {1'b1, ctx_tag(cur_qpn)} :
        '0;
  end

  // Tag writes, the sweep first
  assign tag_wr_en   = (state == V_INIT) || (decide && found);
  assign tag_wr_set  = (state == V_INIT) ? sweep_set : ctx_set(cur_qpn);
  assign tag_wr_data = (state == V_INIT) ? '0 : tags_new;

  // Result
  assign res_valid   = decide && found;
  always_comb begin
    res.miss = cur_miss;
    res.slot = found_slot;
    res.old_valid = way_valid[found_way];
    res.writeback = way_valid[found_way] && dirty[found_slot] && !slot_failed[found_slot];
    res.old_qpn = {way_tag[found_way], ctx_set(cur_qpn)};
  end

  assign evict_pulse = res_valid && res.old_valid && (cur_kind == VIC_SEARCH);
  assign writeback_pulse = res_valid && res.writeback;

  // Ask the scheduler to let go of one ready QP of a pinned set. The scheduler can take a
  // thousand cycles to release the slot, and a miss that asked again meanwhile would cost a
  // second QP its way, so the next request waits until the slot of the last one is released.
  // The watch bounds that wait to 256 retry periods in case the release is missed.
  assign release_seen = release_wait && !sched_pin[ctx_sched_evict_req_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_sched_evict_req_valid <= 1'b0;
      ctx_sched_evict_req_slot <= '0;
      release_wait <= 1'b0;
      release_watch <= '0;
    end else if (ctx_sched_evict_req_valid) begin
      if (ctx_sched_evict_req_ready) begin
        ctx_sched_evict_req_valid <= 1'b0;
        release_wait <= 1'b1;
        release_watch <= '0;
      end
    end else if (release_wait) begin
      if (release_seen || (release_watch == '1)) begin
        release_wait <= 1'b0;
      end else if (block_timer == '1) begin
        release_watch <= release_watch + 1'b1;
      end
    end else if (decide && !found && evict_candidate_valid) begin
      ctx_sched_evict_req_valid <= 1'b1;
      ctx_sched_evict_req_slot  <= ctx_slot(ctx_set(cur_qpn), evict_candidate_way);
    end
  end

  // Report each slot that changes hands to the scheduler, which flushes what it holds for the
  // slot before the new line's operations can reach it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_sched_slot_valid <= 1'b0;
    end else begin
      ctx_sched_slot_valid <= res_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      ctx_sched_slot <= found_slot;
      ctx_sched_slot_owned <= (cur_kind == VIC_SEARCH);
      ctx_sched_slot_qpn <= cur_qpn;
    end
  end

  // Scheduler pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_pin <= '0;
    end else if (sched_ctx_pin_valid) begin
      sched_pin[sched_ctx_pin_slot] <= sched_ctx_pin_set;
    end
  end

  // Dirty bits, set by executed writes and cleared when the slot is given up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty <= '0;
    end else begin
      if (a_dirty_valid) dirty[a_dirty_slot] <= 1'b1;
      if (b_dirty_valid) dirty[b_dirty_slot] <= 1'b1;
      if (res_valid) dirty[found_slot] <= 1'b0;
    end
  end

  // Failed lines, cleared when the slot is given up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_failed <= '0;
    end else begin
      if (res_valid) slot_failed[found_slot] <= 1'b0;
      if (fail_mark_valid) slot_failed[fail_mark_slot] <= fail_mark_set;
    end
  end

  // Touch each port's set once, in port order, then write the touched sets
  logic [SET_W-1:0] a_touch_set;
  logic [SET_W-1:0] b_touch_set;
  logic [SET_W-1:0] res_set;
  logic res_touch;
  lru_order_t a_order;
  lru_order_t b_order;
  lru_order_t res_order;

  assign a_touch_set = a_touch_slot[SLOT_W-1:WAY_W];
  assign b_touch_set = b_touch_slot[SLOT_W-1:WAY_W];
  assign res_set = ctx_set(cur_qpn);
  assign res_touch = res_valid && (cur_kind == VIC_SEARCH);

  always_comb begin
    lru_order_t b_base;
    lru_order_t res_base;
    a_order = lru_touch(lru[a_touch_set], a_touch_slot[WAY_W-1:0]);
    b_base  = lru[b_touch_set];
    if (a_touch_valid && a_touch_set == b_touch_set) b_base = a_order;
    b_order  = lru_touch(b_base, b_touch_slot[WAY_W-1:0]);
    res_base = cur_lru;
    if (a_touch_valid && a_touch_set == res_set) res_base = a_order;
    if (b_touch_valid && b_touch_set == res_set) res_base = b_order;
    res_order = lru_touch(res_base, found_way);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < SETS; set++) lru[set] <= lru_reset_value();
    end else begin
      for (int set = 0; set < SETS; set++) begin
        if (res_touch && res_set == SET_W'(set)) begin
          lru[set] <= res_order;
        end else if (b_touch_valid && b_touch_set == SET_W'(set)) begin
          lru[set] <= b_order;
        end else if (a_touch_valid && a_touch_set == SET_W'(set)) begin
          lru[set] <= a_order;
        end
      end
    end
  end

endmodule
