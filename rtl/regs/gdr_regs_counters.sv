// Statistics counter array

module gdr_regs_counters #(
    parameter int COUNTERS = 43,
    parameter int INCR_W = 2,
    parameter int PENDING_W = 8,
    parameter int COUNT_W = 32,
    localparam int INDEX_W = $clog2(COUNTERS)
) (
    input logic clk,
    input logic rst_n,

    // Events this cycle, per counter
    input logic [COUNTERS-1:0][INCR_W-1:0] count_incr,
    input logic                            count_clear,

    // Register read, answered two cycles later
    input  logic               read_valid,
    input  logic [INDEX_W-1:0] read_index,
    output logic               read_data_valid,
    output logic [COUNT_W-1:0] read_data
);

  localparam int RAM_DEPTH = 2 ** INDEX_W;

  // Events wait in a small per-counter accumulator until their counter's
  // turn, so one adder serves every counter. A stale counter reads as 0;
  // reset and clear mark them all stale instead of sweeping the RAM.
  logic [ COUNTERS-1:0][PENDING_W-1:0] pending_q;
  logic [ COUNTERS-1:0]                stale_q;
  logic [  INDEX_W-1:0]                sweep_q;

  logic                                take_s0;
  logic [  INDEX_W-1:0]                index_s0;
  logic                                read_s0;

  logic                                take_s1;
  logic                                read_s1;
  logic [  INDEX_W-1:0]                index_s1;
  logic [PENDING_W-1:0]                taken_s1;
  logic                                stale_s1;
  logic                                forward_s1;
  logic [  COUNT_W-1:0]                forward_data_s1;

  logic [  COUNT_W-1:0]                ram_rd_data;
  logic [  COUNT_W-1:0]                base_s1;
  logic [  COUNT_W-1:0]                sum_s1;

  // Register reads go first, the sweep takes every other cycle
  assign read_s0  = read_valid;
  assign index_s0 = read_valid ? read_index : sweep_q;
  assign take_s0  = read_valid || (pending_q[sweep_q] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
    end else if (!read_valid) begin
      sweep_q <= (sweep_q == INDEX_W'(COUNTERS - 1)) ? '0 : sweep_q + 1'b1;
    end
  end

  // Accumulate, and hand the pending count of the taken counter to stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (count_clear) begin
          pending_q[i] <= '0;
        end else if (take_s0 && index_s0 == INDEX_W'(i)) begin
          pending_q[i] <= PENDING_W'(count_incr[i]);
        end else if (count_incr[i] != '0) begin
          pending_q[i] <= pending_q[i] + PENDING_W'(count_incr[i]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s1 <= 1'b0;
      read_s1 <= 1'b0;
    end else begin
      take_s1 <= take_s0;
      read_s1 <= read_s0;
    end
  end

  // A clear in the cycle a counter is taken zeroes what it carries
  always_ff @(posedge clk) begin
    if (take_s0) begin
      index_s1 <= index_s0;
      taken_s1 <= count_clear ? '0 : pending_q[index_s0];
      stale_s1 <= count_clear || (stale_q[index_s0] && !(take_s1 && index_s1 == index_s0));
      forward_s1 <= !count_clear && take_s1 && (index_s1 == index_s0);
      forward_data_s1 <= sum_s1;
    end
  end

  // Stage 1: add and write back
  assign base_s1 = stale_s1 ? '0 : (forward_s1 ? forward_data_s1 : ram_rd_data);
  assign sum_s1  = base_s1 + COUNT_W'(taken_s1);

  gdr_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(COUNT_W)
  ) u_count_ram (
      .clk    (clk),
      .wr_en  (take_s1),
      .wr_addr(index_s1),
      .wr_data(sum_s1),
      .wr_strb(1'b1),
      .rd_en  (take_s0),
      .rd_addr(index_s0),
      .rd_data(ram_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '1;
    end else if (count_clear) begin
      stale_q <= '1;
    end else if (take_s1) begin
      stale_q[index_s1] <= 1'b0;
    end
  end

  // Register the answer, so the adder does not meet the register read mux
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_data_valid <= 1'b0;
    else read_data_valid <= read_s1;
  end

  always_ff @(posedge clk) begin
    if (read_s1) read_data <= sum_s1;
  end

endmodule
