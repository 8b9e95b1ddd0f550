// Region bounds check

module gdr_mpt_bounds
  import gdr_pkg::*;
(
    input  logic              clk,
    input  logic              en,
    input  logic [ADDR_W-1:0] start,
    input  logic [      31:0] len,
    input  logic [ADDR_W-1:0] base,
    input  logic [ADDR_W-1:0] length,
    output logic              in_range
);

  localparam int unsigned HALF_W = ADDR_W / 2;

  logic [HALF_W:0] end_low;
  logic [HALF_W:0] end_high;
  logic [HALF_W:0] limit_low;
  logic [HALF_W:0] limit_high_carry;
  logic [HALF_W:0] limit_high_plain;
  logic [HALF_W:0] limit_high;
  logic start_above_base;

  logic [HALF_W-1:0] end_low_s1;
  logic [HALF_W:0] end_high_s1;
  logic [HALF_W-1:0] limit_low_s1;
  logic [HALF_W:0] limit_high_s1;
  logic start_above_base_s1;

  // Form both 65-bit sums by carry select, one 32-bit add deep
  assign end_low = {1'b0, start[HALF_W-1:0]} + {1'b0, len};
  assign end_high = end_low[HALF_W] ? {1'b0, start[ADDR_W-1:HALF_W]} + 1'b1 :
      {1'b0, start[ADDR_W-1:HALF_W]};

  assign limit_low = {1'b0, base[HALF_W-1:0]} + {1'b0, length[HALF_W-1:0]};
  assign limit_high_plain = {1'b0, base[ADDR_W-1:HALF_W]} + {1'b0, length[ADDR_W-1:HALF_W]};
  assign limit_high_carry = {1'b0, base[ADDR_W-1:HALF_W]} + {1'b0, length[ADDR_W-1:HALF_W]} + 1'b1;
  assign limit_high = limit_low[HALF_W] ? limit_high_carry : limit_high_plain;

  // Compare the start with the base by halves
  assign start_above_base = (start[ADDR_W-1:HALF_W] > base[ADDR_W-1:HALF_W]) ||
      ((start[ADDR_W-1:HALF_W] == base[ADDR_W-1:HALF_W]) &&
       (start[HALF_W-1:0] >= base[HALF_W-1:0]));

  always_ff @(posedge clk) begin
    if (en) begin
      end_low_s1          <= end_low[HALF_W-1:0];
      end_high_s1         <= end_high;
      limit_low_s1        <= limit_low[HALF_W-1:0];
      limit_high_s1       <= limit_high;
      start_above_base_s1 <= start_above_base;
    end
  end

  // Compare the end with the limit by halves
  assign in_range = start_above_base_s1 && ((end_high_s1 < limit_high_s1) ||
      ((end_high_s1 == limit_high_s1) && (end_low_s1 <= limit_low_s1)));

endmodule
