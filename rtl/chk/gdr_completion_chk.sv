// Completion writer checker

module gdr_completion_chk
  import gdr_pkg::*;
#(
    parameter  int WRITES_OUT  = 32,
    localparam int OUT_COUNT_W = $clog2(WRITES_OUT + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             cpl_init_done,
    input logic                             rspseq_cpl_req_valid,
    input logic                             rspseq_cpl_req_ready,
    input gdr_cpl_req_t                     rspseq_cpl_req,
    input logic                             retx_cpl_req_valid,
    input logic                             retx_cpl_req_ready,
    input gdr_cpl_req_t                     retx_cpl_req,
    input logic                             db_cpl_cq_valid,
    input logic                             db_cpl_cq_ready,
    input logic                             regs_cpl_cq_wr_valid,
    input logic                             regs_cpl_cq_wr_ready,
    input logic                             regs_cpl_cq_rd_valid,
    input logic                             regs_cpl_cq_rd_ready,
    input logic                             cpl_dma_wr_req_valid,
    input logic                             cpl_dma_wr_req_ready,
    input gdr_dma_req_t                     cpl_dma_wr_req,
    input logic                             cpl_dma_wr_data_valid,
    input logic                             cpl_dma_wr_data_ready,
    input gdr_dma_wdata_t                   cpl_dma_wr_data,
    input logic                             dma_cpl_wr_done_valid,
    input logic                             write_s2,
    input logic                             write_in_ready,
    input logic                             raise_s2,
    input logic                             event_in_ready,
    input logic                             event_pop,
    input logic                             event_due,
    input logic                             req_fire,
    input logic                             kind_in_ready,
    input logic                             kind_valid,
    input logic           [OUT_COUNT_W-1:0] kind_count
);

  logic checks_off;
  logic unused_bits;

  assign checks_off = !rst_n;
  assign unused_bits = ^{rspseq_cpl_req, retx_cpl_req, db_cpl_cq_valid, regs_cpl_cq_wr_valid,
      regs_cpl_cq_rd_valid};

  // Nothing is taken during the initialization sweep
  idle_in_sweep :
  assert property (@(posedge clk) disable iff (checks_off)
      !cpl_init_done |-> !rspseq_cpl_req_ready && !retx_cpl_req_ready && !db_cpl_cq_ready &&
      !regs_cpl_cq_wr_ready && !regs_cpl_cq_rd_ready);

  // Output handshakes hold until taken
  wr_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      cpl_dma_wr_req_valid && !cpl_dma_wr_req_ready |=> cpl_dma_wr_req_valid &&
      $stable(
      cpl_dma_wr_req
  ));

  wr_data_held :
  assert property (@(posedge clk) disable iff (checks_off)
      cpl_dma_wr_data_valid && !cpl_dma_wr_data_ready |=> cpl_dma_wr_data_valid &&
      $stable(
      cpl_dma_wr_data
  ));

  // Requests hold until taken
  rsp_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_cpl_req_valid && !rspseq_cpl_req_ready |=> rspseq_cpl_req_valid &&
      $stable(
      rspseq_cpl_req
  ));

  retx_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_cpl_req_valid && !retx_cpl_req_ready |=> retx_cpl_req_valid && $stable(
      retx_cpl_req
  ));

  // Internal queues never refuse a push
  write_room :
  assert property (@(posedge clk) disable iff (checks_off) write_s2 |-> write_in_ready);

  event_room :
  assert property (@(posedge clk) disable iff (checks_off) raise_s2 |-> event_in_ready);

  kind_room :
  assert property (@(posedge clk) disable iff (checks_off) req_fire |-> kind_in_ready);

  // Every write response belongs to a write issued here, within the outstanding limit
  response_expected :
  assert property (@(posedge clk) disable iff (checks_off) dma_cpl_wr_done_valid |-> kind_valid);

  writes_bounded :
  assert property (@(posedge clk) disable iff (checks_off) 32'(kind_count) <= WRITES_OUT);

  // An MSI leaves only after the entry writes before it have their responses
  msi_after_entries :
  assert property (@(posedge clk) disable iff (checks_off) event_pop |-> event_due);

  // One beat per write, never crossing the beat
  one_beat :
  assert property (@(posedge clk) disable iff (checks_off)
      cpl_dma_wr_req_valid |-> (32'(cpl_dma_wr_req.addr[5:0]) + 32'(cpl_dma_wr_req.len)) <= 64);

  last_beat :
  assert property (@(posedge clk) disable iff (checks_off)
      cpl_dma_wr_data_valid |-> cpl_dma_wr_data.last);

endmodule

bind gdr_completion gdr_completion_chk #(
    .WRITES_OUT(WRITES_OUT)
) u_gdr_completion_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cpl_init_done        (cpl_init_done),
    .rspseq_cpl_req_valid (rspseq_cpl_req_valid),
    .rspseq_cpl_req_ready (rspseq_cpl_req_ready),
    .rspseq_cpl_req       (rspseq_cpl_req),
    .retx_cpl_req_valid   (retx_cpl_req_valid),
    .retx_cpl_req_ready   (retx_cpl_req_ready),
    .retx_cpl_req         (retx_cpl_req),
    .db_cpl_cq_valid      (db_cpl_cq_valid),
    .db_cpl_cq_ready      (db_cpl_cq_ready),
    .regs_cpl_cq_wr_valid (regs_cpl_cq_wr_valid),
    .regs_cpl_cq_wr_ready (regs_cpl_cq_wr_ready),
    .regs_cpl_cq_rd_valid (regs_cpl_cq_rd_valid),
    .regs_cpl_cq_rd_ready (regs_cpl_cq_rd_ready),
    .cpl_dma_wr_req_valid (cpl_dma_wr_req_valid),
    .cpl_dma_wr_req_ready (cpl_dma_wr_req_ready),
    .cpl_dma_wr_req       (cpl_dma_wr_req),
    .cpl_dma_wr_data_valid(cpl_dma_wr_data_valid),
    .cpl_dma_wr_data_ready(cpl_dma_wr_data_ready),
    .cpl_dma_wr_data      (cpl_dma_wr_data),
    .dma_cpl_wr_done_valid(dma_cpl_wr_done_valid),
    .write_s2             (write_s2),
    .write_in_ready       (write_in_ready),
    .raise_s2             (raise_s2),
    .event_in_ready       (event_in_ready),
    .event_pop            (event_pop),
    .event_due            (event_due),
    .req_fire             (req_fire),
    .kind_in_ready        (kind_in_ready),
    .kind_valid           (kind_valid),
    .kind_count           (kind_count)
);
