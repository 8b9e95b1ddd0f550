// Transmit framer checker

module gdr_tx_framer_chk
  import gdr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic         [       3:0] desc_valid,
    input logic         [       3:0] desc_ready,
    input gdr_tx_desc_t              ackgen_framer_desc,
    input gdr_tx_desc_t              resp_framer_desc,
    input gdr_tx_desc_t              sched_framer_retx,
    input gdr_tx_desc_t              sched_framer_new,
    input logic                      tx_axis_tvalid,
    input logic                      tx_axis_tready,
    input logic         [DATA_W-1:0] tx_axis_tdata,
    input logic         [KEEP_W-1:0] tx_axis_tkeep,
    input logic                      tx_axis_tlast,
    input logic                      tx_axis_tuser,
    input logic                      crc_out_valid,
    input logic                      crc_ready,
    input logic                      build_en,
    input logic                      out_room,
    input logic                      cell_take,
    input logic                      cell_valid,
    input logic                      txbuf_framer_rd_data_valid,
    input logic                      cell_ready
);

  logic checks_off;
  logic [3:0] accepted;
  logic in_frame;

  assign checks_off = !rst_n;
  assign accepted   = desc_valid & desc_ready;

  // Descriptor handshakes, for the sources
  ack_desc_held :
  assert property (@(posedge clk) disable iff (checks_off)
      desc_valid[0] && !desc_ready[0] |=> desc_valid[0] && $stable(
      ackgen_framer_desc
  ));

  resp_desc_held :
  assert property (@(posedge clk) disable iff (checks_off)
      desc_valid[1] && !desc_ready[1] |=> desc_valid[1] && $stable(
      resp_framer_desc
  ));

  retx_desc_held :
  assert property (@(posedge clk) disable iff (checks_off)
      desc_valid[2] && !desc_ready[2] |=> desc_valid[2] && $stable(
      sched_framer_retx
  ));

  new_desc_held :
  assert property (@(posedge clk) disable iff (checks_off)
      desc_valid[3] && !desc_ready[3] |=> desc_valid[3] && $stable(
      sched_framer_new
  ));

  // One descriptor a cycle, the highest class first
  one_descriptor :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(accepted));

  strict_priority :
  assert property (@(posedge clk) disable iff (checks_off)
      accepted != '0 |-> (desc_valid & ((accepted - 1'b1) & ~accepted)) == '0);

  // Transmit stream
  tx_held_until_accepted :
  assert property (@(posedge clk) disable iff (checks_off)
      tx_axis_tvalid && !tx_axis_tready |=> tx_axis_tvalid && $stable(
      tx_axis_tdata
  ) && $stable(
      tx_axis_tkeep
  ) && $stable(
      tx_axis_tlast
  ));

  tx_keep_shape :
  assert property (@(posedge clk) disable iff (checks_off)
      tx_axis_tvalid |-> (tx_axis_tlast ? tx_axis_tkeep != '0 &&
      (tx_axis_tkeep & (tx_axis_tkeep + 1'b1)) == '0 : tx_axis_tkeep == '1));

  tx_user_low :
  assert property (@(posedge clk) disable iff (checks_off) !tx_axis_tuser);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frame <= 1'b0;
    else if (tx_axis_tvalid && tx_axis_tready) in_frame <= !tx_axis_tlast;
  end

  no_idle_inside_frame :
  assert property (@(posedge clk) disable iff (checks_off) in_frame |-> tx_axis_tvalid);

  // Internal queues never overflow
  crc_queue_room :
  assert property (@(posedge clk) disable iff (checks_off) crc_out_valid |-> crc_ready);

  beat_queue_room :
  assert property (@(posedge clk) disable iff (checks_off) build_en |-> out_room);

  cell_queue_room :
  assert property (@(posedge clk) disable iff (checks_off) txbuf_framer_rd_data_valid |-> cell_ready);

  cell_taken_when_present :
  assert property (@(posedge clk) disable iff (checks_off) cell_take |-> cell_valid);

  // Back pressure reached
  tx_back_pressure_seen :
  cover property (@(posedge clk) disable iff (checks_off) tx_axis_tvalid && !tx_axis_tready);

endmodule

bind gdr_tx_framer gdr_tx_framer_chk u_gdr_tx_framer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_valid({
      sched_framer_new_valid,
      sched_framer_retx_valid,
      resp_framer_desc_valid,
      ackgen_framer_desc_valid
    }),
    .desc_ready({
      sched_framer_new_ready,
      sched_framer_retx_ready,
      resp_framer_desc_ready,
      ackgen_framer_desc_ready
    }),
    .ackgen_framer_desc(ackgen_framer_desc),
    .resp_framer_desc(resp_framer_desc),
    .sched_framer_retx(sched_framer_retx),
    .sched_framer_new(sched_framer_new),
    .tx_axis_tvalid(tx_axis_tvalid),
    .tx_axis_tready(tx_axis_tready),
    .tx_axis_tdata(tx_axis_tdata),
    .tx_axis_tkeep(tx_axis_tkeep),
    .tx_axis_tlast(tx_axis_tlast),
    .tx_axis_tuser(tx_axis_tuser),
    .crc_out_valid(crc_out_valid),
    .crc_ready(crc_ready),
    .build_en(build_en),
    .out_room(out_room),
    .cell_take(cell_take),
    .cell_valid(cell_valid),
    .txbuf_framer_rd_data_valid(txbuf_framer_rd_data_valid),
    .cell_ready(cell_ready)
);
