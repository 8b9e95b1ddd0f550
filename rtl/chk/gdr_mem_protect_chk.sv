// Memory protection checker

module gdr_mem_protect_chk
  import gdr_pkg::*;
#(
    parameter int XLATE_CLIENTS = 3
) (
    input logic clk,
    input logic rst_n,

    input logic            regs_mpt_region_wr_valid,
    input logic            regs_mpt_region_rd_valid,
    input logic            mpt_regs_region_rd_data_valid,
    input logic            mpt_regs_init_done,
    input logic            parser_mpt_event_valid,
    input logic            parser_mpt_event_ready,
    input gdr_rx_event_t   parser_mpt_event,
    input logic            rx_ctx_event_valid,
    input logic            rx_ctx_event_ready,
    input gdr_rx_checked_t rx_ctx_event,

    input logic           [XLATE_CLIENTS-1:0] client_mpt_xlate_req_valid,
    input logic           [XLATE_CLIENTS-1:0] client_mpt_xlate_req_ready,
    input gdr_xlate_req_t                     client_mpt_xlate_req      [XLATE_CLIENTS],
    input logic           [XLATE_CLIENTS-1:0] mpt_client_xlate_rsp_valid,

    input logic         mpt_dma_rd_req_valid,
    input logic         mpt_dma_rd_req_ready,
    input gdr_dma_req_t mpt_dma_rd_req,
    input logic         dma_mpt_rd_data_valid
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned MAX_READS = 8;

  logic checks_off;
  logic parser_take;
  logic [COUNT_W-1:0] pte_reads;

  assign checks_off  = !rst_n;
  assign parser_take = parser_mpt_event_valid && parser_mpt_event_ready;

  // Receive handshakes
  parser_event_held :
  assert property (@(posedge clk) disable iff (checks_off)
      parser_mpt_event_valid && !parser_mpt_event_ready |=>
      parser_mpt_event_valid && $stable(
      parser_mpt_event
  ));

  rx_event_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rx_ctx_event_valid && !rx_ctx_event_ready |=> rx_ctx_event_valid && $stable(
      rx_ctx_event
  ));

  // Nothing is accepted during the initialization sweep
  parser_idle_in_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !mpt_regs_init_done |-> !parser_mpt_event_ready && client_mpt_xlate_req_ready == '0);

  region_writes_after_init :
  assert property (@(posedge clk) disable iff (checks_off)
      regs_mpt_region_wr_valid |-> mpt_regs_init_done);

  region_read_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      regs_mpt_region_rd_valid && mpt_regs_init_done |=> ##4 mpt_regs_region_rd_data_valid);

  // Only requests that carry an rkey are checked
  checked_only_keyed :
  assert property (@(posedge clk) disable iff (checks_off)
      rx_ctx_event_valid && rx_ctx_event.prot.checked |->
      rx_ctx_event.ev.kind != RXE_TAIL && (gdr_op_is_write(
      rx_ctx_event.ev.opcode
  ) || rx_ctx_event.ev.opcode inside {OP_READ_REQ, OP_CMP_SWAP, OP_FETCH_ADD}));

  // Translation handshakes
  for (genvar c = 0; c < XLATE_CLIENTS; c++) begin : g_client
    gdr_xlate_req_t req;
    gdr_xlate_req_t req_past;
    logic [COUNT_W-1:0] pending;

    assign req = client_mpt_xlate_req[c];

    // Keep last cycle's request; $past of an element of an unpacked array port is not
    // sampled reliably by the simulator
    always_ff @(posedge clk) req_past <= req;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending <= '0;
      end else begin
        pending <= pending + COUNT_W'(client_mpt_xlate_req_valid[c] && client_mpt_xlate_req_ready[c]) -
            COUNT_W'(mpt_client_xlate_rsp_valid[c]);
      end
    end

    xlate_req_held :
    assert property (@(posedge clk) disable iff (checks_off)
        client_mpt_xlate_req_valid[c] && !client_mpt_xlate_req_ready[c] |=>
        client_mpt_xlate_req_valid[c] && req == req_past);

    xlate_req_in_page :
    assert property (@(posedge clk) disable iff (checks_off)
        client_mpt_xlate_req_valid[c] |->
        req.len != '0 && 32'(req.vaddr[11:0]) + 32'(req.len) <= 4096);

    xlate_rsp_has_request :
    assert property (@(posedge clk) disable iff (checks_off)
        mpt_client_xlate_rsp_valid[c] |-> pending != '0);
  end

  // Page-table reads: one aligned beat each, at most eight in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pte_reads <= '0;
    end else begin
      pte_reads <= pte_reads + COUNT_W'(mpt_dma_rd_req_valid && mpt_dma_rd_req_ready) -
          COUNT_W'(dma_mpt_rd_data_valid);
    end
  end

  pte_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      mpt_dma_rd_req_valid && !mpt_dma_rd_req_ready |=>
      mpt_dma_rd_req_valid && $stable(
      mpt_dma_rd_req
  ));

  pte_req_shape :
  assert property (@(posedge clk) disable iff (checks_off)
      mpt_dma_rd_req_valid |-> 32'(mpt_dma_rd_req.len) == BEAT_BYTES &&
      mpt_dma_rd_req.addr[$clog2(
      BEAT_BYTES
  )-1:0] == '0);

  pte_reads_bounded :
  assert property (@(posedge clk) disable iff (checks_off) 32'(pte_reads) <= MAX_READS);

  pte_data_has_read :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_mpt_rd_data_valid |-> pte_reads != '0);

  pte_reads_full_seen :
  cover property (@(posedge clk) disable iff (checks_off) 32'(pte_reads) == MAX_READS);

  rx_back_to_back_seen :
  cover property (@(posedge clk) disable iff (checks_off) parser_take ##1 parser_take);

endmodule

bind gdr_mem_protect gdr_mem_protect_chk #(
    .XLATE_CLIENTS(XLATE_CLIENTS)
) u_gdr_mem_protect_chk (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .regs_mpt_region_wr_valid     (regs_mpt_region_wr_valid),
    .regs_mpt_region_rd_valid     (regs_mpt_region_rd_valid),
    .mpt_regs_region_rd_data_valid(mpt_regs_region_rd_data_valid),
    .mpt_regs_init_done           (mpt_regs_init_done),
    .parser_mpt_event_valid       (parser_mpt_event_valid),
    .parser_mpt_event_ready       (parser_mpt_event_ready),
    .parser_mpt_event             (parser_mpt_event),
    .rx_ctx_event_valid           (rx_ctx_event_valid),
    .rx_ctx_event_ready           (rx_ctx_event_ready),
    .rx_ctx_event                 (rx_ctx_event),
    .client_mpt_xlate_req_valid   (client_mpt_xlate_req_valid),
    .client_mpt_xlate_req_ready   (client_mpt_xlate_req_ready),
    .client_mpt_xlate_req         (client_mpt_xlate_req),
    .mpt_client_xlate_rsp_valid   (mpt_client_xlate_rsp_valid),
    .mpt_dma_rd_req_valid         (mpt_dma_rd_req_valid),
    .mpt_dma_rd_req_ready         (mpt_dma_rd_req_ready),
    .mpt_dma_rd_req               (mpt_dma_rd_req),
    .dma_mpt_rd_data_valid        (dma_mpt_rd_data_valid)
);
