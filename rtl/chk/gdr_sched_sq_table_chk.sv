// Send-queue table checker

module gdr_sched_sq_table_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // events and states are passed whole
    input logic                   clk,
    input logic                   rst_n,
    input logic                   exec_ev_valid,
    input logic                   exec_q_in_ready,
    input logic                   issue_s0,
    input sq_ev_t                 ev_s0,
    input logic                   valid_s1,
    input sq_ev_t                 ev_s1,
    input logic                   valid_s2,
    input logic      [SLOT_W-1:0] slot_s2,
    input sq_state_t              state_final_s2,
    input logic      [HELD_W-1:0] buf_table_avail,
    input logic      [HELD_W-1:0] table_buf_reserve,
    input logic      [       4:0] table_buf_free_count,
    input logic                   table_fetch_valid,
    input fetch_t                 table_fetch,
    input logic                   fetch_land_valid,
    input logic                   fetch_land_ready,
    input sq_ev_t                 fetch_land,
    input logic                   ready_flush_valid,
    input logic                   ready_flush_ready,
    input sq_ev_t                 ready_flush,
    input logic                   ctx_sched_slot_valid,
    input logic                   handover_q_in_ready,
    input logic                   foreign_s1,
    input sq_state_t              state_s1
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Execute-stage events always find room
  exec_room :
  assert property (@(posedge clk) disable iff (checks_off) exec_ev_valid |-> exec_q_in_ready);

  // An event never reads a slot whose update is still on its way to the RAM
  no_read_hazard :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_s0 |-> !(valid_s1 && (ev_s1.slot == ev_s0.slot)) && !(valid_s2 && (slot_s2 == ev_s0.slot)));

  // Slot state stays within the QP's share
  share_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      valid_s2 && state_final_s2.valid |->
      (state_final_s2.landed <= state_final_s2.held) && (state_final_s2.held <= HELD_W'(SHARE)));

  // Reservations never exceed the free entries, and releases stay within one state and one WQE
  reserve_bound :
  assert property (@(posedge clk) disable iff (checks_off) table_buf_reserve <= buf_table_avail);

  release_bound :
  assert property (@(posedge clk) disable iff (checks_off) table_buf_free_count <= 5'(SHARE + 1));

  fetch_shape :
  assert property (@(posedge clk) disable iff (checks_off)
      table_fetch_valid |-> (table_fetch.count != '0) && (table_fetch.count <= HELD_W'(SHARE)) &&
      (table_fetch.count == table_buf_reserve));

  // Inputs hold until taken
  land_held :
  assert property (@(posedge clk) disable iff (checks_off)
      fetch_land_valid && !fetch_land_ready |=> fetch_land_valid && $stable(
      fetch_land
  ));

  flush_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ready_flush_valid && !ready_flush_ready |=> ready_flush_valid && $stable(
      ready_flush
  ));

  // Hand-overs are never lost, and a state is only ever held for the slot's owner
  handover_room :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_sched_slot_valid |-> handover_q_in_ready);

  owner_state :
  assert property (@(posedge clk) disable iff (checks_off)
      valid_s2 && state_final_s2.valid |-> state_final_s2.owned);

  // An event of a QP out of READY or in error leaves its slot holding nothing
  stopped_releases :
  assert property (@(posedge clk) disable iff (checks_off)
      valid_s1 && ((ev_s1.kind == EV_DB) || (ev_s1.kind == EV_SEND)) && ev_s1.no_fetch &&
      !foreign_s1 |-> !state_s1.valid && (state_s1.held == '0));

  foreign_seen :
  cover property (@(posedge clk) disable iff (checks_off) valid_s1 && foreign_s1);

  fetch_seen :
  cover property (@(posedge clk) disable iff (checks_off)
      table_fetch_valid && (table_fetch.count == HELD_W'(SHARE)));

endmodule

bind gdr_sched_sq_table gdr_sched_sq_table_chk u_gdr_sched_sq_table_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .exec_ev_valid       (exec_ev_valid),
    .exec_q_in_ready     (exec_q_in_ready),
    .issue_s0            (issue_s0),
    .ev_s0               (ev_s0),
    .valid_s1            (valid_s1),
    .ev_s1               (ev_s1),
    .valid_s2            (valid_s2),
    .slot_s2             (slot_s2),
    .state_final_s2      (state_final_s2),
    .buf_table_avail     (buf_table_avail),
    .table_buf_reserve   (table_buf_reserve),
    .table_buf_free_count(table_buf_free_count),
    .table_fetch_valid   (table_fetch_valid),
    .table_fetch         (table_fetch),
    .fetch_land_valid    (fetch_land_valid),
    .fetch_land_ready    (fetch_land_ready),
    .fetch_land          (fetch_land),
    .ready_flush_valid   (ready_flush_valid),
    .ready_flush_ready   (ready_flush_ready),
    .ready_flush         (ready_flush),
    .ctx_sched_slot_valid(ctx_sched_slot_valid),
    .handover_q_in_ready (handover_q_in_ready),
    .foreign_s1          (foreign_s1),
    .state_s1            (state_s1)
);
