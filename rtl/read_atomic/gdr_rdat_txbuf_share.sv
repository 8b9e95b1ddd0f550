// Transmit cells shared with the scheduler

module gdr_rdat_txbuf_share
  import gdr_pkg::*;
#(
    parameter  int SHARE   = 512,
    localparam int COUNT_W = CELL_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Buffer state and traffic
    input logic [COUNT_W-1:0] txbuf_free_count,
    input logic               sched_txbuf_wr_valid,
    input logic               rdat_txbuf_wr_valid,
    input logic [ CELL_W-1:0] rdat_txbuf_wr_cell,
    input logic               txbuf_free_valid,
    input logic [ CELL_W-1:0] txbuf_free_cell,

    // Views of the two writers
    output logic [COUNT_W-1:0] share_sched_free_count,
    output logic [COUNT_W-1:0] share_rdat_budget,
    output logic               share_rdat_wr_grant
);

  localparam int VIEW_W = COUNT_W + 2;

  logic [  CELLS-1:0] owned;
  logic [COUNT_W-1:0] budget_q;
  logic [COUNT_W-1:0] sched_free_q;
  logic               freed_owned;
  logic               cell_taken;
  logic [ VIEW_W-1:0] view_kept;
  logic [ VIEW_W-1:0] view_freed;
  logic [COUNT_W-1:0] sched_free_next;

  // Count the responder's cells from its write until the framer frees them
  assign freed_owned = txbuf_free_valid && owned[txbuf_free_cell];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      if (txbuf_free_valid) owned[txbuf_free_cell] <= 1'b0;
      if (rdat_txbuf_wr_valid) owned[rdat_txbuf_wr_cell] <= 1'b1;
    end
  end

  // Keep SHARE cells out of the scheduler's view, whether the responder has
  // reserved them, written them or not yet used them. The scheduler's view
  // then never shrinks through the responder, so its own reservations stay
  // covered. The budget is SHARE less the cells the responder holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) budget_q <= COUNT_W'(SHARE);
    else budget_q <= budget_q - COUNT_W'(rdat_txbuf_wr_valid) + COUNT_W'(freed_owned);
  end

  // Build the scheduler's view of the next cycle from the buffer's count and
  // this cycle's frees and allocations, so the output comes from a register
  // and reads the same as a view of the count in its own cycle. Every write
  // allocates one cell. During the initialization sweep the buffer fills
  // without frees, and the view trails the count by one cycle.
  assign cell_taken = sched_txbuf_wr_valid || rdat_txbuf_wr_valid;
  assign view_kept = VIEW_W'(txbuf_free_count) - VIEW_W'(budget_q) +
      VIEW_W'(txbuf_free_valid) - VIEW_W'(cell_taken) + VIEW_W'(rdat_txbuf_wr_valid);
  assign view_freed = view_kept - VIEW_W'(1);

  // Select the owned case last, because its bit comes through the widest mux
  always_comb begin
    if (freed_owned) begin
      sched_free_next = view_freed[VIEW_W-1] ? '0 : view_freed[COUNT_W-1:0];
    end else begin
      sched_free_next = view_kept[VIEW_W-1] ? '0 : view_kept[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sched_free_q <= '0;
    else sched_free_q <= sched_free_next;
  end

  assign share_sched_free_count = sched_free_q;
  assign share_rdat_budget = budget_q;

  // Give the write port to the scheduler first, whose writes cannot wait
  assign share_rdat_wr_grant = !sched_txbuf_wr_valid;

endmodule
