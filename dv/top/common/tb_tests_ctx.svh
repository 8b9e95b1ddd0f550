// Context fill error test of the two-engine testbench

localparam logic [15:0] REG_CTX_ERR_QPN = 16'h0074;
localparam logic [15:0] REG_CTX_ERR_STATUS = 16'h0078;
localparam logic [15:0] REG_CTX_ERR_VECTOR = 16'h007C;
localparam int CTX_ERR_VALID = 1;
localparam int CTX_ERR_MORE = 2;
localparam int CTX_ERR_ENABLE = 1 << 8;
localparam int STATUS_DMA_ERROR = 2;
localparam int CTX_VECTOR = VECTOR + 1;

import "DPI-C" function void tb_ctx_failed(
  input int engine,
  input int qpn
);

// Make the next fill of one line answer SLVERR, and tell the model the QP reads as RESET
task automatic fail_next_fill(input int e, input int qpn);
  tb_mem_error_once(e, tb_qpc_base() + longint'(qpn) * 512, 512);
  tb_ctx_failed(e, qpn);
endtask

typedef struct {
  logic [31:0] drop_miss;
  logic [31:0] qp_state;
  logic [31:0] timeouts;
} ctx_counters_t;

task automatic read_ctx_counters(input int e, output ctx_counters_t value);
  reg_read(e, REG_CACHE_DROP_MISS, value.drop_miss);
  reg_read(e, REG_RX_DROP_QP_STATE, value.qp_state);
  reg_read(e, REG_TIMEOUTS, value.timeouts);
endtask

task automatic check_ctx_record(input string what, input logic [31:0] status,
                                input logic [31:0] qpn, input int msis);
  logic [31:0] value;
  reg_read(1, REG_CTX_ERR_STATUS, value);
  check(value[1:0] == status[1:0], $sformatf(
        "%s: CTX_ERR_STATUS 0x%0h, expected 0x%0h", what, value[1:0], status[1:0]));
  reg_read(1, REG_CTX_ERR_QPN, value);
  check(value[15:0] == qpn[15:0], $sformatf(
        "%s: CTX_ERR_QPN 0x%04h, expected 0x%04h", what, value[15:0], qpn[15:0]));
  reg_read(1, REG_STATUS, value);
  check(value[1], $sformatf("%s: STATUS.DMA_ERROR set (STATUS 0x%0h)", what, value));
  check(tb_msi_seen(1, CTX_VECTOR) == msis, $sformatf(
        "%s: %0d MSI writes on the context error vector, expected %0d",
        what,
        tb_msi_seen(
            1, CTX_VECTOR
        ),
        msis
        ));
endtask

task automatic test_ctx_fill_error();
  localparam int QP = 16'h00D1;
  localparam int FAILED = 16'h01D1;
  localparam int SECOND_QP = 16'h00D2;
  localparam int SECOND_FAILED = 16'h01D2;
  localparam int TIMER_QP = 16'h05D1;
  localparam int TIMER_PEER = 16'h00E1;
  localparam int OTHERS = 6;
  localparam int FIRST_PSN = 24'h000A00;
  localparam int TIMER_PSN = 24'h000C00;
  localparam int RETRY_LIMIT = 2;
  int other_qp[OTHERS];
  int other_peer[OTHERS];
  bit [127:0] msi_words;
  ctx_counters_t earlier;
  ctx_counters_t later;
  ctx_counters_t peer_earlier;
  ctx_counters_t peer_later;
  logic [31:0] value;
  reset_both();
  setup_engines();

  // Three of the other responder QPs and the timer QP share the failed line's set
  for (int i = 0; i < OTHERS; i++) begin
    other_qp[i]   = 16'h0100 + i;
    other_peer[i] = i < 3 ? (16'h0200 + 16'h0100 * i) | 16'h00D1 : 16'h01D3 + i;
  end
  connect(0, QP, FAILED, 0, 0, FIRST_PSN, FIRST_PSN, RETRY_LIMIT);
  connect(0, SECOND_QP, SECOND_FAILED, 0, 0, FIRST_PSN, FIRST_PSN, RETRY_LIMIT);
  for (int i = 0; i < OTHERS; i++) connect(0, other_qp[i], other_peer[i], i == 4 ? QP_IPV6 : 0, i % 3);
  connect(1, TIMER_QP, TIMER_PEER, 0, 0, TIMER_PSN);

  // Context error vector
  tb_msi(1, CTX_VECTOR, msi_words);
  table_write(1, 2, CTX_VECTOR, {128'd0, msi_words}, 4);
  reg_write(1, REG_CTX_ERR_VECTOR, CTX_ERR_ENABLE | CTX_VECTOR);
  engine_enable(0);
  engine_enable(1);

  $display("tb: fill of responder QP 0x%04h fails while other QPs of its set take traffic",
           FAILED);
  read_ctx_counters(1, earlier);
  read_ctx_counters(0, peer_earlier);
  fail_next_fill(1, FAILED);

  // Lose the timer QP's first WRITE so that its expiry comes while the fill is out
  tb_link_drop_psn(1, TIMER_PEER, TIMER_PSN, 1);
  post_write(1, TIMER_QP, 700);
  wait_cycles(TIMEOUT_TICKS * TICK_CYCLES - MEMORY_LATENCY);
  post_write(0, QP, 200);
  for (int i = 0; i < OTHERS; i++) begin
    post_write(0, other_qp[i], 1 + int'($urandom % 3000), WQE_WRITE, RING_NONE);
    post_send_recv(0, other_qp[i], other_peer[i], 1 + int'($urandom % 3000), WQE_SEND, RING_NONE);
    post_write(0, other_qp[i], 1 + int'($urandom % 3000), WQE_WRITE_IMM);
    post_write(1, other_peer[i], 1 + int'($urandom % 2000));
  end
  post_write(1, TIMER_QP, 300);
  wait_step("traffic around a failed fill", 200000);
  tb_link_drop_clear(1);
  quiesce();
  read_ctx_counters(1, later);
  read_ctx_counters(0, peer_later);
  check_ctx_record("first failed fill", CTX_ERR_VALID, FAILED, 1);
  check(counter_delta(later.drop_miss, earlier.drop_miss) == 1, $sformatf(
        "the one packet that waited for the fill counted in CACHE_DROP_MISS (+%0d)",
        counter_delta(
            later.drop_miss, earlier.drop_miss
        )
        ));
  check(counter_delta(later.qp_state, earlier.qp_state) == RETRY_LIMIT + 1, $sformatf(
        "every copy of the WRITE to the failed line dropped as for RESET (RX_DROP_QP_STATE +%0d, expected %0d)",
        counter_delta(
            later.qp_state, earlier.qp_state
        ),
        RETRY_LIMIT + 1
        ));
  check(counter_delta(later.timeouts, earlier.timeouts) >= 1 && counter_delta(
        peer_later.timeouts, peer_earlier.timeouts) >= RETRY_LIMIT + 1, $sformatf(
        "timer expiries kept: engine 1 TIMEOUTS +%0d, engine 0 TIMEOUTS +%0d (at least %0d)",
        counter_delta(
            later.timeouts, earlier.timeouts
        ),
        counter_delta(
            peer_later.timeouts, peer_earlier.timeouts
        ),
        RETRY_LIMIT + 1
        ));

  $display("tb: second failed fill while the first is still recorded");
  fail_next_fill(1, SECOND_FAILED);
  post_write(0, SECOND_QP, 100);
  wait_step("WRITE to a second failed line", 200000);
  quiesce();
  check_ctx_record("second failed fill", CTX_ERR_VALID | CTX_ERR_MORE, FAILED, 1);

  $display("tb: record cleared, failed line written again and brought back by MODIFY");
  reg_write(1, REG_CTX_ERR_STATUS, CTX_ERR_VALID);
  reg_read(1, REG_CTX_ERR_STATUS, value);
  check(value[1:0] == 0, $sformatf("CTX_ERR_STATUS 0x%0h after VALID is cleared", value[1:0]));
  reg_write(1, REG_STATUS, STATUS_DMA_ERROR);
  qp_command(0, QP, QP_DESTROY);
  tb_qp(0, QP, FAILED, QP_REMOTE_WRITE, 0, RETRY_LIMIT, TIMEOUT_TICKS, PD, CQN, CQN, 10, 6,
        FIRST_PSN, FIRST_PSN, 1);
  tb_qp(1, FAILED, QP, QP_REMOTE_WRITE, 0, RETRY_LIMIT, TIMEOUT_TICKS, PD, CQN, CQN, 10, 6,
        FIRST_PSN, FIRST_PSN, 1);
  sq_producer[0][QP] = 0;
  rq_producer[1][FAILED] = 0;
  send_ssn[0].delete(QP);
  rq_written[1].delete(FAILED);
  qp_command(1, FAILED, QP_MODIFY);
  post_write(0, QP, 2500, WQE_WRITE_IMM);
  post_send_recv(0, QP, FAILED, 900);
  post_write(1, FAILED, 400);
  wait_step("traffic after MODIFY");
  quiesce();
  reg_read(1, REG_CTX_ERR_STATUS, value);
  check(value[1:0] == 0 && tb_msi_seen(1, CTX_VECTOR) == 1, $sformatf(
        "no failed fill after MODIFY (CTX_ERR_STATUS 0x%0h, %0d MSI writes)",
        value[1:0],
        tb_msi_seen(
            1, CTX_VECTOR
        )
        ));
  final_checks();
endtask
`TB_REGISTER_TEST(ctx_fill_error)
