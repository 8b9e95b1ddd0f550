// Places held in the transmit job order

module gdr_sched_tx_holds
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    parameter int DEPTH = HOLD_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Place taken by a lookup, under the job number of its push
    input logic     open_valid,
    input tx_mark_t open_mark,

    // Place freed by the request table once every range that fills it has been made
    input logic                   close_valid,
    input logic [ORDER_SEQ_W-1:0] close_seq,

    // Whether an older place of each waiting job's QP is held
    input  tx_mark_t retx_waiting,
    output logic     retx_held,
    input  tx_mark_t new_waiting,
    output logic     new_held
);

  localparam int INDEX_W = $clog2(DEPTH);

  tx_mark_t [  DEPTH-1:0] marks;
  logic     [  DEPTH-1:0] live;
  logic     [  DEPTH-1:0] close_match;
  logic     [INDEX_W-1:0] free_index;
  logic                   holds_full;

  // Find the first free entry
  always_comb begin
    free_index = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (!live[e]) free_index = INDEX_W'(e);
    end
  end

  assign holds_full = &live;

  // Match the close against every held place
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      close_match[e] = live[e] && close_valid && (marks[e].seq == close_seq);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (open_valid && !holds_full && (free_index == INDEX_W'(e))) live[e] <= 1'b1;
        else if (close_match[e]) live[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_valid && !holds_full) marks[free_index] <= open_mark;
  end

  // Compare every held place with the waiting jobs
  always_comb begin
    retx_held = 1'b0;
    new_held  = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      if (live[e] && (marks[e].qpn == retx_waiting.qpn) && order_before(
              marks[e].seq, retx_waiting.seq
          )) begin
        retx_held = 1'b1;
      end
      if (live[e] && (marks[e].qpn == new_waiting.qpn) && order_before(
              marks[e].seq, new_waiting.seq
          )) begin
        new_held = 1'b1;
      end
    end
  end

endmodule
