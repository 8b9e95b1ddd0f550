// Skid buffer

module gdr_skid #(
    parameter int WIDTH = 8,
    parameter type T = logic [WIDTH-1:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic main_valid;
  logic skid_valid;
  T skid_data;
  logic main_load;
  logic skid_load;

  assign out_valid = main_valid;

  // Refill the output register whenever it drains or is empty
  assign main_load = out_ready || !main_valid;
  assign skid_load = in_valid && in_ready && !main_load;

  // Valid bits, and ready held low until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
      in_ready   <= 1'b0;
    end else begin
      if (main_load) main_valid <= skid_valid || in_valid;
      if (main_load || skid_load) skid_valid <= skid_load;
      in_ready <= main_load || !(skid_valid || skid_load);
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (main_load) out_data <= skid_valid ? skid_data : in_data;
    if (skid_load) skid_data <= in_data;
  end

endmodule
