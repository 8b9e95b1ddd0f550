// READ response engine checker

module gdr_rdat_read_chk #(
    parameter int CELL_CAP = 512,
    parameter int COUNT_W = 11,
    parameter int QUEUE_COUNT_W = 4,
    parameter int QUEUE_DEPTH = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     seg_packet,
    input logic [QUEUE_COUNT_W-1:0] work_count,
    input logic                     beat,
    input logic                     plan_valid,
    input logic [      COUNT_W-1:0] reserved_total,
    input logic                     fill_write,
    input logic                     cell_pop,
    input logic [              3:0] cell_count,
    input logic                     beat_write,
    input logic                     flush_pending
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Queues never take a push when full
  work_fits :
  assert property (@(posedge clk) disable iff (checks_off)
      seg_packet |-> work_count < QUEUE_COUNT_W'(QUEUE_DEPTH));

  // Every beat was asked for
  beat_expected :
  assert property (@(posedge clk) disable iff (checks_off) beat |-> plan_valid);

  // Cell writes were reserved, and a flush never meets a beat write
  reserved_in_range :
  assert property (@(posedge clk) disable iff (checks_off) reserved_total <= COUNT_W'(CELL_CAP));

  write_was_reserved :
  assert property (@(posedge clk) disable iff (checks_off) cell_pop |-> reserved_total != '0);

  // The scheduler leaves the write port free often enough for waiting cells
  cell_queue_fits :
  assert property (@(posedge clk) disable iff (checks_off) fill_write |-> cell_count < 4'd8);

  flush_alone :
  assert property (@(posedge clk) disable iff (checks_off) flush_pending |-> !beat_write);

endmodule

bind gdr_rdat_read gdr_rdat_read_chk #(
    .CELL_CAP     (CELL_CAP),
    .COUNT_W      (CELL_COUNT_W),
    .QUEUE_COUNT_W(QUEUE_COUNT_W),
    .QUEUE_DEPTH  (QUEUE_DEPTH)
) u_gdr_rdat_read_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .seg_packet    (seg_packet),
    .work_count    (work_count),
    .beat          (beat),
    .plan_valid    (plan_valid),
    .reserved_total(reserved_total),
    .fill_write    (fill_write),
    .cell_pop      (cell_pop),
    .cell_count    (cell_count),
    .beat_write    (beat_write),
    .flush_pending (flush_pending)
);
