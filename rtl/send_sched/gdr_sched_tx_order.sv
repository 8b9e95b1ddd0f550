// Transmit job order per QP

module gdr_sched_tx_order
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    parameter int RETX_DEPTH  = 32,
    parameter int REREQ_DEPTH = 4,
    parameter int READ_DEPTH  = 8,
    parameter int NEW_DEPTH   = 64
) (
    input logic clk,
    input logic rst_n,

    // Jobs as they are made: new packets and ranges at the execute stage, retransmissions
    // as the retransmission unit queues them
    input logic             exec_order_new_valid,
    input logic [QPN_W-1:0] exec_order_new_qpn,
    input logic             exec_order_rereq_valid,
    input logic [QPN_W-1:0] exec_order_rereq_qpn,
    input logic             retx_order_push_valid,
    input logic             retx_order_push_hold,
    input logic [QPN_W-1:0] retx_order_push_qpn,

    // Number that a push of the retransmission unit takes in this cycle
    output logic [ORDER_SEQ_W-1:0] order_retx_push_seq,

    // Places of lookups, filled by their ranges and freed by the request table
    input gdr_hold_t                   exec_order_rereq_hold,
    input logic                        rdreq_order_done_valid,
    input logic      [ORDER_SEQ_W-1:0] rdreq_order_done_seq,

    // Merge of retransmissions and ranges ahead of the WQE read
    input  logic rereq_order_retx_take,
    input  logic rereq_order_range_take,
    output logic order_rereq_retx_first,
    output logic order_rereq_range_first,

    // Jobs that leave the re-read path without a record
    input logic rereq_order_drop,

    // Pick at the transmit front
    input  logic front_order_new_take,
    input  logic front_order_read_take,
    output logic order_front_read_first,
    output logic order_front_new_held
);

  localparam int NEW_COUNT_W = $clog2(NEW_DEPTH + 1);

  // Number the jobs, the retransmission first when two are made in one cycle. A range that
  // fills a lookup's place takes the number of the place and no new one.
  logic     [ORDER_SEQ_W-1:0] seq_next;
  tx_mark_t                   retx_mark;
  tx_mark_t                   local_mark;
  logic                       local_valid;
  logic                       range_placed;
  logic                       retx_job_push;
  logic                       retx_hold_push;

  assign range_placed = exec_order_rereq_valid && exec_order_rereq_hold.valid;
  assign local_valid = exec_order_new_valid || (exec_order_rereq_valid && !range_placed);
  assign retx_job_push = retx_order_push_valid && !retx_order_push_hold;
  assign retx_hold_push = retx_order_push_valid && retx_order_push_hold;
  assign retx_mark.qpn = retx_order_push_qpn;
  assign retx_mark.seq = seq_next;
  assign local_mark.qpn = exec_order_new_valid ? exec_order_new_qpn : exec_order_rereq_qpn;
  assign local_mark.seq = range_placed ? exec_order_rereq_hold.seq :
      seq_next + ORDER_SEQ_W'(retx_order_push_valid);
  assign order_retx_push_seq = seq_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next <= '0;
    end else begin
      seq_next <= seq_next + ORDER_SEQ_W'(retx_order_push_valid) + ORDER_SEQ_W'(local_valid);
    end
  end

  // New packets from the execute stage to the front
  logic                       new_valid;
  tx_mark_t                   new_head;
  logic                       new_in_ready;
  logic                       new_almost_full;
  logic     [NEW_COUNT_W-1:0] new_count;
  logic                       unused_bits;

  gdr_fifo #(
      .T    (tx_mark_t),
      .DEPTH(NEW_DEPTH)
  ) u_new_marks (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (exec_order_new_valid),
      .in_ready   (new_in_ready),
      .in_data    (local_mark),
      .out_valid  (new_valid),
      .out_ready  (front_order_new_take),
      .out_data   (new_head),
      .count      (new_count),
      .almost_full(new_almost_full)
  );


  // Retransmissions in the retransmission unit's job queue
  logic     retx_live;
  tx_mark_t retx_head;
  logic     retx_holds;

  gdr_sched_tx_marks #(
      .DEPTH(RETX_DEPTH)
  ) u_retx_marks (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (retx_job_push),
      .push_mark(retx_mark),
      .pop      (rereq_order_retx_take),
      .head_live(retx_live),
      .head_mark(retx_head),
      .waiting  (new_head),
      .holds    (retx_holds)
  );

  // Ranges in the range queue
  logic     rereq_live;
  tx_mark_t rereq_head;
  logic     rereq_holds;

  gdr_sched_tx_marks #(
      .DEPTH(REREQ_DEPTH)
  ) u_rereq_marks (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (exec_order_rereq_valid),
      .push_mark(local_mark),
      .pop      (rereq_order_range_take),
      .head_live(rereq_live),
      .head_mark(rereq_head),
      .waiting  (new_head),
      .holds    (rereq_holds)
  );

  // Places held for lookups until their ranges are made
  logic retx_held;
  logic new_held;

  gdr_sched_tx_holds #(
      .DEPTH(HOLD_DEPTH)
  ) u_holds (
      .clk         (clk),
      .rst_n       (rst_n),
      .open_valid  (retx_hold_push),
      .open_mark   (retx_mark),
      .close_valid (rdreq_order_done_valid),
      .close_seq   (rdreq_order_done_seq),
      .retx_waiting(retx_head),
      .retx_held   (retx_held),
      .new_waiting (new_head),
      .new_held    (new_held)
  );

  // Take the older head into the WQE read. A retransmission behind a held place of its QP
  // waits, and the range queue never does, because the ranges that free a place may queue
  // behind a younger range of the QP.
  logic retx_older;
  logic retx_free;

  assign retx_free = retx_live && !retx_held;
  assign retx_older = retx_free && (!rereq_live || order_before(retx_head.seq, rereq_head.seq));
  assign order_rereq_retx_first = retx_older;
  assign order_rereq_range_first = rereq_live && !retx_older;

  // Jobs between the merge and the transmit front, in merge order
  logic     read_live;
  tx_mark_t read_head;
  logic     read_holds;

  gdr_sched_tx_marks #(
      .DEPTH(READ_DEPTH)
  ) u_read_marks (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rereq_order_retx_take || rereq_order_range_take),
      .push_mark(rereq_order_retx_take ? retx_head : rereq_head),
      .pop      (front_order_read_take || rereq_order_drop),
      .head_live(read_live),
      .head_mark(read_head),
      .waiting  (new_head),
      .holds    (read_holds)
  );

  // The re-read job at the front goes first when it is older than every new packet waiting,
  // or when the new packet at the head is held. A range takes the old number of its place, so
  // it can reach the re-read queue behind younger jobs of other QPs, and a held new packet
  // that also held those jobs back would never be freed.
  assign order_front_read_first = read_live && (!new_valid || order_front_new_held || order_before(
      read_head.seq, new_head.seq
  ));

  assign unused_bits = ^{new_in_ready, new_almost_full, new_count, read_head.qpn};

  // A new packet waits while an older retransmission, range or held place of its QP is on its
  // way
  assign order_front_new_held = retx_holds || rereq_holds || read_holds || new_held;

endmodule
