// Scheduler merge checker

module gdr_sched_merge_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    parameter  int NEW_DEPTH   = 32,
    localparam int NEW_COUNT_W = $clog2(NEW_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic intake_take,
    input logic intake_alloc_now,
    input logic buf_intake_wr_ready,
    input logic op_doorbell_valid,
    input logic exec_err_valid,
    input logic exec_err_q_in_ready,
    input logic [NEW_COUNT_W:0] send_in_pipe,
    input logic [NEW_COUNT_W-1:0] new_job_held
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

  // Sends in pipeline B and jobs past it never hold more places than the new-job queue has
  new_job_credit_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      32'(send_in_pipe) + 32'(new_job_held) <= NEW_DEPTH);

endmodule

bind gdr_sched_merge gdr_sched_merge_chk #(
    .NEW_DEPTH(NEW_DEPTH)
) u_gdr_sched_merge_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .intake_take        (intake_take),
    .intake_alloc_now   (intake_alloc_now),
    .buf_intake_wr_ready(buf_intake_wr_ready),
    .op_doorbell_valid  (op_doorbell_valid),
    .exec_err_valid     (exec_err_valid),
    .exec_err_q_in_ready(exec_err_q_in_ready),
    .send_in_pipe       (send_in_pipe),
    .new_job_held       (new_job_held)
);
