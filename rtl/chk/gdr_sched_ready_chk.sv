// Ready set checker

module gdr_sched_ready_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic  [ SLOTS-1:0] inflight,
    input logic  [ SLOTS-1:0] block,
    input logic  [ SLOTS-1:0] pinned,
    input logic  [ SLOTS-1:0] desired,
    input logic  [ SLOTS-1:0] give_back,
    input logic               turn_take,
    input logic               first_take,
    input logic               turn_stalled,
    input logic               turn_queued,
    input logic               bypass,
    input logic               poke_take,
    input logic  [SLOT_W-1:0] rd_slot,
    input logic               direct_take,
    input logic  [SLOT_W-1:0] exec_direct_slot,
    input logic               turn_push,
    input logic               turn_q_in_ready,
    input logic               ready_flush_valid,
    input logic  [SLOT_W-1:0] evict_slot,
    input logic               sched_ctx_pin_valid,
    input logic  [SLOT_W-1:0] sched_ctx_pin_slot,
    input logic               sched_ctx_pin_set,
    input logic               ready_turn_valid,
    input logic               ready_turn_ready,
    input turn_t              ready_turn,
    input logic               doorbell_pin,
    input logic               ctx_sched_slot_valid,
    input logic  [SLOT_W-1:0] ctx_sched_slot,
    input logic  [ SLOTS-1:0] stopped,
    input logic               evict_busy,
    input logic               evict_hold,
    input logic               flush_take,
    input logic               repoke_push,
    input logic               ctx_sched_wb_valid,
    input logic  [SLOT_W-1:0] ctx_sched_wb_slot,
    input logic               exec_db_valid,
    input logic  [SLOT_W-1:0] exec_db_slot,
    input logic               exec_stop_valid,
    input logic  [SLOT_W-1:0] exec_stop_slot,
    input logic               exec_stop
);

  logic               checks_off;
  logic [SLOTS-1:0]   retired;
  logic               evict_waiting;

  assign checks_off = !rst_n;
  assign evict_waiting = evict_busy && !evict_hold;

  // Mark each slot flushed while stopped, until something of its QP arrives or the slot
  // changes hands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if ((ctx_sched_slot_valid && ctx_sched_slot == SLOT_W'(s)) ||
            (ctx_sched_wb_valid && ctx_sched_wb_slot == SLOT_W'(s)) ||
            (exec_db_valid && exec_db_slot == SLOT_W'(s)) ||
            (exec_stop_valid && !exec_stop && exec_stop_slot == SLOT_W'(s))) begin
          retired[s] <= 1'b0;
        end else if (flush_take && stopped[s] && evict_slot == SLOT_W'(s)) begin
          retired[s] <= 1'b1;
        end
      end
    end
  end

  // One turn read a cycle, never for a slot with a turn in flight
  one_read :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {first_take, turn_take, bypass, poke_take}
  ));

  turn_not_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
      (first_take || turn_take || bypass) |-> !inflight[rd_slot] && !block[rd_slot]);

  direct_not_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
      direct_take |-> !inflight[exec_direct_slot] && !(turn_take && (rd_slot == exec_direct_slot)));

  turn_room :
  assert property (@(posedge clk) disable iff (checks_off) turn_push |-> turn_q_in_ready);

  turn_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ready_turn_valid && !ready_turn_ready |=> ready_turn_valid && $stable(
      ready_turn
  ));

  // A slot is flushed only after its current packet
  flush_after_packet :
  assert property (@(posedge clk) disable iff (checks_off)
      ready_flush_valid |-> !inflight[evict_slot]);

  // Each pin message changes the pin to what the slot wants, or pins a doorbell's slot
  pin_changes :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_ctx_pin_valid |-> (pinned[sched_ctx_pin_slot] != sched_ctx_pin_set) &&
      ((desired[sched_ctx_pin_slot] == sched_ctx_pin_set) || doorbell_pin));

  // A turn starts only on a pinned slot, so the cache never hands over a slot under a turn
  turn_pinned :
  assert property (@(posedge clk) disable iff (checks_off)
      (first_take || turn_take || bypass) |-> pinned[rd_slot]);

  // Nothing is read behind a turn while turns are refused
  no_read_behind_refused :
  assert property (@(posedge clk) disable iff (checks_off)
      turn_stalled && turn_queued |->
      !(first_take || turn_take || bypass || poke_take));

  // A stopped slot is flushed without waiting for a packet, and nothing of its QP is issued
  // after the flush
  stopped_not_waited :
  assert property (@(posedge clk) disable iff (checks_off)
      evict_waiting && stopped[evict_slot] |=> ##[0:1] !evict_waiting);

  retired_no_repoke :
  assert property (@(posedge clk) disable iff (checks_off)
      repoke_push |-> !retired[evict_slot]);

  retired_no_turn :
  assert property (@(posedge clk) disable iff (checks_off)
      (first_take || turn_take || bypass || poke_take) |-> !retired[rd_slot]);

  stopped_flush_seen :
  cover property (@(posedge clk) disable iff (checks_off) flush_take && stopped[evict_slot]);

  handover_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_sched_slot_valid |-> !inflight[ctx_sched_slot]);

  give_back_seen :
  cover property (@(posedge clk) disable iff (checks_off) poke_take && give_back[rd_slot]);

  bypass_seen :
  cover property (@(posedge clk) disable iff (checks_off) bypass);

  first_seen :
  cover property (@(posedge clk) disable iff (checks_off) first_take);

  direct_seen :
  cover property (@(posedge clk) disable iff (checks_off) direct_take);

endmodule

bind gdr_sched_ready gdr_sched_ready_chk u_gdr_sched_ready_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .inflight            (inflight),
    .block               (block),
    .pinned              (pinned),
    .desired             (desired),
    .give_back           (give_back),
    .turn_take           (turn_take),
    .first_take          (first_take),
    .turn_stalled        (turn_stalled),
    .turn_queued         (turn_queued),
    .bypass              (bypass),
    .poke_take           (poke_take),
    .rd_slot             (rd_slot),
    .direct_take         (direct_take),
    .exec_direct_slot    (exec_direct_slot),
    .turn_push           (turn_push),
    .turn_q_in_ready     (turn_q_in_ready),
    .ready_flush_valid   (ready_flush_valid),
    .evict_slot          (evict_slot),
    .sched_ctx_pin_valid (sched_ctx_pin_valid),
    .sched_ctx_pin_slot  (sched_ctx_pin_slot),
    .sched_ctx_pin_set   (sched_ctx_pin_set),
    .ready_turn_valid    (ready_turn_valid),
    .ready_turn_ready    (ready_turn_ready),
    .ready_turn          (ready_turn),
    .doorbell_pin        (doorbell_pin),
    .ctx_sched_slot_valid(ctx_sched_slot_valid),
    .ctx_sched_slot      (ctx_sched_slot),
    .stopped             (stopped),
    .evict_busy          (evict_busy),
    .evict_hold          (evict_hold),
    .flush_take          (flush_take),
    .repoke_push         (repoke_push),
    .ctx_sched_wb_valid  (ctx_sched_wb_valid),
    .ctx_sched_wb_slot   (ctx_sched_wb_slot),
    .exec_db_valid       (exec_db_valid),
    .exec_db_slot        (exec_db_slot),
    .exec_stop_valid     (exec_stop_valid),
    .exec_stop_slot      (exec_stop_slot),
    .exec_stop           (exec_stop)
);
