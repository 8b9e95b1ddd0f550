// Pending pool and per-QP pending lists

module gdr_ctx_pending
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free entries, counted without the one held for an open packet's TAIL
    output logic [POOL_CNT_W-1:0] pool_free,

    // Stage 1 takes: count units and an index
    input logic       a_take,
    input logic       b_take,
    input logic [1:0] count_take,
    input logic       count_give,

    // Stage 1 appends, carried out one cycle later
    input logic                    a_append,
    input logic       [MISS_W-1:0] a_append_miss,
    input gdr_pa_op_t              a_append_op,
    input logic                    b_append,
    input logic       [MISS_W-1:0] b_append_miss,
    input gdr_pb_op_t              b_append_op,

    // List state per miss entry
    output logic [MISS_ENTRIES-1:0] list_drained,

    // Replay lists, counting those of failed fills
    input logic [MISS_ENTRIES-1:0]             replay_enable,
    input logic [MISS_ENTRIES-1:0]             replay_failed,
    input logic [MISS_ENTRIES-1:0][SLOT_W-1:0] entry_slot,

    output logic                    a_replay_valid,
    input  logic                    a_replay_ready,
    output gdr_pa_op_t              a_replay_op,
    output logic       [SLOT_W-1:0] a_replay_slot,
    output logic       [MISS_W-1:0] a_replay_miss,
    output logic                    b_replay_valid,
    input  logic                    b_replay_ready,
    output gdr_pb_op_t              b_replay_op,
    output logic       [SLOT_W-1:0] b_replay_slot,
    output logic       [MISS_W-1:0] b_replay_miss,
    output logic                    failed_replay_pulse
);

  localparam int REPLAY_DEPTH = 4;
  localparam int REPLAY_COUNT_W = $clog2(REPLAY_DEPTH + 1);
  localparam int INFLIGHT_W = 4;

  typedef struct packed {
    gdr_pa_op_t        op;
    logic [SLOT_W-1:0] slot;
    logic [MISS_W-1:0] miss;
  } a_replay_t;

  typedef struct packed {
    gdr_pb_op_t        op;
    logic [SLOT_W-1:0] slot;
    logic [MISS_W-1:0] miss;
  } b_replay_t;

  logic [POOL_ENTRIES-1:0] free_map;
  logic [POOL_W-1:0] a_free_index;
  logic [POOL_W-1:0] b_free_index;
  logic [MISS_ENTRIES-1:0] list_empty;
  logic [MISS_ENTRIES-1:0] list_busy;
  logic [POOL_ENTRIES-1:0][POOL_W-1:0] next_index;
  logic [POOL_ENTRIES-1:0] entry_is_b;

  logic [MISS_ENTRIES-1:0][POOL_W-1:0] head;
  logic [MISS_ENTRIES-1:0][POOL_W-1:0] tail;
  logic [MISS_ENTRIES-1:0][INFLIGHT_W-1:0] inflight;

  // Stage 2 appends
  logic a_app_q, b_app_q;
  logic [MISS_W-1:0] a_app_miss_q, b_app_miss_q;
  logic [POOL_W-1:0] a_app_index_q, b_app_index_q;
  gdr_pa_op_t a_app_op_q;
  gdr_pb_op_t b_app_op_q;

  // Pops
  logic [MISS_ENTRIES-1:0] pop_req;
  logic pop_valid;
  logic [MISS_W-1:0] pop_miss;
  logic [POOL_W-1:0] pop_index;
  logic [POOL_W-1:0] pop_next;
  logic pop_q;
  logic pop_is_b_q;
  logic [MISS_W-1:0] pop_miss_q;
  logic [SLOT_W-1:0] pop_slot_q;
  logic pop_failed_q;
  logic pop_tail;
  gdr_pa_op_t pool_a_rd;
  gdr_pb_op_t pool_b_rd;
  logic [REPLAY_COUNT_W-1:0] a_fifo_count, b_fifo_count;
  logic replay_room;
  a_replay_t a_fifo_in, a_fifo_out;
  b_replay_t b_fifo_in, b_fifo_out;

  // Encode a one-hot pool vector
  function automatic logic [POOL_W-1:0] pool_encode(logic [POOL_ENTRIES-1:0] one_hot);
    logic [POOL_W-1:0] index;
    index = '0;
    for (int i = 0; i < POOL_ENTRIES; i++) begin
      index |= one_hot[i] ? POOL_W'(i) : '0;
    end
    return index;
  endfunction

  // Isolate the lowest and highest free entries with a carry, which maps to
  // a prefix tree instead of a 256-deep priority chain
  logic [POOL_ENTRIES-1:0] free_reversed;
  logic [POOL_ENTRIES-1:0] a_free_one_hot;
  logic [POOL_ENTRIES-1:0] b_free_reversed_one_hot;
  logic [POOL_ENTRIES-1:0] b_free_one_hot;

  assign free_reversed = {<<{free_map}};
  assign a_free_one_hot = free_map & (~free_map + POOL_ENTRIES'(1));
  assign b_free_reversed_one_hot = free_reversed & (~free_reversed + POOL_ENTRIES'(1));
  assign b_free_one_hot = {<<{b_free_reversed_one_hot}};
  assign a_free_index = pool_encode(a_free_one_hot);
  assign b_free_index = pool_encode(b_free_one_hot);

  // Free map and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map  <= '1;
      pool_free <= POOL_CNT_W'(POOL_ENTRIES);
    end else begin
      if (a_take) free_map[a_free_index] <= 1'b0;
      if (b_take) free_map[b_free_index] <= 1'b0;
      if (pop_valid) free_map[pop_index] <= 1'b1;
      pool_free <= pool_free - POOL_CNT_W'(count_take) + POOL_CNT_W'(count_give) +
          POOL_CNT_W'(pop_valid);
    end
  end

  // Register the appends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_app_q <= 1'b0;
      b_app_q <= 1'b0;
    end else begin
      a_app_q <= a_append;
      b_app_q <= b_append;
    end
  end

  always_ff @(posedge clk) begin
    if (a_append) begin
      a_app_miss_q  <= a_append_miss;
      a_app_index_q <= a_free_index;
      a_app_op_q    <= a_append_op;
    end
    if (b_append) begin
      b_app_miss_q  <= b_append_miss;
      b_app_index_q <= b_free_index;
      b_app_op_q    <= b_append_op;
    end
  end

  always_comb begin
    list_busy = '0;
    if (a_app_q) list_busy[a_app_miss_q] = 1'b1;
    if (b_app_q) list_busy[b_app_miss_q] = 1'b1;
  end

  // Parked operations
  gdr_ram_1r1w #(
      .DEPTH(POOL_ENTRIES),
      .WIDTH($bits(gdr_pa_op_t))
  ) u_pool_a (
      .clk    (clk),
      .wr_en  (a_app_q),
      .wr_addr(a_app_index_q),
      .wr_data(a_app_op_q),
      .wr_strb(1'b1),
      .rd_en  (pop_valid),
      .rd_addr(pop_index),
      .rd_data(pool_a_rd)
  );

  gdr_ram_1r1w #(
      .DEPTH(POOL_ENTRIES),
      .WIDTH($bits(gdr_pb_op_t))
  ) u_pool_b (
      .clk    (clk),
      .wr_en  (b_app_q),
      .wr_addr(b_app_index_q),
      .wr_data(b_app_op_q),
      .wr_strb(1'b1),
      .rd_en  (pop_valid),
      .rd_addr(pop_index),
      .rd_data(pool_b_rd)
  );

  // Links and list ends; a pop goes first, then A's append, then B's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_empty <= '1;
      head <= '0;
      tail <= '0;
    end else begin
      for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
        logic empty_n;
        logic [POOL_W-1:0] head_n;
        logic [POOL_W-1:0] tail_n;
        empty_n = list_empty[entry];
        head_n  = head[entry];
        tail_n  = tail[entry];
        if (pop_valid && pop_miss == MISS_W'(entry)) begin
          if (head[entry] == tail[entry]) empty_n = 1'b1;
          else head_n = pop_next;
        end
        if (a_app_q && a_app_miss_q == MISS_W'(entry)) begin
          if (empty_n) head_n = a_app_index_q;
          tail_n  = a_app_index_q;
          empty_n = 1'b0;
        end
        if (b_app_q && b_app_miss_q == MISS_W'(entry)) begin
          if (empty_n) head_n = b_app_index_q;
          tail_n  = b_app_index_q;
          empty_n = 1'b0;
        end
        list_empty[entry] <= empty_n;
        head[entry] <= head_n;
        tail[entry] <= tail_n;
      end
    end
  end

  // Next pointers of the old tails
  always_ff @(posedge clk) begin
    logic a_links;
    logic b_links;
    logic [POOL_W-1:0] b_prev;
    a_links = a_app_q && !(list_empty[a_app_miss_q] ||
        (pop_valid && pop_miss == a_app_miss_q && head[a_app_miss_q] == tail[a_app_miss_q]));
    b_prev = tail[b_app_miss_q];
    b_links = b_app_q && !(list_empty[b_app_miss_q] ||
        (pop_valid && pop_miss == b_app_miss_q && head[b_app_miss_q] == tail[b_app_miss_q]));
    if (a_app_q && b_app_q && a_app_miss_q == b_app_miss_q) begin
      b_prev  = a_app_index_q;
      b_links = 1'b1;
    end
    if (a_links) next_index[tail[a_app_miss_q]] <= a_app_index_q;
    if (b_links) next_index[b_prev] <= b_app_index_q;
    if (a_app_q) entry_is_b[a_app_index_q] <= 1'b0;
    if (b_app_q) entry_is_b[b_app_index_q] <= 1'b1;
  end

  // Pop one parked operation a cycle
  assign replay_room = ({1'b0, a_fifo_count} + (REPLAY_COUNT_W + 1)'(pop_q) <
      (REPLAY_COUNT_W + 1)'(REPLAY_DEPTH)) && ({1'b0, b_fifo_count} +
      (REPLAY_COUNT_W + 1)'(pop_q) < (REPLAY_COUNT_W + 1)'(REPLAY_DEPTH));

  always_comb begin
    for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
      pop_req[entry] = !list_empty[entry] && replay_enable[entry] && replay_room;
    end
  end

  gdr_rr_arb #(
      .N(MISS_ENTRIES)
  ) u_pop_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pop_req),
      .grant_en   (1'b1),
      .grant_valid(pop_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // the index is enough
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(pop_miss)
  );

  assign pop_index = head[pop_miss];
  assign pop_next  = next_index[pop_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      pop_is_b_q <= entry_is_b[pop_index];
      pop_miss_q <= pop_miss;
      pop_slot_q <= entry_slot[pop_miss];
      pop_failed_q <= replay_failed[pop_miss];
    end
  end

  // Count a packet of a failed fill at its HEAD or FULL. Its TAIL was parked as a
  // second operation and is not counted again.
  assign pop_tail = pop_is_b_q ? (pool_b_rd.kind == PB_RX) && (pool_b_rd.rx.kind == RXE_TAIL) :
      (pool_a_rd.kind == PA_RX) && (pool_a_rd.rx.kind == RXE_TAIL);
  assign failed_replay_pulse = pop_q && pop_failed_q && !pop_tail;

  // Replay queues, one per pipeline
  assign a_fifo_in.op   = pool_a_rd;
  assign a_fifo_in.slot = pop_slot_q;
  assign a_fifo_in.miss = pop_miss_q;
  assign b_fifo_in.op   = pool_b_rd;
  assign b_fifo_in.slot = pop_slot_q;
  assign b_fifo_in.miss = pop_miss_q;

  gdr_fifo #(
      .T    (a_replay_t),
      .DEPTH(REPLAY_DEPTH)
  ) u_a_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (pop_q && !pop_is_b_q),
      /* verilator lint_off PINCONNECTEMPTY */  // room is counted before every push
      .in_ready   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data    (a_fifo_in),
      .out_valid  (a_replay_valid),
      .out_ready  (a_replay_ready),
      .out_data   (a_fifo_out),
      .count      (a_fifo_count),
      /* verilator lint_off PINCONNECTEMPTY */  // no early warning needed
      .almost_full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gdr_fifo #(
      .T    (b_replay_t),
      .DEPTH(REPLAY_DEPTH)
  ) u_b_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (pop_q && pop_is_b_q),
      /* verilator lint_off PINCONNECTEMPTY */  // room is counted before every push
      .in_ready   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data    (b_fifo_in),
      .out_valid  (b_replay_valid),
      .out_ready  (b_replay_ready),
      .out_data   (b_fifo_out),
      .count      (b_fifo_count),
      /* verilator lint_off PINCONNECTEMPTY */  // no early warning needed
      .almost_full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign a_replay_op   = a_fifo_out.op;
  assign a_replay_slot = a_fifo_out.slot;
  assign a_replay_miss = a_fifo_out.miss;
  assign b_replay_op   = b_fifo_out.op;
  assign b_replay_slot = b_fifo_out.slot;
  assign b_replay_miss = b_fifo_out.miss;

  // Operations popped but not yet issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
        inflight[entry] <= inflight[entry] +
            INFLIGHT_W'(pop_valid && pop_miss == MISS_W'(entry)) -
            INFLIGHT_W'(a_replay_valid && a_replay_ready && a_replay_miss == MISS_W'(entry)) -
            INFLIGHT_W'(b_replay_valid && b_replay_ready && b_replay_miss == MISS_W'(entry));
      end
    end
  end

  // An entry is drained once nothing is parked or on its way
  always_comb begin
    for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
      list_drained[entry] = list_empty[entry] && !list_busy[entry] && (inflight[entry] == '0);
    end
  end

endmodule
