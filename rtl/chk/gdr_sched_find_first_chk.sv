// Find-first checker

module gdr_sched_find_first_chk #(
    parameter int N = 1024,
    localparam int INDEX_W = $clog2(N)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] request,
    input logic               pick_valid,
    input logic [INDEX_W-1:0] pick_index
);

  logic checks_off;

  assign checks_off = !rst_n;

  // A pick always names a live request
  pick_requested :
  assert property (@(posedge clk) disable iff (checks_off) pick_valid |-> request[pick_index]);

  // A request standing for two cycles is picked from
  no_idle_with_request :
  assert property (@(posedge clk) disable iff (checks_off) (request != '0) ##1 $stable(
      request
  ) |-> pick_valid);

endmodule

bind gdr_sched_find_first gdr_sched_find_first_chk #(
    .N(N)
) u_gdr_sched_find_first_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (request),
    .pick_valid(pick_valid),
    .pick_index(pick_index)
);
