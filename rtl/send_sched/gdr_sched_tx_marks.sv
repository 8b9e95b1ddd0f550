// Queue of transmit order marks

module gdr_sched_tx_marks
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic     push,
    input tx_mark_t push_mark,
    input logic     pop,

    output logic     head_live,
    output tx_mark_t head_mark,

    // Whether an older mark of the waiting job's QP is queued
    input  tx_mark_t waiting,
    output logic     holds
);

  localparam int INDEX_W = $clog2(DEPTH);

  tx_mark_t [  DEPTH-1:0] marks;
  logic     [  DEPTH-1:0] live;
  logic     [INDEX_W-1:0] head;
  logic     [INDEX_W-1:0] tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      head <= '0;
      tail <= '0;
    end else begin
      if (push) tail <= tail + 1'b1;
      if (pop) head <= head + 1'b1;
      for (int e = 0; e < DEPTH; e++) begin
        if (push && (tail == INDEX_W'(e))) live[e] <= 1'b1;
        else if (pop && (head == INDEX_W'(e))) live[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) marks[tail] <= push_mark;
  end

  assign head_live = live[head];
  assign head_mark = marks[head];

  // Compare every queued mark with the waiting one
  always_comb begin
    holds = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      if (live[e] && (marks[e].qpn == waiting.qpn) && order_before(marks[e].seq, waiting.seq)) begin
        holds = 1'b1;
      end
    end
  end

endmodule
