// Send scheduler checker

module gdr_send_sched_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_done,
    input logic                        db_sched_sq_ready,
    input logic                        sched_ctx_op_valid,
    input logic                        sched_ctx_op_ready,
    input gdr_pb_op_t                  sched_ctx_op,
    input logic                        sched_ctx_db_valid,
    input logic                        sched_ctx_db_ready,
    input gdr_pb_op_t                  sched_ctx_db,
    input logic                        sched_ctx_exec_ready,
    input logic                        ctx_sched_evict_req_ready,
    input logic                        retx_sched_job_ready,
    input logic                        sched_retx_err_valid,
    input logic                        sched_retx_err_ready,
    input gdr_err_event_t              sched_retx_err,
    input logic                        sched_dma_wqe_rd_req_valid,
    input logic                        sched_dma_wqe_rd_req_ready,
    input gdr_dma_req_t                sched_dma_wqe_rd_req,
    input logic                        sched_dma_txpay_rd_req_valid,
    input logic                        sched_dma_txpay_rd_req_ready,
    input gdr_dma_req_t                sched_dma_txpay_rd_req,
    input logic                        sched_mpt_xlate_req_valid,
    input logic                        sched_mpt_xlate_req_ready,
    input gdr_xlate_req_t              sched_mpt_xlate_req,
    input logic                        sched_txbuf_free_valid,
    input logic                        sched_txbuf_free_ready,
    input logic           [CELL_W-1:0] sched_txbuf_free_cell,
    input logic                        sched_framer_new_valid,
    input logic                        sched_framer_new_ready,
    input gdr_tx_desc_t                sched_framer_new,
    input logic                        sched_framer_retx_valid,
    input logic                        sched_framer_retx_ready,
    input gdr_tx_desc_t                sched_framer_retx,
    input logic                        sched_ctx_pin_valid
);

  logic checks_off;

  assign checks_off = !rst_n;

  // No port takes a transfer before the initialization sweep ends
  idle_until_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !init_done |-> !db_sched_sq_ready && !sched_ctx_exec_ready &&
      !ctx_sched_evict_req_ready && !retx_sched_job_ready);

  // Outputs hold until taken
  op_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_ctx_op_valid && !sched_ctx_op_ready |=> sched_ctx_op_valid && $stable(
      sched_ctx_op
  ));

  db_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_ctx_db_valid && !sched_ctx_db_ready |=> sched_ctx_db_valid && $stable(
      sched_ctx_db
  ));

  err_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_retx_err_valid && !sched_retx_err_ready |=> sched_retx_err_valid && $stable(
      sched_retx_err
  ));

  wqe_read_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_dma_wqe_rd_req_valid && !sched_dma_wqe_rd_req_ready |=>
      sched_dma_wqe_rd_req_valid && $stable(
      sched_dma_wqe_rd_req
  ));

  payload_read_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_dma_txpay_rd_req_valid && !sched_dma_txpay_rd_req_ready |=>
      sched_dma_txpay_rd_req_valid && $stable(
      sched_dma_txpay_rd_req
  ));

  xlate_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_mpt_xlate_req_valid && !sched_mpt_xlate_req_ready |=>
      sched_mpt_xlate_req_valid && $stable(
      sched_mpt_xlate_req
  ));

  free_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_txbuf_free_valid && !sched_txbuf_free_ready |=>
      sched_txbuf_free_valid && $stable(
      sched_txbuf_free_cell
  ));

  new_desc_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_framer_new_valid && !sched_framer_new_ready |=> sched_framer_new_valid && $stable(
      sched_framer_new
  ));

  retx_desc_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_framer_retx_valid && !sched_framer_retx_ready |=> sched_framer_retx_valid &&
      $stable(
      sched_framer_retx
  ));

  // Request shapes
  op_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_ctx_op_valid |-> (sched_ctx_op.kind == PB_SEND) || (sched_ctx_op.kind == PB_RETX) ||
      (sched_ctx_op.kind == PB_CONFIRM) || (sched_ctx_op.kind == PB_SQ_DB));

  db_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_ctx_db_valid |-> sched_ctx_db.kind == PB_SQ_DB);

  wqe_read_in_page :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_dma_wqe_rd_req_valid |-> (sched_dma_wqe_rd_req.len != '0) &&
      ((13'(sched_dma_wqe_rd_req.addr[11:0]) + sched_dma_wqe_rd_req.len) <= 13'd4096));

  payload_read_in_page :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_dma_txpay_rd_req_valid |-> (sched_dma_txpay_rd_req.len != '0) &&
      ((13'(sched_dma_txpay_rd_req.addr[11:0]) + sched_dma_txpay_rd_req.len) <= 13'd4096));

  xlate_in_page :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_mpt_xlate_req_valid |-> (sched_mpt_xlate_req.len != '0) &&
      ((13'(sched_mpt_xlate_req.vaddr[11:0]) + sched_mpt_xlate_req.len) <= 13'd4096) &&
      (sched_mpt_xlate_req.access == ACC_LOCAL_READ));

  desc_classes :
  assert property (@(posedge clk) disable iff (checks_off)
      (!sched_framer_new_valid || (sched_framer_new.tx_class == TXC_NEW) ||
      ((sched_framer_new.tx_class == TXC_RETX) && ((sched_framer_new.opcode == OP_READ_REQ) ||
      (sched_framer_new.opcode == OP_CMP_SWAP) || (sched_framer_new.opcode == OP_FETCH_ADD)))) &&
      (!sched_framer_retx_valid || sched_framer_retx.tx_class == TXC_RETX));

  pin_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(sched_ctx_pin_valid));

endmodule

bind gdr_send_sched gdr_send_sched_chk u_gdr_send_sched_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .init_done                   (init_done),
    .db_sched_sq_ready           (db_sched_sq_ready),
    .sched_ctx_op_valid          (sched_ctx_op_valid),
    .sched_ctx_op_ready          (sched_ctx_op_ready),
    .sched_ctx_op                (sched_ctx_op),
    .sched_ctx_db_valid          (sched_ctx_db_valid),
    .sched_ctx_db_ready          (sched_ctx_db_ready),
    .sched_ctx_db                (sched_ctx_db),
    .sched_ctx_exec_ready        (sched_ctx_exec_ready),
    .ctx_sched_evict_req_ready   (ctx_sched_evict_req_ready),
    .retx_sched_job_ready        (retx_sched_job_ready),
    .sched_retx_err_valid        (sched_retx_err_valid),
    .sched_retx_err_ready        (sched_retx_err_ready),
    .sched_retx_err              (sched_retx_err),
    .sched_dma_wqe_rd_req_valid  (sched_dma_wqe_rd_req_valid),
    .sched_dma_wqe_rd_req_ready  (sched_dma_wqe_rd_req_ready),
    .sched_dma_wqe_rd_req        (sched_dma_wqe_rd_req),
    .sched_dma_txpay_rd_req_valid(sched_dma_txpay_rd_req_valid),
    .sched_dma_txpay_rd_req_ready(sched_dma_txpay_rd_req_ready),
    .sched_dma_txpay_rd_req      (sched_dma_txpay_rd_req),
    .sched_mpt_xlate_req_valid   (sched_mpt_xlate_req_valid),
    .sched_mpt_xlate_req_ready   (sched_mpt_xlate_req_ready),
    .sched_mpt_xlate_req         (sched_mpt_xlate_req),
    .sched_txbuf_free_valid      (sched_txbuf_free_valid),
    .sched_txbuf_free_ready      (sched_txbuf_free_ready),
    .sched_txbuf_free_cell       (sched_txbuf_free_cell),
    .sched_framer_new_valid      (sched_framer_new_valid),
    .sched_framer_new_ready      (sched_framer_new_ready),
    .sched_framer_new            (sched_framer_new),
    .sched_framer_retx_valid     (sched_framer_retx_valid),
    .sched_framer_retx_ready     (sched_framer_retx_ready),
    .sched_framer_retx           (sched_framer_retx),
    .sched_ctx_pin_valid         (sched_ctx_pin_valid)
);
