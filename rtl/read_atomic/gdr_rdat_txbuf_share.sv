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

  logic [  CELLS-1:0] owned;
  logic [COUNT_W-1:0] rdat_held;
  logic [COUNT_W-1:0] sched_view;
  logic               freed_owned;

  // Count the responder's cells from its write until the framer frees them
  assign freed_owned = txbuf_free_valid && owned[txbuf_free_cell];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
      rdat_held <= '0;
    end else begin
      if (freed_owned) owned[txbuf_free_cell] <= 1'b0;
      if (rdat_txbuf_wr_valid) owned[rdat_txbuf_wr_cell] <= 1'b1;
      rdat_held <= rdat_held + COUNT_W'(rdat_txbuf_wr_valid) - COUNT_W'(freed_owned);
    end
  end

  // Keep SHARE cells out of the scheduler's view, whether the responder has
  // reserved them, written them or not yet used them. The scheduler's view
  // then never shrinks through the responder, so its own reservations stay
  // covered.
  assign sched_view = txbuf_free_count + rdat_held;
  assign share_sched_free_count = (sched_view > COUNT_W'(SHARE)) ?
      sched_view - COUNT_W'(SHARE) : '0;
  assign share_rdat_budget = COUNT_W'(SHARE) - rdat_held;

  // Give the write port to the scheduler first, whose writes cannot wait
  assign share_rdat_wr_grant = !sched_txbuf_wr_valid;

endmodule
