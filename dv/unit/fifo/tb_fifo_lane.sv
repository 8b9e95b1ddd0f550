// One FIFO under test with its scoreboard

module tb_fifo_lane #(
    parameter string NAME = "tb_fifo",
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int ALMOST_FULL = DEPTH,
    parameter int MAX_WAIT = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   valid_percent,
    input  int   ready_percent,
    output int   passed,
    output int   failed,
    output int   transfers
);

  logic                       in_valid;
  logic                       in_ready;
  logic [          WIDTH-1:0] in_data;
  logic                       out_valid;
  logic                       out_ready;
  logic [          WIDTH-1:0] out_data;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic                       almost_full;

  gdr_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .ALMOST_FULL(ALMOST_FULL)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_data    (in_data),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .count      (count),
      .almost_full(almost_full)
  );

  tb_stream_check #(
      .NAME       (NAME),
      .WIDTH      (WIDTH),
      .CAPACITY   (DEPTH),
      .ALMOST_FULL(ALMOST_FULL),
      .MAX_WAIT   (MAX_WAIT)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (in_data),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (out_data),
      .count        (int'(count)),
      .almost_full  (almost_full),
      .passed       (passed),
      .failed       (failed),
      .transfers    (transfers)
  );

endmodule
