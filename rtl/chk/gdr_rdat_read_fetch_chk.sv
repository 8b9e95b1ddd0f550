// READ response translation and reads checker

module gdr_rdat_read_fetch_chk #(
    parameter int RECORDS = 16,
    parameter int QUEUE_COUNT_W = 4,
    parameter int QUEUE_DEPTH = 8,
    parameter int PLAN_COUNT_W = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     xlate_ok,
    input logic [QUEUE_COUNT_W-1:0] read_count,
    input logic                     xlate_issue,
    input logic [QUEUE_COUNT_W-1:0] wait_count,
    input logic                     xlate_read_rsp_valid,
    input logic                     read_issue,
    input logic [ PLAN_COUNT_W-1:0] plan_count
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Queues never take a push when full
  read_fits :
  assert property (@(posedge clk) disable iff (checks_off)
      xlate_ok |-> read_count < QUEUE_COUNT_W'(QUEUE_DEPTH));

  wait_fits :
  assert property (@(posedge clk) disable iff (checks_off)
      xlate_issue |-> wait_count < QUEUE_COUNT_W'(QUEUE_DEPTH));

  plan_fits :
  assert property (@(posedge clk) disable iff (checks_off)
      read_issue |-> plan_count < PLAN_COUNT_W'(RECORDS * 2));

  // Every answer was asked for
  xlate_answer_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      xlate_read_rsp_valid |-> wait_count != '0);

endmodule

bind gdr_rdat_read_fetch gdr_rdat_read_fetch_chk #(
    .RECORDS      (gdr_rdat_pkg::RDAT_RECORDS),
    .QUEUE_COUNT_W(QUEUE_COUNT_W),
    .QUEUE_DEPTH  (QUEUE_DEPTH),
    .PLAN_COUNT_W (PLAN_COUNT_W)
) u_gdr_rdat_read_fetch_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .xlate_ok            (xlate_ok),
    .read_count          (read_count),
    .xlate_issue         (xlate_issue),
    .wait_count          (wait_count),
    .xlate_read_rsp_valid(xlate_read_rsp_valid),
    .read_issue          (read_issue),
    .plan_count          (plan_count)
);
