// Transmit order place table checker

module gdr_sched_tx_holds_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    parameter int DEPTH = HOLD_DEPTH
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       open_valid,
    input logic                       close_valid,
    input logic                       holds_full,
    input logic     [      DEPTH-1:0] live,
    input logic     [      DEPTH-1:0] close_match,
    input tx_mark_t [      DEPTH-1:0] marks,
    input logic     [ORDER_SEQ_W-1:0] next_seq
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Every place finds a free entry
  open_room :
  assert property (@(posedge clk) disable iff (checks_off) open_valid |-> !holds_full);

  // Every close frees exactly one held place
  close_known :
  assert property (@(posedge clk) disable iff (checks_off) close_valid |-> $onehot(close_match));

  // A place is freed before the numbering moves half the sequence space past it, or the order
  // compares would read it as younger than every job. The open mark carries the next number in
  // every cycle, taken or not.
  for (genvar e = 0; e < DEPTH; e++) begin : g_window
    logic [ORDER_SEQ_W-1:0] age;

    assign age = next_seq - marks[e].seq;

    window :
    assert property (@(posedge clk) disable iff (checks_off) live[e] |-> !age[ORDER_SEQ_W-1]);
  end

  held_seen :
  cover property (@(posedge clk) disable iff (checks_off) live != '0);

endmodule

bind gdr_sched_tx_holds gdr_sched_tx_holds_chk #(
    .DEPTH(DEPTH)
) u_gdr_sched_tx_holds_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .open_valid (open_valid),
    .close_valid(close_valid),
    .holds_full (holds_full),
    .live       (live),
    .close_match(close_match),
    .marks      (marks),
    .next_seq   (open_mark.seq)
);
