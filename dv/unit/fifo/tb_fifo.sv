// FIFO testbench

module tb_fifo;

  localparam int LANES = 3;
  localparam int RAM_DEPTH = 128;
  localparam int TYPED_DEPTH = 2;

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] value;
  } entry_t;

  logic clk;
  logic rst_n;
  int   valid_percent;
  int   ready_percent;
  int   passed        [LANES];
  int   failed        [LANES];
  int   transfers     [LANES];

  tb_stream_sequence #(
      .NAME        ("tb_fifo"),
      .LANES       (LANES),
      .SEED        (32'h0f1f_0004),
      .DRAIN_CYCLES(RAM_DEPTH + 16)
  ) u_sequence (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .passed       (passed),
      .failed       (failed),
      .transfers    (transfers)
  );

  // Register storage
  tb_fifo_lane #(
      .NAME       ("tb_fifo small"),
      .WIDTH      (8),
      .DEPTH      (4),
      .ALMOST_FULL(3)
  ) u_small (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .passed       (passed[0]),
      .failed       (failed[0]),
      .transfers    (transfers[0])
  );

  // RAM storage, up to two cycles from write to output
  tb_fifo_lane #(
      .NAME       ("tb_fifo ram"),
      .WIDTH      (72),
      .DEPTH      (RAM_DEPTH),
      .ALMOST_FULL(100),
      .MAX_WAIT   (2)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .passed       (passed[1]),
      .failed       (failed[1]),
      .transfers    (transfers[1])
  );

  // Struct type parameter
  logic         typed_in_valid;
  logic         typed_in_ready;
  entry_t       typed_in_data;
  logic         typed_out_valid;
  logic         typed_out_ready;
  entry_t       typed_out_data;
  logic   [1:0] typed_count;
  logic         typed_almost_full;

  gdr_fifo #(
      .T    (entry_t),
      .DEPTH(TYPED_DEPTH)
  ) u_typed (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (typed_in_valid),
      .in_ready   (typed_in_ready),
      .in_data    (typed_in_data),
      .out_valid  (typed_out_valid),
      .out_ready  (typed_out_ready),
      .out_data   (typed_out_data),
      .count      (typed_count),
      .almost_full(typed_almost_full)
  );

  tb_stream_check #(
      .NAME       ("tb_fifo typed"),
      .WIDTH      ($bits(entry_t)),
      .CAPACITY   (TYPED_DEPTH),
      .ALMOST_FULL(TYPED_DEPTH)
  ) u_typed_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .in_valid     (typed_in_valid),
      .in_ready     (typed_in_ready),
      .in_data      (typed_in_data),
      .out_valid    (typed_out_valid),
      .out_ready    (typed_out_ready),
      .out_data     (typed_out_data),
      .count        (int'(typed_count)),
      .almost_full  (typed_almost_full),
      .passed       (passed[2]),
      .failed       (failed[2]),
      .transfers    (transfers[2])
  );

endmodule
