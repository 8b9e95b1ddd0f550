// DMA address channel

module gdr_dma_addr
  import gdr_pkg::*;
#(
    parameter int MAX_BURSTS = 64,
    localparam int CLIENT_W = $clog2(DMA_CLIENTS),
    localparam int BURST_W = 6,
    localparam int COUNT_W = $clog2(MAX_BURSTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Client requests
    input  logic         [DMA_CLIENTS-1:0] client_valid,
    output logic         [DMA_CLIENTS-1:0] client_ready,
    input  gdr_dma_req_t                   client_req  [DMA_CLIENTS],

    // Extra room needed by the caller, the granted burst, and its end
    input  logic                   open,
    output logic                   accept,
    output logic [   CLIENT_W-1:0] accept_client,
    output logic [    BURST_W-1:0] accept_len,
    input  logic                   done,
    output logic [    COUNT_W-1:0] outstanding,
    output logic [DMA_CLIENTS-1:0] grant,

    // AXI4 address channel
    output logic                axi_valid,
    input  logic                axi_ready,
    output logic [DMA_ID_W-1:0] axi_id,
    output logic [  ADDR_W-1:0] axi_addr,
    output logic [         7:0] axi_len,
    output logic [         2:0] axi_size,
    output logic [         1:0] axi_burst
);

  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam logic [2:0] AXI_SIZE_64 = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef struct packed {
    logic [DMA_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [BURST_W-1:0]  len;
  } address_t;

  typedef struct packed {
    logic [ADDR_W-BEAT_SHIFT-1:0] beat_addr;
    logic [BURST_W-1:0]           len;
  } burst_t;

  logic                       in_ready;
  logic     [DMA_CLIENTS-1:0] held_valid;
  logic     [DMA_CLIENTS-1:0] held_take;
  burst_t                     held        [DMA_CLIENTS];
  logic     [DMA_CLIENTS-1:0] request;
  logic                       grant_valid;
  address_t                   next;
  address_t                   out;

  // Hold each client's request in a skid buffer, so its ready is a register
  // and the grant never reaches a client port. Beats minus one of a request
  // inside 4 KB are counted on the way in.
  for (genvar c = 0; c < DMA_CLIENTS; c++) begin : g_client
    burst_t shaped;

    assign shaped.beat_addr = client_req[c].addr[ADDR_W-1:BEAT_SHIFT];
    assign shaped.len = BURST_W'((DMA_LEN_W'(client_req[c].addr[BEAT_SHIFT-1:0]) +
                                  client_req[c].len - DMA_LEN_W'(1)) >> BEAT_SHIFT);

    gdr_skid #(
        .T(burst_t)
    ) u_hold (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (client_valid[c]),
        .in_ready (client_ready[c]),
        .in_data  (shaped),
        .out_valid(held_valid[c]),
        .out_ready(held_take[c]),
        .out_data (held[c])
    );
  end

  // Grant only while the skid buffer and the burst count have room
  assign request = held_valid &
      {DMA_CLIENTS{open && in_ready && (outstanding < COUNT_W'(MAX_BURSTS))}};
  assign accept = grant_valid;

  gdr_rr_arb #(
      .N(DMA_CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .grant_en   (1'b1),
      .grant_valid(grant_valid),
      .grant      (held_take),
      .grant_index(accept_client)
  );

  assign grant = held_take;

  // Build the burst from the granted request
  always_comb begin
    next.id   = DMA_ID_W'(accept_client);
    next.addr = {held[accept_client].beat_addr, BEAT_SHIFT'(0)};
    next.len  = held[accept_client].len;
  end

  assign accept_len = next.len;

  gdr_skid #(
      .T(address_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (in_ready),
      .in_data  (next),
      .out_valid(axi_valid),
      .out_ready(axi_ready),
      .out_data (out)
  );

  assign axi_id = out.id;
  assign axi_addr = out.addr;
  assign axi_len = 8'(out.len);
  assign axi_size = AXI_SIZE_64;
  assign axi_burst = AXI_BURST_INCR;

  // Count bursts from grant to their end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (accept != done) begin
      outstanding <= accept ? outstanding + 1'b1 : outstanding - 1'b1;
    end
  end

endmodule
