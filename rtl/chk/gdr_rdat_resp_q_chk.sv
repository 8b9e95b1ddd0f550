// Response queue checker

module gdr_rdat_resp_q_chk
  import gdr_pkg::*;
#(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic         [COUNT_W-1:0] count,
    input logic                       flush_valid,
    input logic         [  QPN_W-1:0] flush_qpn,
    input logic                       out_valid,
    input logic                       out_ready,
    input gdr_tx_desc_t               out_desc,
    input logic                       drop_valid
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Occupancy
  no_overflow :
  assert property (@(posedge clk) disable iff (checks_off) push |-> count < COUNT_W'(DEPTH));

  count_in_range :
  assert property (@(posedge clk) disable iff (checks_off) count <= COUNT_W'(DEPTH));

  // An offered response stays offered, unchanged
  out_held :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && !out_ready |=> out_valid && $stable(
      out_desc
  ));

  // A response of a flushed QP is never newly offered
  flushed_not_offered :
  assert property (@(posedge clk) disable iff (checks_off) !$past(
      out_valid && !out_ready
  ) && out_valid |-> !(flush_valid && out_desc.qpn == flush_qpn));

  one_way_out :
  assert property (@(posedge clk) disable iff (checks_off) !(out_valid && drop_valid));

endmodule

bind gdr_rdat_resp_q gdr_rdat_resp_q_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_gdr_rdat_resp_q_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .count      (count),
    .flush_valid(flush_valid),
    .flush_qpn  (flush_qpn),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_desc   (out_desc),
    .drop_valid (drop_valid)
);
