// Saturating rate multiplier

module gdr_rate_mul #(
    parameter  int IN_W  = 32,
    parameter  int OUT_W = 40,
    localparam int HALF_W = IN_W / 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [ IN_W-1:0] a,
    input  logic [ IN_W-1:0] b,
    output logic [OUT_W-1:0] product
);

  localparam int SUM_W = IN_W + HALF_W + 1;

  logic                  valid_s1;
  logic [      IN_W-1:0] low_low_s1;
  logic [      IN_W-1:0] low_high_s1;
  logic [      IN_W-1:0] high_low_s1;
  logic                  both_high_s1;
  logic [     SUM_W-1:0] sum;
  logic [SUM_W-OUT_W-1:0] sum_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= in_valid;
  end

  // Multiply the halves
  always_ff @(posedge clk) begin
    if (in_valid) begin
      low_low_s1   <= a[HALF_W-1:0] * b[HALF_W-1:0];
      low_high_s1  <= a[HALF_W-1:0] * b[IN_W-1:HALF_W];
      high_low_s1  <= a[IN_W-1:HALF_W] * b[HALF_W-1:0];
      both_high_s1 <= (a[IN_W-1:HALF_W] != '0) && (b[IN_W-1:HALF_W] != '0);
    end
  end

  // Add the partial products and saturate
  assign sum = SUM_W'(low_low_s1) + (SUM_W'(low_high_s1) << HALF_W) +
      (SUM_W'(high_low_s1) << HALF_W);
  assign sum_over = sum[SUM_W-1:OUT_W];

  always_ff @(posedge clk) begin
    if (valid_s1) product <= (both_high_s1 || (sum_over != '0)) ? '1 : sum[OUT_W-1:0];
  end

endmodule
