// Skid buffer testbench

module tb_skid;

  localparam int WIDTH = 40;

  logic             clk;
  logic             rst_n;
  int               valid_percent;
  int               ready_percent;
  int               passed        [1];
  int               failed        [1];
  int               transfers     [1];

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  tb_stream_sequence #(
      .NAME("tb_skid"),
      .SEED(32'h05c1_d002)
  ) u_sequence (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .passed       (passed),
      .failed       (failed),
      .transfers    (transfers)
  );

  gdr_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  tb_stream_check #(
      .NAME ("tb_skid"),
      .WIDTH(WIDTH)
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
      .count        (0),
      .almost_full  (1'b0),
      .passed       (passed[0]),
      .failed       (failed[0]),
      .transfers    (transfers[0])
  );

endmodule
