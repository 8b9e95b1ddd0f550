// One-read one-write RAM

// Read data is defined only in the cycle after rd_en. A read and a write of
// one address in one cycle return the old word.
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

  logic [WIDTH-1:0] read_word;
`ifdef GDR_ASAP7_MACROS
  localparam int ARRAY_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > ARRAY_LIMIT_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    if (BYTE_EN) begin : g_lanes
      always_ff @(posedge clk) begin
        for (int lane = 0; lane < STROBE_WIDTH; lane++) begin
          if (wr_en && wr_strb[lane]) mem[wr_addr][lane*BYTE+:BYTE] <= wr_data[lane*BYTE+:BYTE];
        end
      end
    end else begin : g_words
      logic unused_strobe;
      assign unused_strobe = ^wr_strb;

      always_ff @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) read_word <= mem[rd_addr];
    end

  end else begin : g_macro
    localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
    localparam int MACRO_WIDTH = 64;
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    function automatic logic [ROW_WIDTH-1:0] row_of(logic [ADDR_WIDTH-1:0] addr);
      return ROW_WIDTH'(32'(addr) >> MACRO_ADDR_WIDTH);
    endfunction

    logic [WIDTH-1:0] wr_mask;
    logic [PADDED_WIDTH-1:0] in_data;
    logic [PADDED_WIDTH-1:0] in_mask;

    // Expand the strobe to a bit mask
    if (BYTE_EN) begin : g_strobe
      for (genvar lane = 0; lane < STROBE_WIDTH; lane++) begin : g_lane
        assign wr_mask[lane*BYTE+:BYTE] = {BYTE{wr_strb[lane]}};
      end
    end else begin : g_word
      logic unused_strobe;
      assign unused_strobe = ^wr_strb;
      assign wr_mask = '1;
    end

    assign in_data = PADDED_WIDTH'(wr_data);
    assign in_mask = PADDED_WIDTH'(wr_mask);

    // Pins of each row of tiles
    logic [ROWS-1:0] row_ren;
    logic [ROWS-1:0] row_wen;
    logic [ROWS-1:0][MACRO_ADDR_WIDTH-1:0] row_waddr;
    logic [PADDED_WIDTH-1:0] macro_wdata;
    logic [PADDED_WIDTH-1:0] macro_wmask;

    // Pending write that a read of its address takes instead of the macro
    logic hit;
    logic [PADDED_WIDTH-1:0] hit_data;
    logic [PADDED_WIDTH-1:0] hit_mask;

    if (BYTE_EN) begin : g_merge
      logic buffer_valid;
      logic [ADDR_WIDTH-1:0] buffer_addr;
      logic [PADDED_WIDTH-1:0] buffer_data;
      logic [PADDED_WIDTH-1:0] buffer_mask;
      logic drain;
      logic merge;
      logic direct;
      logic load;
      logic macro_wen;
      logic [ADDR_WIDTH-1:0] macro_waddr;

      // A partial write waits in the buffer while a read of its address
      // would meet it in the macro, because the read needs the other bytes
      assign hit = buffer_valid && rd_en && (buffer_addr == rd_addr);
      assign drain = buffer_valid && !hit;
      assign merge = wr_en && hit && (wr_addr == buffer_addr);
      assign direct = wr_en && hit && (wr_addr != buffer_addr);
      assign load = wr_en && !hit;

      assign macro_wen = drain || direct;
      assign macro_waddr = drain ? buffer_addr : wr_addr;
      assign macro_wdata = drain ? buffer_data : in_data;
      assign macro_wmask = drain ? buffer_mask : in_mask;
      assign hit_data = buffer_data;
      assign hit_mask = buffer_mask;

      // The wrapper has no reset input. The valid bit clears on the first
      // edge with both ports idle, which every user gives while in reset.
      always_ff @(posedge clk) begin
        buffer_valid <= load || hit;
      end

      always_ff @(posedge clk) begin
        if (load) begin
          buffer_addr <= wr_addr;
          buffer_data <= in_data;
          buffer_mask <= in_mask;
        end else if (merge) begin
          buffer_data <= (buffer_data & ~in_mask) | (in_data & in_mask);
          buffer_mask <= buffer_mask | in_mask;
        end
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        assign row_ren[row]   = rd_en && (row_of(rd_addr) == ROW_WIDTH'(row));
        assign row_wen[row]   = macro_wen && (row_of(macro_waddr) == ROW_WIDTH'(row));
        assign row_waddr[row] = MACRO_ADDR_WIDTH'(macro_waddr);
      end

    end else begin : g_staged
      logic [ROWS-1:0] stage_valid;
      logic [ROWS-1:0][MACRO_ADDR_WIDTH-1:0] stage_addr;
      logic [PADDED_WIDTH-1:0] stage_data;
      logic [ROWS-1:0] row_hit;

      // Stage every write for a cycle, with the address and enable copied
      // into the row it selects, so each copy drives one row of tiles only.
      // A whole-word read of the staged address skips the macro instead.
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        logic row_selected;
        assign row_selected = wr_en && (row_of(wr_addr) == ROW_WIDTH'(row));

        // The wrapper has no reset input. The valid bit clears on the first
        // edge without a write, which every user gives while in reset.
        always_ff @(posedge clk) begin
          stage_valid[row] <= row_selected;
        end

        always_ff @(posedge clk) begin
          if (row_selected) stage_addr[row] <= MACRO_ADDR_WIDTH'(wr_addr);
        end

        assign row_hit[row] = stage_valid[row] && (row_of(
            rd_addr
        ) == ROW_WIDTH'(row)) && (stage_addr[row] == MACRO_ADDR_WIDTH'(rd_addr));
        assign row_ren[row] = rd_en && (row_of(rd_addr) == ROW_WIDTH'(row)) && !row_hit[row];
        assign row_wen[row] = stage_valid[row];
        assign row_waddr[row] = stage_addr[row];
      end

      always_ff @(posedge clk) begin
        if (wr_en) stage_data <= in_data;
      end

      assign hit = rd_en && (row_hit != '0);
      assign hit_data = stage_data;
      assign hit_mask = in_mask;
      assign macro_wdata = stage_data;
      assign macro_wmask = in_mask;
    end

    // Bytes to overlay on the macro read
    logic [PADDED_WIDTH-1:0] forward_data;
    logic [PADDED_WIDTH-1:0] forward_mask;
    logic [ROW_WIDTH-1:0] read_row;

    always_ff @(posedge clk) begin
      if (rd_en) begin
        forward_data <= hit_data;
        forward_mask <= hit ? hit_mask : '0;
        read_row     <= row_of(rd_addr);
      end
    end

    // Macro tiles
    logic [ROWS-1:0][PADDED_WIDTH-1:0] row_data;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_ren[row]),
              .raddr_in (MACRO_ADDR_WIDTH'(rd_addr)),
              .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_wen[row]),
              .waddr_in (row_waddr[row]),
              .wdata_in (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wmask[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_ren[row]),
              .raddr_in (MACRO_ADDR_WIDTH'(rd_addr)),
              .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_wen[row]),
              .waddr_in (row_waddr[row]),
              .wdata_in (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wmask[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Select the row and overlay buffered bytes
    logic [PADDED_WIDTH-1:0] row_word;

    assign row_word  = (row_data[read_row] & ~forward_mask) | (forward_data & forward_mask);
    assign read_word = row_word[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^row_word[PADDED_WIDTH-1:WIDTH];
    end
  end

`ifdef VERILATOR
  // Return a poison word in every cycle but the one after rd_en. Verilator
  // has no X, so a recognisable pattern mixed from the last read address
  // stands for one and makes a late use of rd_data visible.
  localparam int POISON_WORDS = (WIDTH + 31) / 32;
  localparam logic [31:0] POISON_SEED = 32'hDEAD_0BAD;

  logic                  read_valid_q;
  logic [ADDR_WIDTH-1:0] read_addr_q;
  logic [     WIDTH-1:0] poison;

  always_ff @(posedge clk) begin
    read_valid_q <= rd_en;
    if (rd_en) read_addr_q <= rd_addr;
  end

  assign poison  = WIDTH'({POISON_WORDS{POISON_SEED ^ 32'(read_addr_q)}});
  assign rd_data = read_valid_q ? read_word : poison;
`else
  assign rd_data = read_word;
`endif

endmodule
