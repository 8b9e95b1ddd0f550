// Region bounds check

module gdr_mpt_bounds
  import gdr_pkg::*;
(
    input  logic              clk,
    input  logic              en,
    input  logic [ADDR_W-1:0] start,
    input  logic [      31:0] len,
    input  logic [ADDR_W-1:0] base,
    input  logic [  ADDR_W:0] limit,
    output logic              in_range
);

  localparam int unsigned HALF_W = ADDR_W / 2;

  logic [HALF_W:0] end_low;
  logic [HALF_W:0] end_high;
  logic [ADDR_W-1:0] start_s1;
  logic [ADDR_W:0] end_s1;

  // Form the 65-bit end by carry select, one 32-bit add deep, while the region is read
  assign end_low = {1'b0, start[HALF_W-1:0]} + {1'b0, len};
  assign end_high = end_low[HALF_W] ? {1'b0, start[ADDR_W-1:HALF_W]} + 1'b1 :
      {1'b0, start[ADDR_W-1:HALF_W]};

  always_ff @(posedge clk) begin
    if (en) begin
      start_s1 <= start;
      end_s1   <= {end_high, end_low[HALF_W-1:0]};
    end
  end

  // Compare both ends with the region as it arrives
  assign in_range = (start_s1 >= base) && (end_s1 <= limit);

endmodule
