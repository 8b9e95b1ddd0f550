// Rate limiter checker

module gdr_rate_limiter_chk
  import gdr_pkg::*;
  import gdr_rate_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        wb_take,
    input logic                        fire_read,
    input logic                        fire_q_valid,
    input logic                        pace_fire_valid,
    input logic                        pace_fire_ready,
    input logic       [  SLOT_W-1:0]   pace_fire_slot,
    input logic                        insert_push,
    input logic                        insert_q_in_ready,
    input logic                        last_valid,
    input logic                        last_open,
    input logic                        last_recovered,
    input logic signed [ LEVEL_W-1:0]  last_level,
    input logic       [  RATE_W-1:0]   last_rate,
    input logic       [ LEVEL_W-1:0]   last_ticks,
    input logic                        rate_sched_release_valid
);

  logic checks_off;
  logic [2*LEVEL_W-1:0] paced_bytes;

  assign checks_off = !rst_n;

  // Intake takes a write-back ahead of a deadline, one computation a cycle
  intake_order :
  assert property (@(posedge clk) disable iff (checks_off) !(wb_take && fire_read));

  fire_waits_for_idle :
  assert property (@(posedge clk) disable iff (checks_off) fire_q_valid && !wb_take |-> fire_read);

  // The wheel holds a fired slot until it is taken
  fire_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      pace_fire_valid && !pace_fire_ready |=> pace_fire_valid && $stable(pace_fire_slot));

  // The insert queue never refuses a closed slot
  insert_room :
  assert property (@(posedge clk) disable iff (checks_off) insert_push |-> insert_q_in_ready);

  // A slot opens exactly when its level is above 0 or its rate has recovered
  open_rule :
  assert property (@(posedge clk) disable iff (checks_off)
      last_valid |-> last_open == (last_recovered || (last_level > 0)));

  release_only_open :
  assert property (@(posedge clk) disable iff (checks_off) rate_sched_release_valid |-> last_open);

  // A limited rate is never below 1, so a closed slot always has a deadline
  rate_floor :
  assert property (@(posedge clk) disable iff (checks_off)
      last_valid && !last_recovered |-> last_rate != '0);

  // The deadline is never after the first tick with a level above 0
  assign paced_bytes = (2 * LEVEL_W)'(last_ticks - 1'b1) * (2 * LEVEL_W)'(last_rate);

  deadline_not_late :
  assert property (@(posedge clk) disable iff (checks_off)
      last_valid && !last_open |->
      (last_ticks != '0) && ($signed(paced_bytes) < $signed((2 * LEVEL_W)'(1 - last_level))));

endmodule

bind gdr_rate_limiter gdr_rate_limiter_chk u_gdr_rate_limiter_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .wb_take                 (wb_take),
    .fire_read               (fire_read),
    .fire_q_valid            (fire_q_valid),
    .pace_fire_valid         (pace_fire_valid),
    .pace_fire_ready         (pace_fire_ready),
    .pace_fire_slot          (pace_fire_slot),
    .insert_push             (insert_push),
    .insert_q_in_ready       (insert_q_in_ready),
    .last_valid              (valid_q[LIMIT_STAGES]),
    .last_open               (last.open),
    .last_recovered          (last.recovered),
    .last_level              (last.level),
    .last_rate               (last.rate_new),
    .last_ticks              (last.ticks),
    .rate_sched_release_valid(rate_sched_release_valid)
);
