// Receive stall probe of the two-engine testbench

// Under +rx_probe, every cycle in which an engine's receive port holds a beat back
// (rx_axis_tvalid high, rx_axis_tready low) takes the reason of the stage furthest down the
// receive path that holds the blockage. The walk starts at the parser and follows the full
// queue at each step, so a downstream stall that does not reach the port is never counted.
// +rx_probe_window=N prints the histogram every N cycles, and the totals print at the end.
typedef enum int {
  RXS_INIT,
  RXS_RUNT,
  RXS_EVENT_DRAIN,
  RXS_EVENT_OTHER,
  RXS_MPT,
  RXS_MPT_DRAIN,
  RXS_A_RECV_ROOM,
  RXS_A_RDAT,
  RXS_A_AXI_W,
  RXS_A_AXI_AW,
  RXS_A_DMA_LIMIT,
  RXS_A_DMA_WDATA,
  RXS_A_DMA_AW,
  RXS_A_TRACK,
  RXS_A_MOVER,
  RXS_A_GATE,
  RXS_A_XLATE_PORT,
  RXS_A_XLATE_CREDIT,
  RXS_A_PLACE_OTHER,
  RXS_A_ACKGEN,
  RXS_A_CPL,
  RXS_A_RSP_OTHER,
  RXS_A_ROOM,
  RXS_A_ISSUE,
  RXS_B_RETX,
  RXS_B_ROOM,
  RXS_B_ISSUE,
  RXS_KINDS
} rx_stall_e;

function automatic string rx_stall_name(input int kind);
  case (kind)
    RXS_INIT:           return "engine not started or disabled";
    RXS_RUNT:           return "parser short-frame hold";
    RXS_EVENT_DRAIN:    return "parser event queue, draining";
    RXS_EVENT_OTHER:    return "parser event queue, head not offered";
    RXS_MPT:            return "memory protection pipeline";
    RXS_MPT_DRAIN:      return "memory protection queue, draining";
    RXS_A_RECV_ROOM:    return "A: execute held, receive WQE room";
    RXS_A_RDAT:         return "A: execute held, READ response room";
    RXS_A_AXI_W:        return "A: placement, AXI W not ready";
    RXS_A_AXI_AW:       return "A: placement, AXI AW not ready";
    RXS_A_DMA_LIMIT:    return "A: placement, DMA writes at their limit";
    RXS_A_DMA_WDATA:    return "A: placement, DMA write data port";
    RXS_A_DMA_AW:       return "A: placement, DMA write address port";
    RXS_A_TRACK:        return "A: placement, write responses (tracking full)";
    RXS_A_MOVER:        return "A: placement, mover busy";
    RXS_A_GATE:         return "A: placement, atomic order gate";
    RXS_A_XLATE_PORT:   return "A: placement, translation port";
    RXS_A_XLATE_CREDIT: return "A: placement, translations at their limit";
    RXS_A_PLACE_OTHER:  return "A: placement request queue, other";
    RXS_A_ACKGEN:       return "A: ACK generator queue";
    RXS_A_CPL:          return "A: completion queue";
    RXS_A_RSP_OTHER:    return "A: CNP or error queue";
    RXS_A_ROOM:         return "A: cache drop room";
    RXS_A_ISSUE:        return "A: issue slot taken";
    RXS_B_RETX:         return "B: execute held, retransmission unit";
    RXS_B_ROOM:         return "B: cache drop room";
    RXS_B_ISSUE:        return "B: issue slot taken";
    default:            return "unknown";
  endcase
endfunction

// Translation client index of placement, a local parameter of the engine
localparam int RX_PROBE_XLATE_PLACE = 0;

bit rx_probe_on;
longint rx_probe_window;
longint rx_probe_next;
longint rx_probe_cycles;
longint rx_probe_beats[ENGINES];
longint rx_probe_data_frames[ENGINES];
longint rx_probe_small_frames[ENGINES];
longint rx_probe_frame_beats[ENGINES];
longint rx_probe_stalls[ENGINES][RXS_KINDS];
longint rx_probe_total_cycles;
longint rx_probe_total_beats[ENGINES];
longint rx_probe_total_data[ENGINES];
longint rx_probe_total_small[ENGINES];
longint rx_probe_total_stalls[ENGINES][RXS_KINDS];

