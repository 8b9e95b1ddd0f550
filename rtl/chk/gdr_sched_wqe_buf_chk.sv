// WQE buffer checker

module gdr_sched_wqe_buf_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    localparam int COUNT_W = $clog2(WQE_ENTRIES + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [WQE_ENTRIES-1:0] free_map,
    input logic [WQE_ENTRIES-1:0] set_mask,
    input logic [WQE_ENTRIES-1:0] clear_mask,
    input logic [    COUNT_W-1:0] avail,
    input logic [     HELD_W-1:0] table_buf_reserve,
    input logic                   intake_buf_alloc,
    input logic                   buf_intake_alloc_valid,
    input logic                   fetch_buf_wr_valid,
    input logic                   intake_buf_wr_valid,
    input logic [    ENTRY_W-1:0] lowest,
    input logic [    ENTRY_W-1:0] highest
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Entries are freed only when held and taken only when free
  no_double_free :
  assert property (@(posedge clk) disable iff (checks_off) (set_mask & free_map) == '0);

  no_take_of_held :
  assert property (@(posedge clk) disable iff (checks_off) (clear_mask & ~free_map) == '0);

  no_free_and_take :
  assert property (@(posedge clk) disable iff (checks_off) (clear_mask & set_mask) == '0);

  // The two takers never meet on one entry
  takers_apart :
  assert property (@(posedge clk) disable iff (checks_off)
      intake_buf_alloc && fetch_buf_wr_valid |-> lowest != highest);

  intake_alloc_allowed :
  assert property (@(posedge clk) disable iff (checks_off)
      intake_buf_alloc |-> buf_intake_alloc_valid);

  // Unreserved entries are a part of the free ones
  avail_bound :
  assert property (@(posedge clk) disable iff (checks_off) (32'(avail) <= $countones(
      free_map
  )) && (COUNT_W'(table_buf_reserve) <= avail));

  one_writer :
  assert property (@(posedge clk) disable iff (checks_off)
      !(intake_buf_wr_valid && fetch_buf_wr_valid));

  buffer_full_seen :
  cover property (@(posedge clk) disable iff (checks_off) avail == '0);

endmodule

bind gdr_sched_wqe_buf gdr_sched_wqe_buf_chk u_gdr_sched_wqe_buf_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .free_map              (free_map),
    .set_mask              (set_mask),
    .clear_mask            (clear_mask),
    .avail                 (avail),
    .table_buf_reserve     (table_buf_reserve),
    .intake_buf_alloc      (intake_buf_alloc),
    .buf_intake_alloc_valid(buf_intake_alloc_valid),
    .fetch_buf_wr_valid    (fetch_buf_wr_valid),
    .intake_buf_wr_valid   (intake_buf_wr_valid),
    .lowest                (lowest),
    .highest               (highest)
);
