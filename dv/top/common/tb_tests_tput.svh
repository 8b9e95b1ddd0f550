// Transmit throughput test of the two-engine testbench

// Transmit cycle kinds of engine 0. An idle cycle takes the reason of the stage nearest the
// link that holds work it cannot pass on, or, with the descriptor path open, why no QP is in
// the ready set.
typedef enum int {
  TX_PAYLOAD,
  TX_HEADER,
  IDLE_FRAMER,
  IDLE_CELLS,
  IDLE_PIECES,
  IDLE_DMA,
  IDLE_XLATE_LIMIT,
  IDLE_XLATE_PORT,
  IDLE_XLATE_WORK,
  IDLE_RECORDS,
  IDLE_EXEC_HELD,
  IDLE_PIPE_B,
  IDLE_NOT_LANDED,
  IDLE_FETCH_LIMIT,
  IDLE_BUFFER_FULL,
  IDLE_REFETCH,
  IDLE_WINDOW,
  IDLE_RATE,
  IDLE_TIMER,
  IDLE_READ_WAIT,
  IDLE_EVICT,
  IDLE_INFLIGHT,
  IDLE_NO_WORK,
  IDLE_TURN_LATENCY,
  IDLE_PAYLOAD_FLIGHT,
  TX_KINDS
} tx_kind_e;

function automatic string tx_kind_name(input int kind);
  case (kind)
    TX_PAYLOAD:          return "payload beat";
    TX_HEADER:           return "header beat";
    IDLE_FRAMER:         return "idle: framer holds a frame";
    IDLE_CELLS:          return "idle: transmit cell reservation";
    IDLE_PIECES:         return "idle: payload reads at their limit";
    IDLE_DMA:            return "idle: DMA read port";
    IDLE_XLATE_LIMIT:    return "idle: translations in flight at their limit";
    IDLE_XLATE_PORT:     return "idle: translation port";
    IDLE_XLATE_WORK:     return "idle: translation work queue";
    IDLE_RECORDS:        return "idle: transmit records";
    IDLE_EXEC_HELD:      return "idle: execute stage held";
    IDLE_PIPE_B:         return "idle: pipeline B issue";
    IDLE_NOT_LANDED:     return "idle: none ready, WQE not landed";
    IDLE_FETCH_LIMIT:    return "idle: none ready, fetch reads at their limit";
    IDLE_BUFFER_FULL:    return "idle: none ready, WQE buffer full";
    IDLE_REFETCH:        return "idle: none ready, refetch waiting";
    IDLE_WINDOW:         return "idle: none ready, window";
    IDLE_RATE:           return "idle: none ready, token bucket or pacing";
    IDLE_TIMER:          return "idle: none ready, timer entry";
    IDLE_READ_WAIT:      return "idle: none ready, fence or READ entry";
    IDLE_EVICT:          return "idle: none ready, eviction";
    IDLE_INFLIGHT:       return "idle: none ready, turn in pipeline B";
    IDLE_NO_WORK:        return "idle: none ready, no QP has work";
    IDLE_TURN_LATENCY:   return "idle: QP ready, turn on its way";
    IDLE_PAYLOAD_FLIGHT: return "idle: path open, payload in flight";
    default:             return "unknown";
  endcase
endfunction

// Occupancy of the transmit resources of engine 0, summed over the window
typedef enum int {
  OCC_READY,
  OCC_TURNS,
  OCC_FETCH_QUEUE,
  OCC_FETCH_READS,
  OCC_WQE_ENTRIES,
  OCC_NEW_JOBS,
  OCC_RECORDS,
  OCC_XLATE,
  OCC_PIECES,
  OCC_DMA_READS,
  OCC_CELLS,
  OCC_FRAMER_QUEUE,
  OCC_KINDS
} occ_kind_e;

