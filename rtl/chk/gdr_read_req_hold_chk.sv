// Request table hold checker

module gdr_read_req_hold_chk
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [ORT_ENTRIES-1:0][ORT_GEN_W-1:0] gen_q,
    input logic                                  s1_hold_valid,
    input logic                                  s1_hold_walk,
    input logic [      ORT_W-1:0]                s1_hold_entry,
    input logic                                  s1_release,
    input logic [ORT_ENTRIES-1:0]                hold_q,
    input logic [ORT_ENTRIES-1:0][ORT_GEN_W-1:0] hold_gen_q,
    input logic [ORT_ENTRIES-1:0]                next_q
);

  logic checks_off;

  assign checks_off = !rst_n;

  // A walked lookup lets its hold go at once only when its entry keeps a hold of the same request
  // or already queues one
  walked_hold_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      s1_hold_valid && s1_hold_walk && s1_release |->
          (hold_gen_q[s1_hold_entry] == gen_q[s1_hold_entry]) || next_q[s1_hold_entry]);

  // A hold is queued only behind a hold that the entry keeps
  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_next
    next_behind_hold :
    assert property (@(posedge clk) disable iff (checks_off) next_q[e] |-> hold_q[e]);
  end

  next_seen :
  cover property (@(posedge clk) disable iff (checks_off) |next_q);

endmodule

bind gdr_read_req_hold gdr_read_req_hold_chk u_gdr_read_req_hold_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .gen_q        (gen_q),
    .s1_hold_valid(s1_hold_valid),
    .s1_hold_walk (s1_hold_walk),
    .s1_hold_entry(s1_hold_entry),
    .s1_release   (s1_release),
    .hold_q       (hold_q),
    .hold_gen_q   (hold_gen_q),
    .next_q       (next_q)
);
