// Context cache checker

module gdr_ctx_cache_chk
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctx_init_done,

    input logic            rx_ctx_event_valid,
    input logic            rx_ctx_event_ready,
    input gdr_rx_checked_t rx_ctx_event,
    input logic            pa_client_valid   [PA_CLIENTS],
    input logic            pa_client_ready   [PA_CLIENTS],
    input gdr_pa_op_t      pa_client_op      [PA_CLIENTS],
    input logic            pb_client_valid   [PB_CLIENTS],
    input logic            pb_client_ready   [PB_CLIENTS],
    input gdr_pb_op_t      pb_client_op      [PB_CLIENTS],

    input logic                    regs_ctx_cmd_valid,
    input logic                    regs_ctx_cmd_ready,
    input gdr_qp_cmd_e             regs_ctx_cmd,
    input logic        [QPN_W-1:0] regs_ctx_cmd_qpn,

    input logic           ctx_place_drop_valid,
    input logic           ctx_place_drop_ready,
    input gdr_place_req_t ctx_place_drop,

    input logic              ctx_sched_evict_req_valid,
    input logic              ctx_sched_evict_req_ready,
    input logic [SLOT_W-1:0] ctx_sched_evict_req_slot,

    input logic           ctx_dma_rd_req_valid,
    input logic           ctx_dma_rd_req_ready,
    input gdr_dma_req_t   ctx_dma_rd_req,
    input logic           ctx_dma_wr_req_valid,
    input logic           ctx_dma_wr_req_ready,
    input gdr_dma_req_t   ctx_dma_wr_req,
    input logic           ctx_dma_wr_data_valid,
    input logic           ctx_dma_wr_data_ready,
    input gdr_dma_wdata_t ctx_dma_wr_data,

    // Command ports of both pipelines
    input logic       a_cmd_valid,
    input logic       a_cmd_ready,
    input gdr_pa_op_t a_cmd_op,
    input logic       b_cmd_valid,
    input logic       b_cmd_ready,
    input gdr_pb_op_t b_cmd_op,

    // Issue and execute
    input logic a_issue_exec,
    input logic a_issue_place,
    input logic a_issue_spare,
    input logic b_issue_exec,
    input logic b_parser_issue,
    input logic rspseq_ctx_exec_ready,
    input logic rspseq_ctx_place_ready,
    input logic rspseq_ctx_spare_ready,
    input logic sched_ctx_exec_ready,
    input logic retx_ctx_client_ready,
    input logic retx_ctx_run_ready,
    input gdr_pb_kind_e b_issue_kind,
    input logic retx_ctx_exec_ready,

    // Bank writes of both pipelines
    input logic              a_wr_cfg_en,
    input logic              a_wr_dyn_en,
    input logic [SLOT_W-1:0] a_wr_slot,
    input logic              b_wr_cfg_en,
    input logic              b_wr_dyn_en,
    input logic [SLOT_W-1:0] b_wr_slot
);

  localparam int LINE_LANES = LINE_BYTES;
  localparam int BEAT_LANES = BEAT_BYTES;

  logic checks_off;
  logic [LINE_LANES-1:0] a_lanes;
  logic [LINE_LANES-1:0] b_lanes;

  assign checks_off = !rst_n;

  // Packed copies of the client ports
  logic [PA_CLIENTS-1:0] pa_valid, pa_ready;
  gdr_pa_op_t [PA_CLIENTS-1:0] pa_op;
  logic [PB_CLIENTS-1:0] pb_valid, pb_ready;
  gdr_pb_op_t [PB_CLIENTS-1:0] pb_op;

  always_comb begin
    for (int i = 0; i < PA_CLIENTS; i++) begin
      pa_valid[i] = pa_client_valid[i];
      pa_ready[i] = pa_client_ready[i];
      pa_op[i] = pa_client_op[i];
    end
    for (int i = 0; i < PB_CLIENTS; i++) begin
      pb_valid[i] = pb_client_valid[i];
      pb_ready[i] = pb_client_ready[i];
      pb_op[i] = pb_client_op[i];
    end
  end

  // Handshakes held until taken
  rx_event_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rx_ctx_event_valid && !rx_ctx_event_ready |=> rx_ctx_event_valid && $stable(
      rx_ctx_event
  ));

  for (genvar i = 0; i < PA_CLIENTS; i++) begin : g_pa_client
    pa_client_held :
    assert property (@(posedge clk) disable iff (checks_off)
        pa_valid[i] && !pa_ready[i] |=> pa_valid[i] && $stable(
        pa_op[i]
    ));

    pa_client_quiet_in_init :
    assert property (@(posedge clk) disable iff (checks_off) !ctx_init_done |-> !pa_ready[i]);
  end

  for (genvar i = 0; i < PB_CLIENTS; i++) begin : g_pb_client
    pb_client_held :
    assert property (@(posedge clk) disable iff (checks_off)
        pb_valid[i] && !pb_ready[i] |=> pb_valid[i] && $stable(
        pb_op[i]
    ));

    pb_client_quiet_in_init :
    assert property (@(posedge clk) disable iff (checks_off) !ctx_init_done |-> !pb_ready[i]);
  end

  cmd_held :
  assert property (@(posedge clk) disable iff (checks_off)
      regs_ctx_cmd_valid && !regs_ctx_cmd_ready |=> regs_ctx_cmd_valid &&
      $stable(
      {regs_ctx_cmd, regs_ctx_cmd_qpn}
  ));

  a_cmd_op_held :
  assert property (@(posedge clk) disable iff (checks_off)
      a_cmd_valid && !a_cmd_ready |=> a_cmd_valid && $stable(
      a_cmd_op
  ));

  b_cmd_op_held :
  assert property (@(posedge clk) disable iff (checks_off)
      b_cmd_valid && !b_cmd_ready |=> b_cmd_valid && $stable(
      b_cmd_op
  ));

  // Pipeline B's command port carries releases only
  b_cmd_is_release :
  assert property (@(posedge clk) disable iff (checks_off)
      b_cmd_valid |-> b_cmd_op.kind == PB_RELEASE);

  cmd_release_seen :
  cover property (@(posedge clk) disable iff (checks_off) b_cmd_valid && b_cmd_ready);

  drop_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_place_drop_valid && !ctx_place_drop_ready |=> ctx_place_drop_valid &&
      $stable(
      ctx_place_drop
  ));

  drop_is_drop :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_place_drop_valid |-> ctx_place_drop.kind == PL_DROP);

  evict_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_sched_evict_req_valid && !ctx_sched_evict_req_ready |=> ctx_sched_evict_req_valid &&
      $stable(
      ctx_sched_evict_req_slot
  ));

  dma_rd_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_dma_rd_req_valid && !ctx_dma_rd_req_ready |=> ctx_dma_rd_req_valid &&
      $stable(
      ctx_dma_rd_req
  ));

  dma_wr_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_dma_wr_req_valid && !ctx_dma_wr_req_ready |=> ctx_dma_wr_req_valid &&
      $stable(
      ctx_dma_wr_req
  ));

  dma_wr_data_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_dma_wr_data_valid && !ctx_dma_wr_data_ready |=> ctx_dma_wr_data_valid &&
      $stable(
      ctx_dma_wr_data
  ));

  // Whole lines and whole beats only
  dma_rd_line_aligned :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_dma_rd_req_valid |-> ctx_dma_rd_req.addr[8:0] == '0 &&
      (ctx_dma_rd_req.len == DMA_LEN_W'(5 * BEAT_BYTES) ||
       ctx_dma_rd_req.len == DMA_LEN_W'(BEAT_BYTES)));

  dma_wr_line_aligned :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_dma_wr_req_valid |-> ctx_dma_wr_req.addr[8:0] == 9'(BEAT_BYTES) &&
      ctx_dma_wr_req.len == DMA_LEN_W'(4 * BEAT_BYTES));

  dma_wr_full_strobes :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_dma_wr_data_valid |-> ctx_dma_wr_data.strb == '1);

  // Nothing accepted before the sweep ends
  rx_quiet_in_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !ctx_init_done |-> !rx_ctx_event_ready && !regs_ctx_cmd_ready);

  init_done_stays :
  assert property (@(posedge clk) disable iff (checks_off) ctx_init_done |=> ctx_init_done);

  // Operations that may reach an exec unit issue only while it is ready
  a_issue_needs_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      a_issue_exec && !a_issue_spare |-> rspseq_ctx_exec_ready);

  // Write errors and atomic-done events wait only for the queues that do not wait on placement
  a_spare_error_needs_spare_ready :
  assert property (@(posedge clk) disable iff (checks_off) a_issue_spare |-> rspseq_ctx_spare_ready);

  // Only a packet event of pipeline A waits for the placement queue
  a_packet_needs_place_ready :
  assert property (@(posedge clk) disable iff (checks_off) a_issue_place |-> rspseq_ctx_place_ready);

  // A client operation or replay of pipeline B waits only for the units its kind reaches
  b_issue_needs_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      b_issue_exec |-> (b_issue_kind == PB_RX ? retx_ctx_exec_ready :
      b_issue_kind inside {PB_SQ_DB, PB_ERROR, PB_RELEASE} ? retx_ctx_run_ready :
      (retx_ctx_client_ready || (b_issue_kind == PB_SEND))) &&
      (sched_ctx_exec_ready || !(b_issue_kind inside {PB_SEND, PB_SQ_DB})));

  // A receive event of pipeline B only reaches the retransmission unit
  b_parser_needs_retx :
  assert property (@(posedge clk) disable iff (checks_off) b_parser_issue |-> retx_ctx_exec_ready);

  // Byte lanes of the logical two-port line: port A owns CFG and RSP, port B
  // CFG and REQ, and no lane is written by both ports on one edge
  always_comb begin
    a_lanes = '0;
    b_lanes = '0;
    if (a_wr_cfg_en) a_lanes[0+:BEAT_LANES] = '1;
    if (a_wr_dyn_en) a_lanes[BEAT_LANES+:BEAT_LANES] = '1;
    if (a_wr_dyn_en) a_lanes[4*BEAT_LANES+:BEAT_LANES] = '1;
    if (b_wr_cfg_en) b_lanes[0+:BEAT_LANES] = '1;
    if (b_wr_dyn_en) b_lanes[2*BEAT_LANES+:2*BEAT_LANES] = '1;
  end

  lanes_owned_once :
  assert property (@(posedge clk) disable iff (checks_off)
      a_wr_slot == b_wr_slot |-> (a_lanes & b_lanes) == '0);

  same_slot_writes_seen :
  cover property (@(posedge clk) disable iff (checks_off)
      a_wr_slot == b_wr_slot && a_lanes != '0 && b_lanes != '0);

  drop_seen :
  cover property (@(posedge clk) disable iff (checks_off) ctx_place_drop_valid);

endmodule

bind gdr_ctx_cache gdr_ctx_cache_chk u_gdr_ctx_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_init_done(ctx_init_done),
    .rx_ctx_event_valid(rx_ctx_event_valid),
    .rx_ctx_event_ready(rx_ctx_event_ready),
    .rx_ctx_event(rx_ctx_event),
    .pa_client_valid(pa_client_valid),
    .pa_client_ready(pa_client_ready),
    .pa_client_op(pa_client_op),
    .pb_client_valid(pb_client_valid),
    .pb_client_ready(pb_client_ready),
    .pb_client_op(pb_client_op),
    .regs_ctx_cmd_valid(regs_ctx_cmd_valid),
    .regs_ctx_cmd_ready(regs_ctx_cmd_ready),
    .regs_ctx_cmd(regs_ctx_cmd),
    .regs_ctx_cmd_qpn(regs_ctx_cmd_qpn),
    .ctx_place_drop_valid(ctx_place_drop_valid),
    .ctx_place_drop_ready(ctx_place_drop_ready),
    .ctx_place_drop(ctx_place_drop),
    .ctx_sched_evict_req_valid(ctx_sched_evict_req_valid),
    .ctx_sched_evict_req_ready(ctx_sched_evict_req_ready),
    .ctx_sched_evict_req_slot(ctx_sched_evict_req_slot),
    .ctx_dma_rd_req_valid(ctx_dma_rd_req_valid),
    .ctx_dma_rd_req_ready(ctx_dma_rd_req_ready),
    .ctx_dma_rd_req(ctx_dma_rd_req),
    .ctx_dma_wr_req_valid(ctx_dma_wr_req_valid),
    .ctx_dma_wr_req_ready(ctx_dma_wr_req_ready),
    .ctx_dma_wr_req(ctx_dma_wr_req),
    .ctx_dma_wr_data_valid(ctx_dma_wr_data_valid),
    .ctx_dma_wr_data_ready(ctx_dma_wr_data_ready),
    .ctx_dma_wr_data(ctx_dma_wr_data),
    .a_cmd_valid(a_cmd_valid),
    .a_cmd_ready(a_cmd_ready),
    .a_cmd_op(a_cmd_op),
    .b_cmd_valid(b_cmd_valid),
    .b_cmd_ready(b_cmd_ready),
    .b_cmd_op(b_cmd_op),
    .a_issue_exec(a_s0_valid && (a_s0_ctl.action == ACT_LOOKUP || a_s0_ctl.action == ACT_REPLAY ||
        a_s0_ctl.action == ACT_RELEASE || a_s0_ctl.action == ACT_FILL_CFG)),
    .b_issue_exec(b_s0_valid && (b_s0_ctl.action == ACT_REPLAY || b_s0_ctl.action == ACT_RELEASE ||
        (b_s0_ctl.action == ACT_LOOKUP && b_s0_ctl.source != SRC_PARSER))),
    .b_parser_issue(b_s0_valid && b_s0_ctl.action == ACT_LOOKUP && b_s0_ctl.source == SRC_PARSER),
    .a_issue_place(a_s0_valid && (a_s0_ctl.action == ACT_LOOKUP || a_s0_ctl.action == ACT_REPLAY) &&
        (a_s0_op.kind == PA_RX)),
    .a_issue_spare(a_s0_valid && (a_s0_ctl.action == ACT_LOOKUP || a_s0_ctl.action == ACT_REPLAY) &&
        (((a_s0_op.kind == PA_ERROR) && a_s0_op.aux[ERR_AUX_NAK_SPARE]) ||
         (a_s0_op.kind == PA_ATOMIC_DONE))),
    .rspseq_ctx_exec_ready(rspseq_ctx_exec_ready),
    .rspseq_ctx_place_ready(rspseq_ctx_place_ready),
    .rspseq_ctx_spare_ready(rspseq_ctx_spare_ready),
    .sched_ctx_exec_ready(sched_ctx_exec_ready),
    .retx_ctx_client_ready(retx_ctx_client_ready),
    .retx_ctx_run_ready(retx_ctx_run_ready),
    .b_issue_kind(b_s0_op.kind),
    .retx_ctx_exec_ready(retx_ctx_exec_ready),
    .a_wr_cfg_en(a_wr_cfg_en),
    .a_wr_dyn_en(a_wr_dyn_en),
    .a_wr_slot(a_wr_slot),
    .b_wr_cfg_en(b_wr_cfg_en),
    .b_wr_dyn_en(b_wr_dyn_en),
    .b_wr_slot(b_wr_slot)
);
