// Placement engine checker

module gdr_placement_chk
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rspseq_place_req_valid,
    input logic                          rspseq_place_req_ready,
    input gdr_place_req_t                rspseq_place_req,
    input logic                          ctx_place_drop_valid,
    input logic                          ctx_place_drop_ready,
    input gdr_place_req_t                ctx_place_drop,
    input logic                          rdreq_place_req_valid,
    input logic                          rdreq_place_req_ready,
    input ort_place_t                    rdreq_place_req,
    input logic                          place_mpt_xlate_req_valid,
    input logic                          place_mpt_xlate_req_ready,
    input gdr_xlate_req_t                place_mpt_xlate_req,
    input logic                          mpt_place_xlate_rsp_valid,
    input logic                          result_in_ready,
    input logic                          place_dma_wr_req_valid,
    input logic                          place_dma_wr_req_ready,
    input gdr_dma_req_t                  place_dma_wr_req,
    input logic                          place_dma_wr_data_valid,
    input logic                          place_dma_wr_data_ready,
    input gdr_dma_wdata_t                place_dma_wr_data,
    input logic                          dma_place_wr_done_valid,
    input logic                          done_in_ready,
    input logic                          place_ctx_err_valid,
    input logic                          place_ctx_err_ready,
    input gdr_pa_op_t                    place_ctx_err,
    input logic           [TICKET_W-1:0] place_done_ticket,
    input logic                          track_pop,
    input logic                          track_failed,
    input logic                          track_rdreq
);

  logic checks_off;
  logic [TICKET_W-1:0] tickets_in_q;

  assign checks_off = !rst_n;

  // Handshakes hold until taken
  request_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_place_req_valid && !rspseq_place_req_ready |=>
      rspseq_place_req_valid && $stable(
      rspseq_place_req
  ));

  drop_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_place_drop_valid && !ctx_place_drop_ready |=>
      ctx_place_drop_valid && $stable(
      ctx_place_drop
  ));

  rdreq_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_place_req_valid && !rdreq_place_req_ready |=>
      rdreq_place_req_valid && $stable(
      rdreq_place_req
  ));

  // Only an accepted atomic result carries data
  rdreq_atomic_placed :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_place_req_valid && rdreq_place_req.atomic |-> rdreq_place_req.kind == PL_PLACE);

  xlate_held :
  assert property (@(posedge clk) disable iff (checks_off)
      place_mpt_xlate_req_valid && !place_mpt_xlate_req_ready |=>
      place_mpt_xlate_req_valid && $stable(
      place_mpt_xlate_req
  ));

  write_request_held :
  assert property (@(posedge clk) disable iff (checks_off)
      place_dma_wr_req_valid && !place_dma_wr_req_ready |=>
      place_dma_wr_req_valid && $stable(
      place_dma_wr_req
  ));

  write_data_held :
  assert property (@(posedge clk) disable iff (checks_off)
      place_dma_wr_data_valid && !place_dma_wr_data_ready |=>
      place_dma_wr_data_valid && $stable(
      place_dma_wr_data
  ));

  err_held :
  assert property (@(posedge clk) disable iff (checks_off)
      place_ctx_err_valid && !place_ctx_err_ready |=>
      place_ctx_err_valid && $stable(
      place_ctx_err
  ));

  // Only drops come from the cache
  cache_sends_drops :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_place_drop_valid |-> ctx_place_drop.kind == PL_DROP);

  // Responses without ready always find room
  xlate_result_room :
  assert property (@(posedge clk) disable iff (checks_off)
      mpt_place_xlate_rsp_valid |-> result_in_ready);

  write_done_room :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_place_wr_done_valid |-> done_in_ready);

  // Translations and writes stay inside one 4 KB page
  xlate_in_page :
  assert property (@(posedge clk) disable iff (checks_off)
      place_mpt_xlate_req_valid |-> (place_mpt_xlate_req.len != '0) &&
      (32'(place_mpt_xlate_req.vaddr[11:0]) + 32'(place_mpt_xlate_req.len) <= 4096));

  write_in_page :
  assert property (@(posedge clk) disable iff (checks_off)
      place_dma_wr_req_valid |-> (place_dma_wr_req.len != '0) &&
      (32'(place_dma_wr_req.addr[11:0]) + 32'(place_dma_wr_req.len) <= 4096));

  write_beat_has_bytes :
  assert property (@(posedge clk) disable iff (checks_off)
      place_dma_wr_data_valid |-> place_dma_wr_data.strb != '0);

  // Tickets retire only after they were handed out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tickets_in_q <= '0;
    end else if (rspseq_place_req_valid && rspseq_place_req_ready &&
                 (rspseq_place_req.kind == PL_PLACE)) begin
      tickets_in_q <= tickets_in_q + 1'b1;
    end
  end

  retire_after_issue :
  assert property (@(posedge clk) disable iff (checks_off) place_done_ticket != $past(
      place_done_ticket
  ) |-> (tickets_in_q - $past(
      place_done_ticket
  )) != '0);

  request_ticket_order :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_place_req_valid && (rspseq_place_req.kind == PL_PLACE) |->
      rspseq_place_req.ticket == tickets_in_q);

  // Every failed translation of a ticketed packet is reported at the join,
  // so only a table request retires with one
  failure_reported_at_join :
  assert property (@(posedge clk) disable iff (checks_off)
      track_pop && track_failed |-> track_rdreq);

endmodule

bind gdr_placement gdr_placement_chk u_gdr_placement_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .rspseq_place_req_valid   (rspseq_place_req_valid),
    .rspseq_place_req_ready   (rspseq_place_req_ready),
    .rspseq_place_req         (rspseq_place_req),
    .ctx_place_drop_valid     (ctx_place_drop_valid),
    .ctx_place_drop_ready     (ctx_place_drop_ready),
    .ctx_place_drop           (ctx_place_drop),
    .rdreq_place_req_valid    (rdreq_place_req_valid),
    .rdreq_place_req_ready    (rdreq_place_req_ready),
    .rdreq_place_req          (rdreq_place_req),
    .place_mpt_xlate_req_valid(place_mpt_xlate_req_valid),
    .place_mpt_xlate_req_ready(place_mpt_xlate_req_ready),
    .place_mpt_xlate_req      (place_mpt_xlate_req),
    .mpt_place_xlate_rsp_valid(mpt_place_xlate_rsp_valid),
    .result_in_ready          (unused_result_in_ready),
    .place_dma_wr_req_valid   (place_dma_wr_req_valid),
    .place_dma_wr_req_ready   (place_dma_wr_req_ready),
    .place_dma_wr_req         (place_dma_wr_req),
    .place_dma_wr_data_valid  (place_dma_wr_data_valid),
    .place_dma_wr_data_ready  (place_dma_wr_data_ready),
    .place_dma_wr_data        (place_dma_wr_data),
    .dma_place_wr_done_valid  (dma_place_wr_done_valid),
    .done_in_ready            (unused_done_in_ready),
    .place_ctx_err_valid      (place_ctx_err_valid),
    .place_ctx_err_ready      (place_ctx_err_ready),
    .place_ctx_err            (place_ctx_err),
    .place_done_ticket        (place_done_ticket),
    .track_pop                (track_pop),
    .track_failed             (track_head.failed),
    .track_rdreq              (track_head.rdreq)
);
