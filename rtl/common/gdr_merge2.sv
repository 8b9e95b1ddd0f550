// Two-input merge taking turns

module gdr_merge2 #(
    parameter type T = logic,
    parameter bit FIRST_A = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic a_valid,
    output logic a_ready,
    input  T     a_data,

    input  logic b_valid,
    output logic b_ready,
    input  T     b_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic take_a;
  logic prefer_a_q;
  logic locked_q;
  logic locked_a_q;

  // Keep the offered input while the output waits, so the payload stays stable
  assign take_a = locked_q ? locked_a_q : (a_valid && (prefer_a_q || !b_valid));
  assign out_valid = a_valid || b_valid;
  assign out_data = take_a ? a_data : b_data;
  assign a_ready = out_ready && take_a;
  assign b_ready = out_ready && !take_a;

  // Prefer the other input after each transfer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_a_q <= FIRST_A;
      locked_q   <= 1'b0;
      locked_a_q <= 1'b0;
    end else begin
      locked_q   <= out_valid && !out_ready;
      locked_a_q <= take_a;
      if (out_valid && out_ready) prefer_a_q <= !take_a;
    end
  end

endmodule
