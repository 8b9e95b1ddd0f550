// Ready set, turns and pins of the scheduler

module gdr_sched_ready
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_rate_pkg::*;
#(
    parameter int TURN_DEPTH       = 4,
    parameter int RELEASE_DEPTH    = 4,
    parameter int REPOKE_DELAY     = 32,
    parameter int EVICT_WAIT_LIMIT = 4096
) (
    input logic clk,
    input logic rst_n,

    // REQ written by pipeline B
    input logic                  ctx_sched_wb_valid,
    input logic     [SLOT_W-1:0] ctx_sched_wb_slot,
    input logic     [ QPN_W-1:0] ctx_sched_wb_qpn,
    input gdr_req_t              ctx_sched_wb_req,

    // Slot state from the send-queue table
    input logic               table_ready_valid,
    input logic  [SLOT_W-1:0] table_ready_slot,
    input logic               table_ready_holds,
    input logic               table_ready_head_valid,
    input head_t              table_ready_head,
    input logic               table_ready_done_valid,
    input logic  [SLOT_W-1:0] table_ready_done_slot,
    input logic               table_ready_poke_valid,
    input logic  [SLOT_W-1:0] table_ready_poke_slot,

    // Execute stage
    input logic               exec_direct_valid,
    input logic  [SLOT_W-1:0] exec_direct_slot,
    input turn_t              exec_direct_turn,
    input logic               exec_retx_done_valid,
    input logic  [SLOT_W-1:0] exec_retx_done_slot,
    input logic               exec_stop_valid,
    input logic  [SLOT_W-1:0] exec_stop_slot,
    input logic               exec_stop,
    input logic               exec_fence_valid,
    input logic               exec_timer_wait_valid,
    input logic               exec_atomic_wait_valid,
    input logic               exec_rd_wait_valid,
    input logic  [SLOT_W-1:0] exec_fence_slot,
    input logic               exec_db_valid,
    input logic  [SLOT_W-1:0] exec_db_slot,

    // A timer entry and an outstanding-request entry are on offer
    input logic timer_sched_alloc_valid,
    input logic rdreq_sched_alloc_valid,

    // Rate grants, read with each turn, and limited slots released
    output logic                         sched_rate_grant_rd_en,
    output logic            [SLOT_W-1:0] sched_rate_grant_rd_slot,
    input  gdr_rate_grant_t              rate_sched_grant,
    input  logic                         rate_sched_release_valid,
    input  logic            [SLOT_W-1:0] rate_sched_release_slot,

    // Free WQE buffer entries and fetch queue room, to pace refetch pokes
    input logic [HELD_W-1:0] buf_table_avail,
    input logic              fetch_ready_space,

    // Eviction requests of the cache
    input  logic                ctx_sched_evict_req_valid,
    output logic                ctx_sched_evict_req_ready,
    input  logic   [SLOT_W-1:0] ctx_sched_evict_req_slot,
    output logic                ready_flush_valid,
    input  logic                ready_flush_ready,
    output sq_ev_t              ready_flush,

    // Slots that change hands in the cache
    input logic              ctx_sched_slot_valid,
    input logic [SLOT_W-1:0] ctx_sched_slot,

    // Pins
    output logic              sched_ctx_pin_valid,
    output logic [SLOT_W-1:0] sched_ctx_pin_slot,
    output logic              sched_ctx_pin_set,

    // Turns to issue
    output logic            ready_turn_valid,
    input  logic            ready_turn_ready,
    output turn_t           ready_turn,
    output gdr_rate_grant_t ready_turn_grant
);

  // FIFO status not needed here, the pushes are bounded by credits
  logic turn_q_in_ready;
  logic turn_q_almost_full;
  logic unused_fifo_status;

  localparam int TURN_COUNT_W = $clog2(TURN_DEPTH + 1);
  localparam int RELEASE_COUNT_W = $clog2(RELEASE_DEPTH + 1);
  localparam int HEAD_W = $bits(head_t);
  localparam int REPOKE_W = $clog2(REPOKE_DELAY + 1);
  localparam int EVICT_WAIT_W = $clog2(EVICT_WAIT_LIMIT + 1);

  typedef struct packed {
    turn_t           turn;
    gdr_rate_grant_t grant;
  } granted_turn_t;

  // Eviction steps: read the QPN, let a live slot without a packet in flight send one more, wait
  // for that packet, flush, then after a delay poke a live QP so that it is fetched again
  // wherever the cache puts it
  typedef enum logic [2:0] {
    EVICT_IDLE  = 3'd0,
    EVICT_READ  = 3'd1,
    EVICT_FLUSH = 3'd2,
    EVICT_DELAY = 3'd3,
    EVICT_POKE  = 3'd4,
    EVICT_WAIT  = 3'd5
  } evict_state_e;

  typedef enum logic [1:0] {
    RD_SEND  = 2'd0,
    RD_RETX  = 2'd1,
    RD_POKE  = 2'd2,
    RD_EVICT = 2'd3
  } read_kind_e;

  // Per-slot flags
  logic          [          SLOTS-1:0] wants;
  logic          [          SLOTS-1:0] retx;
  logic          [          SLOTS-1:0] head_valid;
  logic          [          SLOTS-1:0] holds;
  logic          [          SLOTS-1:0] inflight;
  logic          [          SLOTS-1:0] block;
  logic          [          SLOTS-1:0] pinned;
  logic          [          SLOTS-1:0] poke_want;
  logic          [          SLOTS-1:0] qpn_known;
  logic          [          SLOTS-1:0] fence_wait;
  logic          [          SLOTS-1:0] timer_wait;
  logic          [          SLOTS-1:0] atomic_wait;
  logic          [          SLOTS-1:0] rd_wait;
  logic          [          SLOTS-1:0] rate_wait;
  logic          [          SLOTS-1:0] stopped;
  logic          [          SLOTS-1:0] give_back;
  logic          [          SLOTS-1:0] evicting;
  logic          [          SLOTS-1:0] evict_quiet;
  logic          [          SLOTS-1:0] ready;
  logic          [          SLOTS-1:0] ready_open;
  logic          [          SLOTS-1:0] desired;

  // Slot groups
  slot_select_t                        select;
  slot_event_t                         slot_event;
  slot_flags_t   [    SLOT_GROUPS-1:0] group_flags;
  slot_flags_t   [    SLOT_GROUPS-1:0] group_flags_next;
  slot_read_t    [    SLOT_GROUPS-1:0] group_read;
  slot_read_t                          read;
  slot_group_t                         group;
  logic                                wb_evicting;
  logic                                wb_head_go;
  logic                                direct_evicting;

  // Pickers
  logic                                turn_pick_valid;
  logic          [         SLOT_W-1:0] turn_pick;
  logic                                turn_take;
  logic                                first_take;
  logic                                any_turn_take;
  logic          [         SLOT_W-1:0] pick_slot;
  logic                                pin_pick_valid;
  logic          [         SLOT_W-1:0] pin_pick;
  logic                                pin_pick_take;
  logic                                doorbell_pin;
  logic                                poke_pick_valid;
  logic          [         SLOT_W-1:0] poke_pick;
  logic                                poke_take;
  logic                                poke_room;
  logic                                poke_ready;
  logic                                poke_first;

  // Issue
  logic                                wb_wants;
  logic                                bypass;
  logic                                direct_take;
  logic                                rd_en;
  logic          [         SLOT_W-1:0] rd_slot;
  read_kind_e                          rd_kind;
  logic                                rd_valid_s1;
  logic          [         SLOT_W-1:0] rd_slot_s1;
  read_kind_e                          rd_kind_s1;
  logic                                qpn_forward_s1;
  logic          [          QPN_W-1:0] qpn_forward_value_s1;
  logic                                head_forward_s1;
  head_t                               head_forward_value_s1;
  logic          [          QPN_W-1:0] qpn_rd_s1;
  head_t                               head_rd_s1;
  logic          [          QPN_W-1:0] turn_qpn_s1;
  head_t                               turn_head_s1;
  send_aux_t                           send_aux_s1;
  sq_db_aux_t                          poke_aux_s1;
  logic                                turn_push;
  turn_t                               turn_in;
  granted_turn_t                       turn_q_in;
  granted_turn_t                       turn_q_out;
  logic          [   TURN_COUNT_W-1:0] turn_count;
  logic                                turn_room_read;
  logic                                turn_room_direct;
  logic                                turn_refused;
  logic                                turn_stalled;
  logic                                turn_queued;

  // Limited slots released by the rate limiter
  logic                                release_q_in_valid;
  logic                                release_q_in_ready;
  logic                                release_q_valid;
  logic                                release_q_pop;
  logic          [         SLOT_W-1:0] release_q_slot;
  logic          [RELEASE_COUNT_W-1:0] release_q_count;
  logic                                release_q_almost_full;
  logic                                release_open;
  logic                                evict_open;
  logic                                first_valid;
  logic          [         SLOT_W-1:0] first_slot;

  // Eviction
  evict_state_e                        evict_state;
  logic                                evict_busy;
  logic                                evict_hold;
  logic                                evict_wanted;
  logic          [   EVICT_WAIT_W-1:0] evict_wait;
  logic          [         SLOT_W-1:0] evict_slot;
  logic          [          QPN_W-1:0] evict_qpn;
  logic                                evict_known;
  logic          [       REPOKE_W-1:0] evict_delay;
  logic                                evict_read;
  logic                                flush_take;
  logic                                repoke_push;
  turn_t                               repoke_turn;

  // Decode each slot index into the group it names and its slot within the group
  assign select.wb = slot_low(ctx_sched_wb_slot);
  assign select.evict = slot_low(evict_slot);
  assign select.direct = slot_low(exec_direct_slot);
  assign select.turn = slot_low(pick_slot);
  assign select.poke_pick = slot_low(poke_pick);
  assign select.pin = slot_low(pin_pick);
  assign select.fence = slot_low(exec_fence_slot);
  assign select.doorbell = slot_low(exec_db_slot);
  assign select.head = slot_low(table_ready_slot);
  assign select.poke = slot_low(table_ready_poke_slot);
  assign select.done = slot_low(table_ready_done_slot);
  assign select.retx_done = slot_low(exec_retx_done_slot);
  assign select.rate_release = slot_low(rate_sched_release_slot);
  assign select.handover = slot_low(ctx_sched_slot);
  assign select.stop = slot_low(exec_stop_slot);

  assign group.wb = slot_high(ctx_sched_wb_slot, 1'b1);
  assign group.evict = slot_high(evict_slot, 1'b1);
  assign group.direct = slot_high(exec_direct_slot, 1'b1);
  assign group.turn = slot_high(pick_slot, 1'b1);
  assign group.poke_pick = slot_high(poke_pick, 1'b1);
  assign group.pin = slot_high(pin_pick, 1'b1);
  assign group.fence = slot_high(exec_fence_slot, 1'b1);
  assign group.doorbell = slot_high(exec_db_slot, exec_db_valid);
  assign group.head = slot_high(table_ready_slot, table_ready_valid);
  assign group.poke = slot_high(table_ready_poke_slot, table_ready_poke_valid);
  assign group.done = slot_high(table_ready_done_slot, table_ready_done_valid);
  assign group.retx_done = slot_high(exec_retx_done_slot, exec_retx_done_valid);
  assign group.rate_release = slot_high(rate_sched_release_slot, rate_sched_release_valid);
  assign group.handover = slot_high(ctx_sched_slot, ctx_sched_slot_valid);
  assign group.stop = slot_high(exec_stop_slot, exec_stop_valid);

  // Update the flags of each group of 32 slots in a module of its own, so that synthesis maps
  // many small blocks rather than one of 1,024 slots
  for (genvar g = 0; g < SLOT_GROUPS; g++) begin : g_slots
    assign group_flags[g].wants = wants[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].retx = retx[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].head_valid = head_valid[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].holds = holds[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].inflight = inflight[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].block = block[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].pinned = pinned[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].poke_want = poke_want[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].qpn_known = qpn_known[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].fence_wait = fence_wait[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].timer_wait = timer_wait[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].atomic_wait = atomic_wait[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].rd_wait = rd_wait[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].rate_wait = rate_wait[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].stopped = stopped[g*SLOT_GROUP+:SLOT_GROUP];
    assign group_flags[g].give_back = give_back[g*SLOT_GROUP+:SLOT_GROUP];

    gdr_sched_ready_slots u_slots (
        .flags     (group_flags[g]),
        .select    (select),
        .hit       (slot_hit(group, SLOT_HIGH_W'(g))),
        .event_in  (slot_event),
        .flags_next(group_flags_next[g]),
        .ready_open(ready_open[g*SLOT_GROUP+:SLOT_GROUP]),
        .desired   (desired[g*SLOT_GROUP+:SLOT_GROUP]),
        .read      (group_read[g])
    );

    assign evicting[g*SLOT_GROUP+:SLOT_GROUP] = evict_hold && group.evict[g] ? select.evict : '0;
    assign evict_quiet[g*SLOT_GROUP+:SLOT_GROUP] =
        evict_busy && read.evict_stopped && group.evict[g] ? select.evict : '0;
  end

  // Gather the flags read at one slot from its group
  always_comb begin
    read = '0;
    for (int g = 0; g < SLOT_GROUPS; g++) read = read | group_read[g];
  end

  // Candidates for a turn
  assign ready = ready_open & ~evicting;

  gdr_sched_find_first #(
      .N(SLOTS)
  ) u_turn_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (ready),
      .take      (turn_take),
      .pick_valid(turn_pick_valid),
      .pick_index(turn_pick)
  );

  gdr_sched_find_first #(
      .N(SLOTS)
  ) u_pin_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (desired ^ pinned),
      .take      (pin_pick_take),
      .pick_valid(pin_pick_valid),
      .pick_index(pin_pick)
  );

  gdr_sched_find_first #(
      .N(SLOTS)
  ) u_poke_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (((poke_want & {SLOTS{poke_room}}) | give_back) & ~block & ~evict_quiet),
      .take      (poke_take),
      .pick_valid(poke_pick_valid),
      .pick_index(poke_pick)
  );

  // Queue each slot the rate limiter releases. Its bucket fills while it waits for a turn, and
  // a bucket of one MTU overflows within a few ticks, so the slot goes ahead of the round
  // robin. An entry whose slot is not ready when it reaches the head is dropped, and the slot
  // then waits for the round robin.
  assign release_q_in_valid = rate_sched_release_valid && release_q_in_ready;

  gdr_fifo #(
      .T    (logic [SLOT_W-1:0]),
      .DEPTH(RELEASE_DEPTH)
  ) u_release_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (release_q_in_valid),
      .in_ready   (release_q_in_ready),
      .in_data    (rate_sched_release_slot),
      .out_valid  (release_q_valid),
      .out_ready  (release_q_pop),
      .out_data   (release_q_slot),
      .count      (release_q_count),
      .almost_full(release_q_almost_full)
  );

  assign release_open = release_q_valid && ready[release_q_slot];
  assign release_q_pop = release_q_valid && ((first_take && !evict_open) || !release_open);

  // Let the slot the cache waits for send its one packet ahead of the round robin too, since
  // a miss of its set waits until the slot is flushed
  assign evict_open = (evict_state == EVICT_WAIT) && ready[evict_slot];
  assign first_valid = evict_open || release_open;
  assign first_slot = evict_open ? evict_slot : release_q_slot;

  // While turns are refused at their first offer, as they are while the new-job queue has no
  // place, read the next turn only once the queue is empty. The turn read then waits behind
  // none, so a released limited QP reaches pipeline B within two places of the new-job queue.
  // A turn taken at its first offer lets the queue fill again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_refused <= 1'b0;
      turn_stalled <= 1'b0;
    end else begin
      turn_refused <= ready_turn_valid && !ready_turn_ready;
      if (ready_turn_valid && !ready_turn_ready) begin
        turn_stalled <= 1'b1;
      end else if (ready_turn_valid && !turn_refused) begin
        turn_stalled <= 1'b0;
      end
    end
  end

  // Start one turn read a cycle: a slot that goes first, the round robin, then a write-back
  // that finds the QP ready while nothing else is picked, then a refetch poke. A poke waiting
  // for room goes first on every other take, because a steady stream of turns would otherwise
  // hold it back until the ready set empties.
  assign wb_evicting = evict_hold && (evict_slot == ctx_sched_wb_slot);
  assign wb_head_go = read.wb_head_open && (!read.wb_atomic_wait || slot_event.wb_atomic_clear) &&
      (!read.wb_fence_wait || slot_event.wb_fence_clear);
  assign wb_wants = ctx_sched_wb_valid && slot_event.wb_wants && read.wb_idle && !wb_evicting &&
      read.wb_pinned && !slot_event.wb_rate_limited &&
      (ctx_sched_wb_req.retx_active || wb_head_go);
  assign turn_queued = (turn_count != '0) || rd_valid_s1;
  assign turn_room_read = !(turn_stalled && turn_queued) &&
      ((TURN_COUNT_W + 1)'(turn_count) + (TURN_COUNT_W + 1)'(rd_valid_s1) <
       (TURN_COUNT_W + 1)'(TURN_DEPTH - 1));
  assign turn_room_direct = (turn_count < TURN_COUNT_W'(TURN_DEPTH));
  // A poke that gives back the WQEs of a stopped QP needs no room, since the buffer may be full
  // of exactly those WQEs. The room masks the requests, so no flag of the picked slot is read
  // on the way to the takes.
  assign poke_room = (buf_table_avail != '0) && fetch_ready_space;
  assign poke_ready = poke_pick_valid && turn_room_read;
  assign first_take = first_valid && turn_room_read && !(poke_first && poke_ready);
  assign turn_take = !first_take && turn_pick_valid && turn_room_read &&
      !(poke_first && poke_ready);
  assign any_turn_take = first_take || turn_take;
  assign pick_slot = first_take ? first_slot : turn_pick;
  assign bypass = !any_turn_take && wb_wants && turn_room_read && !(poke_first && poke_ready);
  assign poke_take = !any_turn_take && !bypass && poke_ready;
  assign evict_read = (evict_state == EVICT_IDLE) && ctx_sched_evict_req_valid &&
      !any_turn_take && !bypass && !poke_take;
  assign rd_en = any_turn_take || bypass || poke_take || evict_read;

  always_comb begin
    if (any_turn_take) begin
      rd_slot = pick_slot;
      rd_kind = read.turn_retx ? RD_RETX : RD_SEND;
    end else if (bypass) begin
      rd_slot = ctx_sched_wb_slot;
      rd_kind = ctx_sched_wb_req.retx_active ? RD_RETX : RD_SEND;
    end else if (poke_take) begin
      rd_slot = poke_pick;
      rd_kind = RD_POKE;
    end else begin
      rd_slot = ctx_sched_evict_req_slot;
      rd_kind = RD_EVICT;
    end
  end

  // Queue-pair number and head WQE of each slot
  gdr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(QPN_W)
  ) u_qpn (
      .clk    (clk),
      .wr_en  (ctx_sched_wb_valid),
      .wr_addr(ctx_sched_wb_slot),
      .wr_data(ctx_sched_wb_qpn),
      .wr_strb(1'b1),
      .rd_en  (rd_en),
      .rd_addr(rd_slot),
      .rd_data(qpn_rd_s1)
  );

  gdr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(HEAD_W)
  ) u_head (
      .clk    (clk),
      .wr_en  (table_ready_valid),
      .wr_addr(table_ready_slot),
      .wr_data(table_ready_head),
      .wr_strb(1'b1),
      .rd_en  (rd_en),
      .rd_addr(rd_slot),
      .rd_data(head_rd_s1)
  );

  // Read the slot's rate grant alongside
  assign sched_rate_grant_rd_en   = rd_en;
  assign sched_rate_grant_rd_slot = rd_slot;

  // Forward writes made in the read cycle, since the RAMs return old data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
    end else begin
      rd_valid_s1 <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_slot_s1 <= rd_slot;
      rd_kind_s1 <= rd_kind;
      qpn_forward_s1 <= ctx_sched_wb_valid && (ctx_sched_wb_slot == rd_slot);
      qpn_forward_value_s1 <= ctx_sched_wb_qpn;
      head_forward_s1 <= table_ready_valid && (table_ready_slot == rd_slot);
      head_forward_value_s1 <= table_ready_head;
    end
  end

  assign turn_qpn_s1  = qpn_forward_s1 ? qpn_forward_value_s1 : qpn_rd_s1;
  assign turn_head_s1 = head_forward_s1 ? head_forward_value_s1 : head_rd_s1;

  // Build the turn
  always_comb begin
    send_aux_s1.rsvd = '0;
    send_aux_s1.rereq = 1'b0;
    send_aux_s1.slot = rd_slot_s1;
    send_aux_s1.entry = turn_head_s1.entry;
    send_aux_s1.index = turn_head_s1.index;
    send_aux_s1.opcode = turn_head_s1.opcode;
    send_aux_s1.len = turn_head_s1.len;
    poke_aux_s1 = '0;
    poke_aux_s1.poke = 1'b1;

    turn_in.qpn = turn_qpn_s1;
    unique case (rd_kind_s1)
      RD_RETX: begin
        turn_in.kind = PB_RETX;
        turn_in.aux  = AUX_W'(rd_slot_s1);
      end
      RD_POKE: begin
        turn_in.kind = PB_SQ_DB;
        turn_in.aux  = AUX_W'(poke_aux_s1);
      end
      default: begin
        turn_in.kind = PB_SEND;
        turn_in.aux  = AUX_W'(send_aux_s1);
      end
    endcase
  end

  // An inline WQE that is the QP's head goes straight in when the read port leaves room
  assign direct_evicting = evict_hold && (evict_slot == exec_direct_slot);
  assign direct_take = exec_direct_valid && !rd_valid_s1 && turn_room_direct && read.direct_idle &&
      !direct_evicting;
  assign repoke_push = (evict_state == EVICT_POKE) && !rd_valid_s1 && !direct_take &&
      turn_room_direct;
  assign turn_push = (rd_valid_s1 && (rd_kind_s1 != RD_EVICT)) || direct_take || repoke_push;

  always_comb begin
    repoke_turn.kind = PB_SQ_DB;
    repoke_turn.qpn  = evict_qpn;
    repoke_turn.aux  = AUX_W'(poke_aux_s1);
  end

  // Only turns read from the slot carry a grant
  always_comb begin
    turn_q_in.turn  = rd_valid_s1 ? turn_in : direct_take ? exec_direct_turn : repoke_turn;
    turn_q_in.grant = rd_valid_s1 ? rate_sched_grant : '0;
  end

  gdr_fifo #(
      .T    (granted_turn_t),
      .DEPTH(TURN_DEPTH)
  ) u_turn_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (turn_push),
      .in_ready   (turn_q_in_ready),
      .in_data    (turn_q_in),
      .out_valid  (ready_turn_valid),
      .out_ready  (ready_turn_ready),
      .out_data   (turn_q_out),
      .count      (turn_count),
      .almost_full(turn_q_almost_full)
  );

  assign ready_turn = turn_q_out.turn;
  assign ready_turn_grant = turn_q_out.grant;

  // Pins follow the wanted set, one change a cycle. A doorbell pins its slot at once, while
  // the operation's own pin in the cache still holds, because the table keeps state for the
  // slot from then on. The picker waits in that cycle, so it never releases the slot of a
  // doorbell whose held flag has not yet been set.
  assign doorbell_pin = exec_db_valid && !read.doorbell_pinned;
  assign pin_pick_take = !exec_db_valid;
  assign sched_ctx_pin_valid = doorbell_pin || (pin_pick_valid && pin_pick_take);
  assign sched_ctx_pin_slot = doorbell_pin ? exec_db_slot : pin_pick;
  assign sched_ctx_pin_set = doorbell_pin || read.pin_desired;

  // Eviction: drop the slot after its current packet, flush its WQEs, then release it
  assign ctx_sched_evict_req_ready = evict_read;
  assign evict_busy = (evict_state != EVICT_IDLE);
  assign evict_hold = evict_busy && (evict_state != EVICT_WAIT);
  assign ready_flush_valid = (evict_state == EVICT_FLUSH) && !read.evict_inflight;
  assign flush_take = ready_flush_valid && ready_flush_ready;

  // Name the QP the flush is for, so it never clears the state of a later owner
  always_comb begin
    ready_flush = slot_flush(evict_slot, evict_qpn);
    ready_flush.qpn_known = evict_known;
  end

  // A slot refilled a moment ago is still fetching its WQEs and has sent nothing. Evicting it
  // at once lets five busy QPs of one set take turns at the four ways without any of them
  // sending, so a slot without a packet in flight keeps its turns until it starts one, its REQ
  // no longer wants a turn, or EVICT_WAIT_LIMIT cycles pass.
  // A stopped slot is dropped at once. Its REQ can still want a turn (a QP moved to RESET keeps
  // its REQ), and it will never send, so waiting for it only delays a DESTROY.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_wanted <= 1'b0;
    end else begin
      evict_wanted <= wants[evict_slot] && !stopped[evict_slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_state <= EVICT_IDLE;
      evict_slot  <= '0;
      evict_qpn   <= '0;
      evict_known <= 1'b0;
      evict_delay <= '0;
      evict_wait  <= '0;
    end else begin
      unique case (evict_state)
        EVICT_IDLE: begin
          if (evict_read) begin
            evict_state <= EVICT_READ;
            evict_slot  <= ctx_sched_evict_req_slot;
          end
        end
        EVICT_READ: begin
          evict_state <= read.evict_inflight || read.evict_stopped ? EVICT_FLUSH : EVICT_WAIT;
          evict_qpn   <= turn_qpn_s1;
          evict_known <= read.evict_qpn_known;
          evict_wait  <= EVICT_WAIT_W'(EVICT_WAIT_LIMIT);
        end
        EVICT_WAIT: begin
          evict_wait <= evict_wait - 1'b1;
          if (read.evict_inflight || !evict_wanted || (evict_wait == '0)) begin
            evict_state <= EVICT_FLUSH;
          end
        end
        // Poke no stopped QP after its flush. The eviction may be a DESTROY's, and a poke
        // behind it would read the retired line back into the cache.
        EVICT_FLUSH: begin
          if (flush_take) begin
            evict_state <= evict_known && !read.evict_stopped ? EVICT_DELAY : EVICT_IDLE;
            evict_delay <= REPOKE_W'(REPOKE_DELAY);
          end
        end
        EVICT_DELAY: begin
          evict_delay <= evict_delay - 1'b1;
          if (evict_delay == REPOKE_W'(1)) evict_state <= EVICT_POKE;
        end
        default: begin
          if (repoke_push) evict_state <= EVICT_IDLE;
        end
      endcase
    end
  end

  // Events that update the flags
  always_comb begin
    slot_event.wb_valid = ctx_sched_wb_valid;
    slot_event.wb_wants = gdr_req_wants_turn(ctx_sched_wb_req);
    slot_event.wb_retx = ctx_sched_wb_req.retx_active && !ctx_sched_wb_req.error;
    slot_event.wb_poke = (ctx_sched_wb_req.sq_send != ctx_sched_wb_req.sq_producer) &&
        !ctx_sched_wb_req.error && !read.wb_holds && !read.wb_head_valid;
    slot_event.wb_rate_limited = gdr_rate_limited(ctx_sched_wb_req);
    slot_event.wb_fence_clear = (ctx_sched_wb_req.oldest_psn == ctx_sched_wb_req.next_psn);
    slot_event.wb_atomic_clear = !atomic_window_closed(ctx_sched_wb_req);
    slot_event.wb_error = ctx_sched_wb_req.error;
    slot_event.stop = exec_stop;
    slot_event.head_holds = table_ready_holds;
    slot_event.head_valid = table_ready_head_valid;
    slot_event.flush_take = flush_take;
    slot_event.repoke_push = repoke_push;
    slot_event.evict_known = evict_known;
    slot_event.poke_take = poke_take;
    slot_event.turn_take = any_turn_take;
    slot_event.bypass = bypass;
    slot_event.direct_take = direct_take;
    slot_event.fence_valid = exec_fence_valid;
    slot_event.timer_wait_valid = exec_timer_wait_valid;
    slot_event.atomic_wait_valid = exec_atomic_wait_valid;
    slot_event.rd_wait_valid = exec_rd_wait_valid;
    slot_event.timer_alloc = timer_sched_alloc_valid;
    slot_event.rd_alloc = rdreq_sched_alloc_valid;
    slot_event.pin_valid = pin_pick_valid && pin_pick_take;
    slot_event.doorbell_pin = doorbell_pin;
  end

  // Slot flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wants <= '0;
      retx <= '0;
      head_valid <= '0;
      holds <= '0;
      inflight <= '0;
      block <= '0;
      pinned <= '0;
      poke_want <= '0;
      qpn_known <= '0;
      fence_wait <= '0;
      timer_wait <= '0;
      atomic_wait <= '0;
      rd_wait <= '0;
      rate_wait <= '0;
      stopped <= '0;
      give_back <= '0;
    end else begin
      for (int g = 0; g < SLOT_GROUPS; g++) begin
        wants[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].wants;
        retx[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].retx;
        head_valid[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].head_valid;
        holds[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].holds;
        inflight[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].inflight;
        block[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].block;
        pinned[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].pinned;
        poke_want[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].poke_want;
        qpn_known[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].qpn_known;
        fence_wait[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].fence_wait;
        timer_wait[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].timer_wait;
        atomic_wait[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].atomic_wait;
        rd_wait[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].rd_wait;
        rate_wait[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].rate_wait;
        stopped[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].stopped;
        give_back[g*SLOT_GROUP+:SLOT_GROUP] <= group_flags_next[g].give_back;
      end
    end
  end

  // Alternate the first choice between turns and pokes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poke_first <= 1'b0;
    end else if (poke_take) begin
      poke_first <= 1'b0;
    end else if (any_turn_take || bypass) begin
      poke_first <= 1'b1;
    end
  end



  assign unused_fifo_status = ^{
    turn_q_in_ready, turn_q_almost_full, release_q_count, release_q_almost_full
  };

endmodule
