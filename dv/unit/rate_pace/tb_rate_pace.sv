// Pacing wheel testbench

module tb_rate_pace;

  import gdr_pkg::*;
  import gdr_rate_pkg::*;

  localparam int CYCLES_PER_TICK = 4;
  localparam int FAR_AHEAD = 200;

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME("tb_rate_pace"),
      .WATCHDOG_CYCLES(200_000)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  logic [TICK_W-1:0] tick;
  logic insert_valid;
  logic insert_ready;
  logic [SLOT_W-1:0] insert_slot;
  logic [TICK_W-1:0] insert_deadline;
  logic fire_valid;
  logic fire_ready;
  logic [SLOT_W-1:0] fire_slot;

  gdr_rate_pace u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_tick_count           (tick),
      .limit_pace_insert_valid   (insert_valid),
      .limit_pace_insert_ready   (insert_ready),
      .limit_pace_insert_slot    (insert_slot),
      .limit_pace_insert_deadline(insert_deadline),
      .pace_limit_fire_valid     (fire_valid),
      .pace_limit_fire_ready     (fire_ready),
      .pace_limit_fire_slot      (fire_slot)
  );

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_rate_pace: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Tick count, one tick every few cycles
  always @(posedge clk) begin
    if (!rst_n) tick <= '0;
    else if (cycle % CYCLES_PER_TICK == 0) tick <= tick + 1'b1;
  end

  // Earliest and latest tick at which each slot may fire
  longint earliest[int];
  longint latest[int];
  int fired;

  always @(posedge clk) begin
    fire_ready <= ($urandom_range(3) != 0);
    if (rst_n && fire_valid && fire_ready) begin
      int slot;
      slot = int'(fire_slot);
      fired++;
      if (!earliest.exists(slot)) begin
        check(0, $sformatf("slot %0d fired without an insert", slot));
      end else begin
        check(longint'(tick) >= earliest[slot] && longint'(tick) <= latest[slot], $sformatf(
              "slot %0d fired at tick %0d, expected %0d to %0d",
              slot,
              tick,
              earliest[slot],
              latest[slot]
              ));
        earliest.delete(slot);
        latest.delete(slot);
      end
    end
  end

  // Insert one slot. A deadline past the wheel's last position fires at that position,
  // which may trail the tick by a few positions while the cursor drains.
  task automatic insert(int slot, longint deadline);
    longint now;
    @(negedge clk);
    now = longint'(tick);
    insert_valid = 1'b1;
    insert_slot = SLOT_W'(slot);
    insert_deadline = TICK_W'(deadline);
    if (deadline <= now) begin
      earliest[slot] = now;
      latest[slot]   = now + 4;
    end else if (deadline - now >= longint'(PACE_SPAN)) begin
      earliest[slot] = now + longint'(PACE_SPAN) - 8;
      latest[slot]   = now + longint'(PACE_SPAN) + 2;
    end else begin
      earliest[slot] = deadline;
      latest[slot]   = deadline + 2;
    end
    do @(posedge clk); while (!insert_ready);
    @(negedge clk);
    insert_valid = 1'b0;
  endtask

  task automatic wait_fired(string label);
    longint start;
    start = cycle;
    while (earliest.size() != 0 && cycle - start < 4 * PACE_SPAN * CYCLES_PER_TICK) begin
      @(posedge clk);
    end
    check(earliest.size() == 0, $sformatf("%s: %0d slots never fired", label, earliest.size()));
    $display("tb_rate_pace: %s done at cycle %0d, %0d fired", label, cycle, fired);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    fired = 0;
    insert_valid = 1'b0;
    insert_slot = '0;
    insert_deadline = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);

    $display("tb_rate_pace: deadlines within the wheel");
    for (int slot = 0; slot < 40; slot++) insert(slot, longint'(tick) + 1 + slot);
    wait_fired("deadlines within the wheel");

    $display("tb_rate_pace: deadlines already passed");
    for (int slot = 40; slot < 44; slot++) insert(slot, longint'(tick) - 3);
    wait_fired("deadlines already passed");

    $display("tb_rate_pace: deadlines beyond the wheel");
    for (int slot = 50; slot < 54; slot++) insert(slot, longint'(tick) + FAR_AHEAD + slot);
    wait_fired("deadlines beyond the wheel");

    $display("tb_rate_pace: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rate_pace: failed");
    $finish;
  end

endmodule
