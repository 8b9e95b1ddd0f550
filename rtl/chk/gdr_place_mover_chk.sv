// Placement mover checker

module gdr_place_mover_chk
  import gdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic place_rxbuf_rd_valid,
    input logic rxbuf_place_rd_data_valid,
    input logic read_pending_q,
    input logic cell_push,
    input logic cell_in_ready,
    input logic aw_push,
    input logic aw_in_ready
);

  logic checks_off;

  assign checks_off = !rst_n;

  // The buffer answers every read in the next cycle
  read_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      rxbuf_place_rd_data_valid == read_pending_q);

  read_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(place_rxbuf_rd_valid));

  // Cells and write requests always find room
  cell_room :
  assert property (@(posedge clk) disable iff (checks_off) cell_push |-> cell_in_ready);

  aw_room :
  assert property (@(posedge clk) disable iff (checks_off) aw_push |-> aw_in_ready);

endmodule

bind gdr_place_mover gdr_place_mover_chk u_gdr_place_mover_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .place_rxbuf_rd_valid     (place_rxbuf_rd_valid),
    .rxbuf_place_rd_data_valid(rxbuf_place_rd_data_valid),
    .read_pending_q           (read_pending_q),
    .cell_push                (read_pending_q && read_keep_q),
    .cell_in_ready            (unused_cell_in_ready),
    .aw_push                  ((start_first || start_second) && job.write[piece]),
    .aw_in_ready              (unused_aw_in_ready)
);
