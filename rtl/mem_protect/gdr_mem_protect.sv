// Memory protection

module gdr_mem_protect
  import gdr_pkg::*;
#(
    parameter int XLATE_CLIENTS = 3,
    // Translation client offered the port while none asks: receive placement, whose
    // translation the ACK of a WRITE waits for
    parameter int XLATE_PARK = 0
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

  // Table entry: the region with its end in place of its length, so that a bounds check after
  // the read is two compares and no add
  typedef struct packed {
    logic [ADDR_W:0]   limit;
    logic [ADDR_W-1:0] pt_base;
    logic [ADDR_W-1:0] base;
    logic [21:0]       key_tag;
    logic [PD_W-1:0]   pd;
    logic              page_2m;
    logic              remote_atomic;
    logic              remote_read;
    logic              remote_write;
    logic              local_write;
    logic              valid;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Region fields of an entry, with the length left zero. The limit goes beside the region.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gdr_region_t entry_region(entry_t entry);
    gdr_region_t region;
    region.pt_base       = entry.pt_base;
    region.length        = '0;
    region.base          = entry.base;
    region.key_tag       = entry.key_tag;
    region.pd            = entry.pd;
    region.page_2m       = entry.page_2m;
    region.remote_atomic = entry.remote_atomic;
    region.remote_read   = entry.remote_read;
    region.remote_write  = entry.remote_write;
    region.local_write   = entry.local_write;
    region.valid         = entry.valid;
    return region;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------
  // Region table, one copy per reader
  // ---------------------------------------------------------------------

  logic init_busy;
  logic [MR_W-1:0] init_index;
  logic write_valid_s1;
  logic region_wr_s1;
  logic [MR_W-1:0] write_index_s1;
  gdr_region_t write_data_s1;
  entry_t table_wr_data;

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

  // Take each write a cycle before the table, and form the region end on the way. Register
  // writes count only once the sweep is over.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
      region_wr_s1   <= 1'b0;
    end else begin
      write_valid_s1 <= init_busy || regs_mpt_region_wr_valid;
      region_wr_s1   <= regs_mpt_region_wr_valid && !init_busy;
    end
  end

  always_ff @(posedge clk) begin
    if (init_busy || regs_mpt_region_wr_valid) begin
      write_index_s1 <= init_busy ? init_index : regs_mpt_region_wr_index;
      write_data_s1  <= init_busy ? '0 : regs_mpt_region_wr_data;
    end
  end

  always_comb begin
    table_wr_data.limit         = {1'b0, write_data_s1.base} + {1'b0, write_data_s1.length};
    table_wr_data.pt_base       = write_data_s1.pt_base;
    table_wr_data.base          = write_data_s1.base;
    table_wr_data.key_tag       = write_data_s1.key_tag;
    table_wr_data.pd            = write_data_s1.pd;
    table_wr_data.page_2m       = write_data_s1.page_2m;
    table_wr_data.remote_atomic = write_data_s1.remote_atomic;
    table_wr_data.remote_read   = write_data_s1.remote_read;
    table_wr_data.remote_write  = write_data_s1.remote_write;
    table_wr_data.local_write   = write_data_s1.local_write;
    table_wr_data.valid         = write_data_s1.valid;
  end

  // Both readers ask a cycle before the read, and the address is registered, so each macro
  // address pin is driven from a flop. The fanout of an address bit is every tile of the table.
  logic rx_rd_request;
  logic [MR_W-1:0] rx_rd_request_index;
  logic rx_rd_en_q;
  logic [MR_W-1:0] rx_rd_index_q;
  entry_t rx_rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rx_rd_en_q <= 1'b0;
    else rx_rd_en_q <= rx_rd_request;
  end

  always_ff @(posedge clk) begin
    if (rx_rd_request) rx_rd_index_q <= rx_rd_request_index;
  end

  gdr_ram_1r1w #(
      .DEPTH(REGIONS),
      .WIDTH(ENTRY_W)
  ) u_region_rx (
      .clk    (clk),
      .wr_en  (write_valid_s1),
      .wr_addr(write_index_s1),
      .wr_data(table_wr_data),
      .wr_strb(1'b1),
      .rd_en  (rx_rd_en_q),
      .rd_addr(rx_rd_index_q),
      .rd_data(rx_rd_data)
  );

  // The translation copy also serves register reads. A register read asks the port a cycle
  // late, so the translation side knows a cycle ahead that the port is taken and keeps off it.
  logic xlate_rd_request;
  logic [MR_W-1:0] xlate_rd_request_index;
  logic shared_rd_en_q;
  logic [MR_W-1:0] shared_rd_index_q;
  entry_t shared_rd_data;
  logic regs_read;
  logic regs_read_s1;
  logic regs_read_s2;
  logic regs_read_s3;
  logic regs_read_s4;
  logic [MR_W-1:0] regs_index_s1;
  entry_t regs_entry_s4;

  assign regs_read = regs_mpt_region_rd_valid && !init_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_read_s1 <= 1'b0;
      regs_read_s2 <= 1'b0;
      regs_read_s3 <= 1'b0;
      regs_read_s4 <= 1'b0;
      shared_rd_en_q <= 1'b0;
      mpt_regs_region_rd_data_valid <= 1'b0;
    end else begin
      regs_read_s1 <= regs_read;
      regs_read_s2 <= regs_read_s1;
      regs_read_s3 <= regs_read_s2;
      regs_read_s4 <= regs_read_s3;
      shared_rd_en_q <= regs_read_s1 || xlate_rd_request;
      mpt_regs_region_rd_data_valid <= regs_read_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_read) regs_index_s1 <= regs_mpt_region_rd_index;
    if (regs_read_s1 || xlate_rd_request) begin
      shared_rd_index_q <= regs_read_s1 ? regs_index_s1 : xlate_rd_request_index;
    end
  end

  gdr_ram_1r1w #(
      .DEPTH(REGIONS),
      .WIDTH(ENTRY_W)
  ) u_region_xlate (
      .clk    (clk),
      .wr_en  (write_valid_s1),
      .wr_addr(write_index_s1),
      .wr_data(table_wr_data),
      .wr_strb(1'b1),
      .rd_en  (shared_rd_en_q),
      .rd_addr(shared_rd_index_q),
      .rd_data(shared_rd_data)
  );

  // Register the read word, then give the length back from the end
  always_ff @(posedge clk) begin
    if (regs_read_s3) regs_entry_s4 <= shared_rd_data;
  end

  always_ff @(posedge clk) begin
    if (regs_read_s4) begin
      mpt_regs_region_rd_data <= entry_region(regs_entry_s4);
      mpt_regs_region_rd_data.length <= ADDR_W'(regs_entry_s4.limit - {1'b0, regs_entry_s4.base});
    end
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
      .region_rd_en          (rx_rd_request),
      .region_rd_index       (rx_rd_request_index),
      .region_rd_data        (entry_region(rx_rd_data)),
      .region_rd_limit       (rx_rd_data.limit),
      .rx_ctx_event_valid    (rx_ctx_event_valid),
      .rx_ctx_event_ready    (rx_ctx_event_ready),
      .rx_ctx_event          (rx_ctx_event)
  );

  gdr_mpt_xlate #(
      .CLIENTS    (XLATE_CLIENTS),
      .PARK_CLIENT(XLATE_PARK)
  ) u_xlate (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .enable                    (!init_busy),
      .client_mpt_xlate_req_valid(client_mpt_xlate_req_valid),
      .client_mpt_xlate_req_ready(client_mpt_xlate_req_ready),
      .client_mpt_xlate_req      (client_mpt_xlate_req),
      .mpt_client_xlate_rsp_valid(mpt_client_xlate_rsp_valid),
      .mpt_client_xlate_rsp      (mpt_client_xlate_rsp),
      .region_port_free_next     (!regs_read),
      .region_rd_en              (xlate_rd_request),
      .region_rd_index           (xlate_rd_request_index),
      .region_rd_data            (entry_region(shared_rd_data)),
      .region_rd_limit           (shared_rd_data.limit),
      .region_wr                 (region_wr_s1),
      .mpt_dma_rd_req_valid      (mpt_dma_rd_req_valid),
      .mpt_dma_rd_req_ready      (mpt_dma_rd_req_ready),
      .mpt_dma_rd_req            (mpt_dma_rd_req),
      .dma_mpt_rd_data_valid     (dma_mpt_rd_data_valid),
      .dma_mpt_rd_data           (dma_mpt_rd_data)
  );

endmodule
