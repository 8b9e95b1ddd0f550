// Receive parser checker

module gdr_rx_parser_chk
  import gdr_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               rx_axis_tvalid,
    input logic                               rx_axis_tready,
    input logic          [        DATA_W-1:0] rx_axis_tdata,
    input logic          [        KEEP_W-1:0] rx_axis_tkeep,
    input logic                               rx_axis_tlast,
    input logic                               rxbuf_parser_init_done,
    input logic                               rxbuf_parser_alloc_valid,
    input logic                               parser_rxbuf_alloc_ready,
    input logic                               parser_mpt_event_valid,
    input logic                               parser_mpt_event_ready,
    input gdr_rx_event_t                      parser_mpt_event,
    input logic          [    BEAT_IDX_W-1:0] progress_beats,
    input logic                               progress_done,
    input logic          [N_DROP_REASONS-1:0] parser_regs_drop,
    input logic                               parser_regs_packet,
    input logic                               event_push,
    input logic                               event_ready,
    input logic                               head_push_s4,
    input logic                               end_push_s4,
    input logic                               take_cell_s4,
    input logic                               spare_valid,
    input logic                               next_valid,
    input logic                               parser_rxbuf_link_valid,
    input logic                               pad_s4,
    input logic                               runt_hold,
    input logic                               valid_s4,
    input logic                               end_s4,
    input logic                               hdr_valid_s3,
    input logic                               trigger_s3,
    input logic                               crc_out_valid,
    input logic          [               6:0] verdict_cells
);

  logic checks_off;
  logic event_out;
  logic head_open;

  assign checks_off = !rst_n;
  assign event_out  = parser_mpt_event_valid && parser_mpt_event_ready;

  // Receive stream rules for the source
  rx_held_until_accepted :
  assert property (@(posedge clk) disable iff (checks_off)
      rx_axis_tvalid && !rx_axis_tready |=> rx_axis_tvalid && $stable(
      rx_axis_tdata
  ) && $stable(
      rx_axis_tkeep
  ) && $stable(
      rx_axis_tlast
  ));

  rx_closed_during_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !rxbuf_parser_init_done |-> !rx_axis_tready);

  // Event handshake
  event_held_until_accepted :
  assert property (@(posedge clk) disable iff (checks_off)
      parser_mpt_event_valid && !parser_mpt_event_ready |=> parser_mpt_event_valid && $stable(
      parser_mpt_event
  ));

  event_queue_has_room :
  assert property (@(posedge clk) disable iff (checks_off) event_push |-> event_ready);

  one_event_a_cycle :
  assert property (@(posedge clk) disable iff (checks_off) !(head_push_s4 && end_push_s4));

  // HEAD and TAIL alternate, a FULL stands alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_open <= 1'b0;
    else if (event_out && parser_mpt_event.kind == RXE_HEAD) head_open <= 1'b1;
    else if (event_out && parser_mpt_event.kind == RXE_TAIL) head_open <= 1'b0;
  end

  event_kind_order :
  assert property (@(posedge clk) disable iff (checks_off)
      event_out |-> (parser_mpt_event.kind == RXE_TAIL) == head_open &&
      parser_mpt_event.kind != 2'd3);

  // Cells: both held cells are present at every take, so every cell is linked
  cells_held_when_taken :
  assert property (@(posedge clk) disable iff (checks_off)
      take_cell_s4 |-> spare_valid && next_valid);

  link_with_every_take :
  assert property (@(posedge clk) disable iff (checks_off) parser_rxbuf_link_valid == take_cell_s4);

  spare_filled_first :
  assert property (@(posedge clk) disable iff (checks_off) next_valid |-> spare_valid);

  refill_seen :
  cover property (@(posedge clk) disable iff (checks_off)
      rxbuf_parser_alloc_valid && parser_rxbuf_alloc_ready && !take_cell_s4);

  pad_only_while_held :
  assert property (@(posedge clk) disable iff (checks_off) pad_s4 |-> runt_hold && !valid_s4);

  progress_within_packet :
  assert property (@(posedge clk) disable iff (checks_off)
      !progress_done |-> progress_beats < BEAT_IDX_W'(verdict_cells));

  // Pipeline alignment
  verdict_meets_trigger :
  assert property (@(posedge clk) disable iff (checks_off) hdr_valid_s3 == trigger_s3);

  crc_meets_frame_end :
  assert property (@(posedge clk) disable iff (checks_off) crc_out_valid == end_s4);

  // Counters
  one_count_a_frame :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {parser_regs_drop, parser_regs_packet}
  ));

  // Back pressure and padding reached
  event_back_pressure_seen :
  cover property (@(posedge clk) disable iff (checks_off)
      parser_mpt_event_valid && !parser_mpt_event_ready);

  padding_seen :
  cover property (@(posedge clk) disable iff (checks_off) pad_s4);

endmodule

bind gdr_rx_parser gdr_rx_parser_chk u_gdr_rx_parser_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .rx_axis_tvalid          (rx_axis_tvalid),
    .rx_axis_tready          (rx_axis_tready),
    .rx_axis_tdata           (rx_axis_tdata),
    .rx_axis_tkeep           (rx_axis_tkeep),
    .rx_axis_tlast           (rx_axis_tlast),
    .rxbuf_parser_init_done  (rxbuf_parser_init_done),
    .rxbuf_parser_alloc_valid(rxbuf_parser_alloc_valid),
    .parser_rxbuf_alloc_ready(parser_rxbuf_alloc_ready),
    .parser_mpt_event_valid  (parser_mpt_event_valid),
    .parser_mpt_event_ready  (parser_mpt_event_ready),
    .parser_mpt_event        (parser_mpt_event),
    .progress_beats          (parser_place_progress.beats),
    .progress_done           (parser_place_progress.done),
    .parser_regs_drop        (parser_regs_drop),
    .parser_regs_packet      (parser_regs_packet),
    .event_push              (event_push),
    .event_ready             (event_ready),
    .head_push_s4            (head_push_s4),
    .end_push_s4             (end_push_s4),
    .take_cell_s4            (take_cell_s4),
    .spare_valid             (spare_valid),
    .next_valid              (next_valid),
    .parser_rxbuf_link_valid (parser_rxbuf_link_valid),
    .pad_s4                  (pad_s4),
    .runt_hold               (runt_hold),
    .valid_s4                (valid_s4),
    .end_s4                  (end_s4),
    .hdr_valid_s3            (hdr_valid_s3),
    .trigger_s3              (line_valid[3] && line_info[3].trigger),
    .crc_out_valid           (crc_out_valid),
    .verdict_cells           (verdict_cells)
);
