// Single-port RAM

// Read data is defined only in the cycle after a read.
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

`ifdef GDR_ASAP7_MACROS
  localparam int ARRAY_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > ARRAY_LIMIT_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && wr) mem[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (en && !wr) rdata <= mem[addr];
    end

  end else begin : g_macro
    localparam bit WIDE = (WIDTH > 64);
    localparam int MACRO_DEPTH = (WIDE && DEPTH <= 64) ? 64 : 256;
    localparam int MACRO_WIDTH = WIDE ? 256 : 32;
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [ROW_WIDTH-1:0] row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [PADDED_WIDTH-1:0] macro_wdata;
    logic [ROWS-1:0][PADDED_WIDTH-1:0] row_data;
    logic [PADDED_WIDTH-1:0] read_word;

    assign row = ROW_WIDTH'(32'(addr) >> MACRO_ADDR_WIDTH);
    assign macro_addr = MACRO_ADDR_WIDTH'(addr);
    assign macro_wdata = PADDED_WIDTH'(wdata);

    always_ff @(posedge clk) begin
      if (en && !wr) read_row <= row;
    end

    // Macro tiles
    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic row_ce;

      assign row_ce = en && (row == ROW_WIDTH'(tile_row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (!WIDE) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk   (clk),
              .ce_in (row_ce),
              .we_in (wr),
              .addr_in(macro_addr),
              .wd_in (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_data[tile_row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk   (clk),
              .ce_in (row_ce),
              .we_in (wr),
              .addr_in(macro_addr),
              .wd_in (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_data[tile_row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk   (clk),
              .ce_in (row_ce),
              .we_in (wr),
              .addr_in(macro_addr),
              .wd_in (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_data[tile_row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign read_word = row_data[read_row];
    assign rdata = read_word[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^read_word[PADDED_WIDTH-1:WIDTH];
    end
  end

endmodule
