// Range re-request checker

module gdr_sched_rereq_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_read_req_pkg::*;
#(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    /* verilator lint_off UNUSEDSIGNAL */  // the range and the jobs are passed whole
    input logic                      clk,
    input logic                      rst_n,
    input logic                      rdreq_sched_range_valid,
    input logic                      rdreq_sched_range_ready,
    input ort_range_t                rdreq_sched_range,
    input logic                      rereq_op_valid,
    input logic                      rereq_op_ready,
    input gdr_pb_op_t                rereq_op,
    input logic                      exec_rereq_valid,
    input logic                      exec_rereq_seen,
    input logic                      queue_in_ready,
    input logic        [COUNT_W-1:0] in_pipe,
    input logic        [COUNT_W-1:0] queue_count,
    input logic                      reread_valid,
    input logic                      reread_ready,
    input reread_job_t               reread,
    input logic                      fetch_tx_job_valid,
    input logic                      fetch_tx_job_ready,
    input logic                      rereq_front_job_valid,
    input job_wqe_t                  rereq_front_job,
    input logic                      rdreq_sched_open
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic checks_off;

  assign checks_off = !rst_n;

  // A range is taken exactly when its operation is issued
  range_with_op :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_sched_range_ready |-> rdreq_sched_range_valid && rereq_op_valid && rereq_op_ready);

  // The operation names the range's QP and holds under a stalled valid
  op_names_range :
  assert property (@(posedge clk) disable iff (checks_off)
      rereq_op_valid |-> (rereq_op.kind == PB_SEND) && (rereq_op.qpn == rdreq_sched_range.qpn));

  op_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rereq_op_valid && !rereq_op_ready |=> rereq_op_valid && $stable(
      rereq_op
  ));

  // Every executed range finds room, and the ranges in flight never exceed the queue
  queue_credit :
  assert property (@(posedge clk) disable iff (checks_off) exec_rereq_valid |-> queue_in_ready);

  ranges_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      (COUNT_W + 1)'(in_pipe) + (COUNT_W + 1)'(queue_count) <= (COUNT_W + 1)'(DEPTH));

  seen_in_pipe :
  assert property (@(posedge clk) disable iff (checks_off) exec_rereq_seen |-> (in_pipe != '0));

  // A job offered for its WQE read holds until it is taken
  job_held :
  assert property (@(posedge clk) disable iff (checks_off)
      reread_valid && !reread_ready |=> reread_valid && $stable(
      reread
  ));

  // Only a range of a request the table still waits for reaches the transmit side
  front_job_live :
  assert property (@(posedge clk) disable iff (checks_off)
      rereq_front_job_valid |-> !rereq_front_job.rd.valid ||
      (rereq_front_job.rd.rereq && rdreq_sched_open));

  front_job_pops :
  assert property (@(posedge clk) disable iff (checks_off)
      fetch_tx_job_ready |-> fetch_tx_job_valid);

  stale_range_dropped :
  cover property (@(posedge clk) disable iff (checks_off)
      fetch_tx_job_valid && fetch_tx_job_ready && !rereq_front_job_valid);

  rereq_job_seen :
  cover property (@(posedge clk) disable iff (checks_off)
      reread_valid && reread_ready && reread.rd.rereq);

endmodule

bind gdr_sched_rereq gdr_sched_rereq_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_gdr_sched_rereq_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rdreq_sched_range_valid(rdreq_sched_range_valid),
    .rdreq_sched_range_ready(rdreq_sched_range_ready),
    .rdreq_sched_range      (rdreq_sched_range),
    .rereq_op_valid         (rereq_op_valid),
    .rereq_op_ready         (rereq_op_ready),
    .rereq_op               (rereq_op),
    .exec_rereq_valid       (exec_rereq_valid),
    .exec_rereq_seen        (exec_rereq_seen),
    .queue_in_ready         (queue_in_ready),
    .in_pipe                (in_pipe),
    .queue_count            (queue_count),
    .reread_valid           (reread_valid),
    .reread_ready           (reread_ready),
    .reread                 (reread),
    .fetch_tx_job_valid     (fetch_tx_job_valid),
    .fetch_tx_job_ready     (fetch_tx_job_ready),
    .rereq_front_job_valid  (rereq_front_job_valid),
    .rereq_front_job        (rereq_front_job),
    .rdreq_sched_open       (rdreq_sched_open)
);
