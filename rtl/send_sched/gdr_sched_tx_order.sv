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
    input logic [QPN_W-1:0] retx_order_push_qpn,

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

  localparam int SEQ_W = 8;
  localparam int RETX_W = $clog2(RETX_DEPTH);
  localparam int REREQ_W = $clog2(REREQ_DEPTH);
  localparam int READ_W = $clog2(READ_DEPTH);
  localparam int NEW_COUNT_W = $clog2(NEW_DEPTH + 1);

  // Position of a job in the order jobs are made
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [SEQ_W-1:0] seq;
  } mark_t;

  // Sequence b is later than a within half the sequence space
  function automatic logic seq_before(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] d;
    d = b - a;
    return (d != '0) && !d[SEQ_W-1];
  endfunction

  // Sequence numbers, the retransmission first when two jobs are made in one cycle
  logic  [SEQ_W-1:0] seq_next;
  mark_t             retx_mark;
  mark_t             local_mark;
  logic              local_valid;

  assign local_valid = exec_order_new_valid || exec_order_rereq_valid;
  assign retx_mark.qpn = retx_order_push_qpn;
  assign retx_mark.seq = seq_next;
  assign local_mark.qpn = exec_order_new_valid ? exec_order_new_qpn : exec_order_rereq_qpn;
  assign local_mark.seq = seq_next + SEQ_W'(retx_order_push_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next <= '0;
    end else begin
      seq_next <= seq_next + SEQ_W'(retx_order_push_valid) + SEQ_W'(local_valid);
    end
  end

  // Retransmissions in the retransmission unit's job queue
  mark_t [RETX_DEPTH-1:0] retx_marks;
  logic  [RETX_DEPTH-1:0] retx_live;
  logic  [    RETX_W-1:0] retx_head;
  logic  [    RETX_W-1:0] retx_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_live <= '0;
      retx_head <= '0;
      retx_tail <= '0;
    end else begin
      if (retx_order_push_valid) retx_tail <= retx_tail + 1'b1;
      if (rereq_order_retx_take) retx_head <= retx_head + 1'b1;
      for (int e = 0; e < RETX_DEPTH; e++) begin
        if (retx_order_push_valid && (retx_tail == RETX_W'(e))) retx_live[e] <= 1'b1;
        else if (rereq_order_retx_take && (retx_head == RETX_W'(e))) retx_live[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retx_order_push_valid) retx_marks[retx_tail] <= retx_mark;
  end

  // Ranges in the range queue
  mark_t [REREQ_DEPTH-1:0] rereq_marks;
  logic  [REREQ_DEPTH-1:0] rereq_live;
  logic  [    REREQ_W-1:0] rereq_head;
  logic  [    REREQ_W-1:0] rereq_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rereq_live <= '0;
      rereq_head <= '0;
      rereq_tail <= '0;
    end else begin
      if (exec_order_rereq_valid) rereq_tail <= rereq_tail + 1'b1;
      if (rereq_order_range_take) rereq_head <= rereq_head + 1'b1;
      for (int e = 0; e < REREQ_DEPTH; e++) begin
        if (exec_order_rereq_valid && (rereq_tail == REREQ_W'(e))) rereq_live[e] <= 1'b1;
        else if (rereq_order_range_take && (rereq_head == REREQ_W'(e))) rereq_live[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (exec_order_rereq_valid) rereq_marks[rereq_tail] <= local_mark;
  end

  // Take the older head into the WQE read
  logic retx_older;

  assign retx_older = !rereq_live[rereq_head] || seq_before(
      retx_marks[retx_head].seq, rereq_marks[rereq_head].seq
  );
  assign order_rereq_retx_first = retx_live[retx_head] && retx_older;
  assign order_rereq_range_first = rereq_live[rereq_head] && !retx_older;

  // Jobs between the merge and the transmit front, in merge order
  mark_t [READ_DEPTH-1:0] read_marks;
  logic  [READ_DEPTH-1:0] read_live;
  logic  [    READ_W-1:0] read_head;
  logic  [    READ_W-1:0] read_tail;
  logic                   read_push;
  logic                   read_pop;
  mark_t                  read_in;

  assign read_push = rereq_order_retx_take || rereq_order_range_take;
  assign read_pop  = front_order_read_take || rereq_order_drop;
  assign read_in   = rereq_order_retx_take ? retx_marks[retx_head] : rereq_marks[rereq_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_live <= '0;
      read_head <= '0;
      read_tail <= '0;
    end else begin
      if (read_push) read_tail <= read_tail + 1'b1;
      if (read_pop) read_head <= read_head + 1'b1;
      for (int e = 0; e < READ_DEPTH; e++) begin
        if (read_push && (read_tail == READ_W'(e))) read_live[e] <= 1'b1;
        else if (read_pop && (read_head == READ_W'(e))) read_live[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_push) read_marks[read_tail] <= read_in;
  end

  // New packets from the execute stage to the front
  logic new_valid;
  mark_t new_head;
  logic new_in_ready;
  logic new_almost_full;
  logic [NEW_COUNT_W-1:0] new_count;
  logic unused_fifo_status;

  gdr_fifo #(
      .T    (mark_t),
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

  assign unused_fifo_status = ^{new_in_ready, new_almost_full, new_count};

  // The re-read job at the front goes first when it is older than every new packet waiting
  assign order_front_read_first = read_live[read_head] && (!new_valid || seq_before(
      read_marks[read_head].seq, new_head.seq
  ));

  // A new packet waits while an older retransmission or range of its QP is on its way
  function automatic logic holds(mark_t job, logic live, mark_t waiting);
    return live && (job.qpn == waiting.qpn) && seq_before(job.seq, waiting.seq);
  endfunction

  always_comb begin
    order_front_new_held = 1'b0;
    for (int e = 0; e < RETX_DEPTH; e++) begin
      if (holds(retx_marks[e], retx_live[e], new_head)) order_front_new_held = 1'b1;
    end
    for (int e = 0; e < REREQ_DEPTH; e++) begin
      if (holds(rereq_marks[e], rereq_live[e], new_head)) order_front_new_held = 1'b1;
    end
    for (int e = 0; e < READ_DEPTH; e++) begin
      if (holds(read_marks[e], read_live[e], new_head)) order_front_new_held = 1'b1;
    end
  end

endmodule
