// Rate limiter

module gdr_rate_limiter
  import gdr_pkg::*;
  import gdr_rate_pkg::*;
#(
    parameter int FIRE_DEPTH   = 8,
    parameter int INSERT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [TICK_W-1:0] regs_tick_count,
    input logic [       7:0] regs_rl_cut,
    input logic [RATE_W-1:0] regs_rl_step,
    input logic [       4:0] regs_rl_period,
    input logic [RATE_W-1:0] regs_rl_max_rate,
    input logic [RATE_W-1:0] regs_rl_burst,

    // REQ written by pipeline B
    input logic                  ctx_rate_wb_valid,
    input logic     [SLOT_W-1:0] ctx_rate_wb_slot,
    input logic     [ QPN_W-1:0] ctx_rate_wb_qpn,
    input gdr_req_t              ctx_rate_wb_req,

    // Grant read with each turn of the scheduler
    input  logic                           sched_rate_grant_rd_en,
    input  logic            [SLOT_W-1:0]   sched_rate_grant_rd_slot,
    output gdr_rate_grant_t                rate_sched_grant,

    // A limited slot may have turns again
    output logic              rate_sched_release_valid,
    output logic [SLOT_W-1:0] rate_sched_release_slot
);

  localparam int BUCKET_W = $bits(gdr_rate_bucket_t);
  localparam int MUL_W = 40;
  localparam int FIRE_COUNT_W = $clog2(FIRE_DEPTH + 1);
  localparam int INSERT_COUNT_W = $clog2(INSERT_DEPTH + 1);
  localparam logic [RATE_W-1:0] TOKENS_MAX = {1'b0, {(RATE_W - 1) {1'b1}}};

  // Work on one bucket as it moves down the stages
  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    logic [QPN_W-1:0]          qpn;
    logic [SEQ_W-1:0]          seq;
    logic                      rate_cut;
    logic                      recovered;
    logic                      open;
    logic [TICK_W-1:0]         stamp;
    logic [4:0]                period;
    logic [RATE_W-1:0]         cut;
    logic [RATE_W-1:0]         step;
    logic [RATE_W-1:0]         burst;
    logic [RATE_W-1:0]         max_rate;
    logic [RATE_W-1:0]         base_rate;
    logic signed [RATE_W:0]    rate_room;   // RL_MAX_RATE less the base rate
    logic [TICK_W-1:0]         since;
    logic [TICK_W-1:0]         periods;
    logic [TICK_W-1:0]         refill_time;
    logic [TICK_W-1:0]         elapsed;
    logic [TICK_W-1:0]         rate_time;
    logic signed [LEVEL_W-1:0] level;
    logic signed [LEVEL_W-1:0] headroom;    // RL_BURST less the level
    logic [RATE_W-1:0]         rate_new;
    logic [RATE_W-1:0]         refill_rate;
    logic [SHIFT_W-1:0]        shift;
    logic [LEVEL_W-1:0]        ticks;
  } work_t;

  localparam int STAGES = LIMIT_STAGES;
  localparam int GRANT_STAGE = 8;

  // Intake
  logic                                    wb_take;
  gdr_rate_bucket_t                        wb_bucket;
  logic                                    fire_read;
  logic                                    fire_q_valid;
  logic             [        SLOT_W-1:0]   fire_q_slot;
  logic                                    fire_q_in_ready;
  logic             [  FIRE_COUNT_W-1:0]   fire_q_count;
  logic                                    fire_q_almost_full;
  logic                                    pace_fire_valid;
  logic                                    pace_fire_ready;
  logic             [        SLOT_W-1:0]   pace_fire_slot;
  gdr_rate_bucket_t                        snap_rd;
  logic                                    from_fire_s1;
  gdr_rate_bucket_t                        wb_bucket_s1;
  gdr_rate_bucket_t                        bucket_s1;
  logic             [        SLOT_W-1:0]   slot_s1;
  logic             [        SLOT_W-1:0]   intake_slot;
  logic             [        TICK_W-1:0]   tick_s1;

  // Stages
  logic             [         STAGES:1]   valid_q;
  work_t                                   work_s2_q;
  work_t                                   work_s3_q;
  work_t                                   work_s4_q;
  work_t                                   work_s5_q;
  work_t                                   work_s6_q;
  work_t                                   work_s7_q;
  work_t                                   work_s8_q;
  work_t                                   work_s9_q;
  work_t                                   work_s10_q;
  work_t                                   work_s1;
  work_t                                   work_s2;
  work_t                                   work_s4;
  work_t                                   work_s5;
  work_t                                   work_s7;
  work_t                                   work_s8;
  work_t                                   work_s9;
  logic             [        MUL_W-1:0]   cut_product;
  logic             [        MUL_W-1:0]   step_product;
  logic             [        MUL_W-1:0]   refill_product;
  logic             [       RATE_W-1:0]   cut_rate;
  logic             [       RATE_W-1:0]   grown;
  logic             [       RATE_W:0]     refill_capped;
  logic signed      [          LEVEL_W:0] filled;
  logic                                    capped;
  logic             [       LEVEL_W-1:0]   need;

  // Outcome
  work_t                                   last;
  gdr_rate_grant_t                         grant_wr;
  logic             [STAGES-2:1][SLOT_W-1:0] stage_slot;
  logic                                    younger;
  logic                                    younger_q;
  logic                                    insert_push;
  logic                                    insert_q_valid;
  logic                                    insert_q_ready;
  logic                                    insert_q_in_ready;
  logic             [INSERT_COUNT_W-1:0]   insert_q_count;
  logic                                    insert_q_almost_full;
  logic             [        SLOT_W-1:0]   insert_q_slot;
  logic             [       TICK_W-1:0]   insert_q_deadline;
  logic             [        SLOTS-1:0]    paced_q;
  logic                                    unused_status;

  // ---------------------------------------------------------------------
  // Intake: every write-back of a limited QP, and slots whose deadline came
  // ---------------------------------------------------------------------

  assign wb_take   = ctx_rate_wb_valid && gdr_rate_limited(ctx_rate_wb_req);
  assign wb_bucket = gdr_rate_bucket_of(ctx_rate_wb_req, ctx_rate_wb_qpn);
  assign fire_read = !wb_take && fire_q_valid;
  assign intake_slot = wb_take ? ctx_rate_wb_slot : fire_q_slot;

  // Keep the bucket of each slot for its deadline
  gdr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(BUCKET_W)
  ) u_snapshot (
      .clk    (clk),
      .wr_en  (wb_take),
      .wr_addr(ctx_rate_wb_slot),
      .wr_data(wb_bucket),
      .wr_strb(1'b1),
      .rd_en  (fire_read),
      .rd_addr(fire_q_slot),
      .rd_data(snap_rd)
  );

  gdr_fifo #(
      .T    (logic [SLOT_W-1:0]),
      .DEPTH(FIRE_DEPTH)
  ) u_fire_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (pace_fire_valid),
      .in_ready   (fire_q_in_ready),
      .in_data    (pace_fire_slot),
      .out_valid  (fire_q_valid),
      .out_ready  (fire_read),
      .out_data   (fire_q_slot),
      .count      (fire_q_count),
      .almost_full(fire_q_almost_full)
  );

  assign pace_fire_ready = fire_q_in_ready;

  // Sample the tick with the intake, so that stage 1 subtracts from a register. A deadline
  // still finds the tick at or past it, because the wheel moves only behind the tick.
  always_ff @(posedge clk) begin
    if (wb_take) wb_bucket_s1 <= wb_bucket;
    if (wb_take || fire_read) begin
      from_fire_s1 <= fire_read;
      slot_s1 <= intake_slot;
      tick_s1 <= regs_tick_count;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 1: ticks since the last CNP or step, level before refill
  // ---------------------------------------------------------------------

  assign bucket_s1 = from_fire_s1 ? snap_rd : wb_bucket_s1;

  always_comb begin
    logic [RATE_W-1:0] burst;
    logic [TICK_W-1:0] since;
    burst = (regs_rl_burst > TOKENS_MAX) ? TOKENS_MAX : regs_rl_burst;
    since = tick_s1 - bucket_s1.rate_time;
    work_s1 = '0;
    work_s1.slot = slot_s1;
    work_s1.qpn = bucket_s1.qpn;
    work_s1.seq = bucket_s1.seq;
    work_s1.rate_cut = bucket_s1.rate_cut;
    work_s1.stamp = tick_s1;
    work_s1.period = regs_rl_period;
    work_s1.cut = RATE_W'(regs_rl_cut);
    work_s1.step = bucket_s1.rate_cut ? '0 : regs_rl_step;
    work_s1.burst = burst;
    work_s1.since = since;
    work_s1.periods = since >> regs_rl_period;
    work_s1.refill_time = bucket_s1.refill_time;
    work_s1.rate_time = bucket_s1.rate_time;
    work_s1.max_rate = regs_rl_max_rate;

    // An unlimited QP counts as RL_MAX_RATE with a full bucket
    if (bucket_s1.rate == '0) begin
      work_s1.base_rate = regs_rl_max_rate;
      work_s1.level = LEVEL_W'(burst);
    end else begin
      work_s1.base_rate = bucket_s1.rate;
      work_s1.level = LEVEL_W'($signed(bucket_s1.tokens)) - LEVEL_W'(bucket_s1.charge);
    end
  end

  // ---------------------------------------------------------------------
  // Stage 2: elapsed ticks, room below RL_BURST and RL_MAX_RATE, and the rate time after
  // whole periods. A cut keeps the CNP's tick.
  // ---------------------------------------------------------------------

  always_comb begin
    work_s2 = work_s2_q;
    work_s2.elapsed = work_s2_q.stamp - work_s2_q.refill_time;
    work_s2.headroom = LEVEL_W'(work_s2_q.burst) - work_s2_q.level;
    work_s2.rate_room = $signed({1'b0, work_s2_q.max_rate}) - $signed({1'b0, work_s2_q.base_rate});
    if (!work_s2_q.rate_cut) begin
      work_s2.rate_time = work_s2_q.stamp -
          (work_s2_q.since & ~({TICK_W{1'b1}} << work_s2_q.period));
    end
  end

  // Cut and recovery products, ready in stage 4
  gdr_rate_mul #(
      .IN_W (RATE_W),
      .OUT_W(MUL_W)
  ) u_cut_mul (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[2]),
      .a       (work_s2_q.base_rate),
      .b       (work_s2_q.cut),
      .product (cut_product)
  );

  gdr_rate_mul #(
      .IN_W (RATE_W),
      .OUT_W(MUL_W)
  ) u_step_mul (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[2]),
      .a       (work_s2_q.periods),
      .b       (work_s2_q.step),
      .product (step_product)
  );

  // ---------------------------------------------------------------------
  // Stage 4: the new rate, and the rate the bucket refills at
  // ---------------------------------------------------------------------

  // Refill a recovering QP at its old rate and a cut QP at its new one, so the
  // refill is never more than the rates allowed over the span
  assign cut_rate = (cut_product[MUL_W-1:8] == '0) ? RATE_W'(1) : cut_product[MUL_W-1:8];
  assign grown = work_s4_q.base_rate + RATE_W'(step_product);

  always_comb begin
    work_s4 = work_s4_q;
    if (work_s4_q.rate_cut) begin
      work_s4.rate_new = cut_rate;
      work_s4.refill_rate = cut_rate;
    end else begin
      work_s4.recovered = (work_s4_q.rate_room <= 0) ||
          ($signed({1'b0, step_product}) >= $signed((MUL_W + 1)'(work_s4_q.rate_room)));
      work_s4.rate_new = work_s4.recovered ? '0 : grown;
      work_s4.refill_rate = work_s4_q.base_rate;
    end
  end

  gdr_rate_mul #(
      .IN_W (RATE_W),
      .OUT_W(MUL_W)
  ) u_refill_mul (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[5]),
      .a       (work_s5_q.elapsed),
      .b       (work_s5_q.refill_rate),
      .product (refill_product)
  );

  // ---------------------------------------------------------------------
  // Stage 5: shift that divides by the next power of two at or above the new rate
  // ---------------------------------------------------------------------

  always_comb begin
    logic [SHIFT_W-1:0] top;
    logic               exact;
    work_s5 = work_s5_q;
    top = '0;
    for (int i = 0; i < RATE_W; i++) begin
      if (work_s5_q.rate_new[i]) top = SHIFT_W'(i);
    end
    exact = ((work_s5_q.rate_new & (work_s5_q.rate_new - 1'b1)) == '0);
    work_s5.shift = exact ? top : top + 1'b1;
  end

  // ---------------------------------------------------------------------
  // Stage 7: refilled level, capped at RL_BURST. The cap is compared with the room found
  // earlier, beside the add.
  // ---------------------------------------------------------------------

  assign refill_capped = (refill_product[MUL_W-1:RATE_W] != '0) ? {1'b1, {RATE_W{1'b0}}} :
      {1'b0, refill_product[RATE_W-1:0]};
  assign filled = (LEVEL_W + 1)'(work_s7_q.level) + $signed((LEVEL_W + 1)'(refill_capped));
  assign capped = $signed((LEVEL_W + 1)'(refill_capped)) >= (LEVEL_W + 1)'(work_s7_q.headroom);

  always_comb begin
    work_s7 = work_s7_q;
    work_s7.level = capped ? LEVEL_W'(work_s7_q.burst) : LEVEL_W'(filled);
    work_s7.open = work_s7_q.recovered || (capped ? (work_s7_q.burst != '0) : (filled > 0));
  end

  // ---------------------------------------------------------------------
  // Stage 8: ticks until the level is above 0, rounded down by the shift
  // ---------------------------------------------------------------------

  assign need = LEVEL_W'(1) - work_s8_q.level;

  always_comb begin
    work_s8 = work_s8_q;
    work_s8.ticks = need >> work_s8_q.shift;
  end

  // ---------------------------------------------------------------------
  // Stage 9: at least one tick, and no more than the wheel holds
  // ---------------------------------------------------------------------

  always_comb begin
    work_s9 = work_s9_q;
    if (work_s9_q.ticks == '0) begin
      work_s9.ticks = LEVEL_W'(1);
    end else if (work_s9_q.ticks > LEVEL_W'(PACE_SPAN)) begin
      work_s9.ticks = LEVEL_W'(PACE_SPAN);
    end
  end

  // ---------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], wb_take || fire_read};
    end
  end

  // Keep one register per stage, so that synthesis infers no memory for them
  always_ff @(posedge clk) begin
    if (valid_q[1]) work_s2_q <= work_s1;
    if (valid_q[2]) work_s3_q <= work_s2;
    if (valid_q[3]) work_s4_q <= work_s3_q;
    if (valid_q[4]) work_s5_q <= work_s4;
    if (valid_q[5]) work_s6_q <= work_s5;
    if (valid_q[6]) work_s7_q <= work_s6_q;
    if (valid_q[7]) work_s8_q <= work_s7;
    if (valid_q[8]) work_s9_q <= work_s8;
    if (valid_q[9]) work_s10_q <= work_s9;
  end

  // ---------------------------------------------------------------------
  // Grants, one write per computed bucket, read with the scheduler's turn
  // ---------------------------------------------------------------------

  always_comb begin
    grant_wr.valid = 1'b1;
    grant_wr.open = work_s8_q.open;
    grant_wr.qpn = work_s8_q.qpn;
    grant_wr.seq = work_s8_q.seq;
    grant_wr.tokens = RATE_W'(work_s8_q.level);
    grant_wr.stamp = work_s8_q.stamp;
    grant_wr.rate = work_s8_q.rate_new;
    grant_wr.rate_time = work_s8_q.rate_time;
  end

  gdr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(GRANT_W)
  ) u_grant (
      .clk    (clk),
      .wr_en  (valid_q[GRANT_STAGE]),
      .wr_addr(work_s8_q.slot),
      .wr_data(grant_wr),
      .wr_strb(1'b1),
      .rd_en  (sched_rate_grant_rd_en),
      .rd_addr(sched_rate_grant_rd_slot),
      .rd_data(rate_sched_grant)
  );

  // ---------------------------------------------------------------------
  // Stage 10: release an open slot, or put a closed one on the pacing wheel
  // ---------------------------------------------------------------------

  assign last = work_s10_q;

  // Look for a younger computation of the same slot while the bucket is in stage 9, so that
  // the release leaves from a register. A write-back of the slot in the cycle of the release
  // is not seen, and the scheduler then keeps the slot held because the write wins.
  always_comb begin
    stage_slot[1] = work_s1.slot;
    stage_slot[2] = work_s2_q.slot;
    stage_slot[3] = work_s3_q.slot;
    stage_slot[4] = work_s4_q.slot;
    stage_slot[5] = work_s5_q.slot;
    stage_slot[6] = work_s6_q.slot;
    stage_slot[7] = work_s7_q.slot;
    stage_slot[8] = work_s8_q.slot;
    younger = (wb_take || fire_read) && (intake_slot == work_s9_q.slot);
    for (int k = 1; k < STAGES - 1; k++) begin
      if (valid_q[k] && (stage_slot[k] == work_s9_q.slot)) younger = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      younger_q <= 1'b0;
    end else if (valid_q[STAGES-1]) begin
      younger_q <= younger;
    end
  end

  assign rate_sched_release_valid = valid_q[STAGES] && last.open && !younger_q;
  assign rate_sched_release_slot = last.slot;
  assign insert_push = valid_q[STAGES] && !last.open && !paced_q[last.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paced_q <= '0;
    end else begin
      if (fire_read) paced_q[fire_q_slot] <= 1'b0;
      if (insert_push) paced_q[last.slot] <= 1'b1;
    end
  end

  gdr_fifo #(
      .T    (logic [SLOT_W+TICK_W-1:0]),
      .DEPTH(INSERT_DEPTH)
  ) u_insert_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (insert_push),
      .in_ready   (insert_q_in_ready),
      .in_data    ({last.slot, last.stamp + TICK_W'(last.ticks)}),
      .out_valid  (insert_q_valid),
      .out_ready  (insert_q_ready),
      .out_data   ({insert_q_slot, insert_q_deadline}),
      .count      (insert_q_count),
      .almost_full(insert_q_almost_full)
  );

  gdr_rate_pace u_pace (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_tick_count           (regs_tick_count),
      .limit_pace_insert_valid   (insert_q_valid),
      .limit_pace_insert_ready   (insert_q_ready),
      .limit_pace_insert_slot    (insert_q_slot),
      .limit_pace_insert_deadline(insert_q_deadline),
      .pace_limit_fire_valid     (pace_fire_valid),
      .pace_limit_fire_ready     (pace_fire_ready),
      .pace_limit_fire_slot      (pace_fire_slot)
  );

  assign unused_status = ^{fire_q_count, fire_q_almost_full, insert_q_count, insert_q_almost_full,
      insert_q_in_ready, last, cut_product[7:0]};

endmodule
