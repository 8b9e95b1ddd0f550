// Scheduler merge checker

module gdr_sched_merge_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic intake_take,
    input logic intake_alloc_now,
    input logic buf_intake_wr_ready,
    input logic op_doorbell_valid,
    input logic exec_err_valid,
    input logic exec_err_q_in_ready
);

  logic checks_off;

  assign checks_off = !rst_n;

  // A doorbell is offered in the cycle after it is taken unless its WQE still waits for
  // the buffer's write port
  doorbell_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      intake_take && !(intake_alloc_now && !buf_intake_wr_ready) |-> ##SCHED_DB_TO_OP
      op_doorbell_valid);

  // Error events from the execute stage always find room
  exec_err_room :
  assert property (@(posedge clk) disable iff (checks_off) exec_err_valid |-> exec_err_q_in_ready);

endmodule

bind gdr_sched_merge gdr_sched_merge_chk u_gdr_sched_merge_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .intake_take        (intake_take),
    .intake_alloc_now   (intake_alloc_now),
    .buf_intake_wr_ready(buf_intake_wr_ready),
    .op_doorbell_valid  (op_doorbell_valid),
    .exec_err_valid     (exec_err_valid),
    .exec_err_q_in_ready(exec_err_q_in_ready)
);
