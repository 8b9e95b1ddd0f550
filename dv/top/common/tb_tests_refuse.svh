// Responder refusal and QP reuse tests

`ifndef TB_WITH_ERRORS
`ifndef TB_WITH_RESPONDER
import "DPI-C" function void tb_page_invalid(
  input int engine,
  input int key,
  input longint va
);
`endif
`endif

localparam int REFUSE_CQ_SLOTS = 4096;
localparam int REFUSE_LINE_BYTES = 512;
localparam int REFUSE_SYNDROME_ACK = 0;
localparam int REFUSE_SYNDROME_ACCESS = 3;
localparam int REFUSE_SYNDROME_INVALID = 4;
localparam int REFUSE_STATUS_OK = 0;
localparam int REFUSE_STATUS_REMOTE_ACCESS = 3;
localparam int REFUSE_STATUS_REMOTE_INVALID = 5;

// ACK-opcode frames and request frames that engine 0 sends
typedef struct {
  int qpn;
  int syndrome;
  int cum_psn;
  int nak_psn;
} refuse_answer_t;

refuse_answer_t refuse_answers[$];
longint refuse_requests[int];
int refuse_beats;
logic [1023:0] refuse_head;

always @(posedge clk) begin
  if (tx_tvalid[0] && tx_tready[0]) begin
    if (refuse_beats == 0) refuse_head = '0;
    if (refuse_beats < 2) refuse_head[512*refuse_beats+:512] = tx_tdata[0];
    refuse_beats++;
    if (tx_tlast[0]) begin
      automatic int start = transport_start(refuse_head);
      automatic int qpn = frame_field(refuse_head, start + 5, 3);
      if (frame_field(refuse_head, start, 1) == OP_ACK) begin
        refuse_answer_t answer;
        answer.qpn = qpn;
        answer.syndrome = frame_field(refuse_head, start + 16, 1);
        answer.cum_psn = frame_field(refuse_head, start + 17, 3);
        answer.nak_psn = frame_field(refuse_head, start + 21, 3);
        refuse_answers.push_back(answer);
      end else begin
        if (!refuse_requests.exists(qpn)) refuse_requests[qpn] = 0;
        refuse_requests[qpn]++;
      end
      refuse_beats = 0;
    end
  end
end

