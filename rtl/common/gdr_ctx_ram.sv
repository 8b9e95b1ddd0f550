// Context RAM with two byte-lane ports

// Modelled as one true two-port array. On ASAP7 the context is split by owner
// into one-read one-write banks, and the cache never writes one lane from both
// ports, so the merge below only defines the outcome of a fault.
module gdr_ctx_ram #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int LANES = WIDTH / 8
) (
    input  logic                  clk,
    input  logic                  a_en,
    input  logic                  a_wr,
    input  logic [ADDR_WIDTH-1:0] a_addr,
    input  logic [     WIDTH-1:0] a_wdata,
    input  logic [     LANES-1:0] a_strb,
    output logic [     WIDTH-1:0] a_rdata,
    input  logic                  b_en,
    input  logic                  b_wr,
    input  logic [ADDR_WIDTH-1:0] b_addr,
    input  logic [     WIDTH-1:0] b_wdata,
    input  logic [     LANES-1:0] b_strb,
    output logic [     WIDTH-1:0] b_rdata,
    output logic [     LANES-1:0] overlap_lanes
);

  localparam int BYTE = 8;

  if (WIDTH % BYTE != 0) begin : g_bad_width
    $error("gdr_ctx_ram: WIDTH must be a multiple of 8");
  end

  logic [WIDTH-1:0] mem[DEPTH];
  logic a_write;
  logic b_write;
  logic a_read;
  logic b_read;
  logic same_word;
  logic [LANES-1:0] a_lane_wr;
  logic [LANES-1:0] b_lane_wr;

  // Decode requests, refusing addresses past the end
  assign a_write = a_en && a_wr && (32'(a_addr) < DEPTH);
  assign b_write = b_en && b_wr && (32'(b_addr) < DEPTH);
  assign a_read = a_en && !a_wr;
  assign b_read = b_en && !b_wr;
  assign same_word = a_write && b_write && (a_addr == b_addr);

  // Resolve each lane on its own, port A wins a shared lane
  assign overlap_lanes = same_word ? (a_strb & b_strb) : '0;
  assign a_lane_wr = a_write ? a_strb : '0;
  assign b_lane_wr = b_write ? (b_strb & ~overlap_lanes) : '0;

  // Write both ports
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (a_lane_wr[lane]) mem[a_addr][lane*BYTE+:BYTE] <= a_wdata[lane*BYTE+:BYTE];
      if (b_lane_wr[lane]) mem[b_addr][lane*BYTE+:BYTE] <= b_wdata[lane*BYTE+:BYTE];
    end
  end

  // Read the word as it was before the edge
  always_ff @(posedge clk) begin
    if (a_read) a_rdata <= (32'(a_addr) < DEPTH) ? mem[a_addr] : '0;
    if (b_read) b_rdata <= (32'(b_addr) < DEPTH) ? mem[b_addr] : '0;
  end

endmodule
