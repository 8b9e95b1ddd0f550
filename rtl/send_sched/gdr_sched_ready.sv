// Ready set, turns and pins of the scheduler

module gdr_sched_ready
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_rate_pkg::*;
#(
    parameter int TURN_DEPTH   = 4,
    parameter int REPOKE_DELAY = 32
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
  localparam int HEAD_W = $bits(head_t);
  localparam int REPOKE_W = $clog2(REPOKE_DELAY + 1);

  typedef struct packed {
    turn_t           turn;
    gdr_rate_grant_t grant;
  } granted_turn_t;

  // Eviction steps: read the QPN, wait for the current packet, flush, then after a delay
  // poke the QP so that it is fetched again wherever the cache puts it
  typedef enum logic [2:0] {
    EVICT_IDLE  = 3'd0,
    EVICT_READ  = 3'd1,
    EVICT_FLUSH = 3'd2,
    EVICT_DELAY = 3'd3,
    EVICT_POKE  = 3'd4
  } evict_state_e;

  typedef enum logic [1:0] {
    RD_SEND  = 2'd0,
    RD_RETX  = 2'd1,
    RD_POKE  = 2'd2,
    RD_EVICT = 2'd3
  } read_kind_e;

  // Per-slot flags
  logic          [       SLOTS-1:0] wants;
  logic          [       SLOTS-1:0] retx;
  logic          [       SLOTS-1:0] head_valid;
  logic          [       SLOTS-1:0] holds;
  logic          [       SLOTS-1:0] inflight;
  logic          [       SLOTS-1:0] block;
  logic          [       SLOTS-1:0] pinned;
  logic          [       SLOTS-1:0] poke_want;
  logic          [       SLOTS-1:0] qpn_known;
  logic          [       SLOTS-1:0] fence_wait;
  logic          [       SLOTS-1:0] timer_wait;
  logic          [       SLOTS-1:0] atomic_wait;
  logic          [       SLOTS-1:0] rd_wait;
  logic          [       SLOTS-1:0] rate_wait;
  logic          [       SLOTS-1:0] evicting;
  logic          [       SLOTS-1:0] ready;
  logic          [       SLOTS-1:0] desired;

  // Pickers
  logic                             turn_pick_valid;
  logic          [      SLOT_W-1:0] turn_pick;
  logic                             turn_take;
  logic                             pin_pick_valid;
  logic          [      SLOT_W-1:0] pin_pick;
  logic                             poke_pick_valid;
  logic          [      SLOT_W-1:0] poke_pick;
  logic                             poke_take;
  logic                             poke_ready;
  logic                             poke_first;

  // Issue
  logic                             wb_wants;
  logic                             bypass;
  logic                             direct_take;
  logic                             rd_en;
  logic          [      SLOT_W-1:0] rd_slot;
  read_kind_e                       rd_kind;
  logic                             rd_valid_s1;
  logic          [      SLOT_W-1:0] rd_slot_s1;
  read_kind_e                       rd_kind_s1;
  logic                             qpn_forward_s1;
  logic          [       QPN_W-1:0] qpn_forward_value_s1;
  logic                             head_forward_s1;
  head_t                            head_forward_value_s1;
  logic          [       QPN_W-1:0] qpn_rd_s1;
  head_t                            head_rd_s1;
  logic          [       QPN_W-1:0] turn_qpn_s1;
  head_t                            turn_head_s1;
  send_aux_t                        send_aux_s1;
  sq_db_aux_t                       poke_aux_s1;
  logic                             turn_push;
  turn_t                            turn_in;
  granted_turn_t                    turn_q_in;
  granted_turn_t                    turn_q_out;
  logic          [TURN_COUNT_W-1:0] turn_count;
  logic                             turn_room_read;
  logic                             turn_room_direct;

  // Eviction
  evict_state_e                     evict_state;
  logic                             evict_busy;
  logic          [      SLOT_W-1:0] evict_slot;
  logic          [       QPN_W-1:0] evict_qpn;
  logic                             evict_known;
  logic          [    REPOKE_W-1:0] evict_delay;
  logic                             evict_read;
  logic                             flush_take;
  logic                             repoke_push;
  turn_t                            repoke_turn;

  // Candidates for a turn
  always_comb begin
    evicting = '0;
    if (evict_busy) evicting[evict_slot] = 1'b1;
  end

  assign ready   = wants & ~inflight & ~block & ~evicting & ~rate_wait &
      (retx | (head_valid & ~fence_wait & ~timer_wait & ~atomic_wait & ~rd_wait));
  assign desired = (wants | holds) & ~block;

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
      .take      (1'b1),
      .pick_valid(pin_pick_valid),
      .pick_index(pin_pick)
  );

  gdr_sched_find_first #(
      .N(SLOTS)
  ) u_poke_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (poke_want & ~block),
      .take      (poke_take),
      .pick_valid(poke_pick_valid),
      .pick_index(poke_pick)
  );

  // Start one turn read a cycle: the round robin, then a write-back that finds the QP ready
  // while nothing else is picked, then a refetch poke. A poke waiting for room goes first on
  // every other take, because a steady stream of turns would otherwise hold it back until the
  // ready set empties.
  assign wb_wants = ctx_sched_wb_valid && gdr_req_wants_turn(
      ctx_sched_wb_req
  ) && !inflight[ctx_sched_wb_slot] && !block[ctx_sched_wb_slot] && !evicting[ctx_sched_wb_slot] &&
      !gdr_rate_limited(
      ctx_sched_wb_req
  ) && (ctx_sched_wb_req.retx_active ||
        (head_valid[ctx_sched_wb_slot] && !timer_wait[ctx_sched_wb_slot] &&
         !rd_wait[ctx_sched_wb_slot] && (!atomic_wait[ctx_sched_wb_slot] || !atomic_window_closed(
      ctx_sched_wb_req
  )) && (!fence_wait[ctx_sched_wb_slot] ||
         (ctx_sched_wb_req.oldest_psn == ctx_sched_wb_req.next_psn))));
  assign turn_room_read = (TURN_COUNT_W + 1)'(turn_count) + (TURN_COUNT_W + 1)'(rd_valid_s1) <
      (TURN_COUNT_W + 1)'(TURN_DEPTH - 1);
  assign turn_room_direct = (turn_count < TURN_COUNT_W'(TURN_DEPTH));
  assign poke_ready = poke_pick_valid && turn_room_read && (buf_table_avail != '0) &&
      fetch_ready_space;
  assign turn_take = turn_pick_valid && turn_room_read && !(poke_first && poke_ready);
  assign bypass = !turn_take && wb_wants && turn_room_read && !(poke_first && poke_ready);
  assign poke_take = !turn_take && !bypass && poke_ready;
  assign evict_read = (evict_state == EVICT_IDLE) && ctx_sched_evict_req_valid && !turn_take &&
      !bypass && !poke_take;
  assign rd_en = turn_take || bypass || poke_take || evict_read;

  always_comb begin
    if (turn_take) begin
      rd_slot = turn_pick;
      rd_kind = retx[turn_pick] ? RD_RETX : RD_SEND;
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
  assign direct_take = exec_direct_valid && !rd_valid_s1 && turn_room_direct &&
      !inflight[exec_direct_slot] && !block[exec_direct_slot] && !evicting[exec_direct_slot];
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

  // Pins follow the wanted set, one change a cycle
  assign sched_ctx_pin_valid = pin_pick_valid;
  assign sched_ctx_pin_slot = pin_pick;
  assign sched_ctx_pin_set = desired[pin_pick];

  // Eviction: drop the slot after its current packet, flush its WQEs, then release it
  assign ctx_sched_evict_req_ready = evict_read;
  assign evict_busy = (evict_state != EVICT_IDLE);
  assign ready_flush_valid = (evict_state == EVICT_FLUSH) && !inflight[evict_slot];
  assign flush_take = ready_flush_valid && ready_flush_ready;

  always_comb begin
    ready_flush = '0;
    ready_flush.kind = EV_FLUSH;
    ready_flush.slot = evict_slot;
    ready_flush.origin = evict_slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_state <= EVICT_IDLE;
      evict_slot  <= '0;
      evict_qpn   <= '0;
      evict_known <= 1'b0;
      evict_delay <= '0;
    end else begin
      unique case (evict_state)
        EVICT_IDLE: begin
          if (evict_read) begin
            evict_state <= EVICT_READ;
            evict_slot  <= ctx_sched_evict_req_slot;
          end
        end
        EVICT_READ: begin
          evict_state <= EVICT_FLUSH;
          evict_qpn   <= turn_qpn_s1;
          evict_known <= qpn_known[evict_slot];
        end
        EVICT_FLUSH: begin
          if (flush_take) begin
            evict_state <= evict_known ? EVICT_DELAY : EVICT_IDLE;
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
    end else begin
      if (ctx_sched_wb_valid) begin
        wants[ctx_sched_wb_slot] <= gdr_req_wants_turn(ctx_sched_wb_req);
        retx[ctx_sched_wb_slot] <= ctx_sched_wb_req.retx_active && !ctx_sched_wb_req.error;
        block[ctx_sched_wb_slot] <= 1'b0;
        qpn_known[ctx_sched_wb_slot] <= 1'b1;
        if ((ctx_sched_wb_req.sq_send != ctx_sched_wb_req.sq_producer) &&
            !ctx_sched_wb_req.error && !holds[ctx_sched_wb_slot] &&
            !head_valid[ctx_sched_wb_slot]) begin
          poke_want[ctx_sched_wb_slot] <= 1'b1;
        end
      end
      if (exec_db_valid) block[exec_db_slot] <= 1'b0;
      if (flush_take) block[evict_slot] <= 1'b1;
      if (repoke_push) block[evict_slot] <= 1'b0;
      if (flush_take && !evict_known) block[evict_slot] <= 1'b0;

      if (table_ready_valid) begin
        holds[table_ready_slot] <= table_ready_holds;
        head_valid[table_ready_slot] <= table_ready_head_valid;
      end
      if (table_ready_poke_valid) poke_want[table_ready_poke_slot] <= 1'b1;
      if (poke_take) poke_want[poke_pick] <= 1'b0;

      if (table_ready_done_valid) inflight[table_ready_done_slot] <= 1'b0;
      if (exec_retx_done_valid) inflight[exec_retx_done_slot] <= 1'b0;

      // A fenced head waits until nothing is outstanding
      if (exec_fence_valid) fence_wait[exec_fence_slot] <= 1'b1;
      if (ctx_sched_wb_valid && (ctx_sched_wb_req.oldest_psn == ctx_sched_wb_req.next_psn)) begin
        fence_wait[ctx_sched_wb_slot] <= 1'b0;
      end

      // A QP refused for want of a timer entry waits until the wheel offers one again
      if (exec_timer_wait_valid) timer_wait[exec_fence_slot] <= 1'b1;

      // An atomic head waits until the fourth atomic back has its response, which a later
      // write of the REQ shows
      if (exec_atomic_wait_valid) atomic_wait[exec_fence_slot] <= 1'b1;
      if (ctx_sched_wb_valid && !atomic_window_closed(ctx_sched_wb_req)) begin
        atomic_wait[ctx_sched_wb_slot] <= 1'b0;
      end

      // A READ or atomic head refused for want of a request entry waits until one is offered
      if (exec_rd_wait_valid) rd_wait[exec_fence_slot] <= 1'b1;
      if (rdreq_sched_alloc_valid) rd_wait <= '0;

      // A limited QP waits after each write until the limiter has brought its bucket up to
      // date, so no turn reads a grant older than the context
      if (rate_sched_release_valid) rate_wait[rate_sched_release_slot] <= 1'b0;
      if (ctx_sched_wb_valid) rate_wait[ctx_sched_wb_slot] <= gdr_rate_limited(ctx_sched_wb_req);

      if (timer_sched_alloc_valid) timer_wait <= '0;
      if (turn_take) inflight[rd_slot] <= 1'b1;
      if (bypass) inflight[rd_slot] <= 1'b1;
      if (direct_take) inflight[exec_direct_slot] <= 1'b1;

      if (pin_pick_valid) pinned[pin_pick] <= desired[pin_pick];
    end
  end

  // Alternate the first choice between turns and pokes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poke_first <= 1'b0;
    end else if (poke_take) begin
      poke_first <= 1'b0;
    end else if (turn_take || bypass) begin
      poke_first <= 1'b1;
    end
  end



  assign unused_fifo_status = ^{turn_q_in_ready, turn_q_almost_full};

endmodule
