// Timer wheel checker

module gdr_timer_wheel_chk
  import gdr_pkg::*;
#(
    localparam int POOL_W = TMR_W + 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic       [TICK_W-1:0] regs_tick_count,
    input logic                    timer_sched_alloc_valid,
    input logic       [ TMR_W-1:0] timer_sched_alloc_handle,
    input logic                    sched_timer_alloc_valid,
    input logic                    retx_timer_insert_valid,
    input logic                    retx_timer_insert_ready,
    input logic       [ TMR_W-1:0] retx_timer_insert_handle,
    input logic       [ QPN_W-1:0] retx_timer_insert_qpn,
    input logic       [TICK_W-1:0] retx_timer_insert_deadline,
    input logic                    retx_timer_free_valid,
    input logic                    retx_timer_free_ready,
    input logic       [ TMR_W-1:0] retx_timer_free_handle,
    input logic                    timer_ctx_op_valid,
    input logic                    timer_ctx_op_ready,
    input gdr_pb_op_t              timer_ctx_op,
    input logic       [POOL_W-1:0] timer_pool_count,
    input logic                    timer_init_done,
    input logic                    alloc_in_ready,
    input logic                    expiry_push,
    input logic                    expiry_in_ready,
    input logic       [ TMR_W-1:0] expiry_handle,
    input logic       [TICK_W-1:0] wheel_tick_q,
    input logic                    cmd_sure,
    input logic                    cmd_take
);

  localparam int unsigned ENTRIES = 2 ** TMR_W;

  logic checks_off;
  logic insert_take;
  logic free_take;
  logic [ENTRIES-1:0] held_q;
  logic [ENTRIES-1:0] queued_q;
  logic [POOL_W-1:0] held_count_q;
  logic unused_bits;
  logic [TICK_W-1:0] wheel_lag;

  assign checks_off  = !rst_n;
  assign insert_take = retx_timer_insert_valid && retx_timer_insert_ready;
  assign free_take   = retx_timer_free_valid && retx_timer_free_ready;
  assign unused_bits = ^{retx_timer_insert_qpn, retx_timer_insert_deadline};
  assign wheel_lag   = regs_tick_count - wheel_tick_q;

  // Input handshakes hold until taken
  insert_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_timer_insert_valid && !retx_timer_insert_ready |=> retx_timer_insert_valid &&
      $stable(
      retx_timer_insert_handle
  ) && $stable(
      retx_timer_insert_qpn
  ) && $stable(
      retx_timer_insert_deadline
  ));

  free_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_timer_free_valid && !retx_timer_free_ready |=> retx_timer_free_valid && $stable(
      retx_timer_free_handle
  ));

  // Expiry output holds until taken
  expiry_held :
  assert property (@(posedge clk) disable iff (checks_off)
      timer_ctx_op_valid && !timer_ctx_op_ready |=> timer_ctx_op_valid && $stable(
      timer_ctx_op
  ));

  expiry_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      timer_ctx_op_valid |-> timer_ctx_op.kind == PB_TIMER);

  // Nothing moves before the end of initialization
  quiet_before_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !timer_init_done |-> !timer_sched_alloc_valid && !retx_timer_insert_ready &&
      !retx_timer_free_ready && !timer_ctx_op_valid);

  // A take needs an offer, and its queue always has room
  take_offered :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_timer_alloc_valid |-> timer_sched_alloc_valid);

  take_room :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_timer_alloc_valid |-> alloc_in_ready);

  // Expiries are never dropped
  expiry_room :
  assert property (@(posedge clk) disable iff (checks_off) expiry_push |-> expiry_in_ready);

  // A command judged sure to run does run, so its register can refill
  cmd_sure_runs :
  assert property (@(posedge clk) disable iff (checks_off) cmd_sure |-> cmd_take);

  // The wheel never runs ahead of the tick count
  wheel_behind_tick :
  assert property (@(posedge clk) disable iff (checks_off) !wheel_lag[TICK_W-1]);

  // Entry ownership: offered entries are free, only a held entry that has
  // expired may be freed or re-inserted, and only a queued one expires
  offer_is_free :
  assert property (@(posedge clk) disable iff (checks_off)
      timer_sched_alloc_valid |-> !held_q[timer_sched_alloc_handle]);

  insert_after_expiry :
  assert property (@(posedge clk) disable iff (checks_off)
      insert_take |-> held_q[retx_timer_insert_handle] && !queued_q[retx_timer_insert_handle]);

  free_after_expiry :
  assert property (@(posedge clk) disable iff (checks_off)
      free_take |-> held_q[retx_timer_free_handle] && !queued_q[retx_timer_free_handle]);

  expiry_was_queued :
  assert property (@(posedge clk) disable iff (checks_off)
      expiry_push |-> queued_q[expiry_handle] && held_q[expiry_handle]);

  pool_count_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      timer_pool_count + held_count_q == POOL_W'(ENTRIES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      queued_q <= '0;
      held_count_q <= '0;
    end else begin
      if (sched_timer_alloc_valid) begin
        held_q[timer_sched_alloc_handle]   <= 1'b1;
        queued_q[timer_sched_alloc_handle] <= 1'b1;
      end
      if (insert_take) queued_q[retx_timer_insert_handle] <= 1'b1;
      if (expiry_push) queued_q[expiry_handle] <= 1'b0;
      if (free_take) held_q[retx_timer_free_handle] <= 1'b0;
      if (sched_timer_alloc_valid != free_take) begin
        held_count_q <= sched_timer_alloc_valid ? held_count_q + 1'b1 : held_count_q - 1'b1;
      end
    end
  end

  // Interesting cases reached
  expiry_backpressure :
  cover property (@(posedge clk) disable iff (checks_off) timer_ctx_op_valid && !timer_ctx_op_ready);

  pool_empty :
  cover property (@(posedge clk) disable iff (checks_off) timer_pool_count == '0);

  free_with_expiry :
  cover property (@(posedge clk) disable iff (checks_off) free_take && expiry_push);

endmodule

bind gdr_timer_wheel gdr_timer_wheel_chk u_gdr_timer_wheel_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .regs_tick_count           (regs_tick_count),
    .timer_sched_alloc_valid   (timer_sched_alloc_valid),
    .timer_sched_alloc_handle  (timer_sched_alloc_handle),
    .sched_timer_alloc_valid   (sched_timer_alloc_valid),
    .retx_timer_insert_valid   (retx_timer_insert_valid),
    .retx_timer_insert_ready   (retx_timer_insert_ready),
    .retx_timer_insert_handle  (retx_timer_insert_handle),
    .retx_timer_insert_qpn     (retx_timer_insert_qpn),
    .retx_timer_insert_deadline(retx_timer_insert_deadline),
    .retx_timer_free_valid     (retx_timer_free_valid),
    .retx_timer_free_ready     (retx_timer_free_ready),
    .retx_timer_free_handle    (retx_timer_free_handle),
    .timer_ctx_op_valid        (timer_ctx_op_valid),
    .timer_ctx_op_ready        (timer_ctx_op_ready),
    .timer_ctx_op              (timer_ctx_op),
    .timer_pool_count          (timer_pool_count),
    .timer_init_done           (timer_init_done),
    .alloc_in_ready            (unused_alloc_in_ready),
    .expiry_push               (expiry_push),
    .expiry_in_ready           (unused_expiry_in_ready),
    .expiry_handle             (expiry_in.handle),
    .wheel_tick_q              (wheel_tick_q),
    .cmd_sure                  (cmd_sure),
    .cmd_take                  (cmd_take)
);
