// Request hold with registered ready

// A request passes straight through while the hold is empty. One that is not
// taken in the cycle it is accepted waits here, and ready falls until it
// leaves, so ready never depends on the valid of this or any other port.
module gdr_cpl_hold #(
    parameter int  WIDTH = 8,
    parameter type T     = logic [WIDTH-1:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic open,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic held_q;
  T     held_data_q;
  logic capture;

  assign in_ready  = open && !held_q;
  assign out_valid = held_q || (in_valid && in_ready);
  assign out_data  = held_q ? held_data_q : in_data;

  // Keep a request that was accepted and not taken
  assign capture   = in_valid && in_ready && !out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else if (capture) held_q <= 1'b1;
    else if (out_ready) held_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (capture) held_data_q <= in_data;
  end

endmodule
