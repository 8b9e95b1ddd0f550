// Outstanding-request table response check checker

module gdr_read_req_resp_chk (
    input logic clk,
    input logic rst_n,
    input logic s1_place,
    input logic place_in_ready,
    input logic s1_walk,
    input logic walk_in_ready,
    input logic s1_is_tail,
    input logic s1_is_head,
    input logic open_valid_q
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Queues are reserved before an operation enters stage 1
  place_room :
  assert property (@(posedge clk) disable iff (checks_off) s1_place |-> place_in_ready);

  walk_room :
  assert property (@(posedge clk) disable iff (checks_off) s1_walk |-> walk_in_ready);

  // HEAD and TAIL alternate in the response stream
  tail_after_head :
  assert property (@(posedge clk) disable iff (checks_off) s1_is_tail |-> open_valid_q);

  head_after_tail :
  assert property (@(posedge clk) disable iff (checks_off) s1_is_head |-> !open_valid_q);

endmodule

bind gdr_read_req_resp gdr_read_req_resp_chk u_gdr_read_req_resp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s1_place      (s1_place),
    .place_in_ready(place_in_ready),
    .s1_walk       (s1_walk),
    .walk_in_ready (walk_in_ready),
    .s1_is_tail    (s1_is_tail),
    .s1_is_head    (s1_is_head),
    .open_valid_q  (open_valid_q)
);
