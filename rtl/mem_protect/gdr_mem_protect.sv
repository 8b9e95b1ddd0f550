// Memory protection

module gdr_mem_protect
  import gdr_pkg::*;
#(
    parameter int XLATE_CLIENTS = 3
) (
    input logic clk,
    input logic rst_n,

    // Region table access from the register file
    input  logic                   regs_mpt_region_wr_valid,
    input  logic        [MR_W-1:0] regs_mpt_region_wr_index,
    input  gdr_region_t            regs_mpt_region_wr_data,
    input  logic                   regs_mpt_region_rd_valid,
    input  logic        [MR_W-1:0] regs_mpt_region_rd_index,
    output logic                   mpt_regs_region_rd_data_valid,
    output gdr_region_t            mpt_regs_region_rd_data,
    output logic                   mpt_regs_init_done,

    // Receive check
    input  logic            parser_mpt_event_valid,
    output logic            parser_mpt_event_ready,
    input  gdr_rx_event_t   parser_mpt_event,
    output logic            rx_ctx_event_valid,
    input  logic            rx_ctx_event_ready,
    output gdr_rx_checked_t rx_ctx_event,

    // Translation clients
    input  logic           [XLATE_CLIENTS-1:0] client_mpt_xlate_req_valid,
    output logic           [XLATE_CLIENTS-1:0] client_mpt_xlate_req_ready,
    input  gdr_xlate_req_t                     client_mpt_xlate_req      [XLATE_CLIENTS],
    output logic           [XLATE_CLIENTS-1:0] mpt_client_xlate_rsp_valid,
    output gdr_xlate_rsp_t                     mpt_client_xlate_rsp      [XLATE_CLIENTS],

    // Page-table reads, DMA client DMA_PTE
    output logic           mpt_dma_rd_req_valid,
    input  logic           mpt_dma_rd_req_ready,
    output gdr_dma_req_t   mpt_dma_rd_req,
    input  logic           dma_mpt_rd_data_valid,
    input  gdr_dma_rdata_t dma_mpt_rd_data
);

  localparam int unsigned REGIONS = 2 ** MR_W;
  localparam int unsigned REGION_W = $bits(gdr_region_t);

  // ---------------------------------------------------------------------
  // Region table, one copy per reader
  // ---------------------------------------------------------------------

  logic init_busy;
  logic [MR_W-1:0] init_index;
  logic table_wr_en;
  logic [MR_W-1:0] table_wr_index;
  gdr_region_t table_wr_data;
  logic region_wr;

  // Clear every entry after reset, so no stale valid bit survives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      init_index <= '0;
    end else if (init_busy) begin
      init_index <= init_index + 1'b1;
      if (init_index == MR_W'(REGIONS - 1)) init_busy <= 1'b0;
    end
  end

  assign mpt_regs_init_done = !init_busy;

  // Register writes count only once the sweep is over
  assign region_wr = regs_mpt_region_wr_valid && !init_busy;
  assign table_wr_en = init_busy || region_wr;
  assign table_wr_index = init_busy ? init_index : regs_mpt_region_wr_index;
  assign table_wr_data = init_busy ? '0 : regs_mpt_region_wr_data;

  logic rx_rd_en;
  logic [MR_W-1:0] rx_rd_index;
  logic [REGION_W-1:0] rx_rd_data;

  gdr_ram_1r1w #(
      .DEPTH(REGIONS),
      .WIDTH(REGION_W)
  ) u_region_rx (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_index),
      .wr_data(table_wr_data),
      .wr_strb(1'b1),
      .rd_en  (rx_rd_en),
      .rd_addr(rx_rd_index),
      .rd_data(rx_rd_data)
  );

  // The translation copy also serves register reads, which take priority
  logic xlate_rd_en;
  logic [MR_W-1:0] xlate_rd_index;
  logic shared_rd_en;
  logic [MR_W-1:0] shared_rd_index;
  logic [REGION_W-1:0] shared_rd_data;
  logic regs_read;

  assign regs_read = regs_mpt_region_rd_valid && !init_busy;
  assign shared_rd_en = regs_read || xlate_rd_en;
  assign shared_rd_index = regs_read ? regs_mpt_region_rd_index : xlate_rd_index;

  gdr_ram_1r1w #(
      .DEPTH(REGIONS),
      .WIDTH(REGION_W)
  ) u_region_xlate (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_index),
      .wr_data(table_wr_data),
      .wr_strb(1'b1),
      .rd_en  (shared_rd_en),
      .rd_addr(shared_rd_index),
      .rd_data(shared_rd_data)
  );

  // Register the macro output before the port, so the row select of the
  // macro read does not run on into the register file
  logic regs_read_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_read_s1 <= 1'b0;
      mpt_regs_region_rd_data_valid <= 1'b0;
    end else begin
      regs_read_s1 <= regs_read;
      mpt_regs_region_rd_data_valid <= regs_read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_read_s1) mpt_regs_region_rd_data <= gdr_region_t'(shared_rd_data);
  end

  // ---------------------------------------------------------------------
  // Receive check and translation
  // ---------------------------------------------------------------------

  gdr_mpt_rx_check u_rx_check (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .enable                (!init_busy),
      .parser_mpt_event_valid(parser_mpt_event_valid),
      .parser_mpt_event_ready(parser_mpt_event_ready),
      .parser_mpt_event      (parser_mpt_event),
      .region_rd_en          (rx_rd_en),
      .region_rd_index       (rx_rd_index),
      .region_rd_data        (gdr_region_t'(rx_rd_data)),
      .rx_ctx_event_valid    (rx_ctx_event_valid),
      .rx_ctx_event_ready    (rx_ctx_event_ready),
      .rx_ctx_event          (rx_ctx_event)
  );

  gdr_mpt_xlate #(
      .CLIENTS(XLATE_CLIENTS)
  ) u_xlate (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .enable                    (!init_busy),
      .client_mpt_xlate_req_valid(client_mpt_xlate_req_valid),
      .client_mpt_xlate_req_ready(client_mpt_xlate_req_ready),
      .client_mpt_xlate_req      (client_mpt_xlate_req),
      .mpt_client_xlate_rsp_valid(mpt_client_xlate_rsp_valid),
      .mpt_client_xlate_rsp      (mpt_client_xlate_rsp),
      .region_port_free          (!regs_read),
      .region_rd_en              (xlate_rd_en),
      .region_rd_index           (xlate_rd_index),
      .region_rd_data            (gdr_region_t'(shared_rd_data)),
      .region_wr                 (region_wr),
      .mpt_dma_rd_req_valid      (mpt_dma_rd_req_valid),
      .mpt_dma_rd_req_ready      (mpt_dma_rd_req_ready),
      .mpt_dma_rd_req            (mpt_dma_rd_req),
      .dma_mpt_rd_data_valid     (dma_mpt_rd_data_valid),
      .dma_mpt_rd_data           (dma_mpt_rd_data)
  );

endmodule