// Status of every completion entry of one send WQE, in the order written
function automatic void refuse_entries(input int e, input int qpn, input int index,
                                       output int statuses[$]);
  statuses = {};
  for (int slot = 0; slot < tb_cq_written(e, CQN); slot++) begin
    bit [511:0] data;
    tb_mem_read(e, cq_base[e] + 64 * longint'(slot % REFUSE_CQ_SLOTS), data);
    if (int'(data[63:32]) == qpn && !data[17] && int'(data[79:64]) == (index & 16'hFFFF)) begin
      statuses.push_back(int'(data[15:8]));
    end
  end
endfunction

function automatic bit refuse_covered(input int cum_psn, input int psn);
  return ((cum_psn - psn) & 24'hFFFFFF) < 24'h800000;
endfunction

// Take a QP out of the bench's list, so the final checks leave it alone
task automatic refuse_forget(input int e, input int qpn);
  for (int i = qps.size() - 1; i >= 0; i--) begin
    if (qps[i].engine == e && qps[i].qpn == qpn) qps.delete(i);
  end
endtask

// Six WRITEs from QP A to QP B of one looped-back engine, where the fourth is refused at the
// responder while the link has lost earlier packets
localparam int NAK_HOLE_QPN = 16'h3A00;
localparam int NAK_HOLE_PEER_QPN = 16'h3B00;
localparam int NAK_HOLE_MTU_CODE = 1;
localparam int NAK_HOLE_TIMEOUT_TICKS = 120;
localparam int NAK_HOLE_RETRY_LIMIT = 7;
localparam int NAK_HOLE_WQES = 6;
localparam int NAK_HOLE_REFUSED = 3;
localparam int NAK_HOLE_REFUSED_OFFSET = 5;
localparam int NAK_HOLE_MAX_BYTES = 500;
localparam int NAK_HOLE_CASE_LIMIT = 200000;
localparam int NAK_HOLE_REGION = 11;
localparam longint NAK_HOLE_REGION_OFFSET = 64'h00C0_0000_0000;
localparam longint NAK_HOLE_PAGE_BYTES = 64'd4096;
localparam int NAK_HOLE_PAGES = 4;
localparam int NAK_HOLE_INVALID_PAGE = 2;
localparam int NAK_HOLE_LENGTHS[NAK_HOLE_REFUSED+1] = '{4993, 2, 67, 39};

typedef enum int {
  NAK_HOLE_FIRST_LOST,
  NAK_HOLE_ALL_LOST,
  NAK_HOLE_PAGE_INVALID,
  NAK_HOLE_READ_REFUSED,
  NAK_HOLE_REFUSED_LOST,
  NAK_HOLE_VARIANTS
} nak_hole_variant_e;

localparam string NAK_HOLE_NAME[NAK_HOLE_VARIANTS] = '{
    "bad rkey, first copy of p lost",
    "bad rkey, p to p+4 lost once",
    "invalid page, first copy of p lost",
    "READ without remote_read, first copy of p lost",
    "bad rkey, first copies of p and p+5 lost"
};

int nak_hole_key;
longint nak_hole_va;

task automatic nak_hole_case(input int index, input nak_hole_variant_e variant);
  int qpn = NAK_HOLE_QPN + index;
  int peer = NAK_HOLE_PEER_QPN + index;
  int p;
  int refused_psn;
  int mark;
  int naming = 0;
  int wrong = 0;
  int covering = 0;
  int syndrome;
  int refused_status;
  int mismatches;
  string what;
  what = $sformatf("QP 0x%04h, %s", qpn, NAK_HOLE_NAME[variant]);
  $display("tb: %s at cycle %0d", what, cycle);
  connect(0, qpn, peer, 0, NAK_HOLE_MTU_CODE, -1, -1, NAK_HOLE_RETRY_LIMIT,
          variant == NAK_HOLE_READ_REFUSED ? QP_REMOTE_WRITE : -1, NAK_HOLE_TIMEOUT_TICKS);

  // Post the three good WRITEs on p to p+4
  p = tb_model_next_psn(0, qpn);
  refused_psn = (p + NAK_HOLE_REFUSED_OFFSET) & 24'hFFFFFF;
  for (int k = 0; k < NAK_HOLE_REFUSED; k++) post_write(0, qpn, NAK_HOLE_LENGTHS[k], WQE_WRITE, RING_NONE);

  // Post the refused request on p+5
  syndrome = REFUSE_SYNDROME_ACCESS;
  refused_status = REFUSE_STATUS_REMOTE_ACCESS;
  case (variant)
    NAK_HOLE_PAGE_INVALID: begin
      post_write(0, qpn, NAK_HOLE_LENGTHS[NAK_HOLE_REFUSED], WQE_WRITE, RING_NONE, nak_hole_key,
                 nak_hole_va + NAK_HOLE_INVALID_PAGE * NAK_HOLE_PAGE_BYTES +
                 longint'($urandom % (NAK_HOLE_PAGE_BYTES - NAK_HOLE_LENGTHS[NAK_HOLE_REFUSED])));
    end
    NAK_HOLE_READ_REFUSED: begin
      post_read(0, qpn, NAK_HOLE_LENGTHS[NAK_HOLE_REFUSED], -1, -1, RING_NONE);
      syndrome = REFUSE_SYNDROME_INVALID;
      refused_status = REFUSE_STATUS_REMOTE_INVALID;
    end
    default: begin
      post_write(0, qpn, NAK_HOLE_LENGTHS[NAK_HOLE_REFUSED], WQE_WRITE, RING_NONE,
                 data_key[0] ^ 32'h0000_0400);
    end
  endcase
  for (int k = NAK_HOLE_REFUSED + 1; k < NAK_HOLE_WQES; k++) begin
    post_write(0, qpn, 1 + int'($urandom % NAK_HOLE_MAX_BYTES), WQE_WRITE, RING_NONE);
  end
  // Lose the first copies the variant names
  tb_link_drop_psn(0, peer, p, 1);
  if (variant == NAK_HOLE_ALL_LOST) begin
    for (int k = 1; k < NAK_HOLE_REFUSED_OFFSET; k++) tb_link_drop_psn(0, peer, (p + k) & 24'hFFFFFF, 1);
  end
  if (variant == NAK_HOLE_REFUSED_LOST) tb_link_drop_psn(0, peer, refused_psn, 1);

  // Ring once and wait for every completion
  mark = refuse_answers.size();
  ring_sq(0, qpn);
  check(tb_model_next_psn(0, qpn) == ((refused_psn + 1) & 24'hFFFFFF), $sformatf(
        "%s: the model sends the refused request at p+5 0x%06h, next PSN 0x%06h", what,
        refused_psn, tb_model_next_psn(0, qpn)));
  wait_step(what, NAK_HOLE_CASE_LIMIT);
  quiesce(1000);
  $display("tb: %s: p 0x%06h lost %0d times, p+5 %0d times", what, p,
           tb_link_drop_count(0, peer, p), tb_link_drop_count(0, peer, refused_psn));

  // Check each WQE's one entry
  for (int k = 0; k < NAK_HOLE_WQES; k++) begin
    int statuses[$];
    int expected = k < NAK_HOLE_REFUSED ? REFUSE_STATUS_OK :
        k == NAK_HOLE_REFUSED ? refused_status : STATUS_FLUSHED;
    refuse_entries(0, qpn, k, statuses);
    check(statuses.size() == 1 && statuses[0] == expected, $sformatf(
          "%s: WQE %0d has %0d entries, the first with status %0d, expected one with status %0d",
          what, k, statuses.size(), statuses.size() > 0 ? statuses[0] : -1, expected));
  end

  // Check that one NAK names p+5 behind an epsn of p+5
  for (int k = mark; k < refuse_answers.size(); k++) begin
    refuse_answer_t answer = refuse_answers[k];
    if (answer.qpn != qpn) continue;
    if (answer.syndrome == syndrome && answer.nak_psn == refused_psn &&
        answer.cum_psn == ((refused_psn - 1) & 24'hFFFFFF)) begin
      naming++;
    end else if (answer.syndrome == REFUSE_SYNDROME_ACCESS ||
                 answer.syndrome == REFUSE_SYNDROME_INVALID) begin
      wrong++;
      $display("tb: %s: NAK syndrome %0d names 0x%06h with cum_psn 0x%06h", what,
               answer.syndrome, answer.nak_psn, answer.cum_psn);
    end else if (answer.syndrome == REFUSE_SYNDROME_ACK && refuse_covered(answer.cum_psn, refused_psn)) begin
      covering++;
    end
  end
  check(naming == 1 && wrong == 0, $sformatf(
        "%s: %0d NAKs of syndrome %0d name p+5 0x%06h with cum_psn p+4, and %0d other refusal NAKs, expected one and none",
        what, naming, syndrome, refused_psn, wrong));
  check(covering == 0, $sformatf("%s: %0d ACKs cover p+5 0x%06h", what, covering, refused_psn));

  // Compare memory, which holds WRITEs 0 to 2 and nothing of the refused request
  mismatches = tb_mem_compare(0);
  check(mismatches == 0, $sformatf("%s: memory differs from the model in %0d bytes", what,
                                   mismatches));
  check(tb_model_error(0, qpn) != 0 && tb_model_error(0, peer) != 0, $sformatf(
        "%s: QP in error at both ends", what));
  tb_link_drop_clear(0);
endtask

task automatic test_access_nak_hole();
  int rounds = sized(3, 1);
  int index = 0;
  bit [255:0] words;
  void'($value$plusargs("hole_rounds=%d", rounds));
  reset_both();
  check_pool_registers();
  loop_back[0] = 1'b1;
  tb_link_loopback(0, 1);
  setup_engines();

  // Map every page of the hole region but one
  nak_hole_va  = VA_BASE + NAK_HOLE_REGION_OFFSET;
  nak_hole_key = tb_region(0, NAK_HOLE_REGION, PD, RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE, nak_hole_va,
                       NAK_HOLE_PAGE_BYTES * NAK_HOLE_PAGES, 0, words);
  tb_page_invalid(0, nak_hole_key, nak_hole_va + NAK_HOLE_INVALID_PAGE * NAK_HOLE_PAGE_BYTES);
  table_write(0, 0, NAK_HOLE_REGION, words, 8);
  engine_enable(0);

  // Run every variant on a pair of its own
  for (int round = 0; round < rounds; round++) begin
    $display("tb: round %0d of %0d", round + 1, rounds);
    for (int variant = 0; variant < NAK_HOLE_VARIANTS; variant++) begin
      nak_hole_case(index, nak_hole_variant_e'(variant));
      index++;
    end
  end
  check_pools_full("after the refused requests");
  final_checks_engine(0);
endtask
`TB_REGISTER_TEST(access_nak_hole)

// Three WRITEs from QP A to QP B of one looped-back engine, then a request that passes its checks
// at HEAD but fails its translation while the link has lost earlier packets
localparam int XLATE_HOLE_QPN = 16'h3C00;
localparam int XLATE_HOLE_PEER_QPN = 16'h3D00;
localparam int XLATE_HOLE_MTU_CODE = 2;
localparam int XLATE_HOLE_MTU = 4096;
localparam int XLATE_HOLE_GOOD = 3;
localparam int XLATE_HOLE_BEHIND = 2;
localparam int XLATE_HOLE_MAX_BYTES = 500;
localparam int XLATE_HOLE_CASE_LIMIT = 200000;
localparam int XLATE_HOLE_REGION = 12;
localparam longint XLATE_HOLE_REGION_OFFSET = 64'h00C8_0000_0000;
localparam longint XLATE_HOLE_PAGE_BYTES = 64'd4096;
localparam int XLATE_HOLE_PAGES = 4;
localparam int XLATE_HOLE_INVALID_PAGE = 2;
localparam int XLATE_HOLE_LENGTHS[XLATE_HOLE_GOOD] = '{4993, 2, 67};
localparam int XLATE_HOLE_SHORT = 39;

typedef enum int {
  XLATE_HOLE_WRITE,
  XLATE_HOLE_WRITE_ALL_LOST,
  XLATE_HOLE_SPLIT,
  XLATE_HOLE_READ,
  XLATE_HOLE_VARIANTS
} xlate_hole_variant_e;

localparam string XLATE_HOLE_NAME[XLATE_HOLE_VARIANTS] = '{
    "WRITE into an invalid page, first copy of p lost",
    "WRITE into an invalid page, every earlier packet lost once",
    "4 KB WRITE packet from a valid into an invalid page, first copy of p lost",
    "READ from an invalid page, first copy of p lost"
};

int xlate_hole_key;
longint xlate_hole_va;

task automatic xlate_hole_case(input int index, input xlate_hole_variant_e variant);
  int qpn = XLATE_HOLE_QPN + index;
  int peer = XLATE_HOLE_PEER_QPN + index;
  int p;
  int failed_psn;
  int last_psn;
  int mark;
  int naming = 0;
  int wrong = 0;
  int covering = 0;
  int mismatches;
  longint invalid_va = xlate_hole_va + XLATE_HOLE_INVALID_PAGE * XLATE_HOLE_PAGE_BYTES;
  string what;
  what = $sformatf("QP 0x%04h, %s", qpn, XLATE_HOLE_NAME[variant]);
  $display("tb: %s at cycle %0d", what, cycle);
  connect(0, qpn, peer, QP_REMOTE_READ, XLATE_HOLE_MTU_CODE, -1, -1, NAK_HOLE_RETRY_LIMIT, -1,
          NAK_HOLE_TIMEOUT_TICKS);

  // Post the good WRITEs
  p = tb_model_next_psn(0, qpn);
  for (int k = 0; k < XLATE_HOLE_GOOD; k++) post_write(0, qpn, XLATE_HOLE_LENGTHS[k], WQE_WRITE, RING_NONE);
  failed_psn = 0;
  for (int k = 0; k < XLATE_HOLE_GOOD; k++) failed_psn += (XLATE_HOLE_LENGTHS[k] + XLATE_HOLE_MTU - 1) / XLATE_HOLE_MTU;
  failed_psn = (p + failed_psn) & 24'hFFFFFF;

  // Post the request whose translation fails
  case (variant)
    XLATE_HOLE_SPLIT: begin
      post_write(0, qpn, XLATE_HOLE_MTU, WQE_WRITE, RING_NONE, xlate_hole_key,
                 invalid_va - 1 - longint'($urandom % (XLATE_HOLE_PAGE_BYTES - 1)));
    end
    XLATE_HOLE_READ: begin
      post_read(0, qpn, XLATE_HOLE_SHORT, -1,
                invalid_va + longint'($urandom % (XLATE_HOLE_PAGE_BYTES - XLATE_HOLE_SHORT)),
                RING_NONE, 0, -1, xlate_hole_key);
    end
    default: begin
      post_write(0, qpn, XLATE_HOLE_SHORT, WQE_WRITE, RING_NONE, xlate_hole_key,
                 invalid_va + longint'($urandom % (XLATE_HOLE_PAGE_BYTES - XLATE_HOLE_SHORT)));
    end
  endcase
  for (int k = 0; k < XLATE_HOLE_BEHIND; k++) begin
    post_write(0, qpn, 1 + int'($urandom % XLATE_HOLE_MAX_BYTES), WQE_WRITE, RING_NONE);
  end
  last_psn = (failed_psn + XLATE_HOLE_BEHIND) & 24'hFFFFFF;

  // Lose the first copies the variant names
  tb_link_drop_psn(0, peer, p, 1);
  if (variant == XLATE_HOLE_WRITE_ALL_LOST) begin
    for (int psn = (p + 1) & 24'hFFFFFF; psn != failed_psn; psn = (psn + 1) & 24'hFFFFFF) begin
      tb_link_drop_psn(0, peer, psn, 1);
    end
  end

  // Ring once and wait for every completion
  mark = refuse_answers.size();
  ring_sq(0, qpn);
  check(tb_model_next_psn(0, qpn) == ((failed_psn + 1) & 24'hFFFFFF), $sformatf(
        "%s: the model ends at the failed request 0x%06h, next PSN 0x%06h", what, failed_psn,
        tb_model_next_psn(0, qpn)));
  wait_step(what, XLATE_HOLE_CASE_LIMIT);
  quiesce(1000);
  $display("tb: %s: p 0x%06h lost %0d times, failed request at 0x%06h", what, p,
           tb_link_drop_count(0, peer, p), failed_psn);

  // Check each WQE's one entry
  for (int k = 0; k <= XLATE_HOLE_GOOD + XLATE_HOLE_BEHIND; k++) begin
    int statuses[$];
    int expected = k < XLATE_HOLE_GOOD ? REFUSE_STATUS_OK :
        k == XLATE_HOLE_GOOD ? REFUSE_STATUS_REMOTE_ACCESS : STATUS_FLUSHED;
    refuse_entries(0, qpn, k, statuses);
    check(statuses.size() == 1 && statuses[0] == expected, $sformatf(
          "%s: WQE %0d has %0d entries, the first with status %0d, expected one with status %0d",
          what, k, statuses.size(), statuses.size() > 0 ? statuses[0] : -1, expected));
  end

  // Check that one access NAK names the failed PSN
  for (int k = mark; k < refuse_answers.size(); k++) begin
    refuse_answer_t answer = refuse_answers[k];
    bit cum_ok;
    if (answer.qpn != qpn) continue;

    // Let a held READ's NAK carry an epsn that has passed it, since it runs only then
    cum_ok = answer.cum_psn == ((failed_psn - 1) & 24'hFFFFFF);
    if (variant == XLATE_HOLE_READ) begin
      cum_ok = refuse_covered(answer.cum_psn, (failed_psn - 1) & 24'hFFFFFF) &&
               refuse_covered(last_psn, answer.cum_psn);
    end
    if (answer.syndrome == REFUSE_SYNDROME_ACCESS && answer.nak_psn == failed_psn && cum_ok) begin
      naming++;
    end else if (answer.syndrome == REFUSE_SYNDROME_ACCESS ||
                 answer.syndrome == REFUSE_SYNDROME_INVALID) begin
      wrong++;
    end else if (answer.syndrome == REFUSE_SYNDROME_ACK &&
                 refuse_covered(answer.cum_psn, failed_psn)) begin
      covering++;
    end
    if (answer.syndrome != REFUSE_SYNDROME_ACK) begin
      $display("tb: %s: NAK syndrome %0d names 0x%06h with cum_psn 0x%06h", what,
               answer.syndrome, answer.nak_psn, answer.cum_psn);
    end
  end
  check(naming == 1 && wrong == 0, $sformatf(
        "%s: %0d access NAKs name 0x%06h with the expected cum_psn, and %0d other refusal NAKs, expected one and none",
        what, naming, failed_psn, wrong));
  if (variant != XLATE_HOLE_READ) begin
    check(covering == 0, $sformatf("%s: %0d ACKs cover 0x%06h", what, covering, failed_psn));
  end

  // Compare memory, which holds the good WRITEs and nothing of the failed request
  mismatches = tb_mem_compare(0);
  check(mismatches == 0, $sformatf("%s: memory differs from the model in %0d bytes", what,
                                   mismatches));
  check(tb_model_error(0, qpn) != 0 && tb_model_error(0, peer) != 0, $sformatf(
        "%s: QP in error at both ends", what));
  tb_link_drop_clear(0);
endtask

task automatic test_access_xlate_hole();
  int rounds = sized(3, 1);
  int index = 0;
  bit [255:0] words;
  void'($value$plusargs("hole_rounds=%d", rounds));
  reset_both();
  check_pool_registers();
  loop_back[0] = 1'b1;
  tb_link_loopback(0, 1);
  setup_engines();

  // Map every page of the region but one
  xlate_hole_va  = VA_BASE + XLATE_HOLE_REGION_OFFSET;
  xlate_hole_key = tb_region(0, XLATE_HOLE_REGION, PD,
                             RIGHT_LOCAL_WRITE | RIGHT_REMOTE_WRITE | RIGHT_REMOTE_READ,
                             xlate_hole_va, XLATE_HOLE_PAGE_BYTES * XLATE_HOLE_PAGES, 0, words);
  tb_page_invalid(0, xlate_hole_key, xlate_hole_va + XLATE_HOLE_INVALID_PAGE * XLATE_HOLE_PAGE_BYTES);
  table_write(0, 0, XLATE_HOLE_REGION, words, 8);
  engine_enable(0);

  // Run every variant on a pair of its own
  for (int round = 0; round < rounds; round++) begin
    $display("tb: round %0d of %0d", round + 1, rounds);
    for (int variant = 0; variant < XLATE_HOLE_VARIANTS; variant++) begin
      xlate_hole_case(index, xlate_hole_variant_e'(variant));
      index++;
    end
  end
  check_pools_full("after the failed translations");
  final_checks_engine(0);
endtask
`TB_REGISTER_TEST(access_xlate_hole)

// One requester QP retired while its WRITEs are unanswered, destroyed, and written again
localparam int REUSE_QPN = 16'h086B;
localparam int REUSE_PEER_QPN = 16'h186B;
localparam int REUSE_TIMEOUT_TICKS = 60;
localparam int REUSE_FIRST_WQES = 12;
localparam int REUSE_SECOND_WQES = 4;
localparam int REUSE_MAX_SENT = 6;
localparam int REUSE_DESTROY_DELAY = 16500;
localparam int REUSE_SENT_LIMIT = 20000;
localparam int REUSE_RESET_STATE = 0;

// The reuse WRITEs complete before the QP's first timeout could expire, with room for the
// completion write
localparam int REUSE_BOUND = REUSE_TIMEOUT_TICKS * TICK_CYCLES + 2 * MEMORY_LATENCY;

int reuse_watch_qpn = -1;
longint reuse_line_reads[$];

// Record each read of the watched QP's line on engine 0
always @(posedge clk) begin
  if (reuse_watch_qpn >= 0 && g_engine[0].dma_arvalid && g_engine[0].dma_arready) begin
    automatic longint line = tb_qpc_base() + longint'(reuse_watch_qpn) * REFUSE_LINE_BYTES;
    if (longint'(g_engine[0].dma_araddr) >= line &&
        longint'(g_engine[0].dma_araddr) < line + REFUSE_LINE_BYTES) begin
      reuse_line_reads.push_back(cycle);
    end
  end
end

function automatic int reads_between(input longint from, input longint to);
  int count = 0;
  foreach (reuse_line_reads[i]) begin
    if (reuse_line_reads[i] >= from && reuse_line_reads[i] < to) count++;
  end
  return count;
endfunction

task automatic reuse_round(input int round, inout int peer);
  int mtu_code = int'($urandom % 3);
  int mtu = 1024 << mtu_code;
  int sent_target = 1 + int'($urandom % REUSE_MAX_SENT);
  int next_peer = REUSE_PEER_QPN + round + 1;
  int waited = 0;
  longint sent_before;
  longint destroy_start;
  longint destroy_done;
  longint ring_cycle;
  longint done_cycle;
  logic [15:0] counters[$] = {REG_RETX_PACKETS, REG_TIMEOUTS};
  logic [31:0] start_counts[$];
  logic [31:0] end_counts[$];
  string what = $sformatf("round %0d", round);

  // Send twelve WRITEs into a link that delivers nothing
  $display("tb: %s: QP 0x%04h to peer 0x%04h, MTU %0d, twelve WRITEs unanswered", what,
           REUSE_QPN, peer, mtu);
  tb_link_config(0, 1000, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  for (int k = 0; k < REUSE_FIRST_WQES; k++) begin
    post_write(0, REUSE_QPN, 1 + int'($urandom % (3 * mtu)), WQE_WRITE, RING_NONE);
  end
  sent_before = refuse_requests.exists(peer) ? refuse_requests[peer] : 0;
  ring_sq(0, REUSE_QPN);

  // Keep only the order of the old connection's entries, and let its targets hold any value
  tb_lenient(0, REUSE_QPN);
  tb_lenient(1, peer);
  relax(1, peer);
  refuse_forget(0, REUSE_QPN);

  // Retire the QP once some of its packets have left
  while ((refuse_requests.exists(peer) ? refuse_requests[peer] : 0) - sent_before <
         longint'(sent_target) && waited < REUSE_SENT_LIMIT) begin
    wait_cycles(1);
    waited++;
  end
  check(waited < REUSE_SENT_LIMIT, $sformatf("%s: %0d packets left within %0d cycles", what,
                                             sent_target, REUSE_SENT_LIMIT));
  $display("tb: %s: %0d packets left, MODIFY to RESET at cycle %0d", what,
           refuse_requests[peer] - sent_before, cycle);
  modify_state(0, REUSE_QPN, REUSE_RESET_STATE);

  // Destroy it well after every timer of the old connection has expired
  wait_cycles(REUSE_DESTROY_DELAY);
  reuse_watch_qpn = REUSE_QPN;
  destroy_start = cycle;
  qp_command(0, REUSE_QPN, QP_DESTROY);
  destroy_done = cycle;
  $display("tb: %s: DESTROY from cycle %0d to %0d", what, destroy_start, destroy_done);

  // Write the whole line again with a new peer, PSNs and send queue
  connect(0, REUSE_QPN, next_peer, 0, mtu_code, -1, -1, 7, -1, REUSE_TIMEOUT_TICKS);
  tb_link_config(0, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);
  reg_read_list(0, counters, start_counts);
  for (int k = 0; k < REUSE_SECOND_WQES; k++) begin
    post_write(0, REUSE_QPN, 1 + int'($urandom % (3 * mtu)), WQE_WRITE, RING_NONE);
  end
  ring_cycle = cycle;
  ring_sq(0, REUSE_QPN);
  $display("tb: %s: line written again for peer 0x%04h, four WRITEs rung at cycle %0d", what,
           next_peer, ring_cycle);
  wait_step($sformatf("%s: reused QP", what), REUSE_BOUND);
  done_cycle = cycle;
  reg_read_list(0, counters, end_counts);

  // Check the line reads, the bound and that nothing was sent again
  foreach (reuse_line_reads[i]) begin
    if (reuse_line_reads[i] >= destroy_start) begin
      $display("tb: %s: QP 0x%04h line read at cycle %0d", what, REUSE_QPN, reuse_line_reads[i]);
    end
  end
  check(reads_between(destroy_start, ring_cycle) == 0, $sformatf(
        "%s: QP 0x%04h line read %0d times between the DESTROY at cycle %0d and the reuse doorbell at cycle %0d, with no packet, doorbell or timer expiry of the QP then",
        what, REUSE_QPN, reads_between(destroy_start, ring_cycle), destroy_start, ring_cycle));
  check(reads_between(ring_cycle, done_cycle + 1) >= 1, $sformatf(
        "%s: QP 0x%04h line read after the reuse doorbell", what, REUSE_QPN));
  check(end_counts[0] == start_counts[0] && end_counts[1] == start_counts[1], $sformatf(
        "%s: reused QP runs clean (RETX_PACKETS +%0d, TIMEOUTS +%0d)", what, end_counts[0] - start_counts[0],
        end_counts[1] - start_counts[1]));
  $display("tb: %s: four WRITEs complete %0d cycles after the doorbell, bound %0d", what,
           done_cycle - ring_cycle, REUSE_BOUND);
  reuse_watch_qpn = -1;
  quiesce(1000);
  peer = next_peer;
endtask

task automatic test_qp_retire_reuse();
  int rounds = sized(4, 2);
  int peer = REUSE_PEER_QPN;
  void'($value$plusargs("reuse_rounds=%d", rounds));
  reset_both();
  check_pool_registers();
  setup_engines();
  connect(0, REUSE_QPN, peer, 0, 0, -1, -1, 7, -1, REUSE_TIMEOUT_TICKS);
  engine_enable(0);
  engine_enable(1);
  for (int round = 0; round < rounds; round++) reuse_round(round, peer);
  check_pools_full("after the reused QP");
  final_checks();
endtask
`TB_REGISTER_TEST(qp_retire_reuse)
