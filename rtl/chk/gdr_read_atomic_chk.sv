// READ and atomic responder checker

module gdr_read_atomic_chk
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
#(
    parameter  int XLATE_DEPTH   = 16,
    localparam int XLATE_COUNT_W = $clog2(XLATE_DEPTH + 1)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  rspseq_rdat_req_valid,
    input logic                                  rdat_rspseq_req_ready,
    input gdr_rdat_req_t                         rspseq_rdat_req,
    input logic              [ RDAT_COUNT_W-1:0] rdat_rspseq_free_count,
    input logic                                  rspseq_rdat_release_valid,
    input logic                                  rdat_rspseq_release_ready,
    input gdr_rdat_release_t                     rspseq_rdat_release,
    input logic                                  rdat_ctx_op_valid,
    input logic                                  rdat_ctx_op_ready,
    input gdr_pa_op_t                            rdat_ctx_op,
    input logic                                  rdat_mpt_xlate_req_valid,
    input logic                                  rdat_mpt_xlate_req_ready,
    input gdr_xlate_req_t                        rdat_mpt_xlate_req,
    input logic                                  mpt_rdat_xlate_rsp_valid,
    input logic              [XLATE_COUNT_W-1:0] xlate_owner_count,
    input logic                                  rdrsp_dma_rd_req_valid,
    input logic                                  rdrsp_dma_rd_req_ready,
    input gdr_dma_req_t                          rdrsp_dma_rd_req,
    input logic                                  atomic_dma_rd_req_valid,
    input logic                                  atomic_dma_rd_req_ready,
    input gdr_dma_req_t                          atomic_dma_rd_req,
    input logic                                  atomic_dma_wr_req_valid,
    input logic                                  atomic_dma_wr_req_ready,
    input gdr_dma_req_t                          atomic_dma_wr_req,
    input logic                                  atomic_dma_wr_data_valid,
    input logic                                  atomic_dma_wr_data_ready,
    input gdr_dma_wdata_t                        atomic_dma_wr_data,
    input logic                                  rdat_txbuf_free_valid,
    input logic                                  txbuf_rdat_free_ready,
    input logic              [       CELL_W-1:0] rdat_txbuf_free_cell,
    input logic                                  resp_framer_desc_valid,
    input logic                                  resp_framer_desc_ready,
    input gdr_tx_desc_t                          resp_framer_desc
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Handshakes hold until taken
  request_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_rdat_req_valid && !rdat_rspseq_req_ready |=>
      rspseq_rdat_req_valid && $stable(
      rspseq_rdat_req
  ));

  release_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_rdat_release_valid && !rdat_rspseq_release_ready |=>
      rspseq_rdat_release_valid && $stable(
      rspseq_rdat_release
  ));

  op_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rdat_ctx_op_valid && !rdat_ctx_op_ready |=> rdat_ctx_op_valid && $stable(
      rdat_ctx_op
  ));

  xlate_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rdat_mpt_xlate_req_valid && !rdat_mpt_xlate_req_ready |=>
      rdat_mpt_xlate_req_valid && $stable(
      rdat_mpt_xlate_req
  ));

  read_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rdrsp_dma_rd_req_valid && !rdrsp_dma_rd_req_ready |=>
      rdrsp_dma_rd_req_valid && $stable(
      rdrsp_dma_rd_req
  ));

  atomic_read_held :
  assert property (@(posedge clk) disable iff (checks_off)
      atomic_dma_rd_req_valid && !atomic_dma_rd_req_ready |=>
      atomic_dma_rd_req_valid && $stable(
      atomic_dma_rd_req
  ));

  atomic_write_held :
  assert property (@(posedge clk) disable iff (checks_off)
      atomic_dma_wr_req_valid && !atomic_dma_wr_req_ready |=>
      atomic_dma_wr_req_valid && $stable(
      atomic_dma_wr_req
  ));

  atomic_data_held :
  assert property (@(posedge clk) disable iff (checks_off)
      atomic_dma_wr_data_valid && !atomic_dma_wr_data_ready |=>
      atomic_dma_wr_data_valid && $stable(
      atomic_dma_wr_data
  ));

  free_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rdat_txbuf_free_valid && !txbuf_rdat_free_ready |=>
      rdat_txbuf_free_valid && $stable(
      rdat_txbuf_free_cell
  ));

  desc_held :
  assert property (@(posedge clk) disable iff (checks_off)
      resp_framer_desc_valid && !resp_framer_desc_ready |=>
      resp_framer_desc_valid && $stable(
      resp_framer_desc
  ));

  // Entry count and translation answers
  free_count_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      rdat_rspseq_free_count <= RDAT_COUNT_W'(RDAT_ENTRIES));

  xlate_answer_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      mpt_rdat_xlate_rsp_valid |-> xlate_owner_count != '0);

  // Requests the DMA accepts follow its rules
  read_len_ok :
  assert property (@(posedge clk) disable iff (checks_off)
      rdrsp_dma_rd_req_valid |-> rdrsp_dma_rd_req.len != '0 &&
      (rdrsp_dma_rd_req.addr[11:0] + 13'(rdrsp_dma_rd_req.len)) <= 13'd4096);

  atomic_aligned :
  assert property (@(posedge clk) disable iff (checks_off)
      atomic_dma_rd_req_valid || atomic_dma_wr_req_valid |->
      (!atomic_dma_rd_req_valid || atomic_dma_rd_req.addr[2:0] == 3'd0) &&
      (!atomic_dma_wr_req_valid || atomic_dma_wr_req.addr[2:0] == 3'd0));

  // Responses carry no request fields
  desc_is_response :
  assert property (@(posedge clk) disable iff (checks_off)
      resp_framer_desc_valid |-> resp_framer_desc.tx_class == TXC_RESP &&
      (resp_framer_desc.opcode == OP_READ_RESP || resp_framer_desc.opcode == OP_ATOMIC_RESP) &&
      !resp_framer_desc.ack_req);

endmodule

bind gdr_read_atomic gdr_read_atomic_chk #(
    .XLATE_DEPTH(XLATE_DEPTH)
) u_gdr_read_atomic_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .rspseq_rdat_req_valid    (rspseq_rdat_req_valid),
    .rdat_rspseq_req_ready    (rdat_rspseq_req_ready),
    .rspseq_rdat_req          (rspseq_rdat_req),
    .rdat_rspseq_free_count   (rdat_rspseq_free_count),
    .rspseq_rdat_release_valid(rspseq_rdat_release_valid),
    .rdat_rspseq_release_ready(rdat_rspseq_release_ready),
    .rspseq_rdat_release      (rspseq_rdat_release),
    .rdat_ctx_op_valid        (rdat_ctx_op_valid),
    .rdat_ctx_op_ready        (rdat_ctx_op_ready),
    .rdat_ctx_op              (rdat_ctx_op),
    .rdat_mpt_xlate_req_valid (rdat_mpt_xlate_req_valid),
    .rdat_mpt_xlate_req_ready (rdat_mpt_xlate_req_ready),
    .rdat_mpt_xlate_req       (rdat_mpt_xlate_req),
    .mpt_rdat_xlate_rsp_valid (mpt_rdat_xlate_rsp_valid),
    .xlate_owner_count        (xlate_owner_count),
    .rdrsp_dma_rd_req_valid   (rdrsp_dma_rd_req_valid),
    .rdrsp_dma_rd_req_ready   (rdrsp_dma_rd_req_ready),
    .rdrsp_dma_rd_req         (rdrsp_dma_rd_req),
    .atomic_dma_rd_req_valid  (atomic_dma_rd_req_valid),
    .atomic_dma_rd_req_ready  (atomic_dma_rd_req_ready),
    .atomic_dma_rd_req        (atomic_dma_rd_req),
    .atomic_dma_wr_req_valid  (atomic_dma_wr_req_valid),
    .atomic_dma_wr_req_ready  (atomic_dma_wr_req_ready),
    .atomic_dma_wr_req        (atomic_dma_wr_req),
    .atomic_dma_wr_data_valid (atomic_dma_wr_data_valid),
    .atomic_dma_wr_data_ready (atomic_dma_wr_data_ready),
    .atomic_dma_wr_data       (atomic_dma_wr_data),
    .rdat_txbuf_free_valid    (rdat_txbuf_free_valid),
    .txbuf_rdat_free_ready    (txbuf_rdat_free_ready),
    .rdat_txbuf_free_cell     (rdat_txbuf_free_cell),
    .resp_framer_desc_valid   (resp_framer_desc_valid),
    .resp_framer_desc_ready   (resp_framer_desc_ready),
    .resp_framer_desc         (resp_framer_desc)
);
