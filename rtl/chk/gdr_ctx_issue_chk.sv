// Context pipeline issue slot checker

module gdr_ctx_issue_chk (
    input logic clk,
    input logic rst_n,
    input logic parser_valid,
    input logic guaranteed_any,
    input logic clients_waiting,
    input logic reserved,
    input logic run_spent,
    input logic take_internal,
    input logic take_replay,
    input logic take_parser,
    input logic take_guaranteed
);

  logic checks_off;

  assign checks_off = !rst_n;

  // One operation a slot
  one_take :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {take_internal, take_replay, take_parser, take_guaranteed}
  ));

  // The parser never takes a fourth contended slot in a row
  parser_run_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      parser_valid && guaranteed_any && run_spent |-> take_guaranteed);

  // The reserved cycle stays away from the parser while a client waits without room
  reserved_not_parser :
  assert property (@(posedge clk) disable iff (checks_off)
      reserved && clients_waiting && !guaranteed_any |-> !take_parser);

endmodule

bind gdr_ctx_issue gdr_ctx_issue_chk u_gdr_ctx_issue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .parser_valid   (parser_valid),
    .guaranteed_any (guaranteed_any),
    .clients_waiting(clients_waiting),
    .reserved       (reserved),
    .run_spent      (run_spent),
    .take_internal  (take_internal),
    .take_replay    (take_replay),
    .take_parser    (take_parser),
    .take_guaranteed(take_guaranteed)
);
