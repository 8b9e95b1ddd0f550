// Completion table with write forwarding

// The RAM returns the old word when a read meets a write of the same entry, so the entry
// written in the previous cycle is kept here and returned in its place.
module gdr_cpl_table #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ WIDTH-1:0] wr_data
);

  logic [ADDR_W-1:0] rd_addr_q;
  logic [ WIDTH-1:0] ram_rd_data;
  logic              fwd_valid;
  logic [ADDR_W-1:0] fwd_addr;
  logic [ WIDTH-1:0] fwd_data;

  gdr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(rd_addr_q),
      .wr_data(wr_data),
      .wr_strb(1'b1),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_rd_data)
  );

  always_ff @(posedge clk) begin
    if (rd_en) rd_addr_q <= rd_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fwd_valid <= 1'b0;
    else fwd_valid <= wr_en;
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      fwd_addr <= rd_addr_q;
      fwd_data <= wr_data;
    end
  end

  assign rd_data = (fwd_valid && (fwd_addr == rd_addr_q)) ? fwd_data : ram_rd_data;

endmodule
