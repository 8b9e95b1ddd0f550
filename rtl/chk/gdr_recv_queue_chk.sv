// Receive queue checker

module gdr_recv_queue_chk
  import gdr_pkg::*;
  import gdr_recv_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              seq_rq_fetch_valid,
    input logic         [   RQ_COUNT_W-1:0]                  seq_rq_fetch_count,
    input logic                                              rq_seq_fetch_room,
    input logic                                              dma_rq_rd_data_valid,
    input logic                                              flight_valid,
    input logic                                              issue,
    input logic         [  RQ_HANDLE_W-1:0]                  alloc_handle,
    input logic         [   RQ_ENTRIES-1:0]                  free_q,
    input logic         [RQ_FREE_LANES-1:0]                  seq_rq_free_valid,
    input logic         [RQ_FREE_LANES-1:0][RQ_HANDLE_W-1:0] seq_rq_free_handle,
    input logic                                              rq_dma_rd_req_valid,
    input logic                                              rq_dma_rd_req_ready,
    input gdr_dma_req_t                                      rq_dma_rd_req,
    input logic                                              ctx_rq_flush_valid,
    input logic                                              flush_in_ready,
    input logic         [   RQ_ENTRIES-1:0]                  stored_q,
    input logic         [   RQ_ENTRIES-1:0]                  used_q,
    input logic                                              reclaim_pop,
    input logic                                              rq_ctx_rwqe_valid,
    input logic         [        AUX_W-1:0]                  rq_ctx_rwqe_aux
);

  logic checks_off;
  logic room_q;

  assign checks_off = !rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_q <= 1'b1;
    else room_q <= rq_seq_fetch_room;
  end

  // Fetches
  fetch_count_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      seq_rq_fetch_valid |-> (seq_rq_fetch_count != '0) &&
      (seq_rq_fetch_count <= RQ_COUNT_W'(RQ_PER_QP)));

  fetch_only_with_room :
  assert property (@(posedge clk) disable iff (checks_off)
      seq_rq_fetch_valid |-> rq_seq_fetch_room || room_q);

  // Handles
  issue_takes_free_handle :
  assert property (@(posedge clk) disable iff (checks_off) issue |-> free_q[alloc_handle]);

  for (genvar k = 0; k < RQ_FREE_LANES; k++) begin : g_free
    free_of_held_handle :
    assert property (@(posedge clk) disable iff (checks_off)
        seq_rq_free_valid[k] |-> !free_q[seq_rq_free_handle[k]]);
  end

  // Flushes, one command at a time
  flush_queue_has_room :
  assert property (@(posedge clk) disable iff (checks_off) ctx_rq_flush_valid |-> flush_in_ready);

  // Reclaims
  marks_only_on_taken_handles :
  assert property (@(posedge clk) disable iff (checks_off) ((stored_q | used_q) & free_q) == '0);

  reclaim_carries_no_wqe :
  assert property (@(posedge clk) disable iff (checks_off)
      reclaim_pop |-> rq_ctx_rwqe_valid && rq_ctx_rwqe_aux[RWQE_AUX_RECLAIM] &&
      !rq_ctx_rwqe_aux[RWQE_AUX_FLUSH] && !rq_ctx_rwqe_aux[RWQE_AUX_ERR]);

  // Reads
  return_has_read :
  assert property (@(posedge clk) disable iff (checks_off) dma_rq_rd_data_valid |-> flight_valid);

  read_held_until_accepted :
  assert property (@(posedge clk) disable iff (checks_off)
      rq_dma_rd_req_valid && !rq_dma_rd_req_ready |=> rq_dma_rd_req_valid && $stable(
      rq_dma_rd_req
  ));

endmodule

bind gdr_recv_queue gdr_recv_queue_chk u_gdr_recv_queue_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_rq_fetch_valid  (seq_rq_fetch_valid),
    .seq_rq_fetch_count  (seq_rq_fetch.count),
    .rq_seq_fetch_room   (rq_seq_fetch_room),
    .dma_rq_rd_data_valid(dma_rq_rd_data_valid),
    .flight_valid        (flight_valid),
    .issue               (issue),
    .alloc_handle        (alloc_handle),
    .free_q              (free_q),
    .seq_rq_free_valid   (seq_rq_free_valid),
    .seq_rq_free_handle  (seq_rq_free_handle),
    .rq_dma_rd_req_valid (rq_dma_rd_req_valid),
    .rq_dma_rd_req_ready (rq_dma_rd_req_ready),
    .rq_dma_rd_req       (rq_dma_rd_req),
    .ctx_rq_flush_valid  (ctx_rq_flush_valid),
    .flush_in_ready      (unused_flush_in_ready),
    .stored_q            (stored_q),
    .used_q              (used_q),
    .reclaim_pop         (reclaim_pop),
    .rq_ctx_rwqe_valid   (rq_ctx_rwqe_valid),
    .rq_ctx_rwqe_aux     (rq_ctx_rwqe.aux)
);
