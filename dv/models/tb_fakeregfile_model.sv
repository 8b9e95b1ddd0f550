// Behavioral model of an ASAP7 one-read one-write fakeregfile macro

module tb_fakeregfile_model #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [     WIDTH-1:0] rdata_out,
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [     WIDTH-1:0] wdata_in,
    input  logic [     WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Output is undefined except after a read
  always_ff @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : 'x;
  end

  // The wrapper must never read and write one address in one cycle
  always @(posedge rclk) begin
    if (ren_in && wen_in && raddr_in == waddr_in) begin
      $fatal(1, "%m: read and write of address %0d in one cycle", raddr_in);
    end
  end

endmodule
