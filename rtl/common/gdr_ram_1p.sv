// Single-port RAM

module gdr_ram_1p #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  wr,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write or read, never both
  always_ff @(posedge clk) begin
    if (en && wr) mem[addr] <= wdata;
  end

  always_ff @(posedge clk) begin
    if (en && !wr) rdata <= mem[addr];
  end

endmodule
