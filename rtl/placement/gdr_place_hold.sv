// Request hold with registered ready

module gdr_place_hold #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,
    output logic held
);

  logic hold_valid;
  logic hold_load;
  T     hold_data;

  // Pass the input straight through while the hold is empty
  assign held      = hold_valid;
  assign out_valid = hold_valid || (in_valid && in_ready);
  assign out_data  = hold_valid ? hold_data : in_data;
  assign hold_load = in_valid && in_ready && !out_ready;

  // Keep a request that was not taken, and close the input while it waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      in_ready   <= 1'b0;
    end else begin
      if (hold_load) hold_valid <= 1'b1;
      else if (out_ready) hold_valid <= 1'b0;
      in_ready <= !hold_load && !(hold_valid && !out_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) hold_data <= in_data;
  end

endmodule
