// SEND receive testbench: sequence tracker and receive WQE buffer

module tb_recv_send;
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
  import gdr_recv_pkg::*;

  localparam int QPS = 20;
  localparam int FIRST_RANDOM_QP = 4;
  localparam int MESSAGES = 24;
  localparam int MEM_LATENCY = 60;
  localparam int MTU = 1024;
  localparam int CYCLES = 400_000;
  localparam logic [ADDR_W-1:0] RQ_BASE = 64'h0000_0040_0000_0000;

  logic   clk;
  logic   rst_n;
  longint cycle;

  tb_clock #(
      .NAME           ("tb_recv_send"),
      .WATCHDOG_CYCLES(CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // Sequence tracker ports
  logic                                                exec_valid;
  gdr_pa_exec_t                                        exec;
  gdr_rsp_t                                            rsp_next;
  logic                                                exec_ready;
  logic                                                exec_queue_ready;
  logic                                                exec_place_ready;
  logic                                                place_valid;
  gdr_place_req_t                                      place;
  logic                                                ack_valid;
  gdr_ack_req_t                                        ack;
  logic                                                cpl_valid;
  logic                                                cpl_ready;
  gdr_cpl_req_t                                        cpl;
  logic                                                advance_valid;
  gdr_pa_op_t                                          advance;
  logic                                                err_valid;
  gdr_pb_op_t                                          err;
  logic           [              7:0]                  counts;
  logic                                                fetch_valid;
  rq_fetch_t                                           fetch;
  logic                                                fetch_room;
  logic                                                len_valid;
  logic           [  RQ_HANDLE_W-1:0]                  len_handle;
  logic           [       MLEN_W-1:0]                  len;
  logic                                                read_valid;
  logic           [  RQ_HANDLE_W-1:0]                  read_handle;
  rq_wqe_t                                             read_wqe;
  logic           [RQ_FREE_LANES-1:0]                  free_valid;
  logic           [RQ_FREE_LANES-1:0][RQ_HANDLE_W-1:0] free_handle;
  logic                                                rd_req_valid;
  logic                                                rd_req_ready;
  gdr_dma_req_t                                        rd_req;
  logic                                                rd_data_valid;
  gdr_dma_rdata_t                                      rd_data;
  logic                                                rwqe_valid;
  logic                                                rwqe_ready;
  gdr_pa_op_t                                          rwqe;
  logic                                                cmd_flush_valid;
  logic           [        QPN_W-1:0]                  cmd_flush_qpn;
  logic                                                cmd_flush_room;

  // Translations of the placed tickets: known as soon as handed out, unless
  // a case holds them
  logic           [     TICKET_W-1:0]                  known_ticket;
  logic                                                known_hold;
  logic           [     TICKET_W-1:0]                  known_held;
  logic                                                xlate_fail_valid;
  logic           [     TICKET_W-1:0]                  xlate_fail_ticket;
  logic           [        QPN_W-1:0]                  xlate_fail_qpn;
  logic           [              7:0]                  xlate_fail_status;

  assign known_ticket = known_hold ? known_held : u_seq.u_track.ticket_q;

  gdr_rsp_seq u_seq (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctx_rspseq_exec_valid     (exec_valid),
      .ctx_rspseq_exec           (exec),
      .rspseq_ctx_rsp_next       (rsp_next),
      .rspseq_ctx_exec_ready     (exec_queue_ready),
      .rspseq_ctx_place_ready    (exec_place_ready),
      .ctx_rspseq_cmd_flush_valid(cmd_flush_valid),
      .ctx_rspseq_cmd_flush_qpn  (cmd_flush_qpn),
      .regs_ack_count            (8'd1),
      .regs_cnp_interval         (32'd100),
      .regs_tick_count           (32'(cycle)),
      .rspseq_place_req_valid    (place_valid),
      .rspseq_place_req_ready    (1'b1),
      .rspseq_place_req          (place),
      .place_rspseq_known_ticket (known_ticket),
      .place_rspseq_fail_valid   (xlate_fail_valid),
      .place_rspseq_fail_ticket  (xlate_fail_ticket),
      .place_rspseq_fail_qpn     (xlate_fail_qpn),
      .place_rspseq_fail_status  (xlate_fail_status),
      .rspseq_ackgen_req_valid   (ack_valid),
      .rspseq_ackgen_req_ready   (1'b1),
      .rspseq_ackgen_req         (ack),
      .ackgen_rspseq_arm_credit  (1'b0),
      .rspseq_cpl_req_valid      (cpl_valid),
      .rspseq_cpl_req_ready      (cpl_ready),
      .rspseq_cpl_req            (cpl),
      .rspseq_ctx_advance_valid  (advance_valid),
      .rspseq_ctx_advance_ready  (1'b1),
      .rspseq_ctx_advance        (advance),
      .rspseq_ctx_err_valid      (err_valid),
      .rspseq_ctx_err_ready      (1'b1),
      .rspseq_ctx_err            (err),
      .rspseq_regs_drop_window   (counts[0]),
      .rspseq_regs_duplicate     (counts[1]),
      .rspseq_regs_drop_qp_state (counts[2]),
      .rspseq_regs_drop_no_bitmap(counts[3]),
      .rspseq_regs_drop_resource (counts[4]),
      .rspseq_regs_drop_rnr      (counts[5]),
      .rspseq_regs_access_err    (counts[6]),
      .rspseq_regs_qp_error      (counts[7]),
      .recv_rq_fetch_valid       (fetch_valid),
      .recv_rq_fetch             (fetch),
      .rq_recv_fetch_room        (fetch_room),
      .rq_recv_len_valid         (len_valid),
      .rq_recv_len_handle        (len_handle),
      .rq_recv_len               (len),
      .recv_rq_read_valid        (read_valid),
      .recv_rq_read_handle       (read_handle),
      .rq_recv_read_wqe          (read_wqe),
      .recv_rq_free_valid        (free_valid),
      .recv_rq_free_handle       (free_handle)
  );

  // Offer every kind only while all of its queues have room
  assign exec_ready = exec_queue_ready && exec_place_ready;

  gdr_recv_queue u_rq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_rq_fetch_valid  (fetch_valid),
      .seq_rq_fetch        (fetch),
      .rq_seq_fetch_room   (fetch_room),
      .ctx_rq_flush_valid  (cmd_flush_valid),
      .ctx_rq_flush_qpn    (cmd_flush_qpn),
      .rq_ctx_flush_room   (cmd_flush_room),
      .rq_seq_len_valid    (len_valid),
      .rq_seq_len_handle   (len_handle),
      .rq_seq_len          (len),
      .seq_rq_read_valid   (read_valid),
      .seq_rq_read_handle  (read_handle),
      .rq_seq_read_wqe     (read_wqe),
      .seq_rq_free_valid   (free_valid),
      .seq_rq_free_handle  (free_handle),
      .rq_dma_rd_req_valid (rd_req_valid),
      .rq_dma_rd_req_ready (rd_req_ready),
      .rq_dma_rd_req       (rd_req),
      .dma_rq_rd_data_valid(rd_data_valid),
      .dma_rq_rd_data      (rd_data),
      .rq_ctx_rwqe_valid   (rwqe_valid),
      .rq_ctx_rwqe_ready   (rwqe_ready),
      .rq_ctx_rwqe         (rwqe)
  );

  int passed;
  int failed;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("tb_recv_send: FAIL %s at cycle %0d", what, cycle);
    end
  endtask

  // Receive WQEs in host memory: buffer, length and key derived from QP and index
  int wqe_len[QPS][int];

  function automatic logic [ADDR_W-1:0] wqe_slot(int q, int index);
    return RQ_BASE + ADDR_W'(q) * 64'h10_0000 + ADDR_W'((index % 16) * 64);
  endfunction

  function automatic gdr_recv_wqe_t wqe_of(int q, int index);
    gdr_recv_wqe_t wqe;
    wqe = '0;
    wqe.addr = 64'h0000_0100_0000_0003 + 64'(q) * 64'h1_0000_0000 + 64'(index) * 64'h10_0000;
    wqe.len = wqe_len[q].exists(index) ? 32'(wqe_len[q][index]) : 32'd5000;
    wqe.lkey = 32'h0040_0000 + 32'(q * 4096 + index);
    wqe.index = 16'(index);
    return wqe;
  endfunction

  // Host memory: WQE reads answered in order after a fixed latency
  typedef struct {
    longint            due;
    logic [ADDR_W-1:0] addr;
  } read_t;

  read_t reads[$];
  int    reads_seen;

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      read_t read;
      read.due  = cycle + MEM_LATENCY;
      read.addr = rd_req.addr;
      reads.push_back(read);
      reads_seen++;
    end
  end

  always @(negedge clk) begin
    rd_data_valid <= 1'b0;
    if (reads.size() != 0 && reads[0].due <= cycle) begin
      read_t read;
      int q;
      int slot;
      read = reads.pop_front();
      q = int'((read.addr - RQ_BASE) >> 20);
      slot = int'(read.addr[9:6]);
      rd_data_valid <= 1'b1;
      rd_data.data  <= DATA_W'(wqe_of(q, int'(rq_fetch_index[q][slot])));
      rd_data.last  <= 1'b1;
      rd_data.err   <= read_fails[q];
    end
  end

  // QPs whose receive WQE reads get an error response
  bit read_fails[QPS];

  // The ring slot of a read names its index; the bench remembers the latest
  // index fetched for each slot, which is unique within four of the consumer
  int rq_fetch_index[QPS][16];

  always @(posedge clk) begin
    if (rst_n && fetch_valid) begin
      for (int k = 0; k < int'(fetch.count); k++) begin
        int index;
        index = int'(16'(fetch.first + 16'(k)));
        rq_fetch_index[fetch.qpn][index%16] = index;
      end
    end
  end

  // Contexts as the cache holds them
  gdr_cfg_t cfg_mem[QPS];
  gdr_rsp_t rsp_mem[QPS];
  gdr_pa_op_t script[$];
  int psn_next[QPS];
  int ssn_next[QPS];
  int posted[QPS];

  // Expected outputs
  gdr_place_req_t exp_place[$];
  gdr_cpl_req_t exp_cpl[$];
  logic [7:0] exp_nak[$];
  int places_seen;
  int cpls_seen;

  // Lanes taken by SENDs that wait for their receive WQE
  int parks_seen;

  // Packet events ahead of every client, as the cache issues them under a flood
  bit parser_first;

  // Cycles from the execute stage of a SEND's last packet to its completion
  // request, counted while the flood runs, two of them in the completion
  // order queue
  localparam int CPL_LATENCY = 5;
  localparam int CPL_BURST = 40;
  localparam int COUNT_W = 6;
  longint end_seen[$];
  int latency_worst;

  always @(posedge clk) begin
    if (rst_n && parser_first && exec_valid && exec.op.kind == PA_RX &&
        gdr_op_is_last(exec.op.rx.opcode) && exec.op.rx.kind == RXE_FULL) begin
      end_seen.push_back(cycle);
    end
    if (rst_n && parser_first && cpl_valid && end_seen.size() != 0) begin
      longint latency;
      latency = cycle - end_seen.pop_front();
      if (int'(latency) > latency_worst) latency_worst = int'(latency);
    end
  end

  always @(posedge clk) if (rst_n && exec_valid && u_seq.park_take) parks_seen++;

  // Packets dropped by placement requests, and drops counted for the QP state
  int drops_seen[QPS];
  int qp_state_drops;

  always @(posedge clk) begin
    if (rst_n && place_valid && place.kind == PL_DROP) drops_seen[place.qpn]++;
    if (rst_n && counts[2]) qp_state_drops++;
  end

  // ACKs and NAKs by QP
  gdr_ack_req_t acks_of[QPS][$];

  always @(posedge clk) begin
    if (rst_n && ack_valid && ack.opcode == OP_ACK && int'(ack.qpn) < QPS) begin
      acks_of[ack.qpn].push_back(ack);
    end
  end

  // Requester bitmap releases sent to pipeline B, by QP
  int releases_seen[QPS];

  always @(posedge clk) begin
    if (rst_n && err_valid && err.kind == PB_RELEASE) releases_seen[err.qpn]++;
  end

  // Completions handed over since the completion port last stalled
  int cpl_drained;
  longint cpl_last_cycle;

  always @(posedge clk) begin
    if (rst_n && cpl_valid && cpl_ready) begin
      cpl_drained++;
      cpl_last_cycle = cycle;
    end
  end

  // Execute one operation a cycle, with the cache's write-back in place
  always @(negedge clk) begin
    exec_valid <= 1'b0;
    rwqe_ready <= 1'b0;
    if (rst_n && exec_ready) begin
      gdr_pa_op_t op;
      bit have;
      have = 0;
      if (parser_first && script.size() != 0) begin
        op   = script.pop_front();
        have = 1;
      end else if (advance_q.size() != 0) begin
        op   = advance_q.pop_front();
        have = 1;
      end else if (rwqe_valid) begin
        op = rwqe;
        rwqe_ready <= 1'b1;
        have = 1;
      end else if (script.size() != 0) begin
        op   = script.pop_front();
        have = 1;
      end
      if (have) begin
        exec_valid <= 1'b1;
        exec.slot <= SLOT_W'(op.qpn);
        exec.op <= op;
        exec.cfg <= cfg_mem[op.qpn];
        exec.rsp <= rsp_mem[op.qpn];
      end
    end
  end

  gdr_pa_op_t advance_q[$];


  // Take the next state before the edge moves the units' own registers
  always @(posedge clk) begin
    if (rst_n && exec_valid) rsp_mem[exec.op.qpn] = rsp_next;
  end

  // Collect the outputs
  always @(posedge clk) begin
    if (rst_n) begin
      if (advance_valid) advance_q.push_back(advance);
      if (place_valid && place.kind == PL_PLACE && random_mode) begin
        random_place();
      end else if (place_valid && place.kind == PL_PLACE) begin
        gdr_place_req_t want;
        places_seen++;
        check(exp_place.size() != 0, "placement was expected");
        if (exp_place.size() != 0) begin
          want = exp_place.pop_front();
          check(
              place.qpn == want.qpn && place.vaddr == want.vaddr && place.key == want.key &&
                    place.pay_len == want.pay_len && place.local_write == want.local_write,
              $sformatf(
              "placement of QP %0d at %h key %h len %0d, expected %h key %h len %0d",
              place.qpn,
              place.vaddr,
              place.key,
              place.pay_len,
              want.vaddr,
              want.key,
              want.pay_len
              ));
        end
      end
      if (cpl_valid && cpl_ready && random_mode) begin
        random_cpl();
      end else if (cpl_valid && cpl_ready) begin
        gdr_cpl_req_t want;
        cpls_seen++;
        check(exp_cpl.size() != 0, "completion was expected");
        if (exp_cpl.size() != 0) begin
          want = exp_cpl.pop_front();
          check(cpl.cqn == want.cqn && cpl.cqe == want.cqe && cpl.fenced == want.fenced, $sformatf(
                "completion of QP %0d index %0d status %0d len %0d, expected %0d %0d %0d",
                cpl.cqe.qpn,
                cpl.cqe.wqe_index,
                cpl.cqe.status,
                cpl.cqe.byte_len,
                want.cqe.wqe_index,
                want.cqe.status,
                want.cqe.byte_len
                ));
        end
      end
      if (ack_valid && random_mode) begin
        random_ack();
      end else if (ack_valid && ack.syndrome != SYN_ACK && ack.opcode == OP_ACK) begin
        check(exp_nak.size() != 0 && ack.syndrome == exp_nak[0], $sformatf(
              "NAK syndrome %0d", ack.syndrome));
        if (exp_nak.size() != 0) void'(exp_nak.pop_front());
      end
    end
  end

  // Random traffic: a sender per QP that goes back on every NAK and after a
  // quiet time, and a checker that every packet lands exactly once
  bit random_mode;
  int psn0[QPS];
  int pkt_ssn[QPS][$];
  int pkt_offset[QPS][$];
  int pkt_len[QPS][$];
  logic [7:0] pkt_opcode[QPS][$];
  int pkt_placed[QPS][$];
  int msg_len[QPS][$];
  logic [31:0] msg_imm[QPS][$];
  int send_ptr[QPS];
  int acked[QPS];
  int cpl_next[QPS];
  longint hold_until[QPS];
  longint last_move[QPS];
  int random_naks;
  int random_resends;

  task automatic random_place();
    int q;
    int ssn;
    int offset;
    int k;
    bit found;
    q = int'((place.key - 32'h0040_0000) >> 12);
    ssn = int'(place.key[11:0]);
    found = 0;
    if (q < FIRST_RANDOM_QP || ssn >= MESSAGES) begin
      check(0, $sformatf("placement with key %h names no random message", place.key));
      return;
    end
    offset = int'(place.vaddr - wqe_of(q, ssn).addr);
    for (k = 0; k < pkt_ssn[q].size(); k++) begin
      if (pkt_ssn[q][k] == ssn && pkt_offset[q][k] == offset) begin
        found = 1;
        break;
      end
    end
    check(found && pkt_len[q][k] == int'(place.pay_len) && place.local_write, $sformatf(
          "QP %0d placement of message %0d offset %0d length %0d", q, ssn, offset, place.pay_len));
    if (found) pkt_placed[q][k]++;
  endtask

  task automatic random_cpl();
    int q;
    int m;
    q = int'(cpl.cqe.qpn);
    m = cpl_next[q];
    check(q >= FIRST_RANDOM_QP && m < MESSAGES && cpl.cqe.status == CQS_OK, $sformatf(
          "QP %0d completion status %0d", q, cpl.cqe.status));
    if (q < FIRST_RANDOM_QP || m >= MESSAGES) return;
    check(cpl == recv_cpl_ticket(q, m, cpl.ticket), $sformatf(
          "QP %0d completion index %0d len %0d, expected message %0d of %0d bytes",
          q,
          cpl.cqe.wqe_index,
          cpl.cqe.byte_len,
          m,
          msg_len[q][m]
          ));
    cpl_next[q]++;
    last_move[q] = cycle;
  endtask

  function automatic gdr_cpl_req_t recv_cpl_ticket(int q, int m, logic [TICKET_W-1:0] ticket);
    gdr_cpl_req_t c;
    bit imm;
    imm = pkt_opcode[q][last_packet(q, m)] inside {OP_SEND_LAST_IMM, OP_SEND_ONLY_IMM};
    c = recv_cpl(q, m, CQS_OK, msg_len[q][m], imm, msg_imm[q][m]);
    c.ticket = ticket;
    return c;
  endfunction

  function automatic int last_packet(int q, int m);
    for (int k = pkt_ssn[q].size() - 1; k >= 0; k--) if (pkt_ssn[q][k] == m) return k;
    return 0;
  endfunction

  task automatic random_ack();
    int q;
    int k;
    q = int'(ack.qpn);
    if (q < FIRST_RANDOM_QP || ack.opcode != OP_ACK) return;
    k = int'(24'(ack.cum_psn + 24'd1 - 24'(psn0[q])));
    if (k > acked[q] && k <= pkt_ssn[q].size()) begin
      acked[q] = k;
      last_move[q] = cycle;
    end
    if (ack.syndrome != SYN_ACK) begin
      random_naks++;
      k = int'(24'(ack.nak_psn - 24'(psn0[q])));
      if (k < send_ptr[q]) send_ptr[q] = k;
      if (ack.syndrome == SYN_NAK_RNR) hold_until[q] = cycle + 150;
    end
  endtask

  task automatic random_setup();
    for (int q = FIRST_RANDOM_QP; q < QPS; q++) begin
      psn0[q] = psn_next[q];
      for (int m = 0; m < MESSAGES; m++) begin
        int length;
        int count;
        bit imm;
        length = $urandom_range(0, 3) == 0 ? $urandom_range(1, 100) : $urandom_range(1, 3500);
        imm = $urandom_range(0, 1);
        count = (length + MTU - 1) / MTU;
        msg_len[q].push_back(length);
        msg_imm[q].push_back($urandom);
        for (int i = 0; i < count; i++) begin
          pkt_ssn[q].push_back(m);
          pkt_offset[q].push_back(i * MTU);
          pkt_len[q].push_back(i == count - 1 ? length - i * MTU : MTU);
          pkt_opcode[q].push_back(send_opcode(i, count, imm));
          pkt_placed[q].push_back(0);
        end
      end
    end
  endtask

  // Send one packet of a random QP, ring a doorbell now and then
  task automatic random_step();
    int q;
    int k;
    q = $urandom_range(FIRST_RANDOM_QP, QPS - 1);
    if (posted[q] < MESSAGES && posted[q] - cpl_next[q] < 10 && $urandom_range(0, 19) == 0) begin
      script.push_back(doorbell(q, 1 + $urandom_range(0, MESSAGES - 1 - posted[q]) % 3));
    end
    if (cycle - last_move[q] > 600 && acked[q] < pkt_ssn[q].size()) begin
      send_ptr[q]  = acked[q];
      last_move[q] = cycle;
      random_resends++;
    end
    k = send_ptr[q];
    if (k < pkt_ssn[q].size() && cycle >= hold_until[q] && script.size() < 6) begin
      push_packet(send_packet(
                  q,
                  psn0[q] + k,
                  pkt_opcode[q][k],
                  pkt_ssn[q][k],
                  pkt_offset[q][k],
                  pkt_len[q][k],
                  msg_imm[q][pkt_ssn[q][k]]
                  ));
      send_ptr[q]++;
    end
  endtask

  task automatic random_traffic();
    int waited;
    bit done;
    random_setup();
    random_mode = 1;
    waited = 0;
    done = 0;
    while (!done && waited < 300_000) begin
      @(negedge clk);
      waited++;
      random_step();
      done = 1;
      for (int q = FIRST_RANDOM_QP; q < QPS; q++) done = done && (cpl_next[q] == MESSAGES);
    end
    repeat (200) @(negedge clk);
    for (int q = FIRST_RANDOM_QP; q < QPS; q++) begin
      check(cpl_next[q] == MESSAGES, $sformatf(
            "QP %0d completed %0d of %0d messages", q, cpl_next[q], MESSAGES));
      for (int k = 0; k < pkt_ssn[q].size(); k++) begin
        check(pkt_placed[q][k] == 1, $sformatf(
              "QP %0d packet %0d placed %0d times", q, k, pkt_placed[q][k]));
      end
    end
    random_mode = 0;
    $display("tb_recv_send: random traffic done at cycle %0d, %0d NAKs, %0d quiet resends", cycle,
             random_naks, random_resends);
  endtask

  // Stimulus
  function automatic gdr_cfg_t fresh_cfg(int q);
    gdr_cfg_t cfg;
    cfg = '0;
    cfg.state = QPS_READY;
    cfg.mtu = MTU_1K;
    cfg.rq_cqn = 8'(10 + q);
    cfg.rq_log_size = 8'd4;
    cfg.rq_base = RQ_BASE + ADDR_W'(q) * 64'h10_0000;
    cfg.pd = 16'(q);
    return cfg;
  endfunction

  function automatic gdr_pa_op_t doorbell(int q, int count);
    gdr_pa_op_t op;
    posted[q] += count;
    op = '0;
    op.kind = PA_RQ_DB;
    op.qpn = QPN_W'(q);
    op.aux = AUX_W'(16'(posted[q]));
    return op;
  endfunction

  function automatic gdr_pa_op_t send_packet(int q, int psn, logic [7:0] opcode, int ssn,
                                             int offset, int length, logic [31:0] imm);
    gdr_pa_op_t op;
    op = '0;
    op.kind = PA_RX;
    op.qpn = QPN_W'(q);
    op.rx.kind = RXE_FULL;
    op.rx.pay_len = PLEN_W'(length);
    op.rx.opcode = opcode;
    op.rx.ack_req = gdr_op_is_last(opcode);
    op.rx.qpn = QPN_W'(q);
    op.rx.psn = PSN_W'(psn);
    op.rx.ext.send.ssn = 32'(ssn);
    op.rx.ext.send.offset = 32'(offset);
    op.rx.ext.send.imm = imm;
    op.rx.crc_ok = 1'b1;
    op.rx.mac_ok = 1'b1;
    return op;
  endfunction

  function automatic gdr_pa_op_t error_event(int q);
    gdr_pa_op_t op;
    op = '0;
    op.kind = PA_ERROR;
    op.qpn = QPN_W'(q);
    op.aux = AUX_W'(CQS_REMOTE_ACCESS);
    return op;
  endfunction

  function automatic gdr_pa_op_t release_op(int q);
    gdr_pa_op_t op;
    op = '0;
    op.kind = PA_RELEASE;
    op.qpn = QPN_W'(q);
    return op;
  endfunction

  // Write the line again, as software does before it brings a QP back
  task automatic fresh_line(int q);
    check(u_rq.free_q == '1, $sformatf("no receive WQE entry held before QP %0d is written", q));
    cfg_mem[q] = fresh_cfg(q);
    rsp_mem[q] = '0;
    rsp_mem[q].epsn = 24'(psn_next[q]);
    posted[q] = 0;
    ssn_next[q] = 0;
  endtask

  // A WRITE of one packet at a PSN, with its placement
  function automatic gdr_pa_op_t write_at(int q, int psn, int length);
    gdr_pa_op_t op;
    gdr_place_req_t p;
    op = send_packet(q, psn, OP_WRITE_ONLY, 0, 0, length, 0);
    op.rx.ext = '0;
    op.rx.ext.write.raddr = 64'h0000_0300_0000_0000 + 64'(q) * 64'h1_0000_0000 + 64'(psn) * 64'h1000;
    op.rx.ext.write.rkey = 32'h0050_0000 + 32'(q);
    op.rx.ext.write.msg_len = 32'(length);
    p = '0;
    p.qpn = QPN_W'(q);
    p.vaddr = op.rx.ext.write.raddr;
    p.key = op.rx.ext.write.rkey;
    p.pay_len = PLEN_W'(length);
    exp_place.push_back(p);
    return op;
  endfunction

  // A WRITE with immediate of one packet at a PSN; its completion is returned
  // for the moment ePSN passes it
  function automatic gdr_cpl_req_t write_imm_at(int q, int psn, int length);
    gdr_pa_op_t op;
    op = write_at(q, psn, length);
    op.rx.opcode = OP_WRITE_ONLY_IMM;
    op.rx.ext.write.imm = 32'(psn);
    script.push_back(op);
    return write_imm_cpl(q, length, op.rx.ext.write.imm);
  endfunction

  // Completion of a WRITE with immediate
  function automatic gdr_cpl_req_t write_imm_cpl(int q, int length, logic [31:0] imm);
    gdr_cpl_req_t c;
    c = '0;
    c.cqn = cfg_mem[q].rq_cqn;
    c.cqe.opcode = WQE_WRITE_IMM;
    c.cqe.status = CQS_OK;
    c.cqe.recv = 1'b1;
    c.cqe.imm_valid = 1'b1;
    c.cqe.qpn = 32'(q);
    c.cqe.byte_len = 32'(length);
    c.cqe.imm = imm;
    c.fenced = 1'b1;
    return c;
  endfunction

  // A WRITE whose translation fails, then a WRITE with immediate. When
  // another error of the QP comes first, its NAK names ePSN and covers the
  // WRITE, so it is dropped, and the failure's error event finds the QP in
  // error and sends nothing.
  task automatic translation_failure(int q, bit other_first);
    int base;
    logic [TICKET_W-1:0] ticket;
    bit covered;
    gdr_cpl_req_t failed_cpl;
    int cpls_before;
    fresh_line(q);
    cfg_mem[q].remote_write = 1'b1;
    base = psn_next[q];
    acks_of[q].delete();
    cpls_before = cpls_seen;

    // Both wait for their translations, and the completion behind the
    // failed WRITE carries its status
    ticket = u_seq.u_track.ticket_q;
    known_held = ticket;
    known_hold = 1'b1;
    script.push_back(write_at(q, base, 100));
    failed_cpl = write_imm_at(q, base + 1, 100);
    failed_cpl.cqe.status = 8'(CQS_LOCAL_ACCESS);
    failed_cpl.cqe.byte_len = '0;
    failed_cpl.cqe.imm_valid = 1'b0;
    failed_cpl.cqe.imm = '0;
    repeat (60) @(negedge clk);
    check(acks_of[q].size() == 0 && rsp_mem[q].epsn == 24'(base + 2) && cpls_seen == cpls_before,
          "ePSN moved, and no ACK or completion left while the translations were unknown");
    exp_cpl.push_back(failed_cpl);

    // The first fails, then the second is known
    xlate_fail_valid = 1'b1;
    xlate_fail_ticket = ticket;
    xlate_fail_qpn = QPN_W'(q);
    xlate_fail_status = 8'(CQS_LOCAL_ACCESS);
    known_held = ticket + 1'b1;
    if (other_first) begin
      parser_first = 1;
      script.push_back(error_event(q));
    end
    @(negedge clk);
    xlate_fail_valid = 1'b0;
    known_held = ticket + 2'd2;
    wait (script.size() == 0);
    parser_first = 0;
    if (!other_first) exp_nak.push_back(SYN_NAK_ACCESS);
    run_until_quiet("failed translation");
    known_hold = 1'b0;
    covered = 0;
    foreach (acks_of[q][i]) begin
      if (!gdr_psn_before(acks_of[q][i].cum_psn, PSN_W'(base))) covered = 1;
    end
    check(!covered, "no ACK or NAK covers the WRITE whose translation failed");
    if (other_first) begin
      check(acks_of[q].size() == 0, $sformatf("no answer after the other error (%0d answers)",
            acks_of[q].size()));
    end else begin
      check(acks_of[q].size() == 1 && acks_of[q][0].syndrome == SYN_NAK_ACCESS &&
            acks_of[q][0].nak_psn == PSN_W'(base) && acks_of[q][0].cum_psn == PSN_W'(base - 1),
            $sformatf("one access NAK names the failed WRITE (%0d answers, the first names %h)",
            acks_of[q].size(), acks_of[q].size() != 0 ? acks_of[q][0].nak_psn : 24'h0));
    end
    check(rsp_mem[q].error, "the QP is in error");
    psn_next[q] = base + 2;
  endtask

  // A single-packet WRITE with immediate in order, with its placement and completion
  task automatic write_imm_message(int q, int length);
    exp_cpl.push_back(write_imm_at(q, psn_next[q]++, length));
  endtask

  // A three-packet SEND whose first packet is lost: the other two wait ahead
  // of ePSN in a bitmap, and the message end holds a record
  task automatic send_behind_hole(int q);
    int ssn;
    ssn = ssn_next[q]++;
    script.push_back(send_packet(q, psn_next[q] + 1, OP_SEND_MIDDLE, ssn, 1024, 1024, 0));
    expect_place(q, ssn, 1024, 1024);
    script.push_back(send_packet(q, psn_next[q] + 2, OP_SEND_LAST, ssn, 2048, 10, 0));
    expect_place(q, ssn, 2048, 10);
  endtask

  // Post receive WQEs and leave a hole, so that the QP holds an entry of
  // every pool
  task automatic hold_pools(int q, int wqes);
    script.push_back(doorbell(q, wqes));
    run_until_quiet($sformatf("prefetch QP %0d", q));
    send_behind_hole(q);
    run_until_quiet($sformatf("holes on QP %0d", q));
    check(rsp_mem[q].bitmap_valid && rsp_mem[q].rq_loaded != '0 && u_rq.free_q != '1 &&
          u_seq.rspseq_regs_free_msg_ends != END_COUNT_W'(END_RECORDS), $sformatf(
          "QP %0d holds a bitmap, a message-end record and loaded WQEs", q));
  endtask

  // Every pool of the responder reads full
  task automatic check_pools_full(string phase);
    repeat (4) @(negedge clk);
    check(u_seq.rspseq_regs_free_bitmaps == (BMP_W + 1)'(BITMAPS), $sformatf(
          "%s: %0d of %0d bitmaps free", phase, u_seq.rspseq_regs_free_bitmaps, BITMAPS));
    check(u_seq.rspseq_regs_free_msg_ends == END_COUNT_W'(END_RECORDS), $sformatf(
          "%s: %0d of %0d message-end records free", phase, u_seq.rspseq_regs_free_msg_ends,
          END_RECORDS));
    check(u_rq.free_q == '1, $sformatf("%s: every receive WQE entry free", phase));
  endtask

  function automatic logic [7:0] send_opcode(int index, int count, bit imm);
    if (count == 1) return imm ? OP_SEND_ONLY_IMM : OP_SEND_ONLY;
    if (index == 0) return OP_SEND_FIRST;
    if (index == count - 1) return imm ? OP_SEND_LAST_IMM : OP_SEND_LAST;
    return OP_SEND_MIDDLE;
  endfunction

  // Expected placement of one packet, from the WQE the message uses
  task automatic expect_place(int q, int ssn, int offset, int length);
    gdr_place_req_t p;
    gdr_recv_wqe_t  wqe;
    wqe = wqe_of(q, ssn);
    p = '0;
    p.qpn = QPN_W'(q);
    p.vaddr = wqe.addr + 64'(offset);
    p.key = wqe.lkey;
    p.pay_len = PLEN_W'(length);
    p.local_write = 1'b1;
    exp_place.push_back(p);
  endtask

  function automatic gdr_cpl_req_t recv_cpl(int q, int index, int status, int length, bit imm,
                                            logic [31:0] imm_data);
    gdr_cpl_req_t c;
    c = '0;
    c.cqn = cfg_mem[q].rq_cqn;
    c.cqe.opcode = status == CQS_OK ? (imm ? WQE_SEND_IMM : WQE_SEND) : 8'hFF;
    c.cqe.status = 8'(status);
    c.cqe.recv = 1'b1;
    c.cqe.imm_valid = status == CQS_OK && imm;
    c.cqe.qpn = 32'(q);
    c.cqe.wqe_index = 16'(index);
    c.cqe.byte_len = status == CQS_OK ? 32'(length) : 32'd0;
    c.cqe.imm = status == CQS_OK && imm ? imm_data : 32'd0;
    c.fenced = status == CQS_OK;
    return c;
  endfunction

  // A packet of four beats or more gives a HEAD and a TAIL
  task automatic push_packet(gdr_pa_op_t op);
    gdr_pa_op_t tail;
    if (op.rx.pay_len < PLEN_W'(150)) begin
      script.push_back(op);
      return;
    end
    tail = op;
    op.rx.kind = RXE_HEAD;
    tail.rx.kind = RXE_TAIL;
    script.push_back(op);
    script.push_back(tail);
  endtask

  // A single-packet SEND dropped for a WQE still being fetched: no NAK until
  // a WQE arrives, then one sequence NAK. The PSN and sequence number stay
  // for the copy the requester sends again.
  task automatic send_refused(int q, int length);
    script.push_back(send_packet(q, psn_next[q], OP_SEND_ONLY, ssn_next[q], 0, length, 0));
    exp_nak.push_back(SYN_NAK_SEQ);
  endtask

  // A SEND message sent in order, split in MTU packets
  task automatic send_message(int q, int length, bit imm, bit expect_ok = 1);
    int count;
    int ssn;
    logic [31:0] imm_data;
    count = (length + MTU - 1) / MTU;
    if (count == 0) count = 1;
    ssn = ssn_next[q]++;
    imm_data = $urandom;
    for (int i = 0; i < count; i++) begin
      int part;
      part = (i == count - 1) ? length - i * MTU : MTU;
      push_packet(send_packet(
                  q, psn_next[q]++, send_opcode(i, count, imm), ssn, i * MTU, part, imm_data));
      if (expect_ok) expect_place(q, ssn, i * MTU, part);
    end
    if (expect_ok) exp_cpl.push_back(recv_cpl(q, ssn, CQS_OK, length, imm, imm_data));
  endtask

  task automatic run_until_quiet(string phase, int limit = 20000);
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 200 && waited < limit) begin
      @(negedge clk);
      waited++;
      if (script.size() == 0 && !exec_valid && reads.size() == 0 && !rwqe_valid &&
          advance_q.size() == 0)
        quiet++;
      else quiet = 0;
    end
    check(exp_place.size() == 0, $sformatf("%s: every placement seen", phase));
    check(exp_cpl.size() == 0, $sformatf("%s: every completion seen", phase));
    check(exp_nak.size() == 0, $sformatf("%s: every NAK seen", phase));
    $display("tb_recv_send: %s done at cycle %0d, %0d placements, %0d completions", phase, cycle,
             places_seen, cpls_seen);
  endtask

  initial begin
    rst_n = 1'b0;
    exec_valid = 1'b0;
    exec = '0;
    rd_req_ready = 1'b1;
    cmd_flush_valid = 1'b0;
    cmd_flush_qpn = '0;
    known_hold = 1'b0;
    known_held = '0;
    xlate_fail_valid = 1'b0;
    xlate_fail_ticket = '0;
    xlate_fail_qpn = '0;
    xlate_fail_status = '0;
    cpl_ready = 1'b1;
    parser_first = 0;
    for (int q = 0; q < QPS; q++) begin
      cfg_mem[q] = fresh_cfg(q);
      rsp_mem[q] = '0;
      rsp_mem[q].epsn = 24'(100 * q);
      psn_next[q] = 100 * q;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    $display("tb_recv_send: six receive WQEs, then back-to-back SENDs of 1 to 3 packets");
    script.push_back(doorbell(0, 6));
    run_until_quiet("prefetch");
    check(reads_seen == 4, $sformatf("the doorbell fetched %0d WQEs, expected 4", reads_seen));
    send_message(0, 1, 0);
    send_message(0, 1024, 1);
    send_message(0, 2500, 0);
    send_message(0, 3072, 1);
    send_message(0, 77, 0);
    run_until_quiet("back-to-back");
    check(reads_seen == 6, $sformatf("completions fetched the last two WQEs, %0d reads", reads_seen
          ));
    check(parks_seen == 1, $sformatf(
          "the fifth SEND waited in a lane for its WQE (%0d lanes taken)", parks_seen));

    $display("tb_recv_send: one more SEND, on the last WQE");
    send_message(0, 1025, 1);
    run_until_quiet("last WQE");
    check(rsp_mem[0].rq_consumer == 16'd6 && rsp_mem[0].expected_ssn == 32'd6,
          "six receive WQEs completed");
    check(!rsp_mem[0].park_valid, "no lane held after the stream");

    $display("tb_recv_send: twelve SENDs back to back on twelve WQEs, split ones among them");
    parks_seen = 0;
    script.push_back(doorbell(0, 12));
    for (int i = 0; i < 12; i++) send_message(0, (i % 3 == 1) ? 1500 : 1 + 40 * i, i % 2);
    run_until_quiet("stream");
    check(parks_seen != 0, $sformatf("SENDs of the stream waited in a lane (%0d times)",
          parks_seen));
    check(rsp_mem[0].rq_consumer == 16'd18 && !rsp_mem[0].park_valid && u_seq.u_park.taken_q == '0,
          "every WQE of the stream completed and the lane is free");

    $display("tb_recv_send: a SEND with no posted WQE gets an RNR NAK");
    script.push_back(send_packet(0, psn_next[0], OP_SEND_ONLY, ssn_next[0], 0, 40, 0));
    exp_nak.push_back(SYN_NAK_RNR);
    run_until_quiet("RNR");

    $display("tb_recv_send: the same SEND once a WQE is posted");
    script.push_back(doorbell(0, 1));
    run_until_quiet("posted");
    send_message(0, 40, 0);
    run_until_quiet("after RNR");

    $display("tb_recv_send: an error while SENDs wait drops the waiting packets");
    parks_seen = 0;
    script.push_back(doorbell(0, 6));
    run_until_quiet("prefetch for the error case");
    for (int i = 0; i < 6; i++) send_message(0, 300, 0, i < 4);
    script.push_back(error_event(0));
    exp_nak.push_back(SYN_NAK_ACCESS);
    exp_cpl.push_back(recv_cpl(0, 23, CQS_FLUSHED, 0, 0, 0));
    exp_cpl.push_back(recv_cpl(0, 24, CQS_FLUSHED, 0, 0, 0));
    run_until_quiet("error while waiting");
    check(parks_seen == 1 && !rsp_mem[0].park_valid && u_seq.u_park.taken_q == '0,
          "the waiting SENDs took a lane and gave it back");

    $display("tb_recv_send: a middle packet ahead of ePSN is placed out of order");
    script.push_back(doorbell(1, 2));
    run_until_quiet("prefetch QP 1");
    begin
      int ssn;
      ssn = ssn_next[1]++;
      push_packet(send_packet(1, psn_next[1] + 1, OP_SEND_MIDDLE, ssn, 1024, 1024, 0));
      expect_place(1, ssn, 1024, 1024);
      run_until_quiet("ahead");
      push_packet(send_packet(1, psn_next[1], OP_SEND_FIRST, ssn, 0, 1024, 0));
      expect_place(1, ssn, 0, 1024);
      script.push_back(send_packet(1, psn_next[1] + 2, OP_SEND_LAST, ssn, 2048, 10, 0));
      expect_place(1, ssn, 2048, 10);
      exp_cpl.push_back(recv_cpl(1, ssn, CQS_OK, 2058, 0, 0));
      psn_next[1] += 3;
      run_until_quiet("out of order");
    end

    $display("tb_recv_send: a SEND past its buffer fails and the queue is flushed");
    wqe_len[2][0] = 100;
    script.push_back(doorbell(2, 3));
    run_until_quiet("prefetch QP 2");
    push_packet(send_packet(2, psn_next[2], OP_SEND_ONLY, 0, 0, 200, 0));
    exp_nak.push_back(SYN_NAK_INVALID);
    exp_cpl.push_back(recv_cpl(2, 0, CQS_REMOTE_INVALID, 0, 0, 0));
    exp_cpl.push_back(recv_cpl(2, 1, CQS_FLUSHED, 0, 0, 0));
    exp_cpl.push_back(recv_cpl(2, 2, CQS_FLUSHED, 0, 0, 0));
    run_until_quiet("overrun");

    $display("tb_recv_send: a WQE posted after the error is flushed at its doorbell");
    script.push_back(doorbell(2, 1));
    exp_cpl.push_back(recv_cpl(2, 3, CQS_FLUSHED, 0, 0, 0));
    run_until_quiet("doorbell in error");

    $display("tb_recv_send: an error event flushes a QP with WQEs fetched and in flight");
    script.push_back(doorbell(3, 9));
    script.push_back(error_event(3));
    exp_nak.push_back(SYN_NAK_ACCESS);
    for (int i = 0; i < 9; i++) exp_cpl.push_back(recv_cpl(3, i, CQS_FLUSHED, 0, 0, 0));
    run_until_quiet("error flush");

    $display("tb_recv_send: an error event flushes the loaded WQE that QP 1 still holds");
    script.push_back(error_event(1));
    exp_nak.push_back(SYN_NAK_ACCESS);
    exp_cpl.push_back(recv_cpl(1, 1, CQS_FLUSHED, 0, 0, 0));
    run_until_quiet("loaded flush");
    check(u_rq.free_q == '1, "every buffer entry free after the directed cases");

    $display("tb_recv_send: random SENDs on %0d QPs that share the buffer", QPS - FIRST_RANDOM_QP);
    random_traffic();
    check(u_rq.free_q == '1, "every buffer entry free at the end");
    $display("tb_recv_send: a receive WQE read that fails moves the QP to error");
    read_fails[4] = 1;
    script.push_back(doorbell(4, 2));
    exp_nak.push_back(SYN_NAK_ACCESS);
    exp_cpl.push_back(recv_cpl(4, int'(rsp_mem[4].rq_producer), CQS_DMA_ERROR, 0, 0, 0));
    exp_cpl.push_back(recv_cpl(4, int'(rsp_mem[4].rq_producer + 16'd1), CQS_FLUSHED, 0, 0, 0));
    run_until_quiet("read error");
    check(rsp_mem[4].error && u_rq.free_q == '1, "QP in error and every buffer entry free");

    $display("tb_recv_send: a flood of SENDs ahead of every client operation");
    for (int q = 6; q < 16; q++) begin
      psn_next[q] = psn0[q] + pkt_ssn[q].size();
      ssn_next[q] = MESSAGES;
      script.push_back(doorbell(q, 2));
    end
    run_until_quiet("prefetch for the flood");
    parser_first = 1;
    latency_worst = 0;
    for (int q = 6; q < 16; q++) begin
      send_message(q, 20, 0);
      send_message(q, 30, 1);
    end
    run_until_quiet("flood");
    parser_first = 0;
    check(latency_worst <= CPL_LATENCY && end_seen.size() == 0, $sformatf(
          "every completion left %0d cycles after its packet at most (worst %0d)", CPL_LATENCY,
          latency_worst));

    $display("tb_recv_send: a MODIFY to ERROR flushes the posted WQEs at once");
    script.push_back(doorbell(5, 6));
    run_until_quiet("prefetch QP 5");
    cfg_mem[5].state = QPS_ERROR;
    for (int i = 0; i < 6; i++) begin
      exp_cpl.push_back(recv_cpl(5, int'(rsp_mem[5].rq_consumer + 16'(i)), CQS_FLUSHED, 0, 0, 0));
    end
    check(cmd_flush_room, "the flush queue has a place for the MODIFY");
    cmd_flush_valid <= 1'b1;
    cmd_flush_qpn   <= QPN_W'(5);
    @(negedge clk);
    cmd_flush_valid <= 1'b0;
    run_until_quiet("MODIFY to ERROR");
    check(u_rq.free_q == '1, "every buffer entry free after the MODIFY");

    $display("tb_recv_send: a release of a destroyed QP gives back its bitmap, record and WQEs");
    hold_pools(6, 4);
    script.push_back(release_op(6));
    run_until_quiet("release of QP 6");
    check(!rsp_mem[6].bitmap_valid && rsp_mem[6].rq_loaded == '0 &&
          rsp_mem[6].rq_prefetch == rsp_mem[6].rq_consumer, "QP 6 line names no pool entry");
    check(releases_seen[6] == 0, "a release in pipeline A sends nothing to pipeline B");
    check_pools_full("release");

    $display("tb_recv_send: a MODIFY to RESET gives back the pools at once");
    hold_pools(7, 3);
    cfg_mem[7].state = QPS_RESET;
    cmd_flush_valid <= 1'b1;
    cmd_flush_qpn   <= QPN_W'(7);
    @(negedge clk);
    cmd_flush_valid <= 1'b0;
    run_until_quiet("MODIFY to RESET");
    check(!rsp_mem[7].bitmap_valid && rsp_mem[7].rq_loaded == '0, "QP 7 line names no pool entry");
    check(releases_seen[7] == 1, $sformatf(
          "one requester bitmap release sent to pipeline B for QP 7 (%0d)", releases_seen[7]));
    check_pools_full("MODIFY to RESET");

    $display("tb_recv_send: a burst of WRITEs with immediate fills the completion queue, then stops");
    cfg_mem[8].remote_write = 1'b1;
    cpl_ready = 1'b0;
    for (int i = 0; i < CPL_BURST; i++) write_imm_message(8, 16 + i);
    while (script.size() != 0 || exec_valid) begin
      @(negedge clk);
      if (!exec_ready && script.size() != 0) break;
    end
    repeat (40) @(negedge clk);
    check(u_seq.cpl_fill >= COUNT_W'(32 - 15), $sformatf(
          "the completion queue filled while the port stalled (%0d held)", u_seq.cpl_fill));
    begin
      longint resumed;
      cpl_drained = 0;
      resumed = cycle;
      cpl_ready = 1'b1;
      run_until_quiet("completion drain");
      $display("tb_recv_send: %0d completions handed over, the last %0d cycles after the port freed",
               cpl_drained, cpl_last_cycle - resumed);
      check(cpl_drained == CPL_BURST && (cpl_last_cycle - resumed) <= longint'(CPL_BURST + CPL_LATENCY),
            $sformatf("%0d of %0d completions handed over, the last %0d cycles after the port freed",
            cpl_drained, CPL_BURST, cpl_last_cycle - resumed));
    end
    $display("tb_recv_send: a SEND waits in its lane while its line fails to fill");
    begin
      int q;
      int parks_before;
      int drops_before;
      int waited;
      q = 9;
      parks_before = parks_seen;
      drops_before = qp_state_drops;
      drops_seen[q] = 0;
      script.push_back(doorbell(q, 1));
      send_message(q, 1124, 0, 0);
      waited = 0;
      while (parks_seen == parks_before && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      check(parks_seen == parks_before + 1 && rsp_mem[q].rq_loaded == '0,
            "the SEND took a lane while its WQE was read");

      // The line reads as zeros, so the returned WQE meets a QP in RESET
      cfg_mem[q] = '0;
      rsp_mem[q] = '0;
      run_until_quiet("failed fill under a waiting SEND");
      check(u_seq.u_park.taken_q == '0, "the lane of the failed QP is free");
      check(drops_seen[q] == 2 && qp_state_drops == drops_before + 2, $sformatf(
            "both packets dropped for the QP state (%0d drops, %0d counted)", drops_seen[q],
            qp_state_drops - drops_before));
      check(u_rq.free_q == '1, "the returned WQE gave its buffer entry back");

      // Write the line again and post a WQE, as software brings the QP back
      cfg_mem[q] = fresh_cfg(q);
      rsp_mem[q].epsn = 24'(psn_next[q]);
      posted[q] = 0;
      ssn_next[q] = 0;
      script.push_back(doorbell(q, 1));
      run_until_quiet("fetch after the line is written again");
      send_message(q, 700, 0);
      run_until_quiet("SEND after the line is written again");
    end

    $display("tb_recv_send: a SEND end that finds no message-end record leaves no trace in RSP");
    begin
      int q;
      int base;
      gdr_cpl_req_t held[$];
      gdr_pa_op_t send_op;
      gdr_pa_op_t tail_op;
      q = 0;
      fresh_line(q);
      cfg_mem[q].remote_write = 1'b1;
      base = psn_next[q];
      script.push_back(doorbell(q, 1));
      run_until_quiet("prefetch for the refused SEND end");

      // Eight WRITEs with immediate behind a hole hold the QP's eight records
      for (int i = 1; i <= 8; i++) held.push_back(write_imm_at(q, base + i, 20 + i));
      run_until_quiet("eight message ends ahead");
      check(
          rsp_mem[q].bitmap_valid && u_seq.rspseq_regs_free_msg_ends ==
                END_COUNT_W'(END_RECORDS - 8),
          "QP 0 holds eight message-end records");

      // The SEND end behind them is refused at its HEAD
      send_op = send_packet(q, base + 9, OP_SEND_ONLY, 0, 0, 600, 0);
      send_op.rx.kind = RXE_HEAD;
      tail_op = send_op;
      tail_op.rx.kind = RXE_TAIL;
      script.push_back(send_op);
      exp_nak.push_back(SYN_NAK_SEL);
      run_until_quiet("SEND end refused");
      check(
          !rsp_mem[q].head_accepted && rsp_mem[q].rq_end_held == '0 &&
                rsp_mem[q].rq_consumer == 16'd0,
          $sformatf(
          "the refused HEAD left no trace in RSP (accepted %0d, ends held %b)",
          rsp_mem[q].head_accepted,
          rsp_mem[q].rq_end_held
          ));
      script.push_back(tail_op);
      run_until_quiet("TAIL of the refused SEND end");

      // A FULL SEND end is refused the same way
      script.push_back(send_packet(q, base + 9, OP_SEND_ONLY, 0, 0, 40, 0));
      exp_nak.push_back(SYN_NAK_SEL);
      run_until_quiet("FULL SEND end refused");
      check(rsp_mem[q].rq_end_held == '0 && rsp_mem[q].rq_consumer == 16'd0,
            "the refused FULL SEND end left no message end held");

      // The hole fills, ePSN passes the eight, and the SEND sent again in
      // order completes its receive WQE once
      script.push_back(write_at(q, base, 16));
      while (held.size() != 0) exp_cpl.push_back(held.pop_front());
      run_until_quiet("hole filled");
      check(rsp_mem[q].epsn == 24'(base + 9) && rsp_mem[q].rq_consumer == 16'd0,
            "ePSN stops at the refused SEND end and its WQE waits");
      psn_next[q] = base + 9;
      ssn_next[q] = 0;
      send_message(q, 600, 0);
      run_until_quiet("SEND end sent again");
      check(rsp_mem[q].rq_consumer == 16'd1 && !rsp_mem[q].bitmap_valid,
            "the SEND completed its receive WQE once");
    end

    $display("tb_recv_send: a HEAD that only joins a lane behind a replayed HEAD is not executed");
    begin
      int q;
      int ssn;
      int base;
      q = 1;
      fresh_line(q);
      base = psn_next[q];
      ssn = ssn_next[q]++;
      parks_seen = 0;
      script.push_back(doorbell(q, 1));
      push_packet(send_packet(q, base, OP_SEND_FIRST, ssn, 0, 1024, 0));
      expect_place(q, ssn, 0, 1024);
      push_packet(send_packet(q, base + 1, OP_SEND_MIDDLE, ssn, 1024, 1024, 0));
      expect_place(q, ssn, 1024, 1024);
      expect_place(q, ssn, 2048, 300);
      exp_cpl.push_back(recv_cpl(q, ssn, CQS_OK, 2348, 0, 0));
      psn_next[q] = base + 3;
      fork
        begin
          @(posedge clk iff (exec_valid && exec.op.kind == PA_RX && exec.op.qpn == QPN_W'(q) &&
                             exec.op.aux[PARK_AUX_REPLAY] && exec.op.rx.kind == RXE_HEAD));
          parser_first = 1;
          push_packet(send_packet(q, base + 2, OP_SEND_LAST, ssn, 2048, 300, 0));
          wait (script.size() == 0);
          @(negedge clk);
          parser_first = 0;
        end
      join_none
      run_until_quiet("new HEAD behind a replayed HEAD");
      check(parks_seen == 1 && !rsp_mem[q].park_valid && rsp_mem[q].rq_consumer == 16'd1,
            "the SEND waited in one lane and completed its WQE");
    end

    $display("tb_recv_send: a WRITE whose translation fails is never acknowledged, and its NAK names it");
    translation_failure(2, 0);
    $display("tb_recv_send: the same, with another error of the QP executed first");
    translation_failure(3, 1);

    $display("tb_recv_send: %0d WQE reads, %0d placements, %0d completions", reads_seen,
             places_seen, cpls_seen);
    $display("tb_recv_send: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
