// One-read one-write RAM

module gdr_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter bit BYTE_EN = 1'b0,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int STROBE_WIDTH = BYTE_EN ? WIDTH / 8 : 1
) (
    input  logic                    clk,
    input  logic                    wr_en,
    input  logic [  ADDR_WIDTH-1:0] wr_addr,
    input  logic [       WIDTH-1:0] wr_data,
    input  logic [STROBE_WIDTH-1:0] wr_strb,
    input  logic                    rd_en,
    input  logic [  ADDR_WIDTH-1:0] rd_addr,
    output logic [       WIDTH-1:0] rd_data
);

  localparam int BYTE = 8;

  logic [WIDTH-1:0] mem[DEPTH];

  // Write port
  if (BYTE_EN) begin : g_strobe
    always_ff @(posedge clk) begin
      for (int lane = 0; lane < STROBE_WIDTH; lane++) begin
        if (wr_en && wr_strb[lane]) mem[wr_addr][lane*BYTE+:BYTE] <= wr_data[lane*BYTE+:BYTE];
      end
    end
  end else begin : g_word
    logic unused_strobe;
    assign unused_strobe = ^wr_strb;

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end
  end

  // Read port, old data on a same-address write
  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

endmodule
