// Single-port RAM under random traffic

module tb_ram_1p_lane #(
    parameter string NAME = "tb_ram 1p",
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic clk,
    output int   passed,
    output int   failed
);

  logic                  en;
  logic                  wr;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  logic [     WIDTH-1:0] model    [DEPTH];
  logic [     WIDTH-1:0] expected;
  bit                    pending;
  int                    filled;

  gdr_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .wr   (wr),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    filled = 0;
    pending = 1'b0;
    en = 1'b0;
  end

  always @(posedge clk) begin
    // Data of the read taken on the previous edge
    if (pending) begin
      if (rdata === expected) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 10)
          $display("%s: FAIL read %x, expected %x at %0t", NAME, rdata, expected, $time);
      end
    end

    pending = en && !wr;
    if (pending) expected = model[addr];
    if (en && wr) model[addr] = wdata;

    // Fill every word once, then random traffic
    if (filled < DEPTH) begin
      en   <= 1'b1;
      wr   <= 1'b1;
      addr <= ADDR_WIDTH'(filled);
      filled++;
    end else begin
      en   <= ($urandom_range(3) != 0);
      wr   <= ($urandom_range(1) == 0);
      addr <= ADDR_WIDTH'($urandom_range(DEPTH - 1));
    end
    wdata <= random_word();
  end

endmodule
