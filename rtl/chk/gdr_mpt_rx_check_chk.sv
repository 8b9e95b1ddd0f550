// Receive rkey check checker

module gdr_mpt_rx_check_chk #(
    parameter  int LATENCY   = 3,
    parameter  int OUT_DEPTH = 4,
    localparam int COUNT_W   = $clog2(OUT_DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               accept,
    input logic               s1_valid,
    input logic               s2_valid,
    input logic               out_in_ready,
    input logic [COUNT_W-1:0] out_count,
    input logic               rx_ctx_event_valid
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Fixed pipeline: accepted events reach the output FIFO one cycle before the latency
  pipeline_fixed :
  assert property (@(posedge clk) disable iff (checks_off) accept |-> ##(LATENCY-1) s2_valid);

  stage_one_from_accept :
  assert property (@(posedge clk) disable iff (checks_off) s1_valid == $past(accept));

  fifo_never_full_on_push :
  assert property (@(posedge clk) disable iff (checks_off) s2_valid |-> out_in_ready);

  credit_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      32'(out_count) + 32'(s1_valid) + 32'(s2_valid) <= OUT_DEPTH);

  // An event meeting an empty FIFO leaves at exactly the stated latency
  empty_path_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      s2_valid && out_count == '0 |=> rx_ctx_event_valid);

endmodule

bind gdr_mpt_rx_check gdr_mpt_rx_check_chk #(
    .LATENCY  (RX_CHECK_LATENCY),
    .OUT_DEPTH(OUT_DEPTH)
) u_gdr_mpt_rx_check_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .accept            (accept),
    .s1_valid          (s1_valid),
    .s2_valid          (s2_valid),
    .out_in_ready      (out_in_ready),
    .out_count         (out_count),
    .rx_ctx_event_valid(rx_ctx_event_valid)
);
