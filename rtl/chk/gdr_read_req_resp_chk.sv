// Outstanding-request table response check checker

module gdr_read_req_resp_chk
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s1_place,
    input logic                   place_in_ready,
    input logic                   s1_walk,
    input logic                   walk_in_ready,
    input logic                   rewalk_push,
    input logic                   rewalk_in_ready,
    input logic                   rewalk_valid,
    input logic                   s1_rewalk_q,
    input logic                   s1_is_tail,
    input logic                   s1_is_head,
    input logic                   s1_is_full,
    input logic                   s1_head_accept,
    input logic [      ORT_W-1:0] s1_entry_q,
    input logic [      QPN_W-1:0] s1_qpn,
    input logic [ORT_ENTRIES-1:0] open_q
);

  logic checks_off;
  logic open_qp_q  [2**QPN_W];
  logic open_here;

  assign checks_off = !rst_n;
  assign open_here  = open_qp_q[s1_qpn];

  // Track the response of each QP between its HEAD and its TAIL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < 2 ** QPN_W; q++) open_qp_q[q] <= 1'b0;
    end else if (s1_is_head || s1_is_tail) begin
      open_qp_q[s1_qpn] <= s1_is_head;
    end
  end

  // Queues are reserved before an operation enters stage 1
  place_room :
  assert property (@(posedge clk) disable iff (checks_off) s1_place |-> place_in_ready);

  rewalk_room :
  assert property (@(posedge clk) disable iff (checks_off) rewalk_push |-> rewalk_in_ready);

  // No walk passes an earlier deferred one
  walk_after_deferred :
  assert property (@(posedge clk) disable iff (checks_off)
      s1_walk && !s1_rewalk_q |-> !rewalk_valid);

  walk_room :
  assert property (@(posedge clk) disable iff (checks_off) s1_walk |-> walk_in_ready);

  // HEAD and TAIL alternate in the response stream of each QP. Other QPs' responses may come
  // between them.
  tail_after_head :
  assert property (@(posedge clk) disable iff (checks_off) s1_is_tail |-> open_here);

  head_after_tail :
  assert property (@(posedge clk) disable iff (checks_off) (s1_is_head || s1_is_full) |->
      !open_here);

  // An entry holds at most one accepted HEAD
  entry_open_once :
  assert property (@(posedge clk) disable iff (checks_off) s1_head_accept |-> !open_q[s1_entry_q]);

endmodule

bind gdr_read_req_resp gdr_read_req_resp_chk u_gdr_read_req_resp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s1_place      (s1_place),
    .place_in_ready(place_in_ready),
    .s1_walk       (s1_walk),
    .walk_in_ready  (walk_in_ready),
    .rewalk_push    (rewalk_push),
    .rewalk_in_ready(rewalk_in_ready),
    .rewalk_valid   (rewalk_valid),
    .s1_rewalk_q    (s1_rewalk_q),
    .s1_is_tail    (s1_is_tail),
    .s1_is_head    (s1_is_head),
    .s1_is_full    (s1_is_full),
    .s1_head_accept(s1_head_accept),
    .s1_entry_q    (s1_entry_q),
    .s1_qpn        (s1_event_q.qpn),
    .open_q        (open_q)
);