// Placement stage that holds the place queue of engine E, furthest down first
`define RX_PROBE_PLACE(E) \
  (g_engine[E].u_dut.u_dma.dma_axi_wvalid && !g_engine[E].u_dut.u_dma.dma_axi_wready ? \
       RXS_A_AXI_W : \
   g_engine[E].u_dut.u_dma.dma_axi_awvalid && !g_engine[E].u_dut.u_dma.dma_axi_awready ? \
       RXS_A_AXI_AW : \
   g_engine[E].u_dut.client_dma_wr_data_valid[gdr_pkg::DMA_PLACE] && \
       !g_engine[E].u_dut.client_dma_wr_data_ready[gdr_pkg::DMA_PLACE] ? RXS_A_DMA_WDATA : \
   g_engine[E].u_dut.client_dma_wr_req_valid[gdr_pkg::DMA_PLACE] && \
       !g_engine[E].u_dut.client_dma_wr_req_ready[gdr_pkg::DMA_PLACE] ? \
       (g_engine[E].u_dut.u_dma.wr_outstanding == 32 ? RXS_A_DMA_LIMIT : RXS_A_DMA_AW) : \
   g_engine[E].u_dut.u_placement.mover_job_valid && \
       !g_engine[E].u_dut.u_placement.u_mover.track_room ? RXS_A_TRACK : \
   g_engine[E].u_dut.u_placement.mover_job_valid && \
       !g_engine[E].u_dut.u_placement.mover_job_ready ? RXS_A_MOVER : \
   g_engine[E].u_dut.u_placement.gate_valid_q && g_engine[E].u_dut.u_placement.gate_hold_q ? \
       RXS_A_GATE : \
   g_engine[E].u_dut.client_mpt_xlate_req_valid[RX_PROBE_XLATE_PLACE] && \
       !g_engine[E].u_dut.client_mpt_xlate_req_ready[RX_PROBE_XLATE_PLACE] ? \
       RXS_A_XLATE_PORT : \
   g_engine[E].u_dut.u_placement.u_front.seg_valid_q && \
       g_engine[E].u_dut.u_placement.u_front.xlate_credit_q == 0 ? RXS_A_XLATE_CREDIT : \
   RXS_A_PLACE_OTHER)

// Largest of the response sequencer's output queues of engine E
`define RX_PROBE_RSP(E) \
  (!g_engine[E].u_dut.u_rsp_seq.recv_room ? RXS_A_RECV_ROOM : \
   !g_engine[E].u_dut.u_rsp_seq.rdat_ready ? RXS_A_RDAT : \
   g_engine[E].u_dut.u_rsp_seq.place_fill >= g_engine[E].u_dut.u_rsp_seq.ack_fill && \
       g_engine[E].u_dut.u_rsp_seq.place_fill >= g_engine[E].u_dut.u_rsp_seq.cpl_fill && \
       g_engine[E].u_dut.u_rsp_seq.place_fill >= g_engine[E].u_dut.u_rsp_seq.cnp_fill && \
       g_engine[E].u_dut.u_rsp_seq.place_fill >= g_engine[E].u_dut.u_rsp_seq.err_fill ? \
       `RX_PROBE_PLACE(E) : \
   g_engine[E].u_dut.u_rsp_seq.ack_fill >= g_engine[E].u_dut.u_rsp_seq.cpl_fill && \
       g_engine[E].u_dut.u_rsp_seq.ack_fill >= g_engine[E].u_dut.u_rsp_seq.cnp_fill && \
       g_engine[E].u_dut.u_rsp_seq.ack_fill >= g_engine[E].u_dut.u_rsp_seq.err_fill ? \
       RXS_A_ACKGEN : \
   g_engine[E].u_dut.u_rsp_seq.cpl_fill >= g_engine[E].u_dut.u_rsp_seq.cnp_fill && \
       g_engine[E].u_dut.u_rsp_seq.cpl_fill >= g_engine[E].u_dut.u_rsp_seq.err_fill ? \
       RXS_A_CPL : RXS_A_RSP_OTHER)

// Reason a held beat of engine E waits, walking down from the parser
`define RX_PROBE_REASON(E) \
  (!g_engine[E].u_dut.rx_gate ? RXS_INIT : \
   g_engine[E].u_dut.u_rx_parser.runt_hold || g_engine[E].u_dut.u_rx_parser.stall_s0 ? \
       RXS_RUNT : \
   !g_engine[E].u_dut.parser_mpt_event_valid ? RXS_EVENT_OTHER : \
   g_engine[E].u_dut.parser_mpt_event_ready ? RXS_EVENT_DRAIN : \
   !g_engine[E].u_dut.rx_ctx_event_valid ? RXS_MPT : \
   g_engine[E].u_dut.rx_ctx_event_ready ? RXS_MPT_DRAIN : \
   g_engine[E].u_dut.u_ctx_cache.rx_is_request ? \
       (!(g_engine[E].u_dut.rspseq_ctx_exec_ready && g_engine[E].u_dut.rspseq_ctx_place_ready) ? \
            `RX_PROBE_RSP(E) : \
        !g_engine[E].u_dut.u_ctx_cache.room_parser ? RXS_A_ROOM : RXS_A_ISSUE) : \
   !g_engine[E].u_dut.retx_ctx_exec_ready ? RXS_B_RETX : \
   !g_engine[E].u_dut.u_ctx_cache.room_parser ? RXS_B_ROOM : RXS_B_ISSUE)

// Count one cycle of engine E
`define RX_PROBE_COUNT(E) \
  if (rx_tvalid[E] && rx_tready[E]) begin \
    rx_probe_beats[E]++; \
    rx_probe_frame_beats[E]++; \
    if (rx_tlast[E]) begin \
      if (rx_probe_frame_beats[E] > 2) rx_probe_data_frames[E]++; \
      else rx_probe_small_frames[E]++; \
      rx_probe_frame_beats[E] = 0; \
    end \
  end \
  if (rx_tvalid[E] && !rx_tready[E]) rx_probe_stalls[E][`RX_PROBE_REASON(E)]++;

// Print one histogram
function automatic void rx_probe_print(input string what, input longint cycles,
                                       input longint beats[ENGINES],
                                       input longint data[ENGINES],
                                       input longint shorts[ENGINES],
                                       input longint stalls[ENGINES][RXS_KINDS]);
  for (int e = 0; e < ENGINES; e++) begin
    longint held = 0;
    for (int k = 0; k < RXS_KINDS; k++) held += stalls[e][k];
    $display("tb: rx_probe %s engine %0d: %0d cycles, %0d beats taken (%0.1f bytes a cycle), %0d data frames, %0d short frames, %0d cycles held",
             what, e, cycles, beats[e], cycles == 0 ? 0.0 : 64.0 * real'(beats[e]) / real'(cycles),
             data[e], shorts[e], held);
    for (int k = 0; k < RXS_KINDS; k++) begin
      if (stalls[e][k] != 0) begin
        $display("tb: rx_probe %s engine %0d:   %8d  %5.1f%%  %s", what, e, stalls[e][k],
                 100.0 * real'(stalls[e][k]) / real'(held), rx_stall_name(k));
      end
    end
  end
  $fflush;
endfunction

initial begin
  rx_probe_on = $test$plusargs("rx_probe");
  rx_probe_window = 50000;
  void'($value$plusargs("rx_probe_window=%d", rx_probe_window));
  rx_probe_next = rx_probe_window;
  if (rx_probe_on) $display("tb: rx_probe on, window %0d cycles", rx_probe_window);
end

always @(posedge clk) begin
  if (rx_probe_on) begin
    rx_probe_cycles++;
    `RX_PROBE_COUNT(0)
    `RX_PROBE_COUNT(1)
    if (cycle >= rx_probe_next) begin
      rx_probe_print($sformatf("window to %0d", cycle), rx_probe_cycles, rx_probe_beats,
                     rx_probe_data_frames, rx_probe_small_frames, rx_probe_stalls);
      rx_probe_total_cycles += rx_probe_cycles;
      for (int e = 0; e < ENGINES; e++) begin
        rx_probe_total_beats[e] += rx_probe_beats[e];
        rx_probe_total_data[e] += rx_probe_data_frames[e];
        rx_probe_total_small[e] += rx_probe_small_frames[e];
        for (int k = 0; k < RXS_KINDS; k++) rx_probe_total_stalls[e][k] += rx_probe_stalls[e][k];
        rx_probe_beats[e] = 0;
        rx_probe_data_frames[e] = 0;
        rx_probe_small_frames[e] = 0;
        for (int k = 0; k < RXS_KINDS; k++) rx_probe_stalls[e][k] = 0;
      end
      rx_probe_cycles = 0;
      rx_probe_next += rx_probe_window;
    end
  end
end

final begin
  if (rx_probe_on) begin
    rx_probe_total_cycles += rx_probe_cycles;
    for (int e = 0; e < ENGINES; e++) begin
      rx_probe_total_beats[e] += rx_probe_beats[e];
      rx_probe_total_data[e] += rx_probe_data_frames[e];
      rx_probe_total_small[e] += rx_probe_small_frames[e];
      for (int k = 0; k < RXS_KINDS; k++) rx_probe_total_stalls[e][k] += rx_probe_stalls[e][k];
    end
    rx_probe_print("total", rx_probe_total_cycles, rx_probe_total_beats, rx_probe_total_data,
                   rx_probe_total_small, rx_probe_total_stalls);
  end
end

`undef RX_PROBE_PLACE
`undef RX_PROBE_RSP
`undef RX_PROBE_REASON
`undef RX_PROBE_COUNT
