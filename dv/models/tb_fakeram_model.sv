// Behavioral model of an ASAP7 one-port fakeram macro

module tb_fakeram_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [     WIDTH-1:0] wd_in,
    output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Output is undefined except after a read
  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end

endmodule
