// Pacing wheel

module gdr_rate_pace
  import gdr_pkg::*;
  import gdr_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TICK_W-1:0] regs_tick_count,

    // Slots to release at a deadline
    input  logic              limit_pace_insert_valid,
    output logic              limit_pace_insert_ready,
    input  logic [SLOT_W-1:0] limit_pace_insert_slot,
    input  logic [TICK_W-1:0] limit_pace_insert_deadline,

    // Slots whose deadline has come
    output logic              pace_limit_fire_valid,
    input  logic              pace_limit_fire_ready,
    output logic [SLOT_W-1:0] pace_limit_fire_slot
);

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
  } link_t;

  localparam int LINK_W = $bits(link_t);

  typedef enum logic [0:0] {
    POP_IDLE = 1'b0,
    POP_LINK = 1'b1
  } pop_state_e;

  logic       [   TICK_W-1:0] cursor_q;
  link_t      [PACE_SPAN-1:0] head_q;
  logic       [   PACE_W-1:0] cursor_pos;
  logic       [   TICK_W-1:0] distance;
  logic       [   PACE_W-1:0] insert_pos;
  logic                       insert_take;
  logic                       insert_at_cursor;
  link_t                      cursor_head;
  logic                       pop_start;
  logic                       cursor_step;
  pop_state_e                 pop_state_q;
  logic       [   PACE_W-1:0] pop_pos_q;
  logic       [   SLOT_W-1:0] pop_slot_q;
  link_t                      next_rd;
  logic                       fire_free;

  // Place the deadline within one turn of the cursor. A deadline already passed goes
  // to the cursor's own position, which is being drained, and one beyond the wheel is
  // released early.
  assign cursor_pos = cursor_q[PACE_W-1:0];
  assign distance = limit_pace_insert_deadline - cursor_q;

  always_comb begin
    if (distance[TICK_W-1]) begin
      insert_pos = cursor_pos;
    end else if (distance >= TICK_W'(PACE_SPAN)) begin
      insert_pos = cursor_pos + PACE_W'(PACE_SPAN - 1);
    end else begin
      insert_pos = limit_pace_insert_deadline[PACE_W-1:0];
    end
  end

  // Hold an insert while a pop relinks the same position
  assign limit_pace_insert_ready = !((pop_state_q == POP_LINK) && (insert_pos == pop_pos_q));
  assign insert_take = limit_pace_insert_valid && limit_pace_insert_ready;
  assign insert_at_cursor = limit_pace_insert_valid && (insert_pos == cursor_pos);

  // Drain the cursor's position, then move on once the tick has passed it
  assign cursor_head = head_q[cursor_pos];
  assign fire_free = !pace_limit_fire_valid || pace_limit_fire_ready;
  assign pop_start = (pop_state_q == POP_IDLE) && cursor_head.valid && !insert_at_cursor &&
      !pace_limit_fire_valid;
  assign cursor_step = (pop_state_q == POP_IDLE) && !cursor_head.valid && !insert_at_cursor &&
      (cursor_q != regs_tick_count);

  // Next links
  gdr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LINK_W)
  ) u_next (
      .clk    (clk),
      .wr_en  (insert_take),
      .wr_addr(limit_pace_insert_slot),
      .wr_data(head_q[insert_pos]),
      .wr_strb(1'b1),
      .rd_en  (pop_start),
      .rd_addr(cursor_head.slot),
      .rd_data(next_rd)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= '0;
      head_q <= '0;
      pop_state_q <= POP_IDLE;
      pop_pos_q <= '0;
      pop_slot_q <= '0;
      pace_limit_fire_valid <= 1'b0;
      pace_limit_fire_slot <= '0;
    end else begin
      if (cursor_step) cursor_q <= cursor_q + 1'b1;

      if (pop_start) begin
        pop_state_q <= POP_LINK;
        pop_pos_q   <= cursor_pos;
        pop_slot_q  <= cursor_head.slot;
      end
      if (pop_state_q == POP_LINK) begin
        pop_state_q <= POP_IDLE;
        head_q[pop_pos_q] <= next_rd;
      end

      if (insert_take) begin
        head_q[insert_pos].valid <= 1'b1;
        head_q[insert_pos].slot  <= limit_pace_insert_slot;
      end

      if (pop_state_q == POP_LINK) begin
        pace_limit_fire_valid <= 1'b1;
        pace_limit_fire_slot  <= pop_slot_q;
      end else if (fire_free) begin
        pace_limit_fire_valid <= 1'b0;
      end
    end
  end

endmodule
