// Retransmission PSN locator

module gdr_retx_locate
  import gdr_pkg::*;
  import gdr_retx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  exec_post_valid,
    input post_t exec_post,

    // Stage occupancy, for the room the execute stage must keep
    output logic [LOCATE_STAGES-1:0] locate_busy_job,
    output logic [LOCATE_STAGES-1:0] locate_busy_run,

    // Results, valid for one cycle; the queues behind always have room
    output logic        locate_job_valid,
    output gdr_tx_job_t locate_job,
    output logic        locate_run_valid,
    output cpl_run_t    locate_run
);

  localparam int unsigned GROUPS = 16;
  localparam int unsigned GROUP_BITS = WINDOW / GROUPS;
  localparam int unsigned GROUP_W = $clog2(GROUP_BITS);
  localparam int unsigned GROUP_COUNT_W = GROUP_W + 1;
  localparam int unsigned COUNT_W = WINDOW_W + 1;

  typedef post_carry_t carry_t;

  // ---------------------------------------------------------------------
  // Stage 2: starts after the oldest PSN up to the PSN, ring rotated to the oldest PSN
  // ---------------------------------------------------------------------

  logic                valid_s2;
  carry_t              carry_s2;
  logic   [WINDOW-1:0] starts_s2;
  logic   [WINDOW-1:0] rotated_s1;
  logic   [WINDOW-1:0] below_s1;
  logic   [ PSN_W-1:0] span_s1;

  always_comb begin
    logic [WINDOW_W-1:0] shift;
    shift = exec_post.carry.oldest_psn[WINDOW_W-1:0] + 1'b1;
    rotated_s1 = WINDOW'({exec_post.start_ring, exec_post.start_ring} >> shift);
    span_s1 = exec_post.carry.psn - exec_post.carry.oldest_psn;
    for (int i = 0; i < WINDOW; i++) begin
      below_s1[i] = (span_s1 > PSN_W'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= exec_post_valid;
  end

  always_ff @(posedge clk) begin
    if (exec_post_valid) begin
      carry_s2  <= exec_post.carry;
      starts_s2 <= rotated_s1 & below_s1;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 3: count and last start of each group
  // ---------------------------------------------------------------------

  logic                                   valid_s3;
  carry_t                                 carry_s3;
  logic   [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_s3;
  logic   [GROUPS-1:0][      GROUP_W-1:0] group_last_s3;
  logic   [GROUPS-1:0]                    group_any_s3;
  logic   [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_s2;
  logic   [GROUPS-1:0][      GROUP_W-1:0] group_last_s2;
  logic   [GROUPS-1:0]                    group_any_s2;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_BITS-1:0] bits;
      bits = starts_s2[g*GROUP_BITS+:GROUP_BITS];
      group_count_s2[g] = GROUP_COUNT_W'($countones(bits));
      group_any_s2[g] = |bits;
      group_last_s2[g] = '0;
      for (int b = 0; b < GROUP_BITS; b++) begin
        if (bits[b]) group_last_s2[g] = GROUP_W'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      carry_s3 <= carry_s2;
      group_count_s3 <= group_count_s2;
      group_last_s3 <= group_last_s2;
      group_any_s3 <= group_any_s2;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 4: total and position of the last start
  // ---------------------------------------------------------------------

  logic                  valid_s4;
  carry_t                carry_s4;
  logic   [ COUNT_W-1:0] count_s4;
  logic   [WINDOW_W-1:0] last_s4;
  logic   [ COUNT_W-1:0] count_s3;
  logic   [WINDOW_W-1:0] last_s3;

  always_comb begin
    count_s3 = '0;
    last_s3  = '0;
    for (int g = 0; g < GROUPS; g++) begin
      count_s3 = count_s3 + COUNT_W'(group_count_s3[g]);
      if (group_any_s3[g]) last_s3 = {(WINDOW_W - GROUP_W)'(g), group_last_s3[g]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s4 <= 1'b0;
    else valid_s4 <= valid_s3;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      carry_s4 <= carry_s3;
      count_s4 <= count_s3;
      last_s4  <= last_s3;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 5: WQE of the PSN and its first PSN
  // ---------------------------------------------------------------------

  logic                   valid_s5;
  carry_t                 carry_s5;
  logic   [WQE_IDX_W-1:0] wqe_s5;
  logic   [    PSN_W-1:0] start_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s5 <= 1'b0;
    else valid_s5 <= valid_s4;
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      carry_s5 <= carry_s4;
      wqe_s5 <= carry_s4.oldest_wqe + WQE_IDX_W'(count_s4);
      start_s5 <= (count_s4 == '0) ? carry_s4.oldest_start :
          carry_s4.oldest_psn + PSN_W'(last_s4) + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Results: offset in the message, job and completion run
  // ---------------------------------------------------------------------

  logic [PSN_W-1:0] packets_before;
  logic             unused_carry;

  assign unused_carry   = ^{carry_s5.oldest_psn, carry_s5.oldest_start, carry_s5.lookup,
      carry_s5.sweep};

  assign packets_before = carry_s5.psn - start_s5;

  always_comb begin
    locate_job = '0;
    locate_job.retx = 1'b1;
    locate_job.qpn = carry_s5.qpn;
    locate_job.slot = carry_s5.slot;
    locate_job.psn = carry_s5.psn;
    locate_job.oldest_psn = carry_s5.send_oldest;
    locate_job.wqe_index = wqe_s5;
    locate_job.msg_offset = MLEN_W'(packets_before) << carry_s5.mtu_shift;
    locate_job.pay_len = PLEN_W'(1) << carry_s5.mtu_shift;
    locate_job.peer = carry_s5.peer;
    locate_job.pd = carry_s5.pd;
    locate_job.sq_base = carry_s5.sq_base;
    locate_job.sq_log_size = carry_s5.sq_log_size;

    locate_run.qpn = carry_s5.qpn;
    locate_run.cqn = carry_s5.cqn;
    locate_run.first = carry_s5.oldest_wqe;
    locate_run.run_end = carry_s5.run_end;
    locate_run.fail_status = carry_s5.fail_status;
    if (!carry_s5.flush) locate_run.ok_end = carry_s5.run_end;
    else if (carry_s5.acked_psn == carry_s5.next_psn) locate_run.ok_end = carry_s5.sq_send;
    else locate_run.ok_end = wqe_s5;
  end

  assign locate_job_valid = valid_s5 && carry_s5.job;
  assign locate_run_valid = valid_s5 && carry_s5.run;

  assign locate_busy_job = {
    exec_post_valid && exec_post.carry.job,
    valid_s2 && carry_s2.job,
    valid_s3 && carry_s3.job,
    valid_s4 && carry_s4.job,
    valid_s5 && carry_s5.job
  };
  assign locate_busy_run = {
    exec_post_valid && exec_post.carry.run,
    valid_s2 && carry_s2.run,
    valid_s3 && carry_s3.run,
    valid_s4 && carry_s4.run,
    valid_s5 && carry_s5.run
  };

endmodule
