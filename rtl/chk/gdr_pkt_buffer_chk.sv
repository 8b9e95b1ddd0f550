// Packet cell buffer checker

module gdr_pkt_buffer_chk
  import gdr_pkg::*;
#(
    localparam int COUNT_W = $clog2(CELLS + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init_done,
    input logic [COUNT_W-1:0] free_count,
    input logic               alloc_valid,
    input logic [ CELL_W-1:0] alloc_cell,
    input logic               alloc_ready,
    input logic               wr_valid,
    input logic [ CELL_W-1:0] wr_cell,
    input logic               link_valid,
    input logic [ CELL_W-1:0] link_cell,
    input logic [ CELL_W-1:0] link_next,
    input logic               rd_valid,
    input logic [ CELL_W-1:0] rd_cell,
    input logic               rd_data_valid,
    input logic               free_valid,
    input logic [ CELL_W-1:0] free_cell
);

  logic checks_off;
  logic alloc;
  logic [CELLS-1:0] in_use;
  logic [COUNT_W-1:0] used_count;

  assign checks_off = !rst_n;
  assign alloc = alloc_valid && alloc_ready;

  // Shadow ownership of every cell
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use     <= '0;
      used_count <= '0;
    end else begin
      if (alloc) in_use[alloc_cell] <= 1'b1;
      if (free_valid) in_use[free_cell] <= 1'b0;
      used_count <= used_count + COUNT_W'(alloc) - COUNT_W'(free_valid);
    end
  end

  // Ownership
  no_double_free :
  assert property (@(posedge clk) disable iff (checks_off) free_valid |-> in_use[free_cell]);

  no_alloc_in_use :
  assert property (@(posedge clk) disable iff (checks_off) alloc |-> !in_use[alloc_cell]);

  no_read_of_free_cell :
  assert property (@(posedge clk) disable iff (checks_off) rd_valid |-> in_use[rd_cell]);

  no_write_of_free_cell :
  assert property (@(posedge clk) disable iff (checks_off)
      wr_valid |-> in_use[wr_cell] || (alloc && alloc_cell == wr_cell));

  no_link_of_free_cell :
  assert property (@(posedge clk) disable iff (checks_off)
      link_valid |-> (in_use[link_cell] || (alloc && alloc_cell == link_cell)) &&
      (in_use[link_next] || (alloc && alloc_cell == link_next)));

  no_free_of_cell_being_allocated :
  assert property (@(posedge clk) disable iff (checks_off)
      alloc && free_valid |-> alloc_cell != free_cell);

  // Free count conservation
  count_conserved :
  assert property (@(posedge clk) disable iff (checks_off)
      init_done |-> free_count + used_count == COUNT_W'(CELLS));

  // A free cell is always offered, so owners may rely on free_count alone
  free_cell_offered :
  assert property (@(posedge clk) disable iff (checks_off)
      init_done && free_count != '0 |-> alloc_valid);

  // Nothing moves before the sweep ends
  quiet_during_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !init_done |-> !alloc_valid && !free_valid && !wr_valid && !link_valid && !rd_valid);

  read_data_timing :
  assert property (@(posedge clk) disable iff (checks_off) rd_valid |=> rd_data_valid);

  init_done_stays :
  assert property (@(posedge clk) disable iff (checks_off) init_done |=> init_done);

  // Buffer drained and exhausted
  buffer_empty_seen :
  cover property (@(posedge clk) disable iff (checks_off) init_done && free_count == '0);

endmodule

bind gdr_pkt_buffer gdr_pkt_buffer_chk u_gdr_pkt_buffer_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .free_count   (free_count),
    .alloc_valid  (alloc_valid),
    .alloc_cell   (alloc_cell),
    .alloc_ready  (alloc_ready),
    .wr_valid     (wr_valid),
    .wr_cell      (wr_cell),
    .link_valid   (link_valid),
    .link_cell    (link_cell),
    .link_next    (link_next),
    .rd_valid     (rd_valid),
    .rd_cell      (rd_cell),
    .rd_data_valid(rd_data_valid),
    .free_valid   (free_valid),
    .free_cell    (free_cell)
);
