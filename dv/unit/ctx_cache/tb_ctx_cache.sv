// Context cache testbench

module tb_ctx_cache;

  import gdr_pkg::*;
  import gdr_ctx_pkg::*;

  localparam int ISSUE_TO_EXEC = 4;
  localparam int HOT_QPS = 24;
  localparam int COLD_SETS = 12;
  localparam int BURST_OPS = 16;
  localparam longint WATCHDOG = 3_000_000;
  localparam logic [ADDR_W-1:0] QPC_BASE = 64'h0000_0040_0000_0000;

  // Kinds of bench operations
  localparam int K_CLIENT = 0;
  localparam int K_HEAD = 1;
  localparam int K_TAIL = 2;
  localparam int K_FULL = 3;

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME("tb_ctx_cache"),
      .WATCHDOG_CYCLES(WATCHDOG)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // ------------------------------------------------------------ DUT ports

  logic ctx_init_done;
  logic rx_valid, rx_ready;
  gdr_rx_checked_t rx_event;
  logic pa_valid[PA_CLIENTS];
  logic pa_ready[PA_CLIENTS];
  gdr_pa_op_t pa_op[PA_CLIENTS];
  logic pb_valid[PB_CLIENTS];
  logic pb_ready[PB_CLIENTS];
  gdr_pb_op_t pb_op[PB_CLIENTS];
  logic a_exec_valid;
  gdr_pa_exec_t a_exec;
  gdr_rsp_t a_next;
  gdr_rec_t a_exec_rec;
  gdr_rec_t a_rec_next;
  logic a_exec_ready;
  logic a_place_ready;
  logic a_spare_ready;
  logic cmd_flush_valid;
  logic [QPN_W-1:0] cmd_flush_qpn;
  logic flush_room;
  logic b_exec_valid;
  logic b_exec_failed;
  gdr_pb_exec_t b_exec;
  gdr_req_t sched_next, retx_next;
  logic sched_ready, retx_ready;
  logic retx_client_ready, retx_run_ready;
  logic wb_valid;
  logic [SLOT_W-1:0] wb_slot;
  logic [QPN_W-1:0] wb_qpn;
  gdr_req_t wb_req;
  logic pin_valid;
  logic [SLOT_W-1:0] pin_slot;
  logic pin_set;
  logic evict_valid, evict_ready;
  logic [SLOT_W-1:0] evict_slot;
  logic cmd_valid, cmd_ready;
  gdr_qp_cmd_e cmd;
  logic [QPN_W-1:0] cmd_qpn;
  logic cmd_done, cmd_err;
  logic drop_valid, drop_ready;
  gdr_place_req_t drop;
  logic [1:0] cnt_hit, cnt_miss;
  logic cnt_evict, cnt_wb, cnt_drop_pool, cnt_drop_miss, cnt_drop_fill, cnt_dma_err;
  logic rd_req_valid, rd_req_ready;
  gdr_dma_req_t rd_req;
  logic rd_data_valid;
  gdr_dma_rdata_t rd_data;
  logic wr_req_valid, wr_req_ready;
  gdr_dma_req_t wr_req;
  logic wr_data_valid, wr_data_ready;
  gdr_dma_wdata_t wr_data;
  logic wr_done_valid, wr_done_err;
  logic fill_err_valid;
  logic [QPN_W-1:0] fill_err_qpn;

  gdr_ctx_cache u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctx_init_done             (ctx_init_done),
      .regs_ctx_qpc_base         (QPC_BASE),
      .rx_ctx_event_valid        (rx_valid),
      .rx_ctx_event_ready        (rx_ready),
      .rx_ctx_event              (rx_event),
      .pa_client_valid           (pa_valid),
      .pa_client_ready           (pa_ready),
      .pa_client_op              (pa_op),
      .pb_client_valid           (pb_valid),
      .pb_client_ready           (pb_ready),
      .pb_client_op              (pb_op),
      .ctx_rspseq_exec_valid     (a_exec_valid),
      .ctx_rspseq_exec           (a_exec),
      .ctx_rspseq_exec_rec       (a_exec_rec),
      .rspseq_ctx_rsp_next       (a_next),
      .rspseq_ctx_rec_next       (a_rec_next),
      .rspseq_ctx_exec_ready     (a_exec_ready),
      .rspseq_ctx_place_ready    (a_place_ready),
      .rspseq_ctx_spare_ready    (a_spare_ready),
      .ctx_rspseq_cmd_flush_valid(cmd_flush_valid),
      .ctx_rspseq_cmd_flush_qpn  (cmd_flush_qpn),
      .rq_ctx_flush_room         (flush_room),
      .ctx_exec_b_valid          (b_exec_valid),
      .ctx_exec_b                (b_exec),
      .ctx_exec_b_failed         (b_exec_failed),
      .sched_ctx_req_next        (sched_next),
      .sched_ctx_exec_ready      (sched_ready),
      .retx_ctx_req_next         (retx_next),
      .retx_ctx_exec_ready       (retx_ready),
      .retx_ctx_client_ready     (retx_client_ready),
      .retx_ctx_run_ready        (retx_run_ready),
      .ctx_sched_wb_valid        (wb_valid),
      .ctx_sched_wb_slot         (wb_slot),
      .ctx_sched_wb_qpn          (wb_qpn),
      .ctx_sched_wb_req          (wb_req),
      .sched_ctx_pin_valid       (pin_valid),
      .sched_ctx_pin_slot        (pin_slot),
      .sched_ctx_pin_set         (pin_set),
      .ctx_sched_evict_req_valid (evict_valid),
      .ctx_sched_evict_req_ready (evict_ready),
      .ctx_sched_evict_req_slot  (evict_slot),
      .regs_ctx_cmd_valid        (cmd_valid),
      .regs_ctx_cmd_ready        (cmd_ready),
      .regs_ctx_cmd              (cmd),
      .regs_ctx_cmd_qpn          (cmd_qpn),
      .ctx_regs_cmd_done         (cmd_done),
      .ctx_regs_cmd_err          (cmd_err),
      .ctx_place_drop_valid      (drop_valid),
      .ctx_place_drop_ready      (drop_ready),
      .ctx_place_drop            (drop),
      .ctx_regs_hit              (cnt_hit),
      .ctx_regs_miss             (cnt_miss),
      .ctx_regs_evict            (cnt_evict),
      .ctx_regs_writeback        (cnt_wb),
      .ctx_regs_drop_pool        (cnt_drop_pool),
      .ctx_regs_drop_miss        (cnt_drop_miss),
      .ctx_regs_drop_fill        (cnt_drop_fill),
      .ctx_regs_dma_err          (cnt_dma_err),
      .ctx_regs_fill_err_valid   (fill_err_valid),
      .ctx_regs_fill_err_qpn     (fill_err_qpn),
      .ctx_dma_rd_req_valid      (rd_req_valid),
      .ctx_dma_rd_req_ready      (rd_req_ready),
      .ctx_dma_rd_req            (rd_req),
      .dma_ctx_rd_data_valid     (rd_data_valid),
      .dma_ctx_rd_data           (rd_data),
      .ctx_dma_wr_req_valid      (wr_req_valid),
      .ctx_dma_wr_req_ready      (wr_req_ready),
      .ctx_dma_wr_req            (wr_req),
      .ctx_dma_wr_data_valid     (wr_data_valid),
      .ctx_dma_wr_data_ready     (wr_data_ready),
      .ctx_dma_wr_data           (wr_data),
      .dma_ctx_wr_done_valid     (wr_done_valid),
      .dma_ctx_wr_done_err       (wr_done_err)
  );

  // ------------------------------------------------------------ checks

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_ctx_cache: FAIL at cycle %0d: %s", cycle, what);
      if (failed > 20) $fatal(1, "tb_ctx_cache: too many failures");
    end
  endfunction

  // ------------------------------------------------------------ knobs

  int mem_latency_min;
  int mem_latency_max;
  int traffic_on;
  int rx_rate;
  int client_rate;
  int exec_ready_rate;
  bit sched_hold;
  bit rspseq_hold;
  bit place_hold;

  // Keep the ID of a pipeline A client operation above the error event's aux bits
  localparam int ID_LSB = 16;
  bit retx_hold;
  bit retx_client_hold;
  int b_rx_executed;
  int a_rx_executed;
  int a_error_executed;
  int a_done_executed;
  bit rdat_done_flood;
  int dma_ready_rate;
  int pin_rate;
  int cmd_rate;
  int cold_share;
  int fill_error_rate;
  int crowd;
  int mem_hold;
  int read_gaps;

  // ------------------------------------------------------------ host memory

  logic [2559:0] host_line[int];
  int cfg_version[int];
  int cfg_done_version[int];

  function automatic logic [2559:0] line_of(int qpn);
    if (!host_line.exists(qpn)) begin
      gdr_cfg_t cfg;
      cfg = '0;
      cfg.state = QPS_READY;
      cfg.remote_qpn = 32'(qpn);
      cfg.udp_src_port = 16'(cfg_version.exists(qpn) ? cfg_version[qpn] : 0);
      host_line[qpn] = {512'(0), 1024'(0), 512'(0), cfg};
    end
    return host_line[qpn];
  endfunction

  function automatic int addr_qpn(logic [ADDR_W-1:0] addr);
    return int'((addr - QPC_BASE) >> 9);
  endfunction

  // Counters that the exec stubs step: RSP msn and REQ wqe_offset
  function automatic int host_count(int qpn, int pipe);
    logic [2559:0] line;
    gdr_rsp_t rsp;
    gdr_req_t req;
    line = line_of(qpn);
    rsp  = line[1023:512];
    req  = line[2047:1024];
    return pipe == 0 ? int'(rsp.msn) : int'(req.wqe_offset);
  endfunction

  // Reads: requests in order, data after the latency
  typedef struct {
    int            qpn;
    int            beats;
    longint        due;
    logic [2559:0] line;
    bit            err;
  } read_t;

  read_t reads[$];
  int read_beat;
  int reads_total;
  int fill_errors;

  // Directed failures: the next reads of one QP get SLVERR
  int fail_qpn;
  int fail_reads_left;

  // Lines placed failed, as the read results say
  bit failed_qp[int];
  int err_expected[$];
  int err_reported;
  int last_read_beats[int];
  int auto_recover;
  int recover_q[$];


  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      read_beat <= 0;
      rd_data_valid <= 1'b0;
      rd_req_ready <= 1'b0;
    end else begin
      rd_req_ready <= ($urandom_range(99) < dma_ready_rate);
      if (rd_req_valid && rd_req_ready) begin
        read_t r;
        r.qpn   = addr_qpn(rd_req.addr);
        r.beats = int'(rd_req.len) / BEAT_BYTES;
        r.due   = cycle + longint'($urandom_range(mem_latency_max, mem_latency_min));
        if (reads.size() > 0 && r.due < reads[$].due) r.due = reads[$].due;
        r.line = line_of(r.qpn);
        r.err  = ($urandom_range(9999) < fill_error_rate);
        if (r.qpn == fail_qpn && fail_reads_left > 0) begin
          r.err = 1'b1;
          fail_reads_left--;
        end
        reads_total++;
        check(rd_req.addr[8:0] == 0, "fill read not line aligned");
        reads.push_back(r);
      end
      rd_data_valid <= 1'b0;
      if (reads.size() > 0 && reads[0].due <= cycle && mem_hold == 0 &&
          (read_gaps == 0 || $urandom_range(
              3
          ) != 0)) begin
        rd_data_valid <= 1'b1;
        rd_data.data  <= reads[0].line[read_beat*512+:512];
        rd_data.last  <= (read_beat == reads[0].beats - 1);
        rd_data.err   <= reads[0].err;
        if (read_beat == reads[0].beats - 1) begin
          read_finished(reads[0].qpn, reads[0].beats, reads[0].err);
          read_beat <= 0;
          void'(reads.pop_front());
        end else begin
          read_beat <= read_beat + 1;
        end
      end
    end
  end

  // Writes: three beats land at once, the response follows in order
  typedef struct {
    int     qpn;
    longint due;
  } write_t;

  write_t writes[$];
  write_t write_done[$];
  logic [2047:0] write_data;
  int write_beat;
  int writebacks;
  int writebacks_of[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      writes.delete();
      write_done.delete();
      write_beat <= 0;
      wr_req_ready <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_done_valid <= 1'b0;
      wr_done_err <= 1'b0;
    end else begin
      wr_req_ready  <= ($urandom_range(99) < dma_ready_rate);
      wr_data_ready <= ($urandom_range(99) < dma_ready_rate);
      if (wr_req_valid && wr_req_ready) begin
        write_t w;
        w.qpn = addr_qpn(wr_req.addr);
        w.due = 0;
        check(wr_req.addr[8:0] == 9'd64 && wr_req.len == 13'd256, "write-back shape");
        check(!failed_qp.exists(w.qpn), $sformatf("failed line of QP 0x%0h written back", w.qpn));
        writebacks_of[w.qpn] = (writebacks_of.exists(w.qpn) ? writebacks_of[w.qpn] : 0) + 1;
        writes.push_back(w);
      end
      if (wr_data_valid && wr_data_ready) begin
        check(writes.size() > 0, "write data before its request");
        write_data[write_beat*512+:512] = wr_data.data;
        check(wr_data.last == (write_beat == 3), "write-back last beat");
        if (write_beat == 3) begin
          logic [2559:0] line;
          write_t w;
          w = writes.pop_front();
          line = line_of(w.qpn);
          line[2559:512] = write_data;
          host_line[w.qpn] = line;
          writebacks++;
          w.due = cycle + longint'($urandom_range(mem_latency_max, mem_latency_min));
          if (write_done.size() > 0 && w.due < write_done[$].due) w.due = write_done[$].due;
          write_done.push_back(w);
          write_beat <= 0;
        end else begin
          write_beat <= write_beat + 1;
        end
      end
      wr_done_valid <= 1'b0;
      if (write_done.size() > 0 && write_done[0].due <= cycle) begin
        wr_done_valid <= 1'b1;
        wr_done_err   <= 1'b0;
        void'(write_done.pop_front());
      end
    end
  end

  // Every failed read is reported once, with its QP
  always @(posedge clk) begin
    if (rst_n && fill_err_valid) begin
      err_reported++;
      if (err_expected.size() == 0) begin
        check(0, "failed read reported without one");
      end else begin
        int qpn;
        qpn = err_expected.pop_front();
        check(int'(fill_err_qpn) == qpn, $sformatf(
              "failed read reported for QP 0x%0h, expected 0x%0h", fill_err_qpn, qpn));
      end
    end
  end

  // ------------------------------------------------------------ reference of arrivals

  int unsigned next_id;
  int id_kind[int];
  int id_key[int];
  int id_cell[int];
  int id_pair[int];
  int id_version[int];
  longint id_accept[int];
  int arrivals[int][$];
  int exec_count[int];
  bit head_dropped[int];
  bit head_executed[int];
  bit tail_executed[int];
  longint exec_cycle[int];
  int exec_slot[int];
  bit drop_seen[int];
  int executed_ops;
  int dropped_packets;
  int discarded_tails;
  int skipped_heads[int];
  int client_discards;
  int failed_execs;

  function automatic int key_of(int pipe, int qpn);
    return pipe * 65536 + qpn;
  endfunction

  // A read's result decides the line the cache will hold
  function automatic void read_finished(int qpn, int beats, bit err);
    last_read_beats[qpn] = beats;
    if (err) begin
      fill_errors++;
      failed_qp[qpn] = 1'b1;
      err_expected.push_back(qpn);
      if (auto_recover != 0) recover_q.push_back(qpn);
      if (beats == 5) begin
        exec_count[key_of(0, qpn)] = 0;
        exec_count[key_of(1, qpn)] = 0;
      end
    end else if (beats == 5) begin
      failed_qp.delete(qpn);
      exec_count[key_of(0, qpn)] = host_count(qpn, 0);
      exec_count[key_of(1, qpn)] = host_count(qpn, 1);
    end
  endfunction

  function automatic void accept(int id, int pipe, int qpn);
    int key;
    key = key_of(pipe, qpn);
    id_key[id] = key;
    id_accept[id] = cycle;
    id_version[id] = cfg_done_version.exists(qpn) ? cfg_done_version[qpn] : 0;
    if (!exec_count.exists(key)) exec_count[key] = host_count(qpn, pipe);
    arrivals[key].push_back(id);
  endfunction

  // An executed operation must be the oldest one left of its QP and pipeline
  function automatic void executed(int pipe, int qpn, int id, int count, gdr_cfg_t cfg, int slot);
    int key;
    key = key_of(pipe, qpn);
    if (!arrivals.exists(key) || arrivals[key].size() == 0) begin
      check(0, $sformatf("exec of QP %0d pipe %0d with nothing waiting", qpn, pipe));
      return;
    end
    while (arrivals[key].size() > 0 && arrivals[key][0] != id) begin
      int front;
      front = arrivals[key][0];
      if (id_kind[front] == K_CLIENT) begin
        client_discards++;
        check(0, $sformatf("client op %0d of QP %0d passed by %0d", front, qpn, id));
      end else if (id_kind[front] == K_TAIL) begin
        check(head_dropped.exists(id_pair[front]), "TAIL skipped though its HEAD was kept");
        discarded_tails++;
      end else begin
        head_dropped[front]  = 1'b1;
        skipped_heads[front] = 1;
      end
      void'(arrivals[key].pop_front());
    end
    if (arrivals[key].size() == 0) begin
      check(0, $sformatf("op %0d of QP %0d executed out of order", id, qpn));
      return;
    end
    void'(arrivals[key].pop_front());
    if (id_kind[id] == K_TAIL) begin
      check(head_executed.exists(id_pair[id]), "TAIL executed without its HEAD");
    end
    if (id_kind[id] == K_HEAD) head_executed[id] = 1'b1;
    if (id_kind[id] == K_TAIL) tail_executed[id] = 1'b1;
    exec_cycle[id] = cycle;
    exec_slot[id]  = slot;
    check(!head_dropped.exists(id), "executed a dropped packet");
    check(count == exec_count[key], $sformatf(
          "QP %0d pipe %0d count %0d, expected %0d", qpn, pipe, count, exec_count[key]));
    if (cfg.state == QPS_RESET) begin
      check(failed_qp.exists(qpn) && cfg == '0, $sformatf(
            "QP 0x%0h ran on a zero line that no failed read explains", qpn));
      failed_execs++;
    end else begin
      check(!failed_qp.exists(qpn), $sformatf("QP 0x%0h ran on a normal line while failed", qpn));
      check(cfg.remote_qpn == 32'(qpn), "CFG of another QP");
      check(int'(cfg.udp_src_port) >= id_version[id], "CFG older than a finished MODIFY");
    end
    exec_count[key] = count + 1;
    executed_ops++;
  endfunction

  // ------------------------------------------------------------ exec stubs

  longint a_last_exec, b_last_exec;
  int releases_seen[2];
  longint release_exec_cycle[2];
  int a_back_to_back;

  always_comb begin
    a_next = a_exec.rsp;
    a_rec_next = a_exec_rec;
    sched_next = b_exec.req;
    sched_next.wqe_offset = b_exec.req.wqe_offset + 1;
    retx_next = b_exec.req;

    // Step a replay record with the same count, so REC travels with RSP. A
    // release of a destroyed line leaves the counts as they are.
    if (a_exec.op.kind != PA_RELEASE) begin
      a_next.msn = a_exec.rsp.msn + 1;
      a_rec_next.record[0].result = a_exec_rec.record[0].result + 1;
    end
    if (b_exec.op.kind != PB_RELEASE) retx_next.wqe_offset = b_exec.req.wqe_offset + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_exec_ready <= 1'b0;
      a_place_ready <= 1'b0;
      a_spare_ready <= 1'b0;
      sched_ready  <= 1'b0;
      retx_ready   <= 1'b0;
      retx_client_ready <= 1'b0;
      retx_run_ready <= 1'b0;
    end else begin
      bit retx_room;
      a_exec_ready <= !rspseq_hold && ($urandom_range(99) < exec_ready_rate);
      a_place_ready <= !place_hold && ($urandom_range(99) < exec_ready_rate);
      a_spare_ready <= $urandom_range(99) < exec_ready_rate;
      if (a_exec_valid && a_exec.op.kind == PA_RX) a_rx_executed++;
      if (a_exec_valid && a_exec.op.kind == PA_ERROR) a_error_executed++;
      if (a_exec_valid && a_exec.op.kind == PA_ATOMIC_DONE) a_done_executed++;
      sched_ready  <= !sched_hold && ($urandom_range(99) < exec_ready_rate);
      if (b_exec_valid && b_exec.op.kind == PB_RX) b_rx_executed++;
      retx_room = !retx_hold && ($urandom_range(99) < exec_ready_rate);
      retx_ready <= retx_room && !retx_client_hold;
      retx_client_ready <= retx_room && !retx_client_hold;
      retx_run_ready <= retx_room;
      if (a_exec_valid && a_exec.op.kind == PA_RELEASE) begin
        releases_seen[0]++;
        release_exec_cycle[0] = cycle;
      end
      if (b_exec_valid && b_exec.op.kind == PB_RELEASE) begin
        releases_seen[1]++;
        release_exec_cycle[1] = cycle;
      end
      if (a_exec_valid && a_exec.op.kind != PA_RELEASE) begin
        executed(0, int'(a_exec.op.qpn),
                 int'(a_exec.op.kind == PA_RX ? a_exec.op.rx.ext.raw[31:0] : a_exec.op.aux[ID_LSB+:32]),
                 int'(a_exec.rsp.msn), a_exec.cfg, int'(a_exec.slot));
        check(a_exec.slot[SLOT_W-1:WAY_W] == a_exec.op.qpn[SET_W-1:0], "slot outside the set");
        check(a_exec_rec.record[0].result == 64'(a_exec.rsp.msn), "REC arrives with its RSP");
        a_back_to_back <= (a_last_exec == cycle - 1) ? a_back_to_back + 1 : 1;
        a_last_exec <= cycle;
      end
      if (b_exec_valid && b_exec.op.kind != PB_RELEASE) begin
        executed(1, int'(b_exec.op.qpn),
                 int'(b_exec.op.kind == PB_RX ? b_exec.op.rx.ext.raw[31:0] : b_exec.op.aux[31:0]),
                 int'(b_exec.req.wqe_offset), b_exec.cfg, int'(b_exec.slot));
        b_last_exec <= cycle;
      end
    end
  end

  // Pipeline B shows each write one cycle after the execute stage
  logic b_exec_q;
  logic [SLOT_W-1:0] b_slot_q;
  logic [QPN_W-1:0] b_qpn_q;
  logic [31:0] b_count_q;

  always @(posedge clk) begin
    b_exec_q  <= rst_n && b_exec_valid;
    b_slot_q  <= b_exec.slot;
    b_qpn_q   <= b_exec.op.qpn;
    b_count_q <= b_exec.req.wqe_offset + 32'(b_exec.op.kind != PB_RELEASE);
    if (rst_n && b_exec_q) begin
      check(wb_valid && wb_slot == b_slot_q && wb_qpn == b_qpn_q && wb_req.wqe_offset == b_count_q,
            "write not shown one cycle after the execute stage");
    end
  end

  // ------------------------------------------------------------ drops

  int cell_head[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_ready <= 1'b0;
    end else begin
      drop_ready <= ($urandom_range(99) < dma_ready_rate);
      if (drop_valid && drop_ready) begin
        int ckey;
        ckey = int'(drop.qpn) * 1024 + int'(drop.head_cell);
        if (!cell_head.exists(ckey)) begin
          check(0, "drop of an unknown packet");
        end else begin
          int head;
          head = cell_head[ckey];
          check(!head_executed.exists(head), "dropped packet was executed");
          head_dropped[head] = 1'b1;
          drop_seen[head] = 1'b1;
          dropped_packets++;
        end
      end
    end
  end

  // ------------------------------------------------------------ QP choice

  function automatic int pick_qpn();
    if (crowd != 0 && $urandom_range(99) < cold_share) begin
      return int'($urandom_range(7)) * 256;
    end
    if ($urandom_range(99) < cold_share) begin
      return int'($urandom_range(255)) * 256 + int'($urandom_range(COLD_SETS - 1));
    end
    return 64 + int'($urandom_range(HOT_QPS - 1));
  endfunction

  // ------------------------------------------------------------ receive events

  typedef enum {
    RX_IDLE,
    RX_SHOW,
    RX_GAP
  } rx_state_e;

  rx_state_e rx_state;
  int rx_open_id;
  int rx_open_qpn;
  int rx_open_pipe;
  int rx_cell;
  int rx_gap;
  int rx_sent;

  function automatic gdr_rx_checked_t make_event(int id, int qpn, int pipe, gdr_rx_kind_e kind,
                                                 int cell_index);
    gdr_rx_checked_t e;
    e = '0;
    e.ev.kind = kind;
    e.ev.head_cell = CELL_W'(cell_index);
    e.ev.opcode = pipe == 0 ? OP_WRITE_ONLY : OP_ACK;
    e.ev.qpn = QPN_W'(qpn);
    e.ev.pay_len = 13'd64;
    e.ev.ext.raw[31:0] = 32'(id);
    return e;
  endfunction

  // Scripted events go out back to back while random traffic is off
  typedef struct {
    int           qpn;
    int           pipe;
    gdr_rx_kind_e kind;
  } rx_step_t;

  rx_step_t rx_script[$];
  int rx_script_head;
  int rx_last_id;
  bit rx_scripted;

  function automatic gdr_rx_checked_t next_scripted();
    rx_step_t step;
    int id;
    step = rx_script.pop_front();
    id   = int'(next_id++);
    if (step.kind == RXE_TAIL) begin
      id_kind[id] = K_TAIL;
      id_pair[id] = rx_script_head;
      return make_event(id, step.qpn, step.pipe, RXE_TAIL, rx_cell);
    end
    id_kind[id] = (step.kind == RXE_HEAD) ? K_HEAD : K_FULL;
    rx_script_head = id;
    rx_cell = (rx_cell + 1) % 1024;
    cell_head[step.qpn*1024+rx_cell] = id;
    return make_event(id, step.qpn, step.pipe, step.kind, rx_cell);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
      rx_scripted <= 1'b0;
      rx_state <= RX_IDLE;
    end else if (rx_scripted || (traffic_on == 0 && rx_state == RX_IDLE && !rx_valid &&
                                 rx_script.size() > 0)) begin
      if (rx_valid && rx_ready) begin
        rx_last_id = int'(rx_event.ev.ext.raw[31:0]);
        accept(rx_last_id, rx_event.ev.opcode == OP_ACK ? 1 : 0, int'(rx_event.ev.qpn));
        rx_sent++;
        rx_valid <= 1'b0;
        rx_scripted <= 1'b0;
      end
      if (!(rx_valid && !rx_ready) && rx_script.size() > 0) begin
        rx_event <= next_scripted();
        rx_valid <= 1'b1;
        rx_scripted <= 1'b1;
      end
    end else begin
      if (rx_valid && rx_ready) begin
        int id;
        id = int'(rx_event.ev.ext.raw[31:0]);
        accept(id, rx_event.ev.opcode == OP_ACK ? 1 : 0, int'(rx_event.ev.qpn));
        rx_sent++;
        rx_valid <= 1'b0;
        rx_state <= (rx_event.ev.kind == RXE_HEAD) ? RX_GAP : RX_IDLE;
        rx_gap   <= $urandom_range(6);
      end else if (!rx_valid) begin
        if (rx_state == RX_GAP) begin
          if (rx_gap == 0) begin
            int id;
            id = int'(next_id++);
            id_kind[id] = K_TAIL;
            id_pair[id] = rx_open_id;
            rx_event <= make_event(id, rx_open_qpn, rx_open_pipe, RXE_TAIL, rx_cell);
            rx_valid <= 1'b1;
          end else begin
            rx_gap <= rx_gap - 1;
          end
        end else if (traffic_on != 0 && $urandom_range(99) < rx_rate) begin
          int id;
          int qpn;
          int pipe;
          bit head;
          id = int'(next_id++);
          qpn = pick_qpn();
          pipe = $urandom_range(1);
          head = $urandom_range(1) == 1;
          id_kind[id] = head ? K_HEAD : K_FULL;
          rx_cell <= (rx_cell + 1) % 1024;
          cell_head[qpn*1024+(rx_cell+1)%1024] = id;
          rx_open_id <= id;
          rx_open_qpn <= qpn;
          rx_open_pipe <= pipe;
          rx_event <= make_event(id, qpn, pipe, head ? RXE_HEAD : RXE_FULL, (rx_cell + 1) % 1024);
          rx_valid <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------ client ports

  int directed_qpn;
  int directed_left;
  longint directed_accept;
  bit b_turns;
  int b_directed_qpn;
  int b_directed_left;
  longint b_directed_accept;
  int a_flood_qpn[PA_CLIENTS];
  int a_flood_left[PA_CLIENTS];
  int b_flood_qpn[PB_CLIENTS];
  int b_flood_left[PB_CLIENTS];
  int b_flood_kind[PB_CLIENTS];
  longint a_accepts[$];
  longint b_accepts[$];

  function automatic gdr_pa_op_t make_pa(int port, int id, int qpn);
    gdr_pa_op_t op;
    op = '0;
    unique case (port)
      0: op.kind = PA_ACK_FLUSH;
      1, 2: op.kind = PA_ERROR;
      default: op.kind = PA_RQ_DB;
    endcase
    op.qpn = QPN_W'(qpn);
    op.aux = AUX_W'(id) << ID_LSB;
    if (port == PA_CL_PLACE) op.aux[ERR_AUX_NAK_SPARE] = 1'b1;
    if (port == PA_CL_RDAT && rdat_done_flood) op.kind = PA_ATOMIC_DONE;
    return op;
  endfunction

  function automatic gdr_pb_op_t make_pb(int port, int id, int qpn);
    gdr_pb_op_t op;
    op = '0;
    unique case (port)
      0: op.kind = PB_SEND;
      1: op.kind = PB_TIMER;
      4: op.kind = PB_SQ_DB;
      default: op.kind = PB_ERROR;
    endcase
    if (b_flood_left[port] > 0 && b_flood_kind[port] >= 0)
      op.kind = gdr_pb_kind_e'(b_flood_kind[port]);
    op.qpn = QPN_W'(qpn);
    op.aux = AUX_W'(id);

    // Mark a send of client 0 as a missing range unless a case offers ready-set turns, because
    // a turn names a pinned QP and may not miss
    if (port == 0 && op.kind == PB_SEND && !b_turns) begin
      gdr_sched_pkg::send_aux_t send_aux;
      send_aux = '0;
      send_aux.rereq = 1'b1;
      op.aux = op.aux | AUX_W'(send_aux);
    end
    return op;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PA_CLIENTS; i++) pa_valid[i] <= 1'b0;
      for (int i = 0; i < PB_CLIENTS; i++) pb_valid[i] <= 1'b0;
    end else begin
      for (int i = 0; i < PA_CLIENTS; i++) begin
        if (pa_valid[i] && pa_ready[i]) begin
          accept(int'(pa_op[i].aux[ID_LSB+:32]), 0, int'(pa_op[i].qpn));
          if (i == 0 && directed_left > 0) begin
            directed_left   <= directed_left - 1;
            directed_accept <= cycle;
            a_accepts.push_back(cycle);
          end
          if (a_flood_left[i] > 0) a_flood_left[i] <= a_flood_left[i] - 1;
          pa_valid[i] <= 1'b0;
        end
        if (!(pa_valid[i] && !pa_ready[i])) begin
          int id;
          if (i == 0 && directed_left > (pa_valid[i] && pa_ready[i] ? 1 : 0)) begin
            id = int'(next_id++);
            id_kind[id] = K_CLIENT;
            pa_op[i] <= make_pa(i, id, directed_qpn);
            pa_valid[i] <= 1'b1;
          end else if (a_flood_left[i] > (pa_valid[i] && pa_ready[i] ? 1 : 0)) begin
            id = int'(next_id++);
            id_kind[id] = K_CLIENT;
            pa_op[i] <= make_pa(i, id, a_flood_qpn[i]);
            pa_valid[i] <= 1'b1;
          end else if (traffic_on != 0 && $urandom_range(99) < client_rate) begin
            id = int'(next_id++);
            id_kind[id] = K_CLIENT;
            pa_op[i] <= make_pa(i, id, pick_qpn());
            pa_valid[i] <= 1'b1;
          end
        end
      end
      for (int i = 0; i < PB_CLIENTS; i++) begin
        if (pb_valid[i] && pb_ready[i]) begin
          accept(int'(pb_op[i].aux[31:0]), 1, int'(pb_op[i].qpn));
          if (i == 0 && b_directed_left > 0) begin
            b_directed_left   <= b_directed_left - 1;
            b_directed_accept <= cycle;
            b_accepts.push_back(cycle);
          end
          if (b_flood_left[i] > 0) b_flood_left[i] <= b_flood_left[i] - 1;
          pb_valid[i] <= 1'b0;
        end
        if (i == 0 && !(pb_valid[i] && !pb_ready[i]) &&
            b_directed_left > (pb_valid[i] && pb_ready[i] ? 1 : 0)) begin
          int id;
          id = int'(next_id++);
          id_kind[id] = K_CLIENT;
          pb_op[i] <= make_pb(i, id, b_directed_qpn);
          pb_valid[i] <= 1'b1;
        end else if (!(pb_valid[i] && !pb_ready[i]) &&
                     b_flood_left[i] > (pb_valid[i] && pb_ready[i] ? 1 : 0)) begin
          int id;
          id = int'(next_id++);
          id_kind[id] = K_CLIENT;
          pb_op[i] <= make_pb(i, id, b_flood_qpn[i]);
          pb_valid[i] <= 1'b1;
        end else if (!(pb_valid[i] && !pb_ready[i]) && traffic_on != 0 && $urandom_range(
                99
            ) < client_rate) begin
          int id;
          id = int'(next_id++);
          id_kind[id] = K_CLIENT;
          pb_op[i] <= make_pb(i, id, pick_qpn());
          pb_valid[i] <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------ scheduler pins

  bit pinned[int];
  int evict_release[$];
  longint evict_due[$];
  int evict_requests;
  int release_delay;
  longint evict_first_cycle;
  int evict_first_slot;

  // Scripted pins, one a cycle: slot, then 1 to pin or 0 to release
  int pin_script[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_valid   <= 1'b0;
      evict_ready <= 1'b0;
      pinned.delete();
      evict_release.delete();
      evict_due.delete();
    end else begin
      pin_valid   <= 1'b0;
      evict_ready <= (release_delay != 0) || ($urandom_range(3) != 0);
      if (evict_valid && evict_ready) begin
        evict_requests++;
        if (evict_first_cycle == 0) begin
          evict_first_cycle = cycle;
          evict_first_slot  = int'(evict_slot);
        end
        evict_release.push_back(int'(evict_slot));
        evict_due.push_back(cycle + longint'(release_delay));
      end
      if (pin_script.size() >= 2) begin
        int slot;
        slot = pin_script.pop_front();
        pin_valid <= 1'b1;
        pin_slot  <= SLOT_W'(slot);
        pin_set   <= pin_script.pop_front() != 0;
      end else if (evict_release.size() > 0 && (release_delay != 0 ? evict_due[0] <= cycle :
                                                $urandom_range(
              7
          ) == 0)) begin
        // A fixed delay when the case sets one, a random one otherwise
        int slot;
        slot = evict_release.pop_front();
        void'(evict_due.pop_front());
        pin_valid <= 1'b1;
        pin_slot  <= SLOT_W'(slot);
        pin_set   <= 1'b0;
        pinned.delete(slot);
      end else if (traffic_on != 0 && $urandom_range(999) < pin_rate) begin
        int slot;
        slot = int'($urandom_range(COLD_SETS * 4 - 1));
        pin_valid <= 1'b1;
        pin_slot  <= SLOT_W'(slot);
        pin_set   <= !pinned.exists(slot);
        if (pinned.exists(slot)) pinned.delete(slot);
        else pinned[slot] = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------ QP commands

  int cmd_sent;
  int cmd_finished;
  int cmd_errors;
  int cmd_version;
  bit last_cmd_err;
  longint cmd_done_cycle;

  // Scripted commands: QPN times 4 plus the command code
  int cmd_script[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        cmd_valid <= 1'b0;
        cmd_sent++;
      end else if (!cmd_valid && cmd_sent == cmd_finished && cmd_script.size() > 0) begin
        int code;
        code = cmd_script.pop_front();
        cmd_qpn <= QPN_W'(code / 4);
        cmd <= gdr_qp_cmd_e'(code % 4);
        cmd_valid <= 1'b1;
      end else if (!cmd_valid && cmd_sent == cmd_finished && recover_q.size() > 0) begin
        // Software answers a failed line with DESTROY or a MODIFY that reads it again
        cmd_qpn <= QPN_W'(recover_q.pop_front());
        cmd <= ($urandom_range(1) == 0) ? QPC_DESTROY : QPC_MODIFY;
        cmd_valid <= 1'b1;
      end else if (!cmd_valid && cmd_sent == cmd_finished && traffic_on != 0 && $urandom_range(
              9999
          ) < cmd_rate) begin
        int qpn;
        qpn = pick_qpn();
        cmd_qpn <= QPN_W'(qpn);
        unique case ($urandom_range(
            2
        ))
          0: cmd <= QPC_LOAD;
          1: begin
            // Software changes CFG, then asks for the reload
            logic [2559:0] line;
            gdr_cfg_t cfg;
            line = line_of(qpn);
            cfg = line[511:0];
            cfg_version[qpn] = (cfg_version.exists(qpn) ? cfg_version[qpn] : 0) + 1;
            cfg.udp_src_port = 16'(cfg_version[qpn]);
            line[511:0] = cfg;
            host_line[qpn] = line;
            cmd <= QPC_MODIFY;
          end
          default: cmd <= QPC_DESTROY;
        endcase
        cmd_valid <= 1'b1;
      end
      if (cmd_done) begin
        check(cmd_sent != cmd_finished, "command done with no command outstanding");
        cmd_finished++;
        cmd_done_cycle = cycle;
        last_cmd_err   = cmd_err;
        if (cmd_err) cmd_errors++;
        if (cmd == QPC_MODIFY && !cmd_err) begin
          cfg_done_version[int'(cmd_qpn)] = cfg_version[int'(cmd_qpn)];
        end
      end
    end
  end

  // ------------------------------------------------------------ counters

  longint hits, misses, evictions, wb_pulses, drops_pool, drops_miss, drops_fill;

  always @(posedge clk) begin
    if (rst_n) begin
      hits += longint'(cnt_hit);
      misses += longint'(cnt_miss);
      evictions += longint'(cnt_evict);
      wb_pulses += longint'(cnt_wb);
      drops_pool += longint'(cnt_drop_pool);
      drops_miss += longint'(cnt_drop_miss);
      drops_fill += longint'(cnt_drop_fill);
    end
  end

  // A command's flush names a QP whose new configuration is not READY, or whose
  // MODIFY read failed and left its line as zeros in RESET
  int cmd_flushes;
  bit cmd_flush_held;
  longint cmd_flush_cycle;

  always @(posedge clk) begin
    if (rst_n && cmd_flush_valid) begin
      logic [2559:0] line;
      gdr_cfg_t cfg;
      cmd_flushes++;
      cmd_flush_cycle = cycle;
      if (rspseq_hold) cmd_flush_held = 1;
      line = line_of(int'(cmd_flush_qpn));
      cfg  = line[511:0];
      check(cfg.state != 8'(QPS_READY) || failed_qp.exists(int'(cmd_flush_qpn)), $sformatf(
            "flush of QP %0d, which stays READY", cmd_flush_qpn));
    end
  end

  // Nothing is accepted while the sweep runs
  always @(posedge clk) begin
    if (rst_n && !ctx_init_done) begin
      check(!rx_ready && !cmd_ready && !pa_ready[0] && !pb_ready[0], "ready during the sweep");
    end
  end

  // ------------------------------------------------------------ sequences

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every accepted operation has executed or been dropped
  task automatic drain(string label);
    longint start;
    int busy;
    int quiet;
    traffic_on = 0;
    start = cycle;
    do begin
      wait_cycles(64);
      busy = 0;
      foreach (arrivals[key]) begin
        for (int i = 0; i < arrivals[key].size(); i++) begin
          int id;
          id = arrivals[key][i];
          if (id_kind[id] == K_CLIENT) busy++;
          else if (id_kind[id] == K_TAIL && !head_dropped.exists(id_pair[id])) busy++;
          else if (id_kind[id] != K_TAIL && !head_dropped.exists(id)) busy++;
        end
      end
      busy += (cmd_sent != cmd_finished || cmd_valid || recover_q.size() > 0 ||
               cmd_script.size() > 0) ? 1 : 0;
      if (cycle - start > 400_000) begin
        foreach (arrivals[key]) begin
          for (int i = 0; i < arrivals[key].size(); i++) begin
            int id;
            id = arrivals[key][i];
            if (id_kind[id] != K_CLIENT && !head_dropped.exists(
                    id_kind[id] == K_TAIL ? id_pair[id] : id
                )) begin
              $display("tb_ctx_cache: left on pipe %0d QP 0x%0h: id %0d kind %0d accepted %0d",
                       key / 65536, key % 65536, id, id_kind[id], id_accept[id]);
            end
          end
        end
        for (int e = 0; e < MISS_ENTRIES; e++) begin
          $display(
              "entry %0d valid %0d active %0d qpn 0x%0h vic %0d placed %0d read_need %0d done %0d err %0d fill %0d%0d wb %0d%0d busy %0d slotv %0d",
              e, u_dut.u_miss.u_entry.e_valid[e], u_dut.u_miss.u_entry.e_active[e],
              u_dut.u_miss.u_entry.e_qpn[e], u_dut.u_miss.u_entry.e_vic_want[e],
              u_dut.u_miss.u_entry.e_placed[e], u_dut.u_miss.u_entry.e_read_need[e],
              u_dut.u_miss.u_entry.e_read_done[e], u_dut.u_miss.u_entry.e_read_err[e],
              u_dut.u_miss.u_entry.e_fill_a_done[e], u_dut.u_miss.u_entry.e_fill_b_done[e],
              u_dut.u_miss.u_entry.e_wb_a_want[e], u_dut.u_miss.u_entry.e_wb_b_want[e],
              u_dut.u_miss.u_entry.e_wb_busy[e], u_dut.u_miss.u_entry.e_slot_valid[e]);
        end
        $fatal(1, "tb_ctx_cache: %s did not drain, %0d operations left", label, busy);
      end
    end while (busy != 0);
    wait_cycles(32);

    // Let the pipelines go quiet, so a client op still on its way executes
    // before the leftovers are taken as dropped
    quiet = 0;
    for (int i = 0; i < 4000 && quiet < 200; i++) begin
      wait_cycles(1);
      quiet = (a_exec_valid || b_exec_valid || u_dut.u_miss.e_valid != '0) ? 0 : quiet + 1;
    end

    // Whatever is left must be a dropped packet
    foreach (arrivals[key]) begin
      for (int i = 0; i < arrivals[key].size(); i++) begin
        int id;
        id = arrivals[key][i];
        if (id_kind[id] == K_CLIENT) begin
          check(0, "client op left without executing");
          client_discards++;
        end else if (id_kind[id] == K_TAIL) begin
          check(head_dropped.exists(id_pair[id]), "TAIL left without a verdict");
          discarded_tails++;
        end else begin
          check(head_dropped.exists(id), "packet left without a verdict");
        end
      end
      arrivals[key].delete();
    end
    foreach (skipped_heads[id]) check(drop_seen.exists(id), "skipped HEAD never dropped");
    skipped_heads.delete();
    $display("tb_ctx_cache: %s drained at cycle %0d, %0d executed, %0d dropped", label, cycle,
             executed_ops, dropped_packets);
  endtask

  // Run traffic with one set of knobs
  task automatic traffic(string label, int cycles);
    $display("tb_ctx_cache: %s for %0d cycles", label, cycles);
    traffic_on = 1;
    wait_cycles(cycles);
    drain(label);
  endtask

  // Forget the cache after a reset; host memory holds what was written back
  task automatic resync();
    foreach (exec_count[key]) exec_count[key] = host_count(key % 65536, key / 65536);
    arrivals.delete();
    foreach (cfg_version[qpn]) cfg_done_version[qpn] = cfg_version[qpn];
    failed_qp.delete();
    err_expected.delete();
    recover_q.delete();

    // Forget a command in flight, because the reset discards it without a done
    cmd_finished = cmd_sent;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    wait_cycles(3);
    resync();
    rst_n = 1'b1;
  endtask

  // Time from acceptance to the execute stage, and back-to-back operations on one QP
  task automatic directed_latency();
    longint accept_cycle;
    int start_count;
    $display("tb_ctx_cache: latency and forwarding on QP 0x0107");
    exec_ready_rate = 100;
    directed_qpn = 32'h0107;
    directed_left = 1;
    wait_cycles(2000);
    check(directed_left == 0, "first directed op accepted");
    start_count   = executed_ops;
    directed_left = BURST_OPS;
    wait (directed_left == BURST_OPS - 1);
    accept_cycle = directed_accept;
    wait_cycles(ISSUE_TO_EXEC + 2);
    check(a_last_exec - accept_cycle >= ISSUE_TO_EXEC, "exec before its issue depth");
    wait_cycles(BURST_OPS + 8);
    check(executed_ops - start_count == BURST_OPS, "burst executed");
    check(a_back_to_back >= BURST_OPS - 1, $sformatf(
          "burst on one QP stalled: %0d back to back", a_back_to_back));
    check(directed_latency_seen == ISSUE_TO_EXEC, $sformatf(
          "issue to exec %0d cycles, expected %0d", directed_latency_seen, ISSUE_TO_EXEC));
    $display("tb_ctx_cache: hit latency %0d cycles, %0d ops back to back", directed_latency_seen,
             a_back_to_back);
  endtask

  // Measure the latency of the first burst op exactly
  int directed_latency_seen;
  longint first_burst_accept;

  always @(posedge clk) begin
    if (rst_n && pa_valid[0] && pa_ready[0] && directed_left == BURST_OPS) begin
      first_burst_accept <= cycle;
    end
    if (rst_n && a_exec_valid && first_burst_accept != 0 && directed_latency_seen == 0 &&
        int'(a_exec.op.qpn) == directed_qpn) begin
      directed_latency_seen <= int'(cycle - first_burst_accept);
    end
  end

  // An operation presented during the sweep goes in at the first cycle after it
  task automatic access_after_reset();
    longint done_cycle;
    int ready_rate;
    $display("tb_ctx_cache: access right after reset");
    traffic_on = 0;

    // Hold the execute stage ready, which a client op needs to issue
    ready_rate = exec_ready_rate;
    exec_ready_rate = 100;
    directed_qpn = 32'h0107;
    directed_left = 1;
    rst_n = 1'b0;
    wait_cycles(3);
    resync();
    rst_n = 1'b1;
    wait (ctx_init_done);
    done_cycle = cycle;
    wait (directed_left == 0);
    check(directed_accept == done_cycle, $sformatf(
          "first access accepted at %0d, sweep ended at %0d", directed_accept, done_cycle));
    exec_ready_rate = ready_rate;
    wait_cycles(1000);
  endtask

  // ------------------------------------------------------------ directed cases from the models

  // Pool watch: a taken count past the pool's size shows up as a wrap of the free count
  localparam int POOL_GUARD = 2;
  int pool_watch;
  int pool_overflows;
  int pool_edge_pairs;
  int pool_low;

  always @(posedge clk) begin
    if (rst_n && pool_watch != 0) begin
      int free_now;
      free_now = int'(u_dut.u_pending.pool_free);
      if (free_now > int'(POOL_ENTRIES)) pool_overflows++;
      if (free_now < pool_low) pool_low = free_now;
      if (u_dut.u_miss.a_take && u_dut.u_miss.b_take && free_now <= POOL_GUARD + 3) begin
        pool_edge_pairs++;
      end
    end
  end

  task automatic start_pool_watch();
    pool_watch = 1;
    pool_overflows = 0;
    pool_edge_pairs = 0;
    pool_low = int'(POOL_ENTRIES);
  endtask

  // Quiet, fast settings for the directed cases
  task automatic directed_setup();
    traffic_on = 0;
    exec_ready_rate = 100;
    dma_ready_rate = 100;
    mem_latency_min = 20;
    mem_latency_max = 20;
    read_gaps = 0;
    mem_hold = 0;
  endtask

  function automatic void report_case(string name, int failed_before);
    $display("tb_ctx_cache: %s %s", name, (failed == failed_before) ? "passed" : "FAILED");
  endfunction

  // One op on pipeline A to bring a QP into the cache
  task automatic load_qp(int qpn);
    int start;
    start = executed_ops;
    directed_qpn = qpn;
    directed_left = 1;
    wait (directed_left == 0);
    wait_cycles(200);
    check(executed_ops == start + 1, $sformatf("QP 0x%0h loaded", qpn));
  endtask

  task automatic wait_streams();
    longint start;
    start = cycle;
    while ((directed_left != 0 || b_directed_left != 0) && cycle - start < 200_000) wait_cycles(1);
    check(directed_left == 0 && b_directed_left == 0, "directed streams accepted");
  endtask

  // Two ops of one QP in consecutive cycles on each pipeline
  task automatic ctx_back_to_back_same_qp();
    int failed_before;
    int qpn;
    longint a_exec_q[$], b_exec_q[$];
    int a_start, b_start;
    failed_before = failed;
    qpn = 32'h00B7;
    $display("tb_ctx_cache: ctx_back_to_back_same_qp on QP 0x%0h", qpn);
    directed_setup();
    load_qp(qpn);
    b_directed_qpn  = qpn;
    b_directed_left = 1;
    wait (b_directed_left == 0);
    wait_cycles(100);
    a_start = exec_count[key_of(0, qpn)];
    b_start = exec_count[key_of(1, qpn)];

    for (int round = 0; round < 4; round++) begin
      int a_id, b_id;
      a_accepts.delete();
      b_accepts.delete();
      a_id = int'(next_id);
      directed_left = 2;
      b_directed_qpn = qpn;
      b_directed_left = 2;
      wait (directed_left == 0 && b_directed_left == 0);
      wait_cycles(ISSUE_TO_EXEC + 8);
      check(a_accepts.size() == 2 && a_accepts[1] == a_accepts[0] + 1,
            "pipeline A took both ops in consecutive cycles");
      check(b_accepts.size() == 2 && b_accepts[1] == b_accepts[0] + 1,
            "pipeline B took both ops in consecutive cycles");
      a_exec_q.delete();
      b_exec_q.delete();
      for (int id = a_id; id < int'(next_id); id++) begin
        if (exec_cycle.exists(id) && key_of(0, qpn) == id_key[id])
          a_exec_q.push_back(exec_cycle[id]);
        if (exec_cycle.exists(id) && key_of(1, qpn) == id_key[id])
          b_exec_q.push_back(exec_cycle[id]);
      end
      check(
          a_exec_q.size() == 2 && a_exec_q[1] == a_exec_q[0] + 1 &&
              a_exec_q[0] == a_accepts[0] + ISSUE_TO_EXEC,
          $sformatf("pipeline A executed the pair without a stall (%0d ops)", a_exec_q.size()));
      check(
          b_exec_q.size() == 2 && b_exec_q[1] == b_exec_q[0] + 1 &&
              b_exec_q[0] == b_accepts[0] + ISSUE_TO_EXEC,
          $sformatf("pipeline B executed the pair without a stall (%0d ops)", b_exec_q.size()));
      wait_cycles(20);
    end

    // The context after every pair holds both updates
    directed_left   = 1;
    b_directed_left = 1;
    wait (directed_left == 0 && b_directed_left == 0);
    drain("ctx_back_to_back_same_qp");
    check(exec_count[key_of(0, qpn)] == a_start + 9, "pipeline A applied every op once");
    check(exec_count[key_of(1, qpn)] == b_start + 9, "pipeline B applied every op once");
    report_case("ctx_back_to_back_same_qp", failed_before);
  endtask

  // Wait until a client stream has been held back for a while
  task automatic wait_stream_stalled(int pipe);
    int still;
    longint start;
    still = 0;
    start = cycle;
    while (still < 40 && cycle - start < 20_000) begin
      wait_cycles(1);
      if (pipe == 0) still = (pa_valid[0] && !pa_ready[0]) ? still + 1 : 0;
      else still = (pb_valid[0] && !pb_ready[0]) ? still + 1 : 0;
    end
    check(still >= 40, "client stream held back by the full pool");
  endtask

  // A parked HEAD, the pool filled behind it, then its TAIL
  task automatic ctx_tail_finds_pool_full();
    int failed_before;
    int qpn;
    int head_id, tail_id;
    longint tail_start;
    failed_before = failed;
    qpn = 32'h01C1;
    $display("tb_ctx_cache: ctx_tail_finds_pool_full on QP 0x%0h", qpn);
    directed_setup();
    start_pool_watch();
    mem_hold = 1;
    rx_script.push_back('{qpn, 0, RXE_HEAD});
    wait (rx_script.size() == 0 && !rx_valid);
    head_id = rx_last_id;
    wait_cycles(4);

    // Fill the pool from a client of pipeline A
    directed_qpn  = qpn;
    directed_left = 400;
    wait_stream_stalled(0);
    $display("tb_ctx_cache: pool at %0d free with %0d client ops parked", pool_low,
             400 - directed_left);
    check(pool_low <= POOL_GUARD + 1, $sformatf("pool filled to its edge, %0d free", pool_low));

    // The TAIL still finds its reserved entry
    tail_start = cycle;
    rx_script.push_back('{qpn, 0, RXE_TAIL});
    while (rx_valid || rx_script.size() != 0) begin
      wait_cycles(1);
      if (cycle - tail_start > 2000) break;
    end
    check(!rx_valid && rx_script.size() == 0, "TAIL accepted while the pool is full");
    tail_id = rx_last_id;
    check(id_kind[tail_id] == K_TAIL && id_pair[tail_id] == head_id, "accepted event is the TAIL");

    mem_hold = 0;
    wait_streams();
    drain("ctx_tail_finds_pool_full");
    check(!drop_seen.exists(head_id) && !head_dropped.exists(head_id), "HEAD kept");
    check(head_executed.exists(head_id), "HEAD executed");
    check(tail_executed.exists(tail_id), "TAIL committed after its HEAD");
    check(pool_overflows == 0, "pool free count within the pool");
    pool_watch = 0;
    report_case("ctx_tail_finds_pool_full", failed_before);
  endtask

  // Both pipelines allocate at the pool's edge
  task automatic ctx_pool_alloc_both_pipelines();
    int failed_before;
    int qpn_a, qpn_b;
    int a_start, b_start;
    int stream;
    failed_before = failed;
    qpn_a = 32'h01D2;
    qpn_b = 32'h02D3;
    stream = 300;
    $display("tb_ctx_cache: ctx_pool_alloc_both_pipelines on QPs 0x%0h and 0x%0h", qpn_a, qpn_b);
    directed_setup();
    start_pool_watch();
    mem_hold = 1;
    a_start = exec_count.exists(key_of(0, qpn_a)) ? exec_count[key_of(0, qpn_a)] :
        host_count(qpn_a, 0);
    b_start = exec_count.exists(key_of(1, qpn_b)) ? exec_count[key_of(1, qpn_b)] :
        host_count(qpn_b, 1);

    // Both miss in one cycle and fill the pool from both sides
    directed_qpn = qpn_a;
    b_directed_qpn = qpn_b;
    directed_left = stream;
    b_directed_left = stream;
    wait_stream_stalled(0);
    $display("tb_ctx_cache: pool at %0d free, %0d and %0d ops parked", pool_low,
             stream - directed_left, stream - b_directed_left);
    check(pool_low <= POOL_GUARD + 1, $sformatf("pool filled to its edge, %0d free", pool_low));

    // Parser events at the edge take what is left or are dropped
    for (int k = 0; k < 16; k++) begin
      rx_script.push_back('{qpn_a, 0, RXE_FULL});
      rx_script.push_back('{qpn_b, 1, RXE_FULL});
    end
    rx_script.push_back('{qpn_a, 0, RXE_HEAD});
    rx_script.push_back('{qpn_a, 0, RXE_TAIL});
    wait_cycles(200);

    // Replays free one entry a cycle while both clients and the parser take them
    mem_hold = 0;
    for (int k = 0; k < 24; k++) begin
      rx_script.push_back('{qpn_a, 0, (k % 3 == 0) ? RXE_HEAD : RXE_FULL});
      if (k % 3 == 0) rx_script.push_back('{qpn_a, 0, RXE_TAIL});
      rx_script.push_back('{qpn_b, 1, RXE_FULL});
    end
    wait_streams();
    wait (rx_script.size() == 0 && !rx_valid);
    drain("ctx_pool_alloc_both_pipelines");
    check(exec_count[key_of(0, qpn_a)] >= a_start + stream, "every client op of pipeline A ran");
    check(exec_count[key_of(1, qpn_b)] >= b_start + stream, "every client op of pipeline B ran");
    check(pool_overflows == 0, "pool free count within the pool");
    $display("tb_ctx_cache: %0d cycles with both pipelines taking at the edge, lowest free %0d",
             pool_edge_pairs, pool_low);
    check(pool_edge_pairs > 0, "both pipelines took entries in one cycle at the edge");
    pool_watch = 0;
    report_case("ctx_pool_alloc_both_pipelines", failed_before);
  endtask

  // Sends arrive while the QP's list replays after its fill
  task automatic ctx_send_behind_replaying_list();
    int failed_before;
    int qpn;
    int last_parked;
    int first_send;
    int sends_during_replay;
    longint release_cycle;
    failed_before = failed;
    qpn = 32'h01E4;
    $display("tb_ctx_cache: ctx_send_behind_replaying_list on QP 0x%0h", qpn);
    directed_setup();
    mem_hold = 1;
    for (int k = 0; k < 24; k++) begin
      rx_script.push_back('{qpn, 1, RXE_FULL});
      rx_script.push_back('{qpn, 0, RXE_FULL});
    end
    wait (rx_script.size() == 0 && !rx_valid);
    last_parked = rx_last_id;
    for (int k = last_parked; k > 0; k--) begin
      if (id_kind.exists(k) && id_key.exists(k) && id_key[k] == key_of(1, qpn)) begin
        last_parked = k;
        break;
      end
    end
    wait_cycles(20);

    // Release the fill and send on every cycle the pipeline allows
    first_send = int'(next_id);
    release_cycle = cycle;
    b_accepts.delete();
    mem_hold = 0;
    b_directed_qpn = qpn;
    b_directed_left = 120;
    wait_streams();
    drain("ctx_send_behind_replaying_list");
    check(exec_cycle.exists(last_parked), "last parked event executed");
    sends_during_replay = 0;
    foreach (b_accepts[k]) begin
      if (exec_cycle.exists(
              last_parked
          ) && b_accepts[k] < exec_cycle[last_parked] &&
              b_accepts[k] > release_cycle + mem_latency_min) begin
        sends_during_replay++;
      end
    end
    $display("tb_ctx_cache: %0d sends accepted after the fill and before the last parked op",
             sends_during_replay);
    check(sends_during_replay > 0, "sends arrived while the list replayed");
    for (int id = first_send; id < int'(next_id); id++) begin
      if (exec_cycle.exists(id) && id_key[id] == key_of(1, qpn)) begin
        check(exec_cycle[id] > exec_cycle[last_parked], "send ran after the parked events");
      end
    end
    report_case("ctx_send_behind_replaying_list", failed_before);
  endtask

  // Four pinned senders fill a set, a fifth QP of the set misses
  localparam int PIN_SET = 8'hA5;
  localparam int RELEASE_DELAY = 20;
  localparam int SLOW_RELEASE_DELAY = 300;
  localparam int BLOCK_PERIOD = 32;
  localparam int MISS_DETECT = 2;
  localparam int VICTIM_PASS = 3;
  localparam int PIN_UPDATE = 2;
  localparam int PLACE_TO_REPLAY = 12;

  // Lookup, a refused pass, the request and the stub's release, at most one pause of the
  // blocked entry, a second pass, the write-back reads and both fills, then the replay
  localparam int PIN_MISS_BOUND = MISS_DETECT + VICTIM_PASS + 1 + RELEASE_DELAY + PIN_UPDATE +
      BLOCK_PERIOD + VICTIM_PASS + PLACE_TO_REPLAY + ISSUE_TO_EXEC;

  // A release the miss retries on at once, without the pause
  localparam int SLOW_PIN_MISS_BOUND = MISS_DETECT + VICTIM_PASS + 1 + SLOW_RELEASE_DELAY +
      PIN_UPDATE + VICTIM_PASS + PLACE_TO_REPLAY + ISSUE_TO_EXEC;

  int pin_slots[4];

  // Load four senders of the set, pin them and keep them busy, with the stub releasing a pin
  // the given number of cycles after each eviction request
  task automatic pin_senders(int delay);
    directed_setup();
    release_delay = delay;
    evict_first_cycle = 0;
    for (int q = 0; q < 4; q++) begin
      load_qp(q * 256 + PIN_SET);
      pin_slots[q] = -1;
    end
    for (int q = 0; q < 4; q++) begin
      for (int k = int'(next_id) - 1; k > 0; k--) begin
        if (id_key.exists(
                k
            ) && id_key[k] == key_of(
                0, q * 256 + PIN_SET
            ) && exec_slot.exists(
                k
            )) begin
          pin_slots[q] = exec_slot[k];
          break;
        end
      end
      check(pin_slots[q] >= 0 && pin_slots[q] / WAYS == PIN_SET, $sformatf(
            "sender %0d has a slot", q));
      pin_script.push_back(pin_slots[q]);
      pin_script.push_back(1);
    end
    wait (pin_script.size() == 0);
    wait_cycles(4);
    for (int q = 0; q < 4; q++) begin
      b_directed_qpn  = q * 256 + PIN_SET;
      b_directed_left = 2;
      wait (b_directed_left == 0);
    end
    wait_cycles(20);
  endtask

  // Post one op of the fifth QP and check that it executes within the bound
  task automatic miss_fifth(int bound, output int requests);
    longint waited;
    int id;
    int requests_before;
    longint accepted;
    id = int'(next_id);
    requests_before = evict_requests;
    directed_qpn = 4 * 256 + PIN_SET;
    directed_left = 1;
    wait (directed_left == 0);
    accepted = directed_accept;
    while (!exec_cycle.exists(id) && cycle - accepted < 4 * bound) wait_cycles(1);
    waited   = exec_cycle.exists(id) ? exec_cycle[id] - accepted : -1;
    requests = evict_requests - requests_before;
    $display("tb_ctx_cache: miss served after %0d cycles with %0d eviction requests", waited,
             requests);
    check(waited >= 0, "fifth QP's miss served");
    check(waited <= bound, $sformatf("fifth QP served in %0d cycles, bound %0d", waited, bound));
  endtask

  // Let the senders go
  task automatic unpin_senders();
    for (int q = 0; q < 4; q++) begin
      pin_script.push_back(pin_slots[q]);
      pin_script.push_back(0);
    end
    wait (pin_script.size() == 0);
    release_delay = 0;
    retx_client_hold = 0;
  endtask

  task automatic ctx_ready_set_pin_starves_miss();
    int failed_before;
    int evicted;
    int requests;
    failed_before = failed;
    $display("tb_ctx_cache: ctx_ready_set_pin_starves_miss, four busy senders of set 0x%0h",
             PIN_SET);
    pin_senders(RELEASE_DELAY);
    miss_fifth(PIN_MISS_BOUND, requests);
    check(evict_first_cycle != 0 && evict_first_slot / WAYS == PIN_SET,
          "cache asked the scheduler to release a way of the set");

    // The released sender reloads and keeps its count
    evicted = -1;
    foreach (pin_slots[q]) if (pin_slots[q] == evict_first_slot) evicted = q * 256 + PIN_SET;
    check(evicted >= 0, "released slot belonged to a sender");
    if (evicted >= 0) begin
      b_directed_qpn  = evicted;
      b_directed_left = 2;
      wait (b_directed_left == 0);
    end
    drain("ctx_ready_set_pin_starves_miss");
    unpin_senders();
    report_case("ctx_ready_set_pin_starves_miss", failed_before);
  endtask

  // The scheduler releases the slot only after several retry periods, as it does while the
  // sender finishes a packet. The waiting miss must not name a second sender meanwhile.
  task automatic ctx_slow_release_asks_once();
    int failed_before;
    int requests;
    failed_before = failed;
    $display("tb_ctx_cache: ctx_slow_release_asks_once, release after %0d cycles",
             SLOW_RELEASE_DELAY);
    pin_senders(SLOW_RELEASE_DELAY);
    miss_fifth(SLOW_PIN_MISS_BOUND, requests);
    check(requests == 1, $sformatf("one eviction request for one miss, %0d seen", requests));

    // Let the stub release what else it was asked for before the senders go
    wait_cycles(SLOW_RELEASE_DELAY * requests);
    drain("ctx_slow_release_asks_once");
    unpin_senders();
    report_case("ctx_slow_release_asks_once", failed_before);
  endtask

  // Wait for the scripted commands to end
  task automatic wait_cmds(int limit, string what);
    longint start;
    start = cycle;
    while ((cmd_script.size() > 0 || cmd_valid || cmd_sent != cmd_finished) &&
           cycle - start < limit) begin
      wait_cycles(1);
    end
    check(cmd_sent == cmd_finished && !cmd_valid, what);
  endtask

  // Run one scripted command and wait for its end
  task automatic run_cmd(int qpn, gdr_qp_cmd_e code);
    cmd_script.push_back(qpn * 4 + int'(code));
    wait_cycles(2);
    wait_cmds(20_000, "scripted command finished");
  endtask

  // Ops on one QP from both pipelines and the receive path, held behind a fill
  task automatic park_on_fill(int qpn);
    mem_hold = 1;
    directed_qpn = qpn;
    directed_left = 3;
    b_directed_qpn = qpn;
    b_directed_left = 3;
    rx_script.push_back('{qpn, 0, RXE_HEAD});
    rx_script.push_back('{qpn, 0, RXE_TAIL});
    wait_streams();
    release_fill();
  endtask

  // Let the held fill return once the scripted events are in
  task automatic release_fill();
    wait (rx_script.size() == 0 && !rx_valid);
    wait_cycles(50);
    mem_hold = 0;
    wait_cycles(400);
  endtask

  // A fill that gets SLVERR answers every waiting op on a zero line, reports the QP once
  // and keeps the line refused until DESTROY or MODIFY
  task automatic ctx_fill_error_loses_nothing();
    int failed_before;
    int qpn;
    int start_ops;
    int start_failed;
    longint start_drops;
    int start_errors;
    int wb_before;
    int a_count;
    failed_before = failed;
    qpn = 32'h0333;
    $display("tb_ctx_cache: ctx_fill_error_loses_nothing on QP 0x%0h", qpn);
    directed_setup();
    run_cmd(qpn, QPC_DESTROY);

    // Every parked op runs on the failed line and is counted once
    fail_qpn = qpn;
    fail_reads_left = 1;
    start_ops = executed_ops;
    start_failed = failed_execs;
    start_drops = drops_fill;
    start_errors = err_reported;
    park_on_fill(qpn);
    check(executed_ops - start_ops == 8, $sformatf(
          "%0d of 8 parked ops executed", executed_ops - start_ops));
    check(failed_execs - start_failed == 8, "parked ops ran on the failed line");
    check(drops_fill - start_drops == 7, $sformatf(
          "%0d parked ops counted, expected 7 with the packet once", drops_fill - start_drops));
    check(err_reported - start_errors == 1, "failed fill reported once");
    check(u_dut.u_miss.e_valid == '0, "miss entries freed");
    check(int'(u_dut.u_pending.pool_free) == int'(POOL_ENTRIES), "pending entries freed");

    // Later ops still find the failed line, uncounted
    start_drops   = drops_fill;
    directed_left = 2;
    wait (directed_left == 0);
    wait_cycles(50);
    check(failed_execs - start_failed == 10, "later ops ran on the failed line");
    check(drops_fill == start_drops, "later ops not counted");

    // Other QPs of the set cannot take its way
    for (int k = 1; k <= 5; k++) load_qp(qpn + 256 * k);
    start_failed  = failed_execs;
    directed_qpn  = qpn;
    directed_left = 1;
    wait (directed_left == 0);
    wait_cycles(100);
    check(failed_execs - start_failed == 1, "failed line kept while its set turned over");

    // DESTROY drops the line without a write-back, the next op reads it again
    wb_before = writebacks_of.exists(qpn) ? writebacks_of[qpn] : 0;
    run_cmd(qpn, QPC_DESTROY);
    check(!last_cmd_err, "DESTROY of a failed line succeeded");
    wait_cycles(100);
    check((writebacks_of.exists(qpn) ? writebacks_of[qpn] : 0) == wb_before,
          "failed line not written back");
    start_failed = failed_execs;
    start_ops = executed_ops;
    directed_left = 2;
    wait (directed_left == 0);
    wait_cycles(200);
    check(executed_ops - start_ops == 2 && failed_execs == start_failed,
          "QP runs again after DESTROY");

    // A failed MODIFY read keeps RSP and REQ in the cache but refuses the QP
    a_count = exec_count[key_of(0, qpn)];
    fail_reads_left = 1;
    run_cmd(qpn, QPC_MODIFY);
    check(last_cmd_err, "failed MODIFY read ends with an error");
    check(last_read_beats[qpn] == 1, "MODIFY of a normal line reads CFG only");
    start_failed  = failed_execs;
    directed_left = 1;
    wait (directed_left == 0);
    wait_cycles(100);
    check(failed_execs - start_failed == 1, "QP refused after a failed MODIFY");
    check(exec_count[key_of(0, qpn)] == a_count + 1, "RSP kept by a failed MODIFY");

    // A MODIFY of the failed line reads the whole line and clears it
    run_cmd(qpn, QPC_MODIFY);
    check(!last_cmd_err, "MODIFY of a failed line succeeded");
    check(last_read_beats[qpn] == 5, "MODIFY of a failed line reads the whole line");
    start_failed = failed_execs;
    start_ops = executed_ops;
    directed_left = 1;
    b_directed_qpn = qpn;
    b_directed_left = 1;
    wait (directed_left == 0 && b_directed_left == 0);
    wait_cycles(100);
    check(executed_ops - start_ops == 2 && failed_execs == start_failed,
          "QP runs again after MODIFY");
    fail_qpn = -1;
    drain("ctx_fill_error_loses_nothing");
    report_case("ctx_fill_error_loses_nothing", failed_before);
  endtask

  // Packets parked on a failed fill count once each, whatever their events
  task automatic ctx_fill_error_counts_packets();
    int failed_before;
    int qpn;
    int start_ops;
    int start_failed;
    longint start_drops;
    failed_before = failed;
    qpn = 32'h0444;
    $display("tb_ctx_cache: ctx_fill_error_counts_packets on QP 0x%0h", qpn);
    directed_setup();
    run_cmd(qpn, QPC_DESTROY);

    // Park a HEAD and TAIL on each pipeline and a FULL on A behind a failing fill
    fail_qpn = qpn;
    fail_reads_left = 1;
    start_ops = executed_ops;
    start_failed = failed_execs;
    start_drops = drops_fill;
    mem_hold = 1;
    rx_script.push_back('{qpn, 0, RXE_HEAD});
    rx_script.push_back('{qpn, 0, RXE_TAIL});
    rx_script.push_back('{qpn, 1, RXE_HEAD});
    rx_script.push_back('{qpn, 1, RXE_TAIL});
    rx_script.push_back('{qpn, 0, RXE_FULL});
    release_fill();
    check(executed_ops - start_ops == 5, $sformatf(
          "%0d of 5 parked events executed", executed_ops - start_ops));
    check(failed_execs - start_failed == 5, "parked events ran on the failed line");
    check(drops_fill - start_drops == 3, $sformatf(
          "three parked packets counted %0d times", drops_fill - start_drops));

    // Clear the failed line for the cases after this one
    run_cmd(qpn, QPC_DESTROY);
    check(!last_cmd_err, "DESTROY of a failed line succeeded");
    fail_qpn = -1;
    drain("ctx_fill_error_counts_packets");
    report_case("ctx_fill_error_counts_packets", failed_before);
  endtask

  // A QP moved to RESET and written again for a new connection takes the new RSP and REQ
  // at its MODIFY back to READY
  task automatic ctx_modify_out_of_reset();
    int failed_before;
    int qpn;
    int start_ops;
    logic [2559:0] line;
    gdr_cfg_t cfg;
    gdr_rsp_t rsp;
    gdr_req_t req;
    gdr_rec_t rec;
    failed_before = failed;
    qpn = 32'h0555;
    $display("tb_ctx_cache: ctx_modify_out_of_reset on QP 0x%0h", qpn);
    directed_setup();
    start_ops = executed_ops;
    directed_qpn = qpn;
    directed_left = 3;
    b_directed_qpn = qpn;
    b_directed_left = 3;
    wait_streams();
    wait_cycles(200);
    check(executed_ops - start_ops == 6, $sformatf(
          "%0d of 6 ops ran before the reset", executed_ops - start_ops));

    // Move the cached QP to RESET, which reads CFG only
    line = line_of(qpn);
    cfg = line[511:0];
    cfg.state = QPS_RESET;
    line[511:0] = cfg;
    host_line[qpn] = line;
    run_cmd(qpn, QPC_MODIFY);
    check(!last_cmd_err, "MODIFY to RESET succeeded");
    check(last_read_beats[qpn] == 1, "MODIFY to RESET reads CFG only");

    // Let pipeline A's copy of CFG and its flush pass before the line changes again
    wait_cycles(50);

    // Write the whole line again with other counts and bring it back
    rsp = line[1023:512];
    req = line[2047:1024];
    rec = line[2559:2048];
    cfg.state = QPS_READY;
    rsp.msn = 32'd5000;
    rec.record[0].result = 64'd5000;
    req.wqe_offset = 32'd7000;
    host_line[qpn] = {rec, req, rsp, cfg};
    run_cmd(qpn, QPC_MODIFY);
    check(!last_cmd_err, "MODIFY out of RESET succeeded");
    check(last_read_beats[qpn] == 5, $sformatf(
          "MODIFY out of RESET reads the whole line (%0d beats)", last_read_beats[qpn]));
    check(exec_count[key_of(0, qpn)] == 5000 && exec_count[key_of(1, qpn)] == 7000,
          "counts of the new line expected");

    // Later ops run on the new RSP and REQ, which the exec stubs check against the counts
    start_ops = executed_ops;
    directed_left = 2;
    b_directed_left = 2;
    wait_streams();
    wait_cycles(200);
    check(executed_ops - start_ops == 4, $sformatf(
          "%0d of 4 ops ran after the MODIFY", executed_ops - start_ops));
    drain("ctx_modify_out_of_reset");
    report_case("ctx_modify_out_of_reset", failed_before);
  endtask

  // Packets that miss in a set whose four ways hold failed lines are dropped at HEAD and
  // take no pending entry, so the set cannot fill the pool while it waits for software
  task automatic ctx_failed_set_drops_packets();
    localparam int PACKETS = 40;
    int failed_before;
    int healthy;
    int set_qp[WAYS];
    longint start_drops;
    failed_before = failed;
    healthy = 32'h0a66;
    for (int k = 0; k < WAYS; k++) set_qp[k] = 32'h0666 + 256 * k;
    $display("tb_ctx_cache: ctx_failed_set_drops_packets on set 0x%0h", healthy % SETS);
    directed_setup();

    // Fail the fills of four QPs of one set
    for (int k = 0; k < WAYS; k++) begin
      fail_qpn = set_qp[k];
      fail_reads_left = 1;
      load_qp(set_qp[k]);
    end
    fail_qpn = -1;
    for (int k = 0; k < WAYS; k++) begin
      check(failed_qp.exists(set_qp[k]), $sformatf("fill of QP 0x%0h failed", set_qp[k]));
    end

    // Find every failed line with LOAD, which ends with an error on each of them
    for (int k = 0; k < WAYS; k++) begin
      run_cmd(set_qp[k], QPC_LOAD);
      check(last_cmd_err, $sformatf("LOAD of failed QP 0x%0h ends with an error", set_qp[k]));
    end

    // Send packets to a healthy QP of the set, more than the pool could hold for it
    start_drops = drops_miss;
    for (int i = 0; i < PACKETS; i++) begin
      rx_script.push_back('{healthy, 0, RXE_HEAD});
      rx_script.push_back('{healthy, 0, RXE_TAIL});
    end
    wait (rx_script.size() == 0 && !rx_valid);
    wait_cycles(200);
    check(drops_miss - start_drops == longint'(PACKETS), $sformatf(
          "%0d of %0d packets to the failed set dropped at HEAD", drops_miss - start_drops, PACKETS
          ));
    check(int'(u_dut.u_pending.pool_free) == int'(POOL_ENTRIES), "no pending entry taken");
    check(u_dut.u_miss.e_valid == '0, "no miss entry taken");

    // DESTROY gives the ways back, and the healthy QP runs again
    for (int k = 0; k < WAYS; k++) run_cmd(set_qp[k], QPC_DESTROY);
    load_qp(healthy);
    run_cmd(healthy, QPC_LOAD);
    check(!last_cmd_err, "LOAD of a cached healthy QP ends without an error");
    drain("ctx_failed_set_drops_packets");
    report_case("ctx_failed_set_drops_packets", failed_before);
  endtask

  // Run ops of one QP on both pipelines and let them execute
  task automatic run_both(int qpn, int count);
    directed_qpn = qpn;
    directed_left = count;
    b_directed_qpn = qpn;
    b_directed_left = count;
    wait_streams();
    wait_cycles(200);
  endtask

  // Set the error bits of RSP and REQ in a QP's line in host memory
  function automatic void write_error_bits(int qpn);
    logic [2559:0] line = line_of(qpn);
    gdr_rsp_t rsp = line[1023:512];
    gdr_req_t req = line[2047:1024];
    rsp.error = 1'b1;
    req.error = 1'b1;
    line[1023:512] = rsp;
    line[2047:1024] = req;
    host_line[qpn] = line;
  endfunction

  // DESTROY keeps the pool entries of a QP in READY, and releases those of a QP in error or
  // out of READY through both pipelines
  task automatic ctx_destroy_keeps_live_pools();
    int failed_before;
    int live_qp;
    int error_qp;
    int stopped_qp;
    int seen[2];
    int qps[3];
    logic [2559:0] line;
    gdr_cfg_t cfg;
    failed_before = failed;
    live_qp = 32'h0777;
    error_qp = 32'h0877;
    stopped_qp = 32'h0977;
    $display("tb_ctx_cache: ctx_destroy_keeps_live_pools on QPs 0x%0h, 0x%0h and 0x%0h", live_qp,
             error_qp, stopped_qp);
    directed_setup();

    // Put one QP in error by its RSP and REQ bits, and move another to ERROR by CFG
    write_error_bits(error_qp);
    line = line_of(stopped_qp);
    cfg = line[511:0];
    cfg.state = QPS_ERROR;
    line[511:0] = cfg;
    host_line[stopped_qp] = line;

    // Run one op on each pipeline of every QP, so each line is cached and dirty
    qps = '{live_qp, error_qp, stopped_qp};
    foreach (qps[k]) run_both(qps[k], 1);

    // Destroy the live QP: no release reaches an execute stage
    seen = releases_seen;
    run_cmd(live_qp, QPC_DESTROY);
    check(!last_cmd_err, "DESTROY of a QP in READY succeeded");
    check(releases_seen[0] == seen[0] && releases_seen[1] == seen[1], $sformatf(
          "DESTROY in READY released nothing (%0d and %0d releases)",
          releases_seen[0] - seen[0],
          releases_seen[1] - seen[1]
          ));

    // Destroy the QPs in error: one release into each pipeline
    for (int k = 1; k < 3; k++) begin
      int qpn;
      qpn  = qps[k];
      seen = releases_seen;
      run_cmd(qpn, QPC_DESTROY);
      check(!last_cmd_err, $sformatf("DESTROY of QP 0x%0h in error succeeded", qpn));
      check(releases_seen[0] == seen[0] + 1 && releases_seen[1] == seen[1] + 1, $sformatf(
            "DESTROY of QP 0x%0h in error released through both pipelines (%0d and %0d)",
            qpn,
            releases_seen[0] - seen[0],
            releases_seen[1] - seen[1]
            ));
    end

    // The live QP reads its line again and keeps its counts
    run_both(live_qp, 1);
    drain("ctx_destroy_keeps_live_pools");
    report_case("ctx_destroy_keeps_live_pools", failed_before);
  endtask

  // Write CFG state of one QP into host memory, as software does before a MODIFY
  function automatic void write_state(int qpn, gdr_qp_state_e state);
    logic [2559:0] line;
    gdr_cfg_t cfg;
    line = line_of(qpn);
    cfg = line[511:0];
    cfg.state = state;
    line[511:0] = cfg;
    host_line[qpn] = line;
  endfunction

  // Run one command on a QP that is not cached, and check its reads, releases and write-backs
  task automatic uncached_cmd(int qpn, gdr_qp_cmd_e code, int releases, int writes, bit err,
                              string what);
    int seen[2];
    int reads_before;
    int wb_before;
    seen = releases_seen;
    reads_before = reads_total;
    wb_before = writebacks_of.exists(qpn) ? writebacks_of[qpn] : 0;
    run_cmd(qpn, code);
    wait_cycles(100);
    check(last_cmd_err == err, $sformatf("%s ends %s", what, err ? "with an error" : "without one"
          ));
    check(reads_total - reads_before >= 1 && last_read_beats[qpn] == 5, $sformatf(
          "%s reads the whole line first (%0d reads, %0d beats)",
          what,
          reads_total - reads_before,
          last_read_beats[qpn]
          ));
    check(releases_seen[0] - seen[0] == releases && releases_seen[1] - seen[1] == releases,
          $sformatf(
          "%s: %0d and %0d releases, expected %0d in each pipeline",
          what,
          releases_seen[0] - seen[0],
          releases_seen[1] - seen[1],
          releases
          ));
    if (releases > 0) begin
      check(cmd_done_cycle > release_exec_cycle[0] && cmd_done_cycle > release_exec_cycle[1],
            $sformatf(
            "%s done at cycle %0d, after its releases at %0d and %0d",
            what,
            cmd_done_cycle,
            release_exec_cycle[0],
            release_exec_cycle[1]
            ));
    end
    check((writebacks_of.exists(qpn) ? writebacks_of[qpn] : 0) - wb_before == writes, $sformatf(
          "%s: %0d write-backs, expected %0d",
          what,
          (writebacks_of.exists(
              qpn
          ) ? writebacks_of[qpn] : 0) - wb_before,
          writes
          ));
  endtask

  // MODIFY and DESTROY of a QP that is not cached read its line, so that a QP out of READY
  // returns the pool entries that the line in host memory names
  task automatic ctx_cmd_uncached_releases();
    int failed_before;
    int qpn;
    failed_before = failed;
    qpn = 32'h0a88;
    $display("tb_ctx_cache: ctx_cmd_uncached_releases on QP 0x%0h", qpn);
    directed_setup();

    // Leave the line in host memory after an op on each pipeline, kept by a DESTROY in READY
    run_both(qpn, 1);
    run_cmd(qpn, QPC_DESTROY);
    check(!last_cmd_err, "DESTROY in READY succeeded");

    // Move the QP to RESET while it is not cached: one release in each pipeline
    write_state(qpn, QPS_RESET);
    uncached_cmd(qpn, QPC_MODIFY, 1, 0, 0, "MODIFY to RESET of a QP not cached");
    check(last_read_beats[qpn] == 5 && !failed_qp.exists(qpn), "the fill is the only read");

    // DESTROY the cached line, then DESTROY the QP again once it is not cached
    run_cmd(qpn, QPC_DESTROY);
    check(!last_cmd_err, "DESTROY of a QP in RESET succeeded");
    uncached_cmd(qpn, QPC_DESTROY, 1, 1, 0, "DESTROY in RESET of a QP not cached");

    // A QP in READY keeps its entries, and its line is clean
    write_state(qpn, QPS_READY);
    uncached_cmd(qpn, QPC_MODIFY, 0, 0, 0, "MODIFY to READY of a QP not cached");
    run_cmd(qpn, QPC_DESTROY);
    uncached_cmd(qpn, QPC_DESTROY, 0, 0, 0, "DESTROY in READY of a QP not cached");
    run_both(qpn, 1);
    run_cmd(qpn, QPC_DESTROY);

    // A fill that fails ends the command with an error. DESTROY then removes the failed line,
    // whose releases carry the zeros of its RSP and REQ, and MODIFY releases nothing.
    write_state(qpn, QPS_ERROR);
    fail_qpn = qpn;
    fail_reads_left = 1;
    uncached_cmd(qpn, QPC_DESTROY, 1, 0, 1, "DESTROY of a QP not cached whose fill fails");
    fail_reads_left = 1;
    uncached_cmd(qpn, QPC_MODIFY, 0, 0, 1, "MODIFY of a QP not cached whose fill fails");
    fail_qpn = -1;
    run_cmd(qpn, QPC_DESTROY);
    check(!last_cmd_err, "DESTROY of the failed line succeeded");

    // A QP in ERROR returns its entries through both pipelines
    uncached_cmd(qpn, QPC_MODIFY, 1, 0, 0, "MODIFY to ERROR of a QP not cached");
    run_cmd(qpn, QPC_DESTROY);
    write_state(qpn, QPS_READY);
    run_both(qpn, 1);
    drain("ctx_cmd_uncached_releases");
    report_case("ctx_cmd_uncached_releases", failed_before);
  endtask

  // Pipeline B issue slots that the parser and another client both want, and among them the
  // ones in which the parser's execute unit is ready. A send may take a slot in which the
  // retransmission unit holds the parser back, which costs the parser nothing.
  int share_watch;
  int share_parser;
  int share_able;
  int share_clients;
  int share_run;
  int share_longest_run;
  int share_port[PB_CLIENTS];

  always @(posedge clk) begin
    if (rst_n && share_watch != 0 && u_dut.u_issue_b.parser_valid &&
        u_dut.u_issue_b.parser_exec_ready && u_dut.u_issue_b.guaranteed_any) begin
      share_able++;
    end
    if (rst_n && share_watch != 0 && u_dut.u_issue_b.parser_valid &&
        u_dut.u_issue_b.guaranteed_any) begin
      if (u_dut.u_issue_b.take_parser) begin
        share_parser++;
        share_run++;
        if (share_run > share_longest_run) share_longest_run = share_run;
      end
      if (u_dut.u_issue_b.take_guaranteed) begin
        share_clients++;
        share_run = 0;
      end
    end
    if (rst_n && share_watch != 0) begin
      for (int i = 0; i < PB_CLIENTS; i++) begin
        if (pb_valid[i] && pb_ready[i]) share_port[i]++;
      end
    end
  end

  // A flood of ACKs from the parser on pipeline B while the scheduler and the timer wheel
  // wait without a break and the execute stages stall at random: the clients get one
  // contended slot in four and the parser the rest
  task automatic ctx_parser_flood_share();
    localparam int FLOOD_EVENTS = 4000;
    localparam int CLIENT_OPS = 300;
    int  failed_before;
    int  parser_qpn;
    real share;
    failed_before = failed;
    parser_qpn = 32'h00C1;
    $display(
        "tb_ctx_cache: ctx_parser_flood_share, %0d ACKs on QP 0x%0h against %0d send and %0d timer operations",
        FLOOD_EVENTS, parser_qpn, CLIENT_OPS, CLIENT_OPS);
    directed_setup();
    load_qp(parser_qpn);
    load_qp(parser_qpn + 1);
    load_qp(parser_qpn + 2);

    // Let the execute stages stall at random, so the clients cannot count on any fixed cycle
    exec_ready_rate = 70;

    // Start the flood, then the two clients once the parser waits
    share_parser = 0;
    share_able = 0;
    share_clients = 0;
    share_run = 0;
    share_longest_run = 0;
    foreach (share_port[i]) share_port[i] = 0;
    share_watch = 1;
    for (int i = 0; i < FLOOD_EVENTS; i++) rx_script.push_back('{parser_qpn, 1, RXE_FULL});
    wait (rx_valid);
    wait_cycles(20);
    b_flood_qpn[0]  = parser_qpn + 1;
    b_flood_qpn[1]  = parser_qpn + 2;
    b_flood_left[0] = CLIENT_OPS;
    b_flood_left[1] = CLIENT_OPS;

    // Wait for both clients, with the parser still busy
    for (int i = 0; i < 100_000 && (b_flood_left[0] != 0 || b_flood_left[1] != 0); i++) begin
      wait_cycles(1);
    end
    check(b_flood_left[0] == 0 && b_flood_left[1] == 0, "send and timer operations accepted");
    check(rx_script.size() > 0, "the parser still waits when the clients are done");
    share_watch = 0;
    share = (share_parser + share_clients) == 0 ? 0.0 :
        real'(share_clients) / real'(share_parser + share_clients);
    $display(
        "tb_ctx_cache: clients took %0d of %0d contended slots (%0.1f%%), send %0d, timer %0d, longest parser run %0d",
        share_clients, share_parser + share_clients, 100.0 * share, share_port[0], share_port[1],
        share_longest_run);
    check(share_clients + share_parser > 2 * CLIENT_OPS, "slots were contended");
    check(share >= 0.25, $sformatf("clients get one contended slot in four (%0.3f)", share));
    check(share_able > 0 && real'(share_parser) / real'(share_able) >= 0.70, $sformatf(
          "the parser keeps three in four of the contended slots it can take (%0d of %0d)",
          share_parser,
          share_able
          ));
    check(share_longest_run <= 3, $sformatf(
          "%0d contended slots in a row to the parser", share_longest_run));
    check(share_port[0] == CLIENT_OPS && share_port[1] == CLIENT_OPS, $sformatf(
          "send %0d and timer %0d operations issued, %0d each expected",
          share_port[0],
          share_port[1],
          CLIENT_OPS
          ));
    exec_ready_rate = 100;
    drain("ctx_parser_flood_share");
    report_case("ctx_parser_flood_share", failed_before);
  endtask

  // ACKs on pipeline B while the scheduler holds its execute ready low, as it does while its
  // new-job queue is full at link rate: they need only the retransmission unit's room
  task automatic ctx_ack_passes_full_scheduler();
    localparam int ACKS = 200;
    localparam int ACK_CYCLES = 2000;
    int failed_before;
    int parser_qpn;
    int start;
    failed_before = failed;
    parser_qpn = 32'h00D1;
    $display(
        "tb_ctx_cache: ctx_ack_passes_full_scheduler, %0d ACKs on QP 0x%0h with the scheduler not ready",
        ACKS, parser_qpn);
    directed_setup();
    load_qp(parser_qpn);
    sched_hold = 1;
    start = b_rx_executed;
    for (int i = 0; i < ACKS; i++) rx_script.push_back('{parser_qpn, 1, RXE_FULL});
    for (int i = 0; i < ACK_CYCLES && b_rx_executed - start < ACKS; i++) wait_cycles(1);
    check(b_rx_executed - start == ACKS, $sformatf(
          "%0d of %0d ACKs executed in %0d cycles with the scheduler not ready",
          b_rx_executed - start,
          ACKS,
          ACK_CYCLES
          ));
    sched_hold = 0;
    drain("ctx_ack_passes_full_scheduler");
    report_case("ctx_ack_passes_full_scheduler", failed_before);
  endtask

  // Confirms and timer expiries execute in the retransmission unit alone, so they must issue
  // while the scheduler's execute stage holds its ready low, as it does while its queues are
  // full and wait for those very confirms
  task automatic ctx_confirm_passes_full_scheduler();
    localparam int OPS = 20;
    localparam int OP_CYCLES = 400;
    int failed_before;
    int qpn;
    int start;
    failed_before = failed;
    qpn = 32'h00D3;
    $display(
        "tb_ctx_cache: ctx_confirm_passes_full_scheduler, %0d confirms and %0d timers on QP 0x%0h with the scheduler not ready",
        OPS, OPS, qpn);
    directed_setup();
    load_qp(qpn);
    sched_hold = 1;
    wait_cycles(4);
    start = executed_ops;
    b_flood_kind[PB_CL_SCHED] = int'(PB_CONFIRM);
    b_flood_qpn[PB_CL_SCHED] = qpn;
    b_flood_left[PB_CL_SCHED] = OPS;
    b_flood_qpn[PB_CL_TIMER] = qpn;
    b_flood_left[PB_CL_TIMER] = OPS;
    for (int i = 0; i < OP_CYCLES && executed_ops - start < 2 * OPS; i++) wait_cycles(1);
    check(executed_ops - start == 2 * OPS, $sformatf(
          "%0d of %0d confirms and timers executed in %0d cycles with the scheduler not ready",
          executed_ops - start,
          2 * OPS,
          OP_CYCLES
          ));
    sched_hold = 0;
    wait (b_flood_left[PB_CL_SCHED] == 0 && b_flood_left[PB_CL_TIMER] == 0);
    b_flood_kind[PB_CL_SCHED] = -1;
    drain("ctx_confirm_passes_full_scheduler");
    report_case("ctx_confirm_passes_full_scheduler", failed_before);
  endtask

  // A send writes nothing in the retransmission unit, whose lookup queue drains through the
  // missing ranges that come back as sends, so sends must issue while its queues are full
  task automatic ctx_send_passes_full_retx();
    localparam int OPS = 20;
    localparam int OP_CYCLES = 400;
    int failed_before;
    int qpn;
    int start;
    failed_before = failed;
    qpn = 32'h00D5;
    $display(
        "tb_ctx_cache: ctx_send_passes_full_retx, %0d sends on QP 0x%0h with the retransmission unit's queues full",
        OPS, qpn);
    directed_setup();
    load_qp(qpn);
    retx_hold = 1;
    wait_cycles(4);
    start = executed_ops;
    b_flood_kind[PB_CL_SCHED] = int'(PB_SEND);
    b_flood_qpn[PB_CL_SCHED] = qpn;
    b_flood_left[PB_CL_SCHED] = OPS;
    for (int i = 0; i < OP_CYCLES && executed_ops - start < OPS; i++) wait_cycles(1);
    check(executed_ops - start == OPS, $sformatf(
          "%0d of %0d sends executed in %0d cycles with the retransmission unit's queues full",
          executed_ops - start,
          OPS,
          OP_CYCLES
          ));
    retx_hold = 0;
    wait (b_flood_left[PB_CL_SCHED] == 0);
    b_flood_kind[PB_CL_SCHED] = -1;
    drain("ctx_send_passes_full_retx");
    report_case("ctx_send_passes_full_retx", failed_before);
  endtask

  // Offer a number of operations of one kind on one client of pipeline B
  task automatic flood_b(int port, int kind, int qpn, int ops);
    b_flood_kind[port] = kind;
    b_flood_qpn[port]  = qpn;
    b_flood_left[port] = ops;
  endtask

  // Error events from pipeline A while the retransmission unit's error queue is full, which
  // pipeline A drains only behind the sequence tracker's error queue that these events drain.
  // They write only completion runs, so they must issue, and timer expiries must not.
  task automatic ctx_error_passes_full_retx_errors();
    localparam int OPS = 20;
    localparam int OP_CYCLES = 400;
    localparam int QPN = 32'h00D7;
    int failed_before = failed;
    int start;
    int errors_done;
    directed_setup();
    $display("tb_ctx_cache: ctx_error_passes_full_retx_errors, %0d error events and %0d timers on QP 0x%0h with the error queue full",
             OPS, OPS, QPN);
    load_qp(QPN);
    retx_client_hold = 1;
    wait_cycles(4);
    flood_b(PB_CL_RSPSEQ, int'(PB_ERROR), QPN, OPS);
    flood_b(PB_CL_TIMER, -1, QPN, OPS);
    start = executed_ops;

    // Let the error events run out, then look for stray timers
    for (int i = 0; i < OP_CYCLES && b_flood_left[PB_CL_RSPSEQ] != 0; i++) wait_cycles(1);
    wait_cycles(ISSUE_TO_EXEC * 4);
    errors_done = executed_ops - start;
    check(errors_done == OPS, $sformatf("%0d of %0d error events executed with the error queue full",
                                        errors_done, OPS));
    check(b_flood_left[PB_CL_TIMER] >= OPS - 1, $sformatf(
          "%0d timer expiries accepted with the error queue full", OPS - b_flood_left[PB_CL_TIMER]));

    // Release the queue and let the timers finish
    retx_client_hold = 0;
    wait (b_flood_left[PB_CL_TIMER] == 0);
    flood_b(PB_CL_RSPSEQ, -1, QPN, 0);
    drain("ctx_error_passes_full_retx_errors");
    report_case("ctx_error_passes_full_retx_errors", failed_before);
  endtask

  // Post one turn on client 0 of pipeline B and check that it executes within the bound
  task automatic timed_turn(int qpn, int bound, string what);
    int id;
    longint accepted;
    id = int'(next_id);
    b_turns = 1'b1;
    b_directed_qpn = qpn;
    b_directed_left = 1;
    accepted = cycle;
    while (!exec_cycle.exists(id) && cycle - accepted < 4 * bound) wait_cycles(1);
    $display("tb_ctx_cache: turn executed after %0d cycles", exec_cycle.exists(id
             ) ? exec_cycle[id] - accepted : -1);
    check(exec_cycle.exists(id) && exec_cycle[id] - accepted <= bound, what);
    wait (b_directed_left == 0);
    b_turns = 1'b0;
  endtask

  // Ring QPs 4 and up of the pinned set on the doorbell port until one cannot issue
  task automatic ring_pinned_set(int count, int stuck_cycles);
    int posted;
    posted = 0;
    for (int q = 4; q < 4 + count; q++) begin
      longint offered;
      b_flood_qpn[PB_CL_SCHED_DB] = q * 256 + PIN_SET;
      b_flood_left[PB_CL_SCHED_DB] = 1;
      offered = cycle;
      while (b_flood_left[PB_CL_SCHED_DB] != 0 && cycle - offered < stuck_cycles) wait_cycles(1);
      if (b_flood_left[PB_CL_SCHED_DB] != 0) break;
      posted++;
    end
    $display("tb_ctx_cache: %0d doorbells issued before one waited", posted);
    check(b_flood_left[PB_CL_SCHED_DB] != 0, "a doorbell waits for a way of the pinned set");
  endtask

  // Doorbells of twenty QPs that miss in a set whose four ways the scheduler pins fill the
  // miss entries and wait. A turn of a pinned QP must still issue and execute, because only
  // turns end those pins.
  task automatic ctx_turn_passes_waiting_misses();
    localparam int WAITING_QPS = 20;
    localparam int STUCK_CYCLES = 300;
    localparam int TURN_BOUND = 100;
    localparam int HOLD_DELAY = 1_000_000;
    int failed_before;
    failed_before = failed;
    $display(
        "tb_ctx_cache: ctx_turn_passes_waiting_misses, %0d doorbells missing in pinned set 0x%0h",
        WAITING_QPS, PIN_SET);
    pin_senders(HOLD_DELAY);

    ring_pinned_set(WAITING_QPS, STUCK_CYCLES);

    // A turn of the first pinned sender
    timed_turn(PIN_SET, TURN_BOUND,
               "turn of a pinned QP passes the doorbells that wait for a way");

    // Let the senders go, so every waiting doorbell takes a way in turn
    unpin_senders();
    wait (b_flood_left[PB_CL_SCHED_DB] == 0);
    drain("ctx_turn_passes_waiting_misses");
    report_case("ctx_turn_passes_waiting_misses", failed_before);
  endtask

  // Doorbells and then confirms of QPs that miss in the pinned set take every miss entry the
  // confirms may reach. A turn of a pinned QP hits, so it must still issue without a miss
  // entry and end the pins.
  task automatic ctx_turn_passes_client_misses();
    localparam int WAITING_QPS = 20;
    localparam int CONFIRM_QPS = 2;
    localparam int STUCK_CYCLES = 300;
    localparam int TURN_BOUND = 100;
    localparam int HOLD_DELAY = 1_000_000;
    int failed_before;
    int confirmed;
    failed_before = failed;
    $display("tb_ctx_cache: ctx_turn_passes_client_misses, pinned set 0x%0h", PIN_SET);
    pin_senders(HOLD_DELAY);

    ring_pinned_set(WAITING_QPS, STUCK_CYCLES);

    // Confirm missing QPs on client 0 into the last entries
    confirmed = 0;
    for (int q = 0; q < CONFIRM_QPS; q++) begin
      longint offered;
      flood_b(PB_CL_SCHED, int'(PB_CONFIRM), (4 + WAITING_QPS + q) * 256 + PIN_SET, 1);
      offered = cycle;
      while (b_flood_left[PB_CL_SCHED] != 0 && cycle - offered < STUCK_CYCLES) wait_cycles(1);
      if (b_flood_left[PB_CL_SCHED] != 0) break;
      confirmed++;
    end
    b_flood_kind[PB_CL_SCHED] = -1;
    wait_cycles(4);
    $display("tb_ctx_cache: %0d confirms issued, %0d miss entries free", confirmed,
             u_dut.u_miss.miss_free);
    check(confirmed == CONFIRM_QPS, "confirms of missing QPs issue into the turn reserve");
    check(u_dut.u_miss.miss_free < 2, "confirms took the entries below the turn reserve");

    timed_turn(PIN_SET, TURN_BOUND, "turn of a pinned QP issues with no miss entry free");

    unpin_senders();
    wait (b_flood_left[PB_CL_SCHED_DB] == 0);
    drain("ctx_turn_passes_client_misses");
    report_case("ctx_turn_passes_client_misses", failed_before);
  endtask

  // A DESTROY in READY waits for the ready-set pin of its QP, and the scheduler lets go of
  // that pin only once the QP's turn in flight has executed. The turn must pass the DESTROY.
  task automatic ctx_turn_passes_destroy();
    localparam int DESTROY_QP = 32'h0A5B;
    localparam int HOLD_DELAY = 1_000_000;
    localparam int ENTRY_WAIT = 60;
    localparam int TURN_BOUND = 100;
    int failed_before;
    int load_id;
    int slot;
    failed_before = failed;
    $display("tb_ctx_cache: ctx_turn_passes_destroy on QP 0x%0h", DESTROY_QP);
    directed_setup();
    release_delay = HOLD_DELAY;

    // Cache the QP and pin its slot as the ready set does
    load_id = int'(next_id);
    load_qp(DESTROY_QP);
    slot = exec_slot.exists(load_id) ? exec_slot[load_id] : -1;
    check(slot >= 0, "QP to destroy has a slot");
    pin_script.push_back(slot);
    pin_script.push_back(1);
    wait (pin_script.size() == 0);
    wait_cycles(4);

    // Start the DESTROY and let its miss entry open
    cmd_script.push_back(DESTROY_QP * 4 + int'(QPC_DESTROY));
    wait_cycles(ENTRY_WAIT);
    check(cmd_sent != cmd_finished || cmd_valid, "DESTROY waits for the pinned slot");

    // Take a turn of the QP while the DESTROY waits
    timed_turn(DESTROY_QP, TURN_BOUND, "turn of a pinned QP passes its DESTROY");

    // Release the pin after the turn, then the DESTROY ends
    pin_script.push_back(slot);
    pin_script.push_back(0);
    wait (pin_script.size() == 0);
    wait_cmds(2_000, "DESTROY ends once the pin is released");
    check(!last_cmd_err, "DESTROY in READY succeeded");

    // Drop the stub's held release, so it never reaches a later case
    evict_release.delete();
    evict_due.delete();
    release_delay = 0;
    drain("ctx_turn_passes_destroy");
    report_case("ctx_turn_passes_destroy", failed_before);
  endtask

  // A DESTROY of a QP in error sends its releases only while both execute stages have room,
  // because a release writes their queues like any other executed operation
  task automatic ctx_release_waits_for_exec_room();
    localparam int ERROR_QP = 32'h0B37;
    localparam int HOLD_CYCLES = 400;
    int failed_before;
    int seen[2];
    int early[2];
    failed_before = failed;
    $display("tb_ctx_cache: ctx_release_waits_for_exec_room on QP 0x%0h", ERROR_QP);
    directed_setup();

    // Cache a QP in error on both sides, with a dirty line
    write_error_bits(ERROR_QP);
    run_both(ERROR_QP, 1);

    // Close both execute stages, then start the DESTROY
    rspseq_hold = 1;
    retx_hold = 1;
    wait_cycles(4);
    seen = releases_seen;
    cmd_script.push_back(ERROR_QP * 4 + int'(QPC_DESTROY));
    wait_cycles(HOLD_CYCLES);
    early[0] = releases_seen[0] - seen[0];
    early[1] = releases_seen[1] - seen[1];
    check(early[0] == 0 && early[1] == 0, $sformatf(
          "no release executes while its stage has no room (%0d in A, %0d in B)", early[0],
          early[1]));
    check(cmd_sent != cmd_finished || cmd_valid, "DESTROY waits for its releases");

    // Open the stages again and let the DESTROY end
    rspseq_hold = 0;
    retx_hold = 0;
    wait_cmds(5_000, "DESTROY ends once the execute stages have room");
    check(!last_cmd_err, "DESTROY of a QP in error succeeded");
    check(releases_seen[0] == seen[0] + 1 && releases_seen[1] == seen[1] + 1, $sformatf(
          "one release in each pipeline (%0d and %0d)", releases_seen[0] - seen[0],
          releases_seen[1] - seen[1]));
    drain("ctx_release_waits_for_exec_room");
    report_case("ctx_release_waits_for_exec_room", failed_before);
  endtask

  // A MODIFY to ERROR reloads CFG into pipeline A only while that stage has room, because the
  // reload queues a flush of the QP's READ and receive work there
  task automatic ctx_cfg_reload_waits_for_exec_room();
    localparam int MODIFY_QP = 32'h0C29;
    localparam int HOLD_CYCLES = 400;
    int failed_before;
    int flushes;
    failed_before = failed;
    $display("tb_ctx_cache: ctx_cfg_reload_waits_for_exec_room on QP 0x%0h", MODIFY_QP);
    directed_setup();
    run_both(MODIFY_QP, 1);

    // Close pipeline A's execute stage, then move the cached QP to ERROR
    write_state(MODIFY_QP, QPS_ERROR);
    rspseq_hold = 1;
    wait_cycles(4);
    flushes = cmd_flushes;
    cmd_flush_held = 0;
    cmd_script.push_back(MODIFY_QP * 4 + int'(QPC_MODIFY));
    wait_cycles(HOLD_CYCLES);
    check(!cmd_flush_held, "no CFG reload flushes while pipeline A has no room");
    check(cmd_sent != cmd_finished || cmd_valid, "MODIFY waits for room in pipeline A");

    // Open the stage again and let the MODIFY end
    rspseq_hold = 0;
    wait_cmds(5_000, "MODIFY ends once pipeline A has room");
    check(!last_cmd_err, "MODIFY to ERROR succeeded");

    wait_cycles(20);
    check(cmd_flushes == flushes + 1, $sformatf("one flush for the MODIFY, %0d seen",
                                                 cmd_flushes - flushes));
    drain("ctx_cfg_reload_waits_for_exec_room");
    report_case("ctx_cfg_reload_waits_for_exec_room", failed_before);
  endtask

  // A MODIFY of a cached QP is done only once its new CFG has passed the execute stage of
  // both pipelines. Pipeline A shows its reload by the flush of a QP leaving READY.
  task automatic ctx_modify_done_after_reload();
    localparam int MODIFY_QP = 32'h0D4B;
    int failed_before;
    int flushes;
    failed_before = failed;
    $display("tb_ctx_cache: ctx_modify_done_after_reload on QP 0x%0h", MODIFY_QP);
    directed_setup();
    run_both(MODIFY_QP, 1);

    // Move the cached QP to ERROR and wait for the command
    write_state(MODIFY_QP, QPS_ERROR);
    flushes = cmd_flushes;
    run_cmd(MODIFY_QP, QPC_MODIFY);
    check(!last_cmd_err, "MODIFY to ERROR succeeded");
    check(cmd_flushes == flushes + 1, $sformatf("one flush for the MODIFY, %0d seen",
                                                 cmd_flushes - flushes));
    check(cmd_flushes == flushes + 1 && cmd_flush_cycle < cmd_done_cycle, $sformatf(
          "MODIFY done at cycle %0d, after pipeline A took the new CFG at cycle %0d",
          cmd_done_cycle, cmd_flush_cycle));
    drain("ctx_modify_done_after_reload");
    report_case("ctx_modify_done_after_reload", failed_before);
  endtask

  // A command starts only while the receive queue has a place for the flush it may push
  task automatic ctx_cmd_waits_for_flush_room();
    localparam int MODIFY_QP = 32'h0E5D;
    localparam int HOLD_CYCLES = 300;
    int failed_before;
    failed_before = failed;
    $display("tb_ctx_cache: ctx_cmd_waits_for_flush_room on QP 0x%0h", MODIFY_QP);
    directed_setup();
    run_both(MODIFY_QP, 1);

    // Fill the flush queue, then ask for a MODIFY to ERROR
    write_state(MODIFY_QP, QPS_ERROR);
    flush_room <= 1'b0;
    cmd_script.push_back(MODIFY_QP * 4 + int'(QPC_MODIFY));
    wait_cycles(HOLD_CYCLES);
    check(cmd_valid && cmd_sent == cmd_finished, "MODIFY not taken while the flush queue is full");

    // Free a place and let the MODIFY end
    flush_room <= 1'b1;
    wait_cmds(5_000, "MODIFY ends once the flush queue has a place");
    check(!last_cmd_err, "MODIFY to ERROR succeeded");
    drain("ctx_cmd_waits_for_flush_room");
    report_case("ctx_cmd_waits_for_flush_room", failed_before);
  endtask

  // Placement's error events while its request queue is full. Placement drains that queue only
  // while its error queue has room, and the error queue drains through these events, so they
  // must issue. Packet events write the queue, so none of them may issue.
  task automatic ctx_error_passes_full_placement();
    localparam int OPS = 20;
    localparam int PACKETS = 8;
    localparam int OP_CYCLES = 400;
    localparam int QPN = 32'h00D9;
    int failed_before = failed;
    int errors_start;
    int packets_start;
    directed_setup();
    $display("tb_ctx_cache: ctx_error_passes_full_placement, %0d error events and %0d packets on QP 0x%0h with the placement queue full",
             OPS, PACKETS, QPN);
    load_qp(QPN);

    // Close the placement queue, then offer packets and errors together
    place_hold = 1;
    wait_cycles(4);
    errors_start = a_error_executed;
    packets_start = a_rx_executed;
    for (int i = 0; i < PACKETS; i++) rx_script.push_back('{QPN, 0, RXE_FULL});
    a_flood_qpn[PA_CL_PLACE] = QPN;
    a_flood_left[PA_CL_PLACE] = OPS;
    for (int i = 0; i < OP_CYCLES && a_flood_left[PA_CL_PLACE] != 0; i++) wait_cycles(1);
    wait_cycles(ISSUE_TO_EXEC * 4);
    $display("tb_ctx_cache: %0d error events and %0d packets executed with the placement queue full",
             a_error_executed - errors_start, a_rx_executed - packets_start);
    check(a_error_executed - errors_start == OPS, $sformatf(
          "%0d of %0d placement errors executed with the placement queue full",
          a_error_executed - errors_start, OPS));
    check(a_rx_executed == packets_start, $sformatf(
          "%0d packet events executed with the placement queue full",
          a_rx_executed - packets_start));

    // Open the queue and let the packets through
    place_hold = 0;
    a_flood_left[PA_CL_PLACE] = 0;
    drain("ctx_error_passes_full_placement");
    check(a_rx_executed - packets_start == PACKETS, $sformatf(
          "%0d of %0d packet events executed once the placement queue had room",
          a_rx_executed - packets_start, PACKETS));
    report_case("ctx_error_passes_full_placement", failed_before);
  endtask

  // Placement's error events while the ACK queue is full. That queue drains only as placement
  // publishes tickets, which waits for its writes to retire, which waits for these events. They
  // carry a spare NAK, so they must issue on their own ready, cold QPs among them, while
  // packets and the retransmission unit's errors wait.
  task automatic ctx_place_error_passes_full_acks();
    localparam int OPS = 20;
    localparam int PACKETS = 8;
    localparam int OP_CYCLES = 600;
    localparam int QPN = 32'h00E1;
    localparam int COLD_QPN = 32'h61E3;
    int failed_before = failed;
    int errors_start;
    int packets_start;
    directed_setup();
    $display("tb_ctx_cache: ctx_place_error_passes_full_acks, %0d error events on QP 0x%0h and %0d on QP 0x%0h, %0d packets and %0d retransmission errors with the ACK queue full",
             OPS, QPN, OPS, COLD_QPN, PACKETS, OPS);
    load_qp(QPN);

    // Close the ACK queue, then offer everything together
    rspseq_hold = 1;
    wait_cycles(4);
    errors_start = a_error_executed;
    packets_start = a_rx_executed;
    for (int i = 0; i < PACKETS; i++) rx_script.push_back('{QPN, 0, RXE_FULL});
    a_flood_qpn[PA_CL_RETX] = QPN;
    a_flood_left[PA_CL_RETX] = OPS;
    a_flood_qpn[PA_CL_PLACE] = QPN;
    a_flood_left[PA_CL_PLACE] = OPS;
    for (int i = 0; i < OP_CYCLES && a_flood_left[PA_CL_PLACE] != 0; i++) wait_cycles(1);
    wait_cycles(ISSUE_TO_EXEC * 4);
    $display("tb_ctx_cache: %0d error events and %0d packets executed on QP 0x%0h with the ACK queue full",
             a_error_executed - errors_start, a_rx_executed - packets_start, QPN);
    check(a_error_executed - errors_start == OPS, $sformatf(
          "%0d of %0d placement errors executed with the ACK queue full",
          a_error_executed - errors_start, OPS));
    check(a_rx_executed == packets_start, $sformatf("%0d packet events executed with the ACK queue full",
                                                    a_rx_executed - packets_start));
    check(a_flood_left[PA_CL_RETX] == OPS || a_flood_left[PA_CL_RETX] == OPS - 1, $sformatf(
          "%0d retransmission errors accepted with the ACK queue full",
          OPS - a_flood_left[PA_CL_RETX]));

    // Send errors for a QP that misses, so their replays need the same ready
    errors_start = a_error_executed;
    a_flood_qpn[PA_CL_PLACE] = COLD_QPN;
    a_flood_left[PA_CL_PLACE] = OPS;
    for (int i = 0; i < OP_CYCLES && a_flood_left[PA_CL_PLACE] != 0; i++) wait_cycles(1);
    wait_cycles(200);
    $display("tb_ctx_cache: %0d error events executed on QP 0x%0h with the ACK queue full",
             a_error_executed - errors_start, COLD_QPN);
    check(a_error_executed - errors_start == OPS, $sformatf(
          "%0d of %0d placement errors of an uncached QP executed with the ACK queue full",
          a_error_executed - errors_start, OPS));

    // Open the queue and let the rest through
    rspseq_hold = 0;
    a_flood_left[PA_CL_PLACE] = 0;
    wait (a_flood_left[PA_CL_RETX] == 0);
    drain("ctx_place_error_passes_full_acks");
    check(a_rx_executed - packets_start == PACKETS, $sformatf(
          "%0d of %0d packet events executed once the ACK queue had room",
          a_rx_executed - packets_start, PACKETS));
    report_case("ctx_place_error_passes_full_acks", failed_before);
  endtask

  // Atomic-done events while the ACK queue is full. Each frees a READ response table entry only
  // as it issues, and it writes no ACK or completion, so it must issue on the ready of
  // placement's write errors while packets wait.
  task automatic ctx_atomic_done_passes_full_acks();
    localparam int OPS = 20;
    localparam int PACKETS = 8;
    localparam int OP_CYCLES = 600;
    localparam int QPN = 32'h00E5;
    int failed_before = failed;
    int done_start;
    int packets_start;
    directed_setup();
    $display("tb_ctx_cache: ctx_atomic_done_passes_full_acks, %0d atomic-done events and %0d packets on QP 0x%0h with the ACK queue full",
             OPS, PACKETS, QPN);
    load_qp(QPN);

    // Close the ACK queue, then offer the events and the packets
    rspseq_hold = 1;
    wait_cycles(4);
    done_start = a_done_executed;
    packets_start = a_rx_executed;
    for (int i = 0; i < PACKETS; i++) rx_script.push_back('{QPN, 0, RXE_FULL});
    rdat_done_flood = 1;
    a_flood_qpn[PA_CL_RDAT] = QPN;
    a_flood_left[PA_CL_RDAT] = OPS;
    for (int i = 0; i < OP_CYCLES && a_flood_left[PA_CL_RDAT] != 0; i++) wait_cycles(1);
    wait_cycles(ISSUE_TO_EXEC * 4);
    $display("tb_ctx_cache: %0d atomic-done events and %0d packets executed with the ACK queue full",
             a_done_executed - done_start, a_rx_executed - packets_start);
    check(a_done_executed - done_start == OPS, $sformatf(
          "%0d of %0d atomic-done events executed with the ACK queue full",
          a_done_executed - done_start, OPS));
    check(a_rx_executed == packets_start, $sformatf("%0d packet events executed with the ACK queue full",
                                                    a_rx_executed - packets_start));

    // Open the queue and let the packets through
    rspseq_hold = 0;
    a_flood_left[PA_CL_RDAT] = 0;
    rdat_done_flood = 0;
    drain("ctx_atomic_done_passes_full_acks");
    check(a_rx_executed - packets_start == PACKETS, $sformatf(
          "%0d of %0d packet events executed once the ACK queue had room",
          a_rx_executed - packets_start, PACKETS));
    report_case("ctx_atomic_done_passes_full_acks", failed_before);
  endtask

  // Let packets of uncached QPs take the miss entries, and close the queue their replays need
  // with the given hold before their fills return
  task automatic park_packets(int pipe, int cold_base, ref bit hold);
    mem_hold = 1;
    for (int i = 0; i < MISS_ENTRIES; i++) rx_script.push_back('{cold_base + i, pipe, RXE_FULL});
    wait (rx_script.size() == 0 && !rx_valid);
    wait_cycles(20);
    hold = 1;
    wait_cycles(4);
    mem_hold = 0;
    wait_cycles(200);
    $display("tb_ctx_cache: %0d miss entries free with the packets waiting",
             u_dut.u_miss.miss_free);
  endtask

  // Count the error events that execute within the bound
  task automatic offer_errors(int pipe, int port, int qpn, int ops, output int executed);
    localparam int OP_CYCLES = 400;
    int start;
    start = (pipe == 0) ? a_error_executed : executed_ops;
    if (pipe == 0) begin
      a_flood_qpn[port]  = qpn;
      a_flood_left[port] = ops;
    end else begin
      flood_b(port, int'(PB_ERROR), qpn, ops);
    end
    for (int i = 0; i < OP_CYCLES && (pipe == 0 ? a_flood_left[port] : b_flood_left[port]) != 0;
         i++) begin
      wait_cycles(1);
    end
    wait_cycles(ISSUE_TO_EXEC * 4);
    executed = ((pipe == 0) ? a_error_executed : executed_ops) - start;
    if (pipe == 0) a_flood_left[port] = 0;
    else flood_b(port, -1, qpn, 0);
  endtask

  // Packets whose replays wait for a queue that drains only through one client's error events
  // hold the miss entries. That client must still find an entry.
  task automatic ctx_error_passes_packets_waiting(string name, int pipe, int error_pipe,
                                                   int port, int error_qpn, int cold_base,
                                                   ref bit hold);
    localparam int OPS = 4;
    int failed_before = failed;
    int executed;
    directed_setup();
    $display("tb_ctx_cache: %s, %0d packets of cold QPs on pipeline %0d and %0d error events on QP 0x%0h",
             name, MISS_ENTRIES, pipe, OPS, error_qpn);
    load_qp(error_qpn);
    park_packets(pipe, cold_base, hold);
    offer_errors(error_pipe, port, error_qpn, OPS, executed);
    check(executed == OPS, $sformatf("%0d of %0d error events executed while packets held the miss entries",
                                     executed, OPS));
    hold = 0;
    drain(name);
    report_case(name, failed_before);
  endtask

  // Random traffic, resets and the full-pool and fill-error phases
  task automatic random_phases();
    exec_ready_rate = 85;
    traffic("short memory, random traffic", 40_000);

    // Reset in the middle of traffic
    traffic_on = 1;
    wait_cycles(5_000);
    $display("tb_ctx_cache: reset in mid-traffic at cycle %0d", cycle);
    reset_dut();
    wait (ctx_init_done);
    traffic("traffic after reset", 10_000);

    access_after_reset();

    // Long memory: misses pile up, miss entries and the pool fill
    mem_latency_min = 400;
    mem_latency_max = 400;
    rx_rate = 90;
    client_rate = 3;
    cold_share = 90;
    traffic("400-cycle memory, miss entries full", 40_000);
    check(drops_miss > 0, "no packet dropped for lack of miss entries");

    // Eight QPs in one set: long pending lists fill the pool
    crowd = 1;
    client_rate = 60;
    traffic("400-cycle memory, pending pool full", 60_000);
    check(drops_pool > 0, "no packet dropped for lack of pending entries");
    crowd = 0;

    // Failed fills place zero lines that run what waits, until software
    // destroys or modifies them
    mem_latency_min = 2;
    mem_latency_max = 60;
    rx_rate = 40;
    client_rate = 5;
    cold_share = 60;
    fill_error_rate = 300;
    auto_recover = 1;
    traffic("fill errors", 10_000);
    fill_error_rate = 0;
    drain("fill error recovery");
    auto_recover = 0;
    check(failed_execs > 0, "no operation ran on a failed line");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    next_id = 1;
    traffic_on = 0;
    rx_rate = 40;
    client_rate = 10;
    exec_ready_rate = 90;
    dma_ready_rate = 80;
    pin_rate = 5;
    cmd_rate = 20;
    cold_share = 50;
    fill_error_rate = 0;
    fail_qpn = -1;
    fail_reads_left = 0;
    auto_recover = 0;
    crowd = 0;
    mem_hold = 0;
    read_gaps = 1;
    release_delay = 0;
    evict_first_cycle = 0;
    b_directed_left = 0;
    foreach (a_flood_left[i]) a_flood_left[i] = 0;
    rdat_done_flood = 0;
    foreach (b_flood_left[i]) b_flood_left[i] = 0;
    foreach (b_flood_kind[i]) b_flood_kind[i] = -1;
    share_watch = 0;
    pool_watch = 0;
    mem_latency_min = 2;
    mem_latency_max = 30;
    directed_left = 0;
    directed_latency_seen = 0;
    first_burst_accept = 0;
    rx_cell = 0;
    flush_room = 1'b1;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait (ctx_init_done);
    $display("tb_ctx_cache: sweep took %0d cycles", cycle - 4);

    directed_latency();

    // Skip the random phases with +directed
    if (!$test$plusargs("directed")) random_phases();

    // Directed cases from the protocol models and the design review
    ctx_back_to_back_same_qp();
    ctx_tail_finds_pool_full();
    ctx_pool_alloc_both_pipelines();
    ctx_send_behind_replaying_list();
    ctx_ready_set_pin_starves_miss();
    ctx_slow_release_asks_once();
    ctx_fill_error_loses_nothing();
    ctx_fill_error_counts_packets();
    ctx_modify_out_of_reset();
    ctx_failed_set_drops_packets();
    ctx_destroy_keeps_live_pools();
    ctx_cmd_uncached_releases();
    ctx_parser_flood_share();
    ctx_ack_passes_full_scheduler();
    ctx_confirm_passes_full_scheduler();
    ctx_send_passes_full_retx();
    ctx_error_passes_full_retx_errors();
    ctx_turn_passes_waiting_misses();
    ctx_turn_passes_client_misses();
    ctx_turn_passes_destroy();
    ctx_release_waits_for_exec_room();
    ctx_cfg_reload_waits_for_exec_room();
    ctx_modify_done_after_reload();
    ctx_cmd_waits_for_flush_room();
    ctx_error_passes_full_placement();
    ctx_place_error_passes_full_acks();
    ctx_atomic_done_passes_full_acks();
    ctx_error_passes_packets_waiting("ctx_error_passes_packets_waiting_placement", 0, 0, PA_CL_PLACE,
                                     32'h00DB, 32'h5720, place_hold);
    ctx_error_passes_packets_waiting("ctx_error_passes_acks_waiting_retx_errors", 1, 0, PA_CL_RETX,
                                     32'h00DD, 32'h5840, retx_client_hold);
    ctx_error_passes_packets_waiting("ctx_error_passes_packets_waiting_tracker_errors", 0, 1,
                                     PB_CL_RSPSEQ, 32'h00DF, 32'h5960, rspseq_hold);

    $display("tb_ctx_cache: hits %0d misses %0d evictions %0d write-backs %0d (%0d seen)", hits,
             misses, evictions, wb_pulses, writebacks);
    $display("tb_ctx_cache: drops pool %0d miss %0d fill %0d, commands %0d (%0d errors)",
             drops_pool, drops_miss, drops_fill, cmd_finished, cmd_errors);
    $display(
        "tb_ctx_cache: evict requests %0d, fill errors %0d (%0d reported), %0d ops on failed lines, %0d client ops lost",
        evict_requests, fill_errors, err_reported, failed_execs, client_discards);
    check(client_discards == 0, "client ops lost");
    check(err_reported == fill_errors && err_expected.size() == 0, "every failed read reported");
    check(evictions > 0 && writebacks > 0, "evictions and write-backs happened");
    $display("tb_ctx_cache: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ctx_cache: failed");
    $finish;
  end

endmodule
