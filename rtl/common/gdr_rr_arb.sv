// Round-robin arbiter

module gdr_rr_arb #(
    parameter int N = 4,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] req,
    input  logic                   grant_en,
    output logic                   grant_valid,
    output logic [          N-1:0] grant,
    output logic [INDEX_WIDTH-1:0] grant_index
);

  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req  = req & priority_mask;
  assign grant_valid = |req;

  // Lowest set bit at or above the pointer, else lowest overall
  always_comb begin
    masked_grant = '0;
    plain_grant  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) masked_grant = N'(1) << i;
      if (req[i]) plain_grant = N'(1) << i;
    end
    grant = (masked_req != '0) ? masked_grant : plain_grant;
  end

  // Index of the one-hot grant
  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) grant_index |= INDEX_WIDTH'(i);
    end
  end

  // Move priority past the accepted grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (grant_en && grant_valid) begin
      priority_mask <= ~((grant << 1) - N'(1));
    end
  end

endmodule