function automatic string occ_name(input int kind);
  case (kind)
    OCC_READY:        return "QPs in the ready set";
    OCC_TURNS:        return "turn queue (4)";
    OCC_FETCH_QUEUE:  return "WQE fetch queue (4)";
    OCC_FETCH_READS:  return "WQE fetch reads (8)";
    OCC_WQE_ENTRIES:  return "WQE buffer entries (256)";
    OCC_NEW_JOBS:     return "new job queue (32)";
    OCC_RECORDS:      return "transmit records (16)";
    OCC_XLATE:        return "translations in flight (16)";
    OCC_PIECES:       return "payload reads (16)";
    OCC_DMA_READS:    return "DMA read bursts, all clients (64)";
    OCC_CELLS:        return "transmit cells committed";
    OCC_FRAMER_QUEUE: return "descriptors to the framer (4)";
    default:          return "unknown";
  endcase
endfunction

bit     tx_count_on;
longint tx_cycles;
longint tx_kinds[TX_KINDS];
longint tx_occupancy[OCC_KINDS];
longint tx_packets;
bit     tx_beat_payload[$];

// Reason a ready-set slot with work stays out of the set, in chain order
function automatic tx_kind_e slot_reason(input int s);
  if (!g_engine[0].u_dut.u_send_sched.u_ready.qpn_known[s]) return IDLE_NO_WORK;
  if (g_engine[0].u_dut.u_send_sched.u_ready.block[s] ||
      g_engine[0].u_dut.u_send_sched.u_ready.evicting[s]) begin
    return IDLE_EVICT;
  end
  if (g_engine[0].u_dut.u_send_sched.u_ready.inflight[s]) return IDLE_INFLIGHT;
  if (g_engine[0].u_dut.u_send_sched.u_ready.wants[s] &&
      !g_engine[0].u_dut.u_send_sched.u_ready.retx[s] &&
      !g_engine[0].u_dut.u_send_sched.u_ready.head_valid[s]) begin
    if (g_engine[0].u_dut.u_send_sched.u_ready.holds[s]) begin
      return (g_engine[0].u_dut.u_send_sched.u_fetch.fetch_q_count != 0) ? IDLE_FETCH_LIMIT :
          IDLE_NOT_LANDED;
    end
    if (g_engine[0].u_dut.u_send_sched.u_ready.poke_want[s]) begin
      if (g_engine[0].u_dut.u_send_sched.buf_table_avail == 0) return IDLE_BUFFER_FULL;
      if (!g_engine[0].u_dut.u_send_sched.fetch_table_space) return IDLE_FETCH_LIMIT;
      return IDLE_REFETCH;
    end
    return IDLE_NOT_LANDED;
  end
  if (!g_engine[0].u_dut.u_send_sched.u_ready.wants[s]) begin
    if (g_engine[0].u_dut.u_send_sched.u_ready.poke_want[s]) return IDLE_REFETCH;
    if (g_engine[0].u_dut.u_send_sched.u_ready.holds[s] ||
        g_engine[0].u_dut.u_send_sched.u_ready.head_valid[s]) begin
      return IDLE_WINDOW;
    end
    return IDLE_NO_WORK;
  end
  if (g_engine[0].u_dut.u_send_sched.u_ready.rate_wait[s]) return IDLE_RATE;
  if (g_engine[0].u_dut.u_send_sched.u_ready.timer_wait[s]) return IDLE_TIMER;
  return IDLE_READ_WAIT;
endfunction

// Most common reason among the slots that still have work
function automatic tx_kind_e ready_set_reason();
  int count[TX_KINDS];
  tx_kind_e best = IDLE_NO_WORK;
  foreach (count[k]) count[k] = 0;
  for (int s = 0; s < gdr_pkg::SLOTS; s++) count[slot_reason(s)]++;
  for (int k = IDLE_NOT_LANDED; k < IDLE_NO_WORK; k++) begin
    if (count[k] > 0 && (best == IDLE_NO_WORK || count[k] > count[best])) best = tx_kind_e'(k);
  end
  return best;
endfunction

