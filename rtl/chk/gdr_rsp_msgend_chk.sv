// Responder message-end records checker

module gdr_rsp_msgend_chk
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   active,
    input logic                   taken,
    input logic [        POS_W:0] alloc,
    input logic [  END_SLOTS-1:0] passed,
    input logic [  END_SLOTS-1:0] match,
    input logic                   fill,
    input logic                   emit_s1,
    input logic [END_RECORDS-1:0] free_q,
    input logic [END_COUNT_W-1:0] free_count_q
);

  logic checks_off;

  assign checks_off = !rst_n;

  // An advance passes at most one held message end. Outside an operation the slot row and the
  // advance flag are stale register contents, so only an operation is checked.
  one_passed :
  assert property (@(posedge clk) disable iff (checks_off) active |-> $onehot0(passed));

  // A PSN holds at most one record
  one_match :
  assert property (@(posedge clk) disable iff (checks_off) active |-> $onehot0(match));

  // A record is taken only from the free ones, and the count follows them
  take_free :
  assert property (@(posedge clk) disable iff (checks_off) taken |-> alloc[POS_W]);

  count_matches :
  assert property (@(posedge clk) disable iff (checks_off) free_count_q == END_COUNT_W'($countones(
      free_q
  )));

  // A record is filled and passed in different operations
  fill_or_emit :
  assert property (@(posedge clk) disable iff (checks_off) !(fill && emit_s1));

  // Interesting cases reached
  pool_kept :
  cover property (@(posedge clk) disable iff (checks_off) free_count_q == END_COUNT_W'(1));

  record_passed :
  cover property (@(posedge clk) disable iff (checks_off) emit_s1);

endmodule

bind gdr_rsp_msgend gdr_rsp_msgend_chk u_gdr_rsp_msgend_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .active      (active),
    .taken       (taken),
    .alloc       (alloc),
    .passed      (passed),
    .match       (match),
    .fill        (fill),
    .emit_s1     (emit_s1),
    .free_q      (free_q),
    .free_count_q(free_count_q)
);
