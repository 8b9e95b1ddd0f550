// DMA master

module gdr_dma
  import gdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Client reads
    input  logic           [DMA_CLIENTS-1:0] client_dma_rd_req_valid,
    output logic           [DMA_CLIENTS-1:0] client_dma_rd_req_ready,
    input  gdr_dma_req_t                     client_dma_rd_req       [DMA_CLIENTS],
    output logic           [DMA_CLIENTS-1:0] dma_client_rd_data_valid,
    output gdr_dma_rdata_t                   dma_client_rd_data      [DMA_CLIENTS],

    // Client writes
    input  logic           [DMA_CLIENTS-1:0] client_dma_wr_req_valid,
    output logic           [DMA_CLIENTS-1:0] client_dma_wr_req_ready,
    input  gdr_dma_req_t                     client_dma_wr_req       [DMA_CLIENTS],
    input  logic           [DMA_CLIENTS-1:0] client_dma_wr_data_valid,
    output logic           [DMA_CLIENTS-1:0] client_dma_wr_data_ready,
    input  gdr_dma_wdata_t                   client_dma_wr_data      [DMA_CLIENTS],
    output logic           [DMA_CLIENTS-1:0] dma_client_wr_done_valid,
    output logic           [DMA_CLIENTS-1:0] dma_client_wr_done_err,

    // AXI4 write address
    output logic                dma_axi_awvalid,
    input  logic                dma_axi_awready,
    output logic [DMA_ID_W-1:0] dma_axi_awid,
    output logic [  ADDR_W-1:0] dma_axi_awaddr,
    output logic [         7:0] dma_axi_awlen,
    output logic [         2:0] dma_axi_awsize,
    output logic [         1:0] dma_axi_awburst,

    // AXI4 write data
    output logic              dma_axi_wvalid,
    input  logic              dma_axi_wready,
    output logic [DATA_W-1:0] dma_axi_wdata,
    output logic [KEEP_W-1:0] dma_axi_wstrb,
    output logic              dma_axi_wlast,

    // AXI4 write response
    input  logic                dma_axi_bvalid,
    output logic                dma_axi_bready,
    input  logic [DMA_ID_W-1:0] dma_axi_bid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 0 only separates EXOKAY from OKAY, both successes
    input  logic [         1:0] dma_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 read address
    output logic                dma_axi_arvalid,
    input  logic                dma_axi_arready,
    output logic [DMA_ID_W-1:0] dma_axi_arid,
    output logic [  ADDR_W-1:0] dma_axi_araddr,
    output logic [         7:0] dma_axi_arlen,
    output logic [         2:0] dma_axi_arsize,
    output logic [         1:0] dma_axi_arburst,

    // AXI4 read data
    input  logic                dma_axi_rvalid,
    output logic                dma_axi_rready,
    input  logic [DMA_ID_W-1:0] dma_axi_rid,
    input  logic [  DATA_W-1:0] dma_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 0 only separates EXOKAY from OKAY, both successes
    input  logic [         1:0] dma_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                dma_axi_rlast
);

  localparam int unsigned MAX_READS = 64;
  localparam int unsigned MAX_WRITES = 32;
  localparam int unsigned READ_COUNT_W = $clog2(MAX_READS + 1);
  localparam int unsigned WRITE_COUNT_W = $clog2(MAX_WRITES + 1);
  localparam int unsigned BURST_W = 6;  // beats minus one, at most 64 beats
  localparam int unsigned CLIENT_W = $clog2(DMA_CLIENTS);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic              last;
  } wbeat_t;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [BURST_W-1:0]  len;
  } worder_t;

  // ---------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------

  logic [READ_COUNT_W-1:0] rd_outstanding;
  logic [DMA_CLIENTS-1:0] rd_grant;
  logic ar_accept;
  logic [CLIENT_W-1:0] ar_client;
  logic [BURST_W-1:0] ar_len;
  logic unused_ar;

  // Reads need no order beyond their ID; the burst count and grant serve the checker
  assign unused_ar = ^{ar_accept, ar_client, ar_len, rd_outstanding, rd_grant};

  gdr_dma_addr #(
      .MAX_BURSTS(MAX_READS)
  ) u_ar (
      .clk          (clk),
      .rst_n        (rst_n),
      .client_valid (client_dma_rd_req_valid),
      .client_ready (client_dma_rd_req_ready),
      .client_req   (client_dma_rd_req),
      .open         (1'b1),
      .accept       (ar_accept),
      .accept_client(ar_client),
      .accept_len   (ar_len),
      .done         (dma_axi_rvalid && dma_axi_rlast),
      .outstanding  (rd_outstanding),
      .grant        (rd_grant),
      .axi_valid    (dma_axi_arvalid),
      .axi_ready    (dma_axi_arready),
      .axi_id       (dma_axi_arid),
      .axi_addr     (dma_axi_araddr),
      .axi_len      (dma_axi_arlen),
      .axi_size     (dma_axi_arsize),
      .axi_burst    (dma_axi_arburst)
  );

  // ---------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------

  logic responses_open;

  // Take responses from the first cycle out of reset; clients reserve their room first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responses_open <= 1'b0;
    end else begin
      responses_open <= 1'b1;
    end
  end

  logic                   r_valid_q;
  logic [   DMA_ID_W-1:0] r_id_q;
  logic [     DATA_W-1:0] r_data_q;
  logic                   r_last_q;
  logic                   r_err_q;
  logic [2**DMA_ID_W-1:0] r_error_seen;
  logic                   r_beat_err;

  assign dma_axi_rready = responses_open;

  // A slave may flag only some beats, so an error sticks to the rest of the burst
  assign r_beat_err = dma_axi_rresp[1] || r_error_seen[dma_axi_rid];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_error_seen <= '0;
    end else if (dma_axi_rvalid) begin
      r_error_seen[dma_axi_rid] <= r_beat_err && !dma_axi_rlast;
    end
  end

  // Register the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= dma_axi_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_axi_rvalid) begin
      r_id_q   <= dma_axi_rid;
      r_data_q <= dma_axi_rdata;
      r_last_q <= dma_axi_rlast;
      r_err_q  <= r_beat_err;
    end
  end

  // Route by ID
  always_comb begin
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      dma_client_rd_data_valid[c] = r_valid_q && (r_id_q == DMA_ID_W'(c));
      dma_client_rd_data[c].data  = r_data_q;
      dma_client_rd_data[c].last  = r_last_q;
      dma_client_rd_data[c].err   = r_err_q;
    end
  end

  // ---------------------------------------------------------------------
  // Write address
  // ---------------------------------------------------------------------

  logic [WRITE_COUNT_W-1:0] wr_outstanding;
  logic [DMA_CLIENTS-1:0] wr_grant;
  logic unused_aw;
  logic aw_accept;
  logic worder_in_ready;
  worder_t worder_next;

  assign unused_aw = ^{wr_outstanding, wr_grant};

  // A burst also needs a place in the write-data order
  gdr_dma_addr #(
      .MAX_BURSTS(MAX_WRITES)
  ) u_aw (
      .clk          (clk),
      .rst_n        (rst_n),
      .client_valid (client_dma_wr_req_valid),
      .client_ready (client_dma_wr_req_ready),
      .client_req   (client_dma_wr_req),
      .open         (worder_in_ready),
      .accept       (aw_accept),
      .accept_client(worder_next.client),
      .accept_len   (worder_next.len),
      .done         (dma_axi_bvalid),
      .outstanding  (wr_outstanding),
      .grant        (wr_grant),
      .axi_valid    (dma_axi_awvalid),
      .axi_ready    (dma_axi_awready),
      .axi_id       (dma_axi_awid),
      .axi_addr     (dma_axi_awaddr),
      .axi_len      (dma_axi_awlen),
      .axi_size     (dma_axi_awsize),
      .axi_burst    (dma_axi_awburst)
  );

  // ---------------------------------------------------------------------
  // Write data in grant order
  // ---------------------------------------------------------------------

  logic worder_valid;
  logic worder_pop;
  worder_t worder_head;
  logic [BURST_W-1:0] w_beat;
  logic w_in_valid;
  logic [WRITE_COUNT_W-1:0] aw_issued;
  logic aw_issue;
  logic w_open;
  logic w_in_ready;
  logic w_take;
  logic w_last;
  wbeat_t w_next;
  wbeat_t w_out;
  logic [$clog2(MAX_WRITES+1)-1:0] worder_count;
  logic worder_almost_full;
  logic unused_worder;
  logic [DMA_CLIENTS-1:0] unused_client_last;

  gdr_fifo #(
      .T    (worder_t),
      .DEPTH(MAX_WRITES)
  ) u_worder (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (aw_accept),
      .in_ready   (worder_in_ready),
      .in_data    (worder_next),
      .out_valid  (worder_valid),
      .out_ready  (worder_pop),
      .out_data   (worder_head),
      .count      (worder_count),
      .almost_full(worder_almost_full)
  );

  // The burst length decides the last beat, so the client's flag is only checked
  assign unused_worder = ^{worder_count, worder_almost_full};

  always_comb begin
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      unused_client_last[c] = client_dma_wr_data[c].last;
    end
  end

  // Count addresses handed to AXI whose data is still to come, so no beat passes its address
  assign aw_issue = dma_axi_awvalid && dma_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_issued <= '0;
    end else if (aw_issue != worder_pop) begin
      aw_issued <= aw_issue ? aw_issued + 1'b1 : aw_issued - 1'b1;
    end
  end

  // Only the burst at the head of the order may send data
  assign w_open = worder_valid && (aw_issued != '0);
  assign w_in_valid = w_open && client_dma_wr_data_valid[worder_head.client];
  assign w_take = w_in_valid && w_in_ready;
  assign w_last = (w_beat == worder_head.len);
  assign worder_pop = w_take && w_last;

  always_comb begin
    client_dma_wr_data_ready = '0;
    client_dma_wr_data_ready[worder_head.client] = w_open && w_in_ready;
    w_next.data = client_dma_wr_data[worder_head.client].data;
    w_next.strb = client_dma_wr_data[worder_head.client].strb;
    w_next.last = w_last;
  end

  // Count beats of the head burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (w_take) begin
      w_beat <= w_last ? '0 : w_beat + 1'b1;
    end
  end

  gdr_skid #(
      .T(wbeat_t)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_next),
      .out_valid(dma_axi_wvalid),
      .out_ready(dma_axi_wready),
      .out_data (w_out)
  );

  assign dma_axi_wdata = w_out.data;
  assign dma_axi_wstrb = w_out.strb;
  assign dma_axi_wlast = dma_axi_wvalid && w_out.last;

  // ---------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------

  logic                b_valid_q;
  logic [DMA_ID_W-1:0] b_id_q;
  logic                b_err_q;

  assign dma_axi_bready = responses_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= dma_axi_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_axi_bvalid) begin
      b_id_q  <= dma_axi_bid;
      b_err_q <= dma_axi_bresp[1];
    end
  end

  // Route by ID
  always_comb begin
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      dma_client_wr_done_valid[c] = b_valid_q && (b_id_q == DMA_ID_W'(c));
      dma_client_wr_done_err[c]   = b_err_q;
    end
  end

endmodule