// Stage nearest the link that holds work and cannot pass it on
function automatic tx_kind_e idle_reason();
  if (g_engine[0].u_dut.u_tx_framer.desc_any || g_engine[0].u_dut.u_tx_framer.hdr_valid ||
      g_engine[0].u_dut.u_tx_framer.building || g_engine[0].u_dut.u_tx_framer.out_valid) begin
    return IDLE_FRAMER;
  end
  if (g_engine[0].u_dut.u_send_sched.u_front.wait_valid &&
      g_engine[0].u_dut.u_send_sched.u_front.rsp_valid &&
      g_engine[0].u_dut.u_send_sched.u_front.piece_ok) begin
    if (!g_engine[0].u_dut.u_send_sched.u_front.reserve_ok) return IDLE_CELLS;
    if (!g_engine[0].u_dut.u_send_sched.u_front.fill_front_piece_space) return IDLE_PIECES;
  end
  if (g_engine[0].u_dut.u_send_sched.sched_dma_txpay_rd_req_valid &&
      !g_engine[0].u_dut.u_send_sched.sched_dma_txpay_rd_req_ready) begin
    return IDLE_DMA;
  end
  if (g_engine[0].u_dut.u_send_sched.u_front.work_valid &&
      !g_engine[0].u_dut.u_send_sched.u_front.xlate_load) begin
    return (g_engine[0].u_dut.u_send_sched.sched_mpt_xlate_req_valid &&
            !g_engine[0].u_dut.u_send_sched.sched_mpt_xlate_req_ready) ? IDLE_XLATE_PORT :
        IDLE_XLATE_LIMIT;
  end
  if (g_engine[0].u_dut.u_send_sched.u_front.l1_valid &&
      !g_engine[0].u_dut.u_send_sched.u_front.l1_advance) begin
    return g_engine[0].u_dut.u_send_sched.u_front.fill_front_rec_space ? IDLE_XLATE_WORK :
        IDLE_RECORDS;
  end
  if (g_engine[0].u_dut.u_send_sched.sched_ctx_op_valid &&
      !g_engine[0].u_dut.u_send_sched.sched_ctx_op_ready) begin
    return g_engine[0].u_dut.u_send_sched.sched_ctx_exec_ready ? IDLE_PIPE_B : IDLE_EXEC_HELD;
  end
  if (g_engine[0].u_dut.u_send_sched.u_ready.ready == '0) begin
    tx_kind_e reason = ready_set_reason();
    if (reason != IDLE_NO_WORK || g_engine[0].u_dut.u_send_sched.u_fill.rec_count == 0) begin
      return reason;
    end
    return IDLE_PAYLOAD_FLIGHT;
  end
  return IDLE_TURN_LATENCY;
endfunction

// Count each transmit cycle of engine 0. The payload flag of every beat the framer builds is
// queued beside its output queue, and popped in the same block to avoid a race on the edge.
always @(posedge clk) begin
  bit front_payload;
  front_payload = 1'b0;
  if (g_engine[0].u_dut.u_tx_framer.out_pop && tx_beat_payload.size() != 0) begin
    front_payload = tx_beat_payload.pop_front();
  end
  if (g_engine[0].u_dut.u_tx_framer.build_en) begin
    tx_beat_payload.push_back((g_engine[0].u_dut.u_tx_framer.build_data_lanes &
                               ~g_engine[0].u_dut.u_tx_framer.build_hdr_lanes) != '0);
  end

  if (tx_count_on) begin
    tx_kind_e kind;
    tx_cycles++;
    if (g_engine[0].u_dut.u_tx_framer.out_pop) begin
      kind = front_payload ? TX_PAYLOAD : TX_HEADER;
      if (g_engine[0].u_dut.u_tx_framer.out_beat.last) tx_packets++;
    end else begin
      kind = idle_reason();
    end
    tx_kinds[kind]++;

    tx_occupancy[OCC_READY] += $countones(g_engine[0].u_dut.u_send_sched.u_ready.ready);
    tx_occupancy[OCC_TURNS] += g_engine[0].u_dut.u_send_sched.u_ready.turn_count;
    tx_occupancy[OCC_FETCH_QUEUE] += g_engine[0].u_dut.u_send_sched.u_fetch.fetch_q_count;
    tx_occupancy[OCC_FETCH_READS] += g_engine[0].u_dut.u_send_sched.u_fetch.read_q_count;
    tx_occupancy[OCC_WQE_ENTRIES] += gdr_sched_pkg::WQE_ENTRIES - g_engine[0].u_dut.u_send_sched.u_buf.avail;
    tx_occupancy[OCC_NEW_JOBS] += g_engine[0].u_dut.u_send_sched.u_front.front_new_count;
    tx_occupancy[OCC_RECORDS] += g_engine[0].u_dut.u_send_sched.u_fill.rec_count;
    tx_occupancy[OCC_XLATE] += g_engine[0].u_dut.u_send_sched.u_front.wait_count;
    tx_occupancy[OCC_PIECES] += g_engine[0].u_dut.u_send_sched.u_fill.piece_count;
    tx_occupancy[OCC_DMA_READS] += g_engine[0].u_dut.u_dma.rd_outstanding;
    tx_occupancy[OCC_CELLS] += gdr_pkg::CELLS - g_engine[0].u_dut.txbuf_free_count +
        g_engine[0].u_dut.u_send_sched.u_fill.reserved_total;
    tx_occupancy[OCC_FRAMER_QUEUE] += g_engine[0].u_dut.u_send_sched.u_fill.new_count;
  end
end

// Pad a label with spaces to a column
function automatic string pad(input string text, input int width);
  string padded = text;
  while (padded.len() < width) padded = {padded, " "};
  return padded;
endfunction

// Measure payload bytes a cycle of engine 0 over a window, with the cycle histogram
task automatic measure_window(input string what, input int window, output real per_cycle);
  longint start_bytes;
  longint window_bytes;
  tx_cycles = 0;
  tx_packets = 0;
  foreach (tx_kinds[k]) tx_kinds[k] = 0;
  foreach (tx_occupancy[k]) tx_occupancy[k] = 0;
  start_bytes = tb_link_data_bytes(0);
  tx_count_on = 1'b1;
  wait_cycles(window);
  tx_count_on = 1'b0;
  window_bytes = tb_link_data_bytes(0) - start_bytes;
  per_cycle = real'(window_bytes) / real'(window);

  $display("tb: %s: %0.1f payload bytes a cycle, %0d frames over %0d cycles", what, per_cycle,
           tx_packets, window);
  $display("tb: %s: transmit cycles", what);
  for (int k = 0; k < TX_KINDS; k++) begin
    if (tx_kinds[k] != 0) begin
      $display("tb:   %s %6d  %5.1f%%", pad(tx_kind_name(k), 48), tx_kinds[k],
               100.0 * real'(tx_kinds[k]) / real'(tx_cycles));
    end
  end
  $display("tb: %s: mean occupancy", what);
  for (int k = 0; k < OCC_KINDS; k++) begin
    $display("tb:   %s %8.2f", pad(occ_name(k), 48), real'(tx_occupancy[k]) / real'(tx_cycles));
  end
  // The flag and the counting block wake on the same edge, so allow one cycle either way
  check(tx_cycles >= longint'(window - 1) && tx_cycles <= longint'(window + 1), $sformatf(
        "%s: %0d cycles counted in a window of %0d", what, tx_cycles, window));
endtask

// Pipeline B issue slots of engine 0 taken while the parser and other clients both wait
bit     slot_count_on;
longint slots_contended;
longint slots_to_clients;

always @(posedge clk) begin
  if (slot_count_on && g_engine[0].u_dut.u_ctx_cache.u_issue_b.parser_valid &&
      g_engine[0].u_dut.u_ctx_cache.u_issue_b.guaranteed_any &&
      (g_engine[0].u_dut.u_ctx_cache.u_issue_b.take_parser ||
       g_engine[0].u_dut.u_ctx_cache.u_issue_b.take_guaranteed)) begin
    slots_contended++;
    if (g_engine[0].u_dut.u_ctx_cache.u_issue_b.take_guaranteed) slots_to_clients++;
  end
end

// Post 4 KB WRITEs round the QPs of engine 0, ringing each QP once after its last
task automatic post_tput_traffic(input int base_qpn, input int qps, input int messages);
  for (int i = 0; i < messages; i++) begin
    for (int q = 0; q < qps; q++) begin
      post_write(0, base_qpn + q, 4096, WQE_WRITE, i == messages - 1 ? RING_SQ : RING_NONE);
    end
  end
endtask

// Sustained 4 KB-MTU transmit across 256 QPs, the same traffic at a 1 KB MTU, then the issue
// slot share under a flood of ACKs
task automatic test_throughput();
  localparam int QPS = 256;
  localparam int MESSAGES = 2;
  localparam int SETTLE = 3000;
  localparam int WINDOW = 16000;
  localparam real TARGET = 46.9;
  localparam int MTU_4K = 2;
  localparam int MTU_1K = 0;
  real per_cycle;
  real small_mtu;
  real share;
  reset_both();
  // Give the region room for the buffers of both MTU phases
  setup_engines(TICK_CYCLES, 64'h0080_0000);
  for (int q = 0; q < QPS; q++) connect(0, 16'h1000 + q, 16'h2000 + q, 0, MTU_4K);
  for (int q = 0; q < QPS; q++) connect(0, 16'h1100 + q, 16'h2100 + q, 0, MTU_1K);
  engine_enable(0);
  engine_enable(1);

  $display("tb: %0d WRITEs of 4 KB on each of %0d QPs at a 4 KB MTU", MESSAGES, QPS);
  post_tput_traffic(16'h1000, QPS, MESSAGES);
  wait_cycles(SETTLE);
  measure_window("4 KB MTU", WINDOW, per_cycle);
  $display("tb: throughput %0.1f payload bytes a cycle over %0d cycles (target %0.1f)", per_cycle,
           WINDOW, TARGET);
  check(per_cycle >= TARGET, $sformatf("throughput %0.1f bytes a cycle, at least %0.1f", per_cycle,
                                       TARGET));
  // Allow four times the whole transfer at the target rate, and end the test if it stalls
  wait_step("throughput traffic", 200000);

  $display("tb: %0d WRITEs of 4 KB on each of %0d QPs at a 1 KB MTU", MESSAGES, QPS);
  post_tput_traffic(16'h1100, QPS, MESSAGES);
  wait_cycles(SETTLE);
  measure_window("1 KB MTU", WINDOW, small_mtu);
  $display("tb: throughput at a 1 KB MTU %0.1f payload bytes a cycle over %0d cycles", small_mtu,
           WINDOW);
  wait_step("1 KB MTU traffic", 200000);

  $display("tb: flood of ACKs into engine 0, one ACK per packet from engine 1");
  reg_write(1, REG_ACK_COUNT, 1);
  slots_contended = 0;
  slots_to_clients = 0;
  slot_count_on = 1'b1;
  for (int i = 0; i < 4; i++) begin
    for (int q = 0; q < 64; q++) begin
      post_write(0, 16'h1000 + q, 16, WQE_WRITE, i == 3 ? RING_SQ : RING_NONE);
    end
  end
  wait_step("ACK flood", 200000);
  slot_count_on = 1'b0;
  share = slots_contended == 0 ? 0.0 : real'(slots_to_clients) / real'(slots_contended);
  $display("tb: other clients took %0d of %0d contended pipeline B slots (%0.1f%%)",
           slots_to_clients, slots_contended, 100.0 * share);
  check(slots_contended != 0, "the ACK flood contends with other clients");
  check(share >= 0.25, $sformatf("other clients get at least one slot in four (%0.3f)", share));
  final_checks();
endtask
`TB_REGISTER_TEST(throughput)
