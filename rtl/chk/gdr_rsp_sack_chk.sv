// SACK range search checker

module gdr_rsp_sack_chk
  import gdr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         sack_seq_ack_push,
    input gdr_ack_req_t sack_seq_ack_req
);

  logic                   checks_off;
  logic                   unused_fields;
  logic [SACK_RANGES-1:0] range_used;
  logic [SACK_RANGES-1:0] range_above;
  logic [SACK_RANGES-1:0] range_ordered;
  logic [      PSN_W-1:0] range_first   [SACK_RANGES];
  logic [      PSN_W-1:0] range_last    [SACK_RANGES];

  assign checks_off = !rst_n;
  assign unused_fields = ^sack_seq_ack_req;

  // Each range as distances above cum_psn, range 1 in sack[3]
  always_comb begin
    for (int r = 0; r < SACK_RANGES; r++) begin
      range_used[r] = (32'(r) < 32'(sack_seq_ack_req.sack_count));
      range_first[r] = sack_seq_ack_req.sack[SACK_RANGES-1-r].start - sack_seq_ack_req.cum_psn;
      range_last[r] = range_first[r] + PSN_W'(sack_seq_ack_req.sack[SACK_RANGES-1-r].len_m1);
      range_above[r] = !range_used[r] ||
          ((range_first[r] >= 24'd2) && (range_last[r] <= 24'(WINDOW)));
      range_ordered[r] = (r == 0) || !range_used[r] || (range_first[r] > range_last[r-1] + 24'd1);
    end
  end

  // At most four ranges, above the first hole, apart and in PSN order
  count_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      sack_seq_ack_push |-> sack_seq_ack_req.sack_count <= 8'(SACK_RANGES));

  ranges_above :
  assert property (@(posedge clk) disable iff (checks_off)
      sack_seq_ack_push && (sack_seq_ack_req.opcode == OP_ACK) |-> &range_above);

  ranges_ordered :
  assert property (@(posedge clk) disable iff (checks_off)
      sack_seq_ack_push && (sack_seq_ack_req.opcode == OP_ACK) |-> &range_ordered);

  // Interesting cases reached
  four_ranges :
  cover property (@(posedge clk) disable iff (checks_off)
      sack_seq_ack_push && (sack_seq_ack_req.sack_count == 8'(SACK_RANGES)));

endmodule

bind gdr_rsp_sack gdr_rsp_sack_chk u_gdr_rsp_sack_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sack_seq_ack_push(sack_seq_ack_push),
    .sack_seq_ack_req (sack_seq_ack_req)
);
