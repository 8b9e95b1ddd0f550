// Scheduler execute stage checker

module gdr_sched_exec_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // the execute bundle and the next REQ are passed whole
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ctx_exec_b_valid,
    input gdr_pb_exec_t              ctx_exec_b,
    input gdr_req_t                  sched_ctx_req_next,
    input logic                      send,
    input logic                      last,
    input logic         [PLEN_W-1:0] pay_len,
    input logic         [PLEN_W-1:0] mtu,
    input logic                      idle,
    input logic                      timer_sched_alloc_valid,
    input logic                      sched_timer_alloc_valid,
    input logic                      rd_op,
    input logic                      rd_atomic,
    input logic                      rd_window_closed,
    input logic                      is_rereq,
    input logic                      rdreq_sched_alloc_valid,
    input logic                      sched_rdreq_alloc_valid,
    input logic                      is_send,
    input send_aux_t                 send_aux
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic checks_off;

  assign checks_off = !rst_n;

  // A packet carries at most one MTU, and exactly one MTU unless it ends its message
  packet_size :
  assert property (@(posedge clk) disable iff (checks_off)
      send && !rd_op |-> (pay_len <= mtu) && (last || (pay_len == mtu)));

  // A READ or atomic request carries no payload and takes an offered request entry
  rd_request_shape :
  assert property (@(posedge clk) disable iff (checks_off)
      send && rd_op |-> (pay_len == '0) && sched_rdreq_alloc_valid);

  rd_entry_offered :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_rdreq_alloc_valid |-> send && rd_op && rdreq_sched_alloc_valid);

  // Atomic k + 4 never leaves while the window on atomic k is closed
  atomic_window_kept :
  assert property (@(posedge clk) disable iff (checks_off) send && rd_atomic |-> !rd_window_closed);

  // A missing range takes no PSN and changes nothing in REQ
  rereq_keeps_req :
  assert property (@(posedge clk) disable iff (checks_off)
      is_rereq |-> (sched_ctx_req_next == ctx_exec_b.req) && !send && !sched_rdreq_alloc_valid);

  // A send takes one PSN and keeps the window rule
  send_takes_psn :
  assert property (@(posedge clk) disable iff (checks_off)
      send |-> (sched_ctx_req_next.next_psn == ctx_exec_b.req.next_psn + 1'b1) &&
      gdr_req_window_open(
      ctx_exec_b.req
  ) && sched_ctx_req_next.outstanding);

  // A send holds a timer entry, taking an offered one only when it has none
  send_holds_timer :
  assert property (@(posedge clk) disable iff (checks_off)
      send |-> sched_ctx_req_next.timer_valid &&
      (ctx_exec_b.req.timer_valid || sched_timer_alloc_valid));

  timer_take_offered :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_timer_alloc_valid |-> send && timer_sched_alloc_valid && !ctx_exec_b.req.timer_valid);

  // Behind outstanding packets a send leaves the deadline and the oldest fields alone
  deadline_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      send && !idle && ctx_exec_b.req.timer_valid |->
      (sched_ctx_req_next.deadline == ctx_exec_b.req.deadline) &&
      (sched_ctx_req_next.oldest_psn == ctx_exec_b.req.oldest_psn) &&
      (sched_ctx_req_next.oldest_wqe == ctx_exec_b.req.oldest_wqe) &&
      (sched_ctx_req_next.oldest_start == ctx_exec_b.req.oldest_start));

  // A doorbell never moves the producer index backwards
  producer_forward :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_exec_b_valid && (ctx_exec_b.op.kind == PB_SQ_DB) |->
      !producer_newer(
      ctx_exec_b.req.sq_producer, sched_ctx_req_next.sq_producer
  ));

  // A turn meets its QP in the slot it was issued for, because the slot stays pinned from the
  // turn to its execute stage
  turn_in_its_slot :
  assert property (@(posedge clk) disable iff (checks_off)
      is_send |-> send_aux.slot == ctx_exec_b.slot);

  message_end_seen :
  cover property (@(posedge clk) disable iff (checks_off) send && last);

  timer_taken_seen :
  cover property (@(posedge clk) disable iff (checks_off) sched_timer_alloc_valid);

  atomic_held_seen :
  cover property (@(posedge clk) disable iff (checks_off) rd_window_closed && !send);

  rereq_seen :
  cover property (@(posedge clk) disable iff (checks_off) is_rereq);

endmodule

bind gdr_sched_exec gdr_sched_exec_chk u_gdr_sched_exec_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctx_exec_b_valid       (ctx_exec_b_valid),
    .ctx_exec_b             (ctx_exec_b),
    .sched_ctx_req_next     (sched_ctx_req_next),
    .send                   (send),
    .last                   (last),
    .pay_len                (pay_len),
    .mtu                    (mtu),
    .idle                   (idle),
    .timer_sched_alloc_valid(timer_sched_alloc_valid),
    .sched_timer_alloc_valid(sched_timer_alloc_valid),
    .rd_op                  (rd_op),
    .rd_atomic              (rd_atomic),
    .rd_window_closed       (rd_window_closed),
    .is_rereq               (is_rereq),
    .rdreq_sched_alloc_valid(rdreq_sched_alloc_valid),
    .sched_rdreq_alloc_valid(sched_rdreq_alloc_valid),
    .is_send                (is_send),
    .send_aux               (send_aux)
);
