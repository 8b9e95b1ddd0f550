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

    // Jobs as they are made: new packets at the execute stage, ranges as the request table
    // offers them, retransmissions as the retransmission unit queues them
    input logic             exec_order_new_valid,
    input logic [QPN_W-1:0] exec_order_new_qpn,
    input logic             rereq_order_offer_valid,
    input logic [QPN_W-1:0] rereq_order_offer_qpn,
    input logic             retx_order_push_valid,
    input logic [QPN_W-1:0] retx_order_push_qpn,

    // Ranges leaving the execute stage, kept or dropped
    input logic             exec_order_rereq_seen,
    input logic             exec_order_rereq_valid,
    input logic [QPN_W-1:0] exec_order_rereq_qpn,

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

  // One range waits at the offer beside those issued into pipeline B
  localparam int PIPE_DEPTH = REREQ_DEPTH + 1;

  // Number the jobs: retransmission, then range, then new packet in one cycle
  logic     [ORDER_SEQ_W-1:0] seq_next;
  tx_mark_t                   retx_mark;
  tx_mark_t                   offer_mark;
  tx_mark_t                   local_mark;

  assign retx_mark.qpn  = retx_order_push_qpn;
  assign retx_mark.seq  = seq_next;
  assign offer_mark.qpn = rereq_order_offer_qpn;
  assign offer_mark.seq = seq_next + ORDER_SEQ_W'(retx_order_push_valid);
  assign local_mark.qpn = exec_order_new_qpn;
  assign local_mark.seq = offer_mark.seq + ORDER_SEQ_W'(rereq_order_offer_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next <= '0;
    end else begin
      seq_next <= seq_next + ORDER_SEQ_W'(retx_order_push_valid) +
          ORDER_SEQ_W'(rereq_order_offer_valid) + ORDER_SEQ_W'(exec_order_new_valid);
    end
  end

  // Ranges between the offer and the execute stage. A range is numbered when the table offers
  // it, while the retransmission unit still declines the round's later jobs of its QP, so a
  // later job of the QP never gets an older number. Pipeline B keeps the order of one QP but
  // not across QPs, so the execute stage retires the oldest range of its QP.
  tx_mark_t [PIPE_DEPTH-1:0] pipe_marks;
  logic     [PIPE_DEPTH-1:0] pipe_live;
  logic     [PIPE_DEPTH-1:0] pipe_free_one;
  logic     [PIPE_DEPTH-1:0] pipe_match;
  logic     [PIPE_DEPTH-1:0] pipe_oldest;
  logic                      pipe_room;
  tx_mark_t                  pipe_out;
  tx_mark_t                  new_head;
  tx_mark_t                  retx_head;
  logic                      pipe_holds_new;
  logic                      pipe_holds_retx;

  // Pick the lowest free entry
  always_comb begin
    pipe_free_one = '0;
    pipe_room = 1'b0;
    for (int e = 0; e < PIPE_DEPTH; e++) begin
      if (!pipe_live[e] && !pipe_room) begin
        pipe_free_one[e] = 1'b1;
        pipe_room = 1'b1;
      end
    end
  end

  // Find the oldest entry of the executed range's QP
  always_comb begin
    for (int e = 0; e < PIPE_DEPTH; e++) begin
      pipe_match[e] = pipe_live[e] && (pipe_marks[e].qpn == exec_order_rereq_qpn);
    end
    pipe_oldest = '0;
    pipe_out = '0;
    for (int e = 0; e < PIPE_DEPTH; e++) begin
      logic older_other;
      older_other = 1'b0;
      for (int f = 0; f < PIPE_DEPTH; f++) begin
        if ((f != e) && pipe_match[f] && order_before(pipe_marks[f].seq, pipe_marks[e].seq)) begin
          older_other = 1'b1;
        end
      end
      pipe_oldest[e] = pipe_match[e] && !older_other;
      if (pipe_oldest[e]) pipe_out = pipe_marks[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_live <= '0;
    end else begin
      for (int e = 0; e < PIPE_DEPTH; e++) begin
        if (rereq_order_offer_valid && pipe_free_one[e]) pipe_live[e] <= 1'b1;
        else if (exec_order_rereq_seen && pipe_oldest[e]) pipe_live[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < PIPE_DEPTH; e++) begin
      if (rereq_order_offer_valid && pipe_free_one[e]) pipe_marks[e] <= offer_mark;
    end
  end

  // Compare every range in flight with the waiting jobs
  always_comb begin
    pipe_holds_new  = 1'b0;
    pipe_holds_retx = 1'b0;
    for (int e = 0; e < PIPE_DEPTH; e++) begin
      if (pipe_live[e] && (pipe_marks[e].qpn == new_head.qpn) && order_before(
              pipe_marks[e].seq, new_head.seq
          )) begin
        pipe_holds_new = 1'b1;
      end
      if (pipe_live[e] && (pipe_marks[e].qpn == retx_head.qpn) && order_before(
              pipe_marks[e].seq, retx_head.seq
          )) begin
        pipe_holds_retx = 1'b1;
      end
    end
  end

  // New packets from the execute stage to the front
  logic                   new_valid;
  logic                   new_in_ready;
  logic                   new_almost_full;
  logic [NEW_COUNT_W-1:0] new_count;
  logic                   unused_bits;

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
  logic retx_live;
  logic retx_holds;
  logic retx_held_by_retx;

  gdr_sched_tx_marks #(
      .DEPTH(RETX_DEPTH)
  ) u_retx_marks (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (retx_order_push_valid),
      .push_mark   (retx_mark),
      .pop         (rereq_order_retx_take),
      .head_live   (retx_live),
      .head_mark   (retx_head),
      .waiting     (new_head),
      .holds       (retx_holds),
      .second      (retx_head),
      .second_holds(retx_held_by_retx)
  );

  // Ranges in the range queue
  logic     rereq_live;
  tx_mark_t rereq_head;
  logic     rereq_holds;
  logic     rereq_holds_retx;

  gdr_sched_tx_marks #(
      .DEPTH(REREQ_DEPTH)
  ) u_rereq_marks (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (exec_order_rereq_valid),
      .push_mark   (pipe_out),
      .pop         (rereq_order_range_take),
      .head_live   (rereq_live),
      .head_mark   (rereq_head),
      .waiting     (new_head),
      .holds       (rereq_holds),
      .second      (retx_head),
      .second_holds(rereq_holds_retx)
  );

  // Take the older head into the WQE read. A retransmission also waits for an older range of
  // its QP that is still in pipeline B or queued behind another QP's range.
  logic retx_older;
  logic retx_held;

  assign retx_held = pipe_holds_retx || rereq_holds_retx;
  assign retx_older = retx_live && !retx_held && (!rereq_live || order_before(
      retx_head.seq, rereq_head.seq
  ));
  assign order_rereq_retx_first = retx_live && retx_older;
  assign order_rereq_range_first = rereq_live && !retx_older;

  // Jobs between the merge and the transmit front, in merge order
  logic     read_live;
  tx_mark_t read_head;
  logic     read_holds;
  logic     read_holds_retx;

  gdr_sched_tx_marks #(
      .DEPTH(READ_DEPTH)
  ) u_read_marks (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (rereq_order_retx_take || rereq_order_range_take),
      .push_mark   (rereq_order_retx_take ? retx_head : rereq_head),
      .pop         (front_order_read_take || rereq_order_drop),
      .head_live   (read_live),
      .head_mark   (read_head),
      .waiting     (new_head),
      .holds       (read_holds),
      .second      (retx_head),
      .second_holds(read_holds_retx)
  );

  // The re-read job at the front goes first when it is older than every new packet waiting
  assign order_front_read_first = read_live && (!new_valid || order_before(
      read_head.seq, new_head.seq
  ));

  assign unused_bits = ^{
    new_in_ready,
    new_almost_full,
    new_count,
    read_head.qpn,
    retx_held_by_retx,
    read_holds_retx,
    pipe_room
  };

  // A new packet waits while an older retransmission or range of its QP is on its way
  assign order_front_new_held = retx_holds || rereq_holds || read_holds || pipe_holds_new;

endmodule
