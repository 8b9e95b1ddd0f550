// Retransmission bitmap pool

module gdr_retx_pool
  import gdr_pkg::*;
  import gdr_retx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic             pool_exec_available,
    output logic [BMP_W-1:0] pool_exec_handle,
    input  logic             exec_pool_take,

    input logic             exec_pool_release,
    input logic [BMP_W-1:0] exec_pool_release_handle,

    output logic [BMP_W:0] pool_free_count
);

  localparam int unsigned COUNT_W = BMP_W + 1;

  // Hand out never-used handles in order after reset, then returned ones
  logic [COUNT_W-1:0] fresh_next;
  logic               fresh_left;
  logic               returned_valid;
  logic [  BMP_W-1:0] returned_handle;
  logic               returned_pop;
  logic               returned_in_ready;
  logic [COUNT_W-1:0] returned_count;
  logic               returned_almost_full;
  logic               unused_status;

  assign fresh_left = (fresh_next != COUNT_W'(BITMAPS));
  assign pool_exec_available = fresh_left || returned_valid;
  assign pool_exec_handle = fresh_left ? fresh_next[BMP_W-1:0] : returned_handle;
  assign returned_pop = exec_pool_take && !fresh_left;
  assign unused_status = ^{returned_in_ready, returned_almost_full};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh_next <= '0;
    else if (exec_pool_take && fresh_left) fresh_next <= fresh_next + 1'b1;
  end

  gdr_fifo #(
      .WIDTH(BMP_W),
      .DEPTH(BITMAPS)
  ) u_returned_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (exec_pool_release),
      .in_ready   (returned_in_ready),
      .in_data    (exec_pool_release_handle),
      .out_valid  (returned_valid),
      .out_ready  (returned_pop),
      .out_data   (returned_handle),
      .count      (returned_count),
      .almost_full(returned_almost_full)
  );

  assign pool_free_count = (COUNT_W'(BITMAPS) - fresh_next) + returned_count;

endmodule
