// DMA master checker

module gdr_dma_chk
  import gdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           [DMA_CLIENTS-1:0] client_dma_rd_req_valid,
    input logic           [DMA_CLIENTS-1:0] client_dma_rd_req_ready,
    input gdr_dma_req_t                     client_dma_rd_req       [DMA_CLIENTS],
    input logic           [DMA_CLIENTS-1:0] dma_client_rd_data_valid,
    input logic           [DMA_CLIENTS-1:0] client_dma_wr_req_valid,
    input logic           [DMA_CLIENTS-1:0] client_dma_wr_req_ready,
    input gdr_dma_req_t                     client_dma_wr_req       [DMA_CLIENTS],
    input logic           [DMA_CLIENTS-1:0] client_dma_wr_data_valid,
    input logic           [DMA_CLIENTS-1:0] client_dma_wr_data_ready,
    input gdr_dma_wdata_t                   client_dma_wr_data      [DMA_CLIENTS],
    input logic           [DMA_CLIENTS-1:0] dma_client_wr_done_valid,

    input logic                dma_axi_awvalid,
    input logic                dma_axi_awready,
    input logic [DMA_ID_W-1:0] dma_axi_awid,
    input logic [  ADDR_W-1:0] dma_axi_awaddr,
    input logic [         7:0] dma_axi_awlen,
    input logic [         2:0] dma_axi_awsize,
    input logic [         1:0] dma_axi_awburst,
    input logic                dma_axi_wvalid,
    input logic                dma_axi_wready,
    input logic [  DATA_W-1:0] dma_axi_wdata,
    input logic [  KEEP_W-1:0] dma_axi_wstrb,
    input logic                dma_axi_wlast,
    input logic                dma_axi_bvalid,
    input logic [DMA_ID_W-1:0] dma_axi_bid,
    input logic                dma_axi_arvalid,
    input logic                dma_axi_arready,
    input logic [DMA_ID_W-1:0] dma_axi_arid,
    input logic [  ADDR_W-1:0] dma_axi_araddr,
    input logic [         7:0] dma_axi_arlen,
    input logic [         2:0] dma_axi_arsize,
    input logic [         1:0] dma_axi_arburst,
    input logic                dma_axi_rvalid,
    input logic                dma_axi_rready,
    input logic [DMA_ID_W-1:0] dma_axi_rid,
    input logic                dma_axi_rlast,
    input logic                dma_axi_bready,

    input logic [            6:0] rd_outstanding,
    input logic [            5:0] wr_outstanding,
    input logic [DMA_CLIENTS-1:0] rd_grant,
    input logic [DMA_CLIENTS-1:0] wr_grant,
    input logic                   w_take,
    input logic                   w_last,
    input logic [            3:0] w_client
);

  localparam int unsigned MAX_READS = 64;
  localparam int unsigned MAX_WRITES = 32;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned MAX_BEATS = 64;

  logic checks_off;
  logic [6:0] aw_ahead;

  assign checks_off = !rst_n;

  // Addresses accepted on AXI whose last data beat has not been
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead <= '0;
    end else begin
      aw_ahead <= aw_ahead + 7'(dma_axi_awvalid && dma_axi_awready) -
          7'(dma_axi_wvalid && dma_axi_wready && dma_axi_wlast);
    end
  end

  // Data never goes ahead of its address
  w_after_aw :
  assert property (@(posedge clk) disable iff (checks_off) dma_axi_wvalid |-> aw_ahead != '0);

  // Requests stay inside one 4 KB page
  function automatic logic request_ok(gdr_dma_req_t req);
    return (req.len != '0) && (32'(req.addr[11:0]) + 32'(req.len) <= PAGE_BYTES);
  endfunction

  // Client handshakes
  for (genvar c = 0; c < DMA_CLIENTS; c++) begin : g_client
    gdr_dma_req_t   rd_req;
    gdr_dma_req_t   wr_req;
    gdr_dma_wdata_t wr_data;

    gdr_dma_req_t   rd_req_past;
    gdr_dma_req_t   wr_req_past;
    gdr_dma_wdata_t wr_data_past;

    assign rd_req  = client_dma_rd_req[c];
    assign wr_req  = client_dma_wr_req[c];
    assign wr_data = client_dma_wr_data[c];

    // Keep last cycle's payloads; $past of an element of an unpacked array port is not
    // sampled reliably by the simulator
    always_ff @(posedge clk) begin
      rd_req_past  <= rd_req;
      wr_req_past  <= wr_req;
      wr_data_past <= wr_data;
    end

    rd_req_held :
    assert property (@(posedge clk) disable iff (checks_off)
        client_dma_rd_req_valid[c] && !client_dma_rd_req_ready[c] |=>
        client_dma_rd_req_valid[c] && (rd_req == rd_req_past));

    wr_req_held :
    assert property (@(posedge clk) disable iff (checks_off)
        client_dma_wr_req_valid[c] && !client_dma_wr_req_ready[c] |=>
        client_dma_wr_req_valid[c] && (wr_req == wr_req_past));

    wr_data_held :
    assert property (@(posedge clk) disable iff (checks_off)
        client_dma_wr_data_valid[c] && !client_dma_wr_data_ready[c] |=>
        client_dma_wr_data_valid[c] && (wr_data == wr_data_past));

    rd_req_in_page :
    assert property (@(posedge clk) disable iff (checks_off)
        client_dma_rd_req_valid[c] |-> request_ok(
        rd_req
    ));

    wr_req_in_page :
    assert property (@(posedge clk) disable iff (checks_off)
        client_dma_wr_req_valid[c] |-> request_ok(
        wr_req
    ));

    // Data is taken only for the burst that owns the channel
    wr_data_only_for_head :
    assert property (@(posedge clk) disable iff (checks_off)
        client_dma_wr_data_ready[c] |-> (w_client == 4'(c)));
  end

  // One grant a cycle on each channel
  rd_grant_onehot :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(rd_grant));

  wr_grant_onehot :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(wr_grant));

  wr_data_onehot :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(client_dma_wr_data_ready));

  rd_route_onehot :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(dma_client_rd_data_valid));

  wr_route_onehot :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(dma_client_wr_done_valid));

  // The client's last flag agrees with the burst length
  client_last_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      w_take |-> client_dma_wr_data[w_client].last == w_last);

  // AXI channel stability
  ar_held :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_axi_arvalid && !dma_axi_arready |=>
      dma_axi_arvalid && $stable(
      {dma_axi_arid, dma_axi_araddr, dma_axi_arlen}
  ));

  aw_held :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_axi_awvalid && !dma_axi_awready |=>
      dma_axi_awvalid && $stable(
      {dma_axi_awid, dma_axi_awaddr, dma_axi_awlen}
  ));

  w_held :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_axi_wvalid && !dma_axi_wready |=>
      dma_axi_wvalid && $stable(
      {dma_axi_wdata, dma_axi_wstrb, dma_axi_wlast}
  ));

  // Burst shape: 64-byte beats, INCR, aligned, inside 4 KB
  ar_shape :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_axi_arvalid |-> dma_axi_arsize == 3'd6 && dma_axi_arburst == 2'b01 &&
      dma_axi_araddr[5:0] == '0 && 32'(dma_axi_araddr[11:6]) + 32'(dma_axi_arlen) < MAX_BEATS);

  aw_shape :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_axi_awvalid |-> dma_axi_awsize == 3'd6 && dma_axi_awburst == 2'b01 &&
      dma_axi_awaddr[5:0] == '0 && 32'(dma_axi_awaddr[11:6]) + 32'(dma_axi_awlen) < MAX_BEATS);

  ar_id_is_client :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_axi_arvalid |-> 32'(dma_axi_arid) < DMA_CLIENTS);

  aw_id_is_client :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_axi_awvalid |-> 32'(dma_axi_awid) < DMA_CLIENTS);

  // Responses belong to a client and to a burst in flight
  r_id_is_client :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_axi_rvalid |-> 32'(dma_axi_rid) < DMA_CLIENTS);

  b_id_is_client :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_axi_bvalid |-> 32'(dma_axi_bid) < DMA_CLIENTS);

  r_has_burst :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_axi_rvalid && dma_axi_rlast |-> rd_outstanding != '0);

  b_has_burst :
  assert property (@(posedge clk) disable iff (checks_off) dma_axi_bvalid |-> wr_outstanding != '0);

  responses_always_taken :
  assert property (@(posedge clk) disable iff (checks_off)
      1'b1 |=> dma_axi_rready && dma_axi_bready);

  // Outstanding limits
  rd_limit :
  assert property (@(posedge clk) disable iff (checks_off) 32'(rd_outstanding) <= MAX_READS);

  wr_limit :
  assert property (@(posedge clk) disable iff (checks_off) 32'(wr_outstanding) <= MAX_WRITES);

  // Outputs known out of reset
  outputs_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        dma_axi_arvalid,
        dma_axi_awvalid,
        dma_axi_wvalid,
        client_dma_rd_req_ready,
        client_dma_wr_req_ready,
        client_dma_wr_data_ready,
        dma_client_rd_data_valid,
        dma_client_wr_done_valid
      }
  ));

  // Limits reached
  rd_limit_seen :
  cover property (@(posedge clk) disable iff (checks_off) 32'(rd_outstanding) == MAX_READS);

  wr_limit_seen :
  cover property (@(posedge clk) disable iff (checks_off) 32'(wr_outstanding) == MAX_WRITES);

endmodule

bind gdr_dma gdr_dma_chk u_gdr_dma_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .client_dma_rd_req_valid (client_dma_rd_req_valid),
    .client_dma_rd_req_ready (client_dma_rd_req_ready),
    .client_dma_rd_req       (client_dma_rd_req),
    .dma_client_rd_data_valid(dma_client_rd_data_valid),
    .client_dma_wr_req_valid (client_dma_wr_req_valid),
    .client_dma_wr_req_ready (client_dma_wr_req_ready),
    .client_dma_wr_req       (client_dma_wr_req),
    .client_dma_wr_data_valid(client_dma_wr_data_valid),
    .client_dma_wr_data_ready(client_dma_wr_data_ready),
    .client_dma_wr_data      (client_dma_wr_data),
    .dma_client_wr_done_valid(dma_client_wr_done_valid),
    .dma_axi_awvalid         (dma_axi_awvalid),
    .dma_axi_awready         (dma_axi_awready),
    .dma_axi_awid            (dma_axi_awid),
    .dma_axi_awaddr          (dma_axi_awaddr),
    .dma_axi_awlen           (dma_axi_awlen),
    .dma_axi_awsize          (dma_axi_awsize),
    .dma_axi_awburst         (dma_axi_awburst),
    .dma_axi_wvalid          (dma_axi_wvalid),
    .dma_axi_wready          (dma_axi_wready),
    .dma_axi_wdata           (dma_axi_wdata),
    .dma_axi_wstrb           (dma_axi_wstrb),
    .dma_axi_wlast           (dma_axi_wlast),
    .dma_axi_bvalid          (dma_axi_bvalid),
    .dma_axi_bid             (dma_axi_bid),
    .dma_axi_arvalid         (dma_axi_arvalid),
    .dma_axi_arready         (dma_axi_arready),
    .dma_axi_arid            (dma_axi_arid),
    .dma_axi_araddr          (dma_axi_araddr),
    .dma_axi_arlen           (dma_axi_arlen),
    .dma_axi_arsize          (dma_axi_arsize),
    .dma_axi_arburst         (dma_axi_arburst),
    .dma_axi_rvalid          (dma_axi_rvalid),
    .dma_axi_rready          (dma_axi_rready),
    .dma_axi_rid             (dma_axi_rid),
    .dma_axi_rlast           (dma_axi_rlast),
    .dma_axi_bready          (dma_axi_bready),
    .rd_outstanding          (rd_outstanding),
    .wr_outstanding          (wr_outstanding),
    .rd_grant                (rd_grant),
    .wr_grant                (wr_grant),
    .w_take                  (w_take),
    .w_last                  (w_last),
    .w_client                (worder_head.client)
);
