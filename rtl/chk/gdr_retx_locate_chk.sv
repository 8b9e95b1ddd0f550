// Retransmission PSN locator checker

module gdr_retx_locate_chk
  import gdr_retx_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     exec_post_valid,
    input logic                     valid_s2,
    input logic                     valid_s3,
    input logic                     valid_s4,
    input logic                     valid_s5,
    input logic [LOCATE_STAGES-1:0] locate_busy_job,
    input logic [LOCATE_STAGES-1:0] locate_busy_run
);

  logic                     checks_off;
  logic [LOCATE_STAGES-1:0] stage_valid;

  assign checks_off  = !rst_n;
  assign stage_valid = {exec_post_valid, valid_s2, valid_s3, valid_s4, valid_s5};

  // Count only the stages that hold an operation
  busy_job_needs_valid_stage :
  assert property (@(posedge clk) disable iff (checks_off) (locate_busy_job & ~stage_valid) == '0);

  busy_run_needs_valid_stage :
  assert property (@(posedge clk) disable iff (checks_off) (locate_busy_run & ~stage_valid) == '0);

endmodule

bind gdr_retx_locate gdr_retx_locate_chk u_gdr_retx_locate_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .exec_post_valid(exec_post_valid),
    .valid_s2       (valid_s2),
    .valid_s3       (valid_s3),
    .valid_s4       (valid_s4),
    .valid_s5       (valid_s5),
    .locate_busy_job(locate_busy_job),
    .locate_busy_run(locate_busy_run)
);
