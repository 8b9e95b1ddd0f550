// Placement request front end checker

module gdr_place_front_chk #(
    parameter  int XLATE_DEPTH = 16,
    localparam int CREDIT_W    = $clog2(XLATE_DEPTH + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                rdreq_place_req_valid,
    input logic                rdreq_place_req_ready,
    input logic                rdreq_turn,
    input logic                seg_load,
    input logic                take_rdreq,
    input logic                rspseq_take,
    input logic                cell_drop_ready,
    input logic                seg_valid_q,
    input logic                seg_two_q,
    input logic                seg_piece_q,
    input logic                xlate_issue,
    input logic [CREDIT_W-1:0] xlate_credit_q
);

  logic checks_off;

  assign checks_off = !rst_n;

  // The table's request is taken exactly when its handshake completes
  rdreq_taken_on_handshake :
  assert property (@(posedge clk) disable iff (checks_off)
      (seg_load && take_rdreq) == (rdreq_place_req_valid && rdreq_place_req_ready));

  // The segment register takes at most one request a cycle
  one_source_a_cycle :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {take_rdreq && seg_load, rspseq_take, cell_drop_ready}
  ));

  // Only a segment that crosses a page issues a second translation
  second_piece_crosses :
  assert property (@(posedge clk) disable iff (checks_off)
      seg_piece_q |-> seg_valid_q && seg_two_q);

  issue_with_credit :
  assert property (@(posedge clk) disable iff (checks_off) xlate_issue |-> xlate_credit_q != '0);

  credits_bounded :
  assert property (@(posedge clk) disable iff (checks_off) 32'(xlate_credit_q) <= XLATE_DEPTH);

  // The table's request waits for a held request's turn
  rdreq_yields_seen :
  cover property (@(posedge clk) disable iff (checks_off)
      rdreq_place_req_valid && seg_load && !rdreq_turn);

endmodule

bind gdr_place_front gdr_place_front_chk #(
    .XLATE_DEPTH(XLATE_DEPTH)
) u_gdr_place_front_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rdreq_place_req_valid(rdreq_place_req_valid),
    .rdreq_place_req_ready(rdreq_place_req_ready),
    .rdreq_turn           (rdreq_turn),
    .seg_load             (seg_load),
    .take_rdreq           (take_rdreq),
    .rspseq_take          (rspseq_take),
    .cell_drop_ready      (cell_drop_ready),
    .seg_valid_q          (seg_valid_q),
    .seg_two_q            (seg_two_q),
    .seg_piece_q          (seg_piece_q),
    .xlate_issue          (xlate_issue),
    .xlate_credit_q       (xlate_credit_q)
);
