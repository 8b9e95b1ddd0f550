// One-read one-write RAM under random traffic

module tb_ram_1r1w_lane #(
    parameter string NAME = "tb_ram 1r1w",
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter bit BYTE_EN = 1'b0,
    localparam int ADDR_WIDTH = $clog2(DEPTH),
    localparam int STROBE_WIDTH = BYTE_EN ? WIDTH / 8 : 1
) (
    input  logic clk,
    output int   passed,
    output int   failed
);

  logic                    wr_en;
  logic [  ADDR_WIDTH-1:0] wr_addr;
  logic [       WIDTH-1:0] wr_data;
  logic [STROBE_WIDTH-1:0] wr_strb;
  logic                    rd_en;
  logic [  ADDR_WIDTH-1:0] rd_addr;
  logic [       WIDTH-1:0] rd_data;

  logic [       WIDTH-1:0] model     [DEPTH];
  logic [       WIDTH-1:0] expected;
  bit                      pending;
  bit                      read_once;
  int                      filled;

  gdr_ram_1r1w #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .BYTE_EN(BYTE_EN)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  // Most traffic on three words, so reads meet writes of their address
  function automatic logic [ADDR_WIDTH-1:0] random_addr();
    return ADDR_WIDTH'(($urandom_range(1) == 0) ? $urandom_range(2) : $urandom_range(DEPTH - 1));
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    filled = 0;
    pending = 1'b0;
    read_once = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
  end

  always @(posedge clk) begin
    logic [WIDTH-1:0] mask;

    // Data of the read taken on the previous edge
    if (pending) begin
      if (rd_data === expected) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 10)
          $display("%s: FAIL read %x, expected %x at %0t", NAME, rd_data, expected, $time);
      end
    end else if (read_once && WIDTH >= 32) begin
      // Outside the cycle after a read the word must not be held, so that a
      // late use of rd_data shows in simulation as it would on the macro.
      // A narrow poison word can match the stored one by chance.
      if (rd_data !== expected) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 10) $display("%s: FAIL read word %x still held at %0t", NAME, rd_data, $time);
      end
    end

    // This edge: the read sees the word before the write
    read_once = read_once || rd_en;
    pending   = rd_en;
    if (rd_en) expected = model[rd_addr];
    for (int i = 0; i < WIDTH; i++) mask[i] = BYTE_EN ? wr_strb[i/8] : 1'b1;
    if (wr_en) model[wr_addr] = (model[wr_addr] & ~mask) | (wr_data & mask);

    // Fill every word once, then random traffic
    if (filled < DEPTH) begin
      wr_en   <= 1'b1;
      wr_addr <= ADDR_WIDTH'(filled);
      wr_strb <= '1;
      rd_en   <= 1'b0;
      filled++;
    end else begin
      wr_en   <= ($urandom_range(3) != 0);
      wr_addr <= random_addr();
      wr_strb <= STROBE_WIDTH'({$urandom, $urandom});
      rd_en   <= ($urandom_range(3) != 0);
    end
    wr_data <= random_word();
    rd_addr <= random_addr();
  end

endmodule
