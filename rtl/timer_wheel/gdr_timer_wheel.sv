// Timer wheel

module gdr_timer_wheel
  import gdr_pkg::*;
#(
    parameter int EXPIRY_DEPTH = 8,
    parameter int ALLOC_DEPTH = 4,
    localparam int POOL_W = TMR_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [TICK_W-1:0] regs_tick_count,

    // Entry offered to the send execute stage, taken with its first deadline
    output logic              timer_sched_alloc_valid,
    output logic [ TMR_W-1:0] timer_sched_alloc_handle,
    input  logic              sched_timer_alloc_valid,
    input  logic [ QPN_W-1:0] sched_timer_alloc_qpn,
    input  logic [TICK_W-1:0] sched_timer_alloc_deadline,

    // Re-insert and free, from the execute step of an expiry only
    input  logic              retx_timer_insert_valid,
    output logic              retx_timer_insert_ready,
    input  logic [ TMR_W-1:0] retx_timer_insert_handle,
    input  logic [ QPN_W-1:0] retx_timer_insert_qpn,
    input  logic [TICK_W-1:0] retx_timer_insert_deadline,
    input  logic              retx_timer_free_valid,
    output logic              retx_timer_free_ready,
    input  logic [ TMR_W-1:0] retx_timer_free_handle,

    // Expiries, pipeline B client 1
    output logic       timer_ctx_op_valid,
    input  logic       timer_ctx_op_ready,
    output gdr_pb_op_t timer_ctx_op,

    output logic [POOL_W-1:0] timer_pool_count,
    output logic              timer_init_done
);

  localparam int unsigned ENTRIES = 2 ** TMR_W;
  localparam int unsigned WHEEL_W = 8;
  localparam int unsigned WHEEL_SLOTS = 2 ** WHEEL_W;
  localparam int unsigned SPAN = WHEEL_SLOTS;
  localparam int EXPIRY_COUNT_W = $clog2(EXPIRY_DEPTH + 1);
  localparam int ALLOC_COUNT_W = $clog2(ALLOC_DEPTH + 1);
  localparam int SOURCES = 3;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int SRC_ALLOC = 0;
  localparam int SRC_INSERT = 1;
  localparam int SRC_FREE = 2;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic             next_valid;
    logic [TMR_W-1:0] next;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  typedef struct packed {
    logic [TMR_W-1:0]  handle;
    logic [QPN_W-1:0]  qpn;
    logic [TICK_W-1:0] deadline;
  } insert_t;

  typedef struct packed {
    logic [TMR_W-1:0] handle;
    logic [QPN_W-1:0] qpn;
  } expiry_t;

  // One list operation a cycle
  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_INSERT = 3'd1,
    OP_FREE   = 3'd2,
    OP_POP    = 3'd3,
    OP_START  = 3'd4,
    OP_STEP   = 3'd5
  } list_op_e;

  logic init_done_q;

  assign timer_init_done = init_done_q;

  // Leave reset one cycle later; every pool starts from reset values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= 1'b1;
  end

  // ---------------------------------------------------------------------
  // Entry supply: a counter first, the free list after
  // ---------------------------------------------------------------------

  logic                         offer_valid_q;
  logic     [        TMR_W-1:0] offer_handle_q;
  logic     [       POOL_W-1:0] fresh_q;
  logic                         fresh_left;
  logic                         alloc_take;
  logic                         offer_open;
  logic                         offer_from_fresh;

  logic                         alloc_out_valid;
  logic                         alloc_out_ready;
  insert_t                      alloc_in;
  insert_t                      alloc_out;
  logic     [ALLOC_COUNT_W-1:0] alloc_count;
  logic                         unused_alloc_in_ready;
  logic                         unused_alloc_almost_full;

  logic                         free_valid_q;
  logic     [        TMR_W-1:0] free_head_q;

  list_op_e                     op_s0;
  list_op_e                     op_s1;

  // The queue behind the offer always has room for a take
  assign timer_sched_alloc_valid = offer_valid_q && (alloc_count < ALLOC_COUNT_W'(ALLOC_DEPTH));
  assign timer_sched_alloc_handle = offer_handle_q;
  assign alloc_take = sched_timer_alloc_valid;

  assign fresh_left = (fresh_q != POOL_W'(ENTRIES));
  assign offer_open = !offer_valid_q || alloc_take;
  assign offer_from_fresh = offer_open && fresh_left && init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_handle_q <= '0;
      fresh_q <= '0;
    end else begin
      if (offer_from_fresh) begin
        offer_valid_q <= 1'b1;
        offer_handle_q <= fresh_q[TMR_W-1:0];
        fresh_q <= fresh_q + 1'b1;
      end else if (op_s0 == OP_POP) begin
        offer_valid_q  <= 1'b1;
        offer_handle_q <= free_head_q;
      end else if (alloc_take) begin
        offer_valid_q <= 1'b0;
      end
    end
  end

  assign alloc_in.handle = offer_handle_q;
  assign alloc_in.qpn = sched_timer_alloc_qpn;
  assign alloc_in.deadline = sched_timer_alloc_deadline;

  gdr_fifo #(
      .T    (insert_t),
      .DEPTH(ALLOC_DEPTH)
  ) u_alloc_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (alloc_take),
      .in_ready   (unused_alloc_in_ready),
      .in_data    (alloc_in),
      .out_valid  (alloc_out_valid),
      .out_ready  (alloc_out_ready),
      .out_data   (alloc_out),
      .count      (alloc_count),
      .almost_full(unused_alloc_almost_full)
  );

  // ---------------------------------------------------------------------
  // Command register: the next insert or free, with its deadline kept
  // relative to the wheel's current tick
  // ---------------------------------------------------------------------

  logic    [  TICK_W-1:0] wheel_tick_q;
  logic    [  TICK_W-1:0] wheel_next_q;
  logic                   wheel_advance;

  logic                   cmd_valid_q;
  logic                   cmd_free_q;
  logic    [   TMR_W-1:0] cmd_handle_q;
  logic    [   QPN_W-1:0] cmd_qpn_q;
  logic    [  TICK_W-1:0] cmd_diff_q;
  logic    [ WHEEL_W-1:0] cmd_slot_q;
  logic                   cmd_load;
  logic                   cmd_take;

  logic    [ SOURCES-1:0] source_req;
  logic    [ SOURCES-1:0] source_grant;
  logic                   source_any;
  logic    [SOURCE_W-1:0] unused_source_index;
  insert_t                source_insert;
  logic                   source_free;

  // Hold the re-inserts and frees in skid buffers, so their readies are
  // registers and the command choice below never reaches a port
  insert_t                insert_in;
  insert_t                insert_held;
  logic                   insert_held_valid;
  logic                   insert_held_ready;
  logic    [   TMR_W-1:0] free_held;
  logic                   free_held_valid;
  logic                   free_held_ready;

  assign insert_in.handle   = retx_timer_insert_handle;
  assign insert_in.qpn      = retx_timer_insert_qpn;
  assign insert_in.deadline = retx_timer_insert_deadline;

  gdr_skid #(
      .T(insert_t)
  ) u_insert_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retx_timer_insert_valid),
      .in_ready (retx_timer_insert_ready),
      .in_data  (insert_in),
      .out_valid(insert_held_valid),
      .out_ready(insert_held_ready),
      .out_data (insert_held)
  );

  gdr_skid #(
      .WIDTH(TMR_W)
  ) u_free_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retx_timer_free_valid),
      .in_ready (retx_timer_free_ready),
      .in_data  (retx_timer_free_handle),
      .out_valid(free_held_valid),
      .out_ready(free_held_ready),
      .out_data (free_held)
  );

  assign source_req[SRC_ALLOC]  = alloc_out_valid;
  assign source_req[SRC_INSERT] = insert_held_valid;
  assign source_req[SRC_FREE]   = free_held_valid;

  // The command register refills behind a command that is sure to run this
  // cycle, judged from registers and the tick count only, so a refill never
  // waits for the RAM read data that the walk decision needs
  logic cmd_sure;

  assign cmd_load = init_done_q && (!cmd_valid_q || cmd_sure) && source_any;

  gdr_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (source_req),
      .grant_en   (cmd_load),
      .grant_valid(source_any),
      .grant      (source_grant),
      .grant_index(unused_source_index)
  );

  assign alloc_out_ready   = cmd_load && source_grant[SRC_ALLOC];
  assign insert_held_ready = cmd_load && source_grant[SRC_INSERT];
  assign free_held_ready   = cmd_load && source_grant[SRC_FREE];

  always_comb begin
    source_free = source_grant[SRC_FREE];
    source_insert.handle = free_held;
    source_insert.qpn = '0;
    source_insert.deadline = '0;
    if (source_grant[SRC_ALLOC]) source_insert = alloc_out;
    if (source_grant[SRC_INSERT]) source_insert = insert_held;
  end

  // The wheel tick moves only with OP_START, never in the same cycle as a
  // command executes, so the command's distance needs one decrement at most.
  // Both distances are computed ahead because the operation choice is late.
  logic [TICK_W-1:0] diff_now;
  logic [TICK_W-1:0] diff_next;

  assign wheel_advance = (op_s0 == OP_START);
  assign diff_now = source_insert.deadline - wheel_tick_q;
  assign diff_next = source_insert.deadline - wheel_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_load) begin
      cmd_valid_q <= 1'b1;
    end else if (cmd_take) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_load) begin
      cmd_free_q <= source_free;
      cmd_handle_q <= source_insert.handle;
      cmd_qpn_q <= source_insert.qpn;
      cmd_diff_q <= wheel_advance ? diff_next : diff_now;
      cmd_slot_q <= source_insert.deadline[WHEEL_W-1:0];
    end else if (wheel_advance) begin
      cmd_diff_q <= cmd_diff_q - 1'b1;
    end
  end

  // Slot of an insert: exact within the span, the next tick for a deadline
  // already reached, and one turn ahead for a deadline past the span, whose
  // expiry the execute step re-inserts
  logic               cmd_past;
  logic               cmd_far;
  logic [WHEEL_W-1:0] cmd_slot;

  assign cmd_past = (cmd_diff_q == '0) || cmd_diff_q[TICK_W-1];
  assign cmd_far  = !cmd_past && (cmd_diff_q > TICK_W'(SPAN));

  always_comb begin
    cmd_slot = cmd_slot_q;
    if (cmd_past) cmd_slot = wheel_next_q[WHEEL_W-1:0];
    if (cmd_far) cmd_slot = wheel_tick_q[WHEEL_W-1:0];
  end

  // ---------------------------------------------------------------------
  // List RAMs: slot heads and entries
  // ---------------------------------------------------------------------

  logic   [WHEEL_SLOTS-1:0] slot_valid_q;

  logic                     head_rd_en;
  logic   [    WHEEL_W-1:0] head_rd_addr;
  logic   [      TMR_W-1:0] head_rd_data;
  logic                     head_wr_en;
  logic   [    WHEEL_W-1:0] head_wr_addr;
  logic   [      TMR_W-1:0] head_wr_data;

  logic                     entry_rd_en;
  logic   [      TMR_W-1:0] entry_rd_addr;
  logic   [    ENTRY_W-1:0] entry_rd_raw;
  entry_t                   entry_rd;
  logic                     entry_wr_en;
  logic   [      TMR_W-1:0] entry_wr_addr;
  entry_t                   entry_wr_data;

  gdr_ram_1r1w #(
      .DEPTH(WHEEL_SLOTS),
      .WIDTH(TMR_W)
  ) u_head_ram (
      .clk    (clk),
      .wr_en  (head_wr_en),
      .wr_addr(head_wr_addr),
      .wr_data(head_wr_data),
      .wr_strb(1'b1),
      .rd_en  (head_rd_en),
      .rd_addr(head_rd_addr),
      .rd_data(head_rd_data)
  );

  gdr_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_entry_ram (
      .clk    (clk),
      .wr_en  (entry_wr_en),
      .wr_addr(entry_wr_addr),
      .wr_data(entry_wr_data),
      .wr_strb(1'b1),
      .rd_en  (entry_rd_en),
      .rd_addr(entry_rd_addr),
      .rd_data(entry_rd_raw)
  );

  // ---------------------------------------------------------------------
  // Operation choice
  // ---------------------------------------------------------------------

  logic                      walk_cur_valid_q;
  logic [         TMR_W-1:0] walk_cur_q;
  logic                      walk_cur_valid;
  logic [         TMR_W-1:0] walk_cur;
  logic                      walk_busy;
  logic                      walk_room;
  logic                      want_step;
  logic                      want_start;
  logic                      want_walk;
  logic                      want_pop;
  logic                      walk_turn_q;
  logic [EXPIRY_COUNT_W-1:0] expiry_count;
  logic [         TMR_W-1:0] head_now;

  // Next entry of the walk, straight from the RAM when the step before
  // has just read it
  always_comb begin
    walk_cur_valid = walk_cur_valid_q;
    walk_cur = walk_cur_q;
    if (op_s1 == OP_START) begin
      walk_cur_valid = 1'b1;
      walk_cur = head_now;
    end
    if (op_s1 == OP_STEP) begin
      walk_cur_valid = entry_rd.next_valid;
      walk_cur = entry_rd.next;
    end
  end

  assign walk_busy = walk_cur_valid || (op_s1 == OP_START) || (op_s1 == OP_STEP);
  assign walk_room = (32'(expiry_count) + 32'(op_s1 == OP_STEP)) < EXPIRY_DEPTH;
  assign want_step = walk_cur_valid && walk_room;
  assign want_start = !walk_busy && (wheel_tick_q != regs_tick_count);
  assign want_walk = init_done_q && (want_step || want_start);
  assign want_pop = init_done_q && !offer_valid_q && !fresh_left && free_valid_q &&
      (op_s1 != OP_POP);

  // The entry supply goes first, then commands and the walk alternate
  // when both wait
  always_comb begin
    op_s0 = OP_NONE;
    if (want_pop) begin
      op_s0 = OP_POP;
    end else if (cmd_valid_q && (!want_walk || !walk_turn_q)) begin
      op_s0 = cmd_free_q ? OP_FREE : OP_INSERT;
    end else if (want_step) begin
      op_s0 = OP_STEP;
    end else if (want_start) begin
      op_s0 = OP_START;
    end
  end

  assign cmd_take = (op_s0 == OP_INSERT) || (op_s0 == OP_FREE);

  logic walk_maybe;

  assign walk_maybe = walk_cur_valid_q || (op_s1 == OP_START) || (op_s1 == OP_STEP) ||
      (wheel_tick_q != regs_tick_count);
  assign cmd_sure = cmd_valid_q && !want_pop && (!walk_turn_q || !walk_maybe);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_turn_q <= 1'b0;
    else if (cmd_valid_q && want_walk && !want_pop) walk_turn_q <= !walk_turn_q;
  end

  // ---------------------------------------------------------------------
  // Stage 0: read, link and register
  // ---------------------------------------------------------------------

  logic   [WHEEL_W-1:0] start_slot;
  logic                 start_found;
  logic                 free_link_valid;
  logic   [  TMR_W-1:0] free_link;

  logic   [  TMR_W-1:0] handle_s1;
  logic   [  QPN_W-1:0] qpn_s1;
  logic   [WHEEL_W-1:0] slot_s1;
  logic                 link_valid_s1;
  logic   [  TMR_W-1:0] link_s1;
  logic                 head_fwd_q;
  logic   [  TMR_W-1:0] head_fwd_data_q;
  logic                 entry_fwd_q;
  entry_t               entry_fwd_data_q;

  assign start_slot  = wheel_next_q[WHEEL_W-1:0];
  assign start_found = slot_valid_q[start_slot];

  // A free in the cycle a pop lands links to the head the pop uncovered
  always_comb begin
    free_link_valid = free_valid_q;
    free_link = free_head_q;
    if (op_s1 == OP_POP) begin
      free_link_valid = entry_rd.next_valid;
      free_link = entry_rd.next;
    end
  end

  always_comb begin
    head_rd_en = 1'b0;
    head_rd_addr = cmd_slot;
    entry_rd_en = 1'b0;
    entry_rd_addr = walk_cur;
    unique case (op_s0)
      OP_INSERT: head_rd_en = 1'b1;
      OP_START: begin
        head_rd_en   = start_found;
        head_rd_addr = start_slot;
      end
      OP_POP: begin
        entry_rd_en   = 1'b1;
        entry_rd_addr = free_head_q;
      end
      OP_STEP:   entry_rd_en = 1'b1;
      default:   ;
    endcase
  end

  // Operation tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1 <= OP_NONE;
    end else if (op_s0 == OP_START && !start_found) begin
      op_s1 <= OP_NONE;
    end else begin
      op_s1 <= op_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_s0 != OP_NONE) begin
      handle_s1 <= (op_s0 == OP_STEP) ? walk_cur : cmd_handle_q;
      qpn_s1 <= cmd_qpn_q;
      slot_s1 <= (op_s0 == OP_START) ? start_slot : cmd_slot;
      link_valid_s1 <= (op_s0 == OP_FREE) ? free_link_valid : slot_valid_q[cmd_slot];
      link_s1 <= free_link;
    end
  end

  // Forward the write of stage 1 to a read of the same address in stage 0,
  // because the RAMs return old data on a same-cycle write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_fwd_q  <= 1'b0;
      entry_fwd_q <= 1'b0;
    end else begin
      head_fwd_q  <= head_rd_en && head_wr_en && (head_wr_addr == head_rd_addr);
      entry_fwd_q <= entry_rd_en && entry_wr_en && (entry_wr_addr == entry_rd_addr);
    end
  end

  always_ff @(posedge clk) begin
    if (head_rd_en) head_fwd_data_q <= head_wr_data;
    if (entry_rd_en) entry_fwd_data_q <= entry_wr_data;
  end

  assign head_now = head_fwd_q ? head_fwd_data_q : head_rd_data;
  assign entry_rd = entry_fwd_q ? entry_fwd_data_q : entry_t'(entry_rd_raw);

  // Slot occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      if (op_s0 == OP_INSERT) slot_valid_q[cmd_slot] <= 1'b1;
      if (op_s0 == OP_START) slot_valid_q[start_slot] <= 1'b0;
    end
  end

  // Wheel position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wheel_tick_q <= '0;
      wheel_next_q <= TICK_W'(1);
    end else if (wheel_advance) begin
      wheel_tick_q <= wheel_next_q;
      wheel_next_q <= wheel_next_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 1: write the links, follow the walk
  // ---------------------------------------------------------------------

  // An insert puts the entry at the head of its slot
  assign head_wr_en   = (op_s1 == OP_INSERT);
  assign head_wr_addr = slot_s1;
  assign head_wr_data = handle_s1;

  always_comb begin
    entry_wr_en = (op_s1 == OP_INSERT) || (op_s1 == OP_FREE);
    entry_wr_addr = handle_s1;
    entry_wr_data.qpn = qpn_s1;
    entry_wr_data.next_valid = link_valid_s1;
    entry_wr_data.next = (op_s1 == OP_INSERT) ? head_now : link_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_cur_valid_q <= 1'b0;
      walk_cur_q <= '0;
    end else begin
      if (op_s0 == OP_STEP) begin
        walk_cur_valid_q <= 1'b0;
      end else if (op_s1 == OP_START || op_s1 == OP_STEP) begin
        walk_cur_valid_q <= walk_cur_valid;
        walk_cur_q <= walk_cur;
      end
    end
  end

  // Free list head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_head_q  <= '0;
    end else if (op_s0 == OP_FREE) begin
      free_valid_q <= 1'b1;
      free_head_q  <= cmd_handle_q;
    end else if (op_s1 == OP_POP) begin
      free_valid_q <= entry_rd.next_valid;
      free_head_q  <= entry_rd.next;
    end
  end

  // Entries not held by a QP, the offered one included
  logic free_take;

  assign free_take = retx_timer_free_valid && retx_timer_free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_pool_count <= POOL_W'(ENTRIES);
    end else if (alloc_take != free_take) begin
      timer_pool_count <= alloc_take ? timer_pool_count - 1'b1 : timer_pool_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Expiries
  // ---------------------------------------------------------------------

  logic    expiry_push;
  expiry_t expiry_in;
  expiry_t expiry_out_q;
  logic    expiry_out_valid_q;
  logic    expiry_out_load;
  logic    expiry_pop;
  logic    expiry_bypass;
  expiry_t expiry_queued;
  logic    expiry_queued_valid;
  logic    unused_expiry_in_ready;
  logic    unused_expiry_almost_full;
  logic    [EXPIRY_COUNT_W-1:0] unused_expiry_queue_count;

  assign expiry_push = (op_s1 == OP_STEP);
  assign expiry_in.handle = handle_s1;
  assign expiry_in.qpn = entry_rd.qpn;

  // Drive the expiry port from a register, filled from the queue or straight
  // from stage 1 when the queue is empty, so an expiry is valid one cycle
  // after its push as it was with the queue alone
  assign timer_ctx_op_valid = expiry_out_valid_q;
  assign expiry_pop = expiry_out_valid_q && timer_ctx_op_ready;
  assign expiry_out_load = !expiry_out_valid_q || timer_ctx_op_ready;
  assign expiry_bypass = expiry_out_load && !expiry_queued_valid;

  gdr_fifo #(
      .T    (expiry_t),
      .DEPTH(EXPIRY_DEPTH)
  ) u_expiry_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (expiry_push && !expiry_bypass),
      .in_ready   (unused_expiry_in_ready),
      .in_data    (expiry_in),
      .out_valid  (expiry_queued_valid),
      .out_ready  (expiry_out_load),
      .out_data   (expiry_queued),
      .count      (unused_expiry_queue_count),
      .almost_full(unused_expiry_almost_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expiry_out_valid_q <= 1'b0;
    end else if (expiry_out_load) begin
      expiry_out_valid_q <= expiry_queued_valid || expiry_push;
    end
  end

  always_ff @(posedge clk) begin
    if (expiry_out_load) expiry_out_q <= expiry_queued_valid ? expiry_queued : expiry_in;
  end

  // Count the register and the queue together, as the walk room needs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expiry_count <= '0;
    end else if (expiry_push != expiry_pop) begin
      expiry_count <= expiry_push ? expiry_count + 1'b1 : expiry_count - 1'b1;
    end
  end

  always_comb begin
    timer_ctx_op = '0;
    timer_ctx_op.kind = PB_TIMER;
    timer_ctx_op.qpn = expiry_out_q.qpn;
    timer_ctx_op.aux = AUX_W'(expiry_out_q.handle);
  end

endmodule
