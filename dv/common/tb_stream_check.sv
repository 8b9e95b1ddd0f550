// Valid/ready stream driver and scoreboard

module tb_stream_check #(
    parameter string NAME = "stream",
    parameter int WIDTH = 8,
    parameter int CAPACITY = 0,
    parameter int ALMOST_FULL = 0,
    parameter int MAX_WAIT = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  int               valid_percent,
    input  int               ready_percent,
    output logic             in_valid,
    input  logic             in_ready,
    output logic [WIDTH-1:0] in_data,
    input  logic             out_valid,
    output logic             out_ready,
    input  logic [WIDTH-1:0] out_data,
    input  int               count,
    input  logic             almost_full,
    output int               passed,
    output int               failed,
    output int               transfers
);

  logic [WIDTH-1:0] model          [$];
  logic             last_out_valid;
  logic             last_out_ready;
  logic [WIDTH-1:0] last_out_data;
  int               wait_cycles;
  bit               settled;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("%s: FAIL %s at %0t", NAME, what, $time);
    end
  endtask

  initial begin
    passed    = 0;
    failed    = 0;
    transfers = 0;
  end

  // Drive, accept and compare on every edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid       <= 1'b0;
      out_ready      <= 1'b0;
      last_out_valid <= 1'b0;
      wait_cycles    <= 0;
      settled        <= 1'b0;
      model.delete();
    end else begin
      if (CAPACITY != 0) begin
        check(count == model.size(), "count");
        check(almost_full == (model.size() >= ALMOST_FULL), "almost full");
        // Ready comes up on the first edge after reset
        if (settled) check(in_ready == (model.size() < CAPACITY), "ready while not full");
        else check(!in_ready, "ready in the first cycle after reset");
      end

      // Output offered within MAX_WAIT cycles of holding data, whatever ready does
      check(wait_cycles <= MAX_WAIT, "output not offered");
      wait_cycles <= (model.size() != 0 && !out_valid) ? wait_cycles + 1 : 0;

      // Output held while stalled
      if (last_out_valid && !last_out_ready) begin
        check(out_valid && out_data === last_out_data, "output changed while stalled");
      end

      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          check(1'b0, "output with nothing sent");
        end else begin
          check(out_data === model.pop_front(), "data or order");
        end
        transfers++;
      end

      if (in_valid && in_ready) model.push_back(in_data);

      // Hold the input until it is taken
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99) < valid_percent);
        in_data  <= WIDTH'({$urandom, $urandom, $urandom, $urandom});
      end
      out_ready      <= ($urandom_range(99) < ready_percent);
      last_out_valid <= out_valid;
      settled        <= 1'b1;
      last_out_ready <= out_ready;
      last_out_data  <= out_data;
    end
  end

endmodule
