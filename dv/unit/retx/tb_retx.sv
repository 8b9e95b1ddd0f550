// Retransmission unit testbench

module tb_retx;
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MTU = 1024;
  localparam int RETRY_LIMIT = 2;
  localparam int TIMEOUT = 50;
  localparam int RNR_LIMIT = 2;
  localparam int RNR_DELAY = 20;
  localparam int CQN = 3;
  localparam int QPN = 17;
  localparam int HANDLE = 5;
  localparam int SQ_PRODUCER = 40;
  localparam int ERR_FROM_B = 8;

  // Jobs the queue holds before the execute stage stops, from the unit's depth and stages
  localparam int JOB_SOFT_LIMIT = 32 - (8 + 5 + 3 + 1) - 8;

  logic   clk;
  longint cycle;
  logic   rst_n = 1'b0;

  tb_clock #(
      .NAME("tb_retx"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // DUT ports
  logic                              exec_valid;
  gdr_pb_exec_t                      exec;
  logic                              exec_failed = 1'b0;
  gdr_req_t                          req_next;
  logic                              exec_ready;
  logic                              client_ready;
  logic                              run_ready;
  logic            [     TICK_W-1:0] tick;
  logic                              job_valid;
  logic                              job_ready;
  gdr_tx_job_t                       job;
  logic                              confirm_valid;
  logic            [            7:0] confirm_tag;
  logic                              confirm_keep;
  logic                              acked_valid;
  logic            [      QPN_W-1:0] acked_qpn;
  logic            [      PSN_W-1:0] acked_psn;
  logic            [SACK_RANGES-1:0] marks_valid;
  gdr_sack_range_t [SACK_RANGES-1:0] marks;
  logic                              sched_err_valid;
  logic                              sched_err_ready;
  gdr_err_event_t                    sched_err;
  logic                              err_valid;
  logic                              err_ready;
  gdr_pa_op_t                        err;
  logic                              insert_valid;
  logic                              insert_ready;
  logic            [      TMR_W-1:0] insert_handle;
  logic            [      QPN_W-1:0] insert_qpn;
  logic            [     TICK_W-1:0] insert_deadline;
  logic                              free_valid;
  logic                              free_ready;
  logic            [      TMR_W-1:0] free_handle;
  logic                              resp_valid;
  ort_event_t                        resp;
  ort_probe_t                        probe;
  ort_probe_hit_t                    probe_hit = '0;
  ort_lookup_t                       job_probe;
  logic                              job_open = 1'b0;
  logic                              walk_busy = 1'b0;
  logic                              lookup_valid;
  logic                              push_valid;
  logic              [    QPN_W-1:0] push_qpn;
  logic                              push_hold;
  logic              [ORDER_SEQ_W-1:0] push_seq;
  logic                              range_done_valid;
  logic              [    ORT_W-1:0] range_done_entry;
  logic                              lookup_ready;
  ort_lookup_t                       lookup;
  logic                              report_valid = 1'b0;
  logic                              report_ready;
  ort_report_t                       report = '0;
  logic                              rdreq_op_valid;
  logic                              rdreq_op_ready = 1'b1;
  gdr_pb_op_t                        rdreq_op;
  logic                              kill_valid;
  logic                              kill_keep;
  logic            [      QPN_W-1:0] kill_qpn;
  logic                              rd_cpl_valid;
  ort_cpl_t                          rd_cpl;
  logic                              rd_cpl_hit = 1'b0;
  logic            [            7:0] rd_cpl_opcode = '0;
  logic                              cpl_valid;
  logic                              cpl_ready;
  gdr_cpl_req_t                      cpl;
  logic            [            9:0] stats;
  logic                              drop_valid;
  logic                              drop_ready;
  gdr_place_req_t                    drop;

  gdr_retx u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_tick_count           (tick),
      .ctx_exec_b_valid          (exec_valid),
      .ctx_exec_b                (exec),
      .ctx_exec_b_failed         (exec_failed),
      .retx_ctx_req_next         (req_next),
      .retx_ctx_exec_ready       (exec_ready),
      .retx_ctx_client_ready     (client_ready),
      .retx_ctx_run_ready        (run_ready),
      .retx_sched_job_valid      (job_valid),
      .retx_sched_job_ready      (job_ready),
      .retx_sched_job            (job),
      .retx_sched_push_valid     (push_valid),
      .retx_sched_push_qpn       (push_qpn),
      .retx_sched_push_hold      (push_hold),
      .sched_retx_push_seq       (push_seq),
      .retx_sched_confirm_valid  (confirm_valid),
      .retx_sched_confirm_tag    (confirm_tag),
      .retx_sched_confirm_keep   (confirm_keep),
      .retx_sched_acked_valid    (acked_valid),
      .retx_sched_acked_qpn      (acked_qpn),
      .retx_sched_acked_psn      (acked_psn),
      .retx_sched_marks_valid    (marks_valid),
      .retx_sched_marks          (marks),
      .sched_retx_err_valid      (sched_err_valid),
      .sched_retx_err_ready      (sched_err_ready),
      .sched_retx_err            (sched_err),
      .retx_ctx_err_valid        (err_valid),
      .retx_ctx_err_ready        (err_ready),
      .retx_ctx_err              (err),
      .retx_timer_insert_valid   (insert_valid),
      .retx_timer_insert_ready   (insert_ready),
      .retx_timer_insert_handle  (insert_handle),
      .retx_timer_insert_qpn     (insert_qpn),
      .retx_timer_insert_deadline(insert_deadline),
      .retx_timer_free_valid     (free_valid),
      .retx_timer_free_ready     (free_ready),
      .retx_timer_free_handle    (free_handle),
      .retx_rdreq_event_valid    (resp_valid),
      .retx_rdreq_event_ready    (1'b1),
      .retx_rdreq_event          (resp),
      .retx_rdreq_kill_valid     (kill_valid),
      .retx_rdreq_kill_keep      (kill_keep),
      .retx_rdreq_kill_qpn       (kill_qpn),
      .retx_rdreq_probe          (probe),
      .rdreq_retx_probe          (probe_hit),
      .retx_rdreq_job_probe      (job_probe),
      .rdreq_retx_job_open       (job_open),
      .rdreq_retx_job_busy       (walk_busy && (job_probe.qpn == QPN_W'(QPN))),
      .retx_rdreq_lookup_valid   (lookup_valid),
      .retx_rdreq_lookup_ready   (lookup_ready),
      .retx_rdreq_lookup         (lookup),
      .retx_rdreq_range_done_valid(range_done_valid),
      .retx_rdreq_range_done_entry(range_done_entry),
      .rdreq_retx_report_valid   (report_valid),
      .rdreq_retx_report_ready   (report_ready),
      .rdreq_retx_report         (report),
      .retx_ctx_op_valid         (rdreq_op_valid),
      .retx_ctx_op_ready         (rdreq_op_ready),
      .retx_ctx_op               (rdreq_op),
      .retx_place_drop_valid     (drop_valid),
      .retx_place_drop_ready     (drop_ready),
      .retx_place_drop           (drop),
      .retx_cpl_req_valid        (cpl_valid),
      .retx_cpl_req_ready        (cpl_ready),
      .retx_cpl_req              (cpl),
      .retx_rdreq_cpl_valid      (rd_cpl_valid),
      .retx_rdreq_cpl            (rd_cpl),
      .rdreq_retx_cpl_hit        (rd_cpl_hit),
      .rdreq_retx_cpl_opcode     (rd_cpl_opcode),
      .retx_regs_ack_rx          (stats[0]),
      .retx_regs_nak_rx          (stats[1]),
      .retx_regs_cnp_rx          (stats[2]),
      .retx_regs_stale           (stats[3]),
      .retx_regs_drop_qp_state   (stats[4]),
      .retx_regs_fallback        (stats[9]),
      .retx_regs_timeout         (stats[6]),
      .retx_regs_retry_err       (stats[7]),
      .retx_regs_qp_error        (stats[8])
  );

  // Retransmitted frames are counted at the framer, outside this unit
  assign stats[5] = 1'b0;

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_retx: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Requester model: messages by unbounded sequence number, PSN = base + seq
  // ---------------------------------------------------------------------

  typedef struct {
    int     wqe;
    longint first;
    longint packets;
  } msg_t;

  msg_t                msgs                                               [ $];
  logic   [ PSN_W-1:0] psn_base;
  longint              model_next;
  longint              model_acked;
  int                  model_posted;
  int                  expect_cpl;  // next WQE index expected to complete
  bit                  model_error;
  int                  retx_kept                                          [ $];
  int                  timer_frees;
  int                  timer_inserts;
  logic   [TICK_W-1:0] last_insert_deadline;
  int                  pa_errors;
  logic   [       7:0] last_pa_status;
  bit                  pa_from_b;
  int                  stat_count                                         [10];

  // Marks, bitmap and pool of the requester model
  typedef struct {
    longint first;
    int     count;
  } range_t;

  bit model_marked          [longint];
  bit model_holds;
  int model_pool_free = 256;
  bit model_fallback_taken;
  int model_fallbacks = 0;

  function automatic logic [PSN_W-1:0] psn_of(longint seq);
    return psn_base + PSN_W'(seq);
  endfunction

  // Sequence number of a PSN near the model's acknowledged point
  function automatic longint seq_of(logic [PSN_W-1:0] psn);
    logic [PSN_W-1:0] d;
    logic [PSN_W-1:0] back;
    d = psn - psn_of(model_acked);
    back = psn_of(model_acked) - psn;
    if (d[PSN_W-1]) return model_acked - longint'(back);
    return model_acked + longint'(d);
  endfunction

  function automatic int msg_index_of(longint seq);
    for (int i = 0; i < msgs.size(); i++) begin
      if (seq >= msgs[i].first && seq < msgs[i].first + msgs[i].packets) return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------
  // Request table model: sequence numbers of READ and atomic requests whose
  // response is not complete
  // ---------------------------------------------------------------------

  bit                 model_open         [longint];
  logic   [PSN_W-1:0] oldest_carried     [$];
  longint             job_cycles         [$];

  // The table's walk after a lookup, a fixed time long when asked for
  bit                 emulate_walk = 0;
  longint             walk_end_cycle = 0;
  longint             walk_release = 0;

  always @(posedge clk) begin
    if (rst_n && emulate_walk && lookup_valid && lookup_ready) begin
      walk_busy <= 1'b1;
      walk_end_cycle <= cycle + 40;
    end else if (walk_busy && cycle >= walk_end_cycle) begin
      walk_busy <= 1'b0;
      walk_release <= cycle;
    end
  end
  longint lookup_seqs[$];

  // Retired requests the table holds for their WQE's completion entry, by WQE index
  int     model_held [int];

  // Answer the job queue's question for the job the locator offers, and the completion run's
  // for the entry it is about to write
  always @(negedge clk) begin
    job_open <= (job_probe.qpn == QPN_W'(QPN)) && model_open.exists(seq_of(job_probe.psn));
    rd_cpl_hit <= (rd_cpl.qpn == QPN_W'(QPN)) && model_held.exists(int'(rd_cpl.wqe_index));
    rd_cpl_opcode <= model_held.exists(
        int'(rd_cpl.wqe_index)
    ) ? 8'(model_held[int'(rd_cpl.wqe_index)]) : 8'h00;
  end

  function automatic ort_probe_hit_t probe_answer(ort_probe_t p);
    ort_probe_hit_t hit;
    hit = '0;
    if (p.qpn != QPN_W'(QPN)) return hit;
    foreach (model_open[s]) begin
      longint base_seq;
      base_seq = seq_of(p.base);
      hit.any  = 1'b1;
      for (int k = 0; k < PROBE_PSNS; k++) if (s == base_seq + k) hit.block[k] = 1'b1;
      if (s == seq_of(p.job)) hit.job = 1'b1;
      if (s >= base_seq && s < seq_of(p.acked)) hit.below = 1'b1;
    end
    hit.held = (model_held.size() != 0);
    hit.walking = walk_busy;
    return hit;
  endfunction

  // Record each lookup, and each open request that a sweep reaches, in PSN order
  always @(posedge clk) begin
    if (rst_n && lookup_valid && lookup_ready) begin
      check(lookup.qpn == QPN_W'(QPN), "lookup QP");
      if (lookup.sweep) begin
        longint first;
        longint last;
        first = seq_of(lookup.psn);
        last  = seq_of(lookup.sweep_end);
        check(first < last && last <= model_acked, $sformatf(
              "sweep from %0d to %0d below the acknowledged %0d", first, last, model_acked));
        for (longint s = first; s < last; s++) if (model_open.exists(s)) lookup_seqs.push_back(s);
      end else begin
        lookup_seqs.push_back(seq_of(lookup.psn));
      end
    end
  end

  // ---------------------------------------------------------------------
  // Cache model: one QP, every operation sees the result of the one before
  // ---------------------------------------------------------------------

  gdr_req_t req;
  gdr_cfg_t cfg;
  int       op_qpn = QPN;

  // Cells of received events: every event but a response or a TAIL must come back as one drop
  int       next_cell = 0;
  int       cells_owed     [$];
  int       drops_seen = 0;

  // Drive one operation in the execute stage and take its write into the context
  task automatic present_op(gdr_pb_kind_e kind, logic [AUX_W-1:0] aux, gdr_rx_event_t rx);
    if (kind == PB_RX && rx.kind != RXE_TAIL && rx.opcode != OP_READ_RESP &&
        rx.opcode != OP_ATOMIC_RESP) begin
      cells_owed.push_back(op_qpn * 65536 + int'(rx.head_cell));
    end
    exec = '0;
    exec.slot = SLOT_W'(9);
    exec.op.kind = kind;
    exec.op.qpn = QPN_W'(op_qpn);
    exec.op.rx = rx;
    exec.op.aux = aux;
    exec.cfg = cfg;
    exec.req = req;
    #1;
    probe_hit = probe_answer(probe);
    #1;
    req = req_next;
  endtask

  task automatic exec_op(gdr_pb_kind_e kind, logic [AUX_W-1:0] aux, gdr_rx_event_t rx);
    @(negedge clk);
    while (!exec_ready) @(negedge clk);
    exec_valid = 1'b1;
    present_op(kind, aux, rx);
    @(negedge clk);
    exec_valid = 1'b0;
  endtask

  // Two operations in consecutive cycles, the second seeing the first one's write
  task automatic exec_pair(gdr_pb_kind_e kind_first, logic [AUX_W-1:0] aux_first,
                           gdr_rx_event_t rx_first, gdr_pb_kind_e kind_second,
                           logic [AUX_W-1:0] aux_second, gdr_rx_event_t rx_second);
    @(negedge clk);
    while (!exec_ready) @(negedge clk);
    exec_valid = 1'b1;
    present_op(kind_first, aux_first, rx_first);
    @(negedge clk);
    check(exec_ready, "second operation of the pair issued in the next cycle");
    present_op(kind_second, aux_second, rx_second);
    @(negedge clk);
    exec_valid = 1'b0;
  endtask

  // Scheduler's PB_SEND rule on the bench's copy of the context
  task automatic send_packet();
    msg_t             m;
    int               index;
    logic [PSN_W-1:0] packets_before;
    bit               first;
    bit               last;
    index = msg_index_of(model_next);
    m = msgs[index];
    first = (model_next == m.first);
    last = (model_next == m.first + m.packets - 1);
    packets_before = PSN_W'(model_next - m.first);
    check(req.next_psn == psn_of(model_next), "next PSN follows the model");
    if (!req.outstanding) begin
      req.oldest_psn   = req.next_psn;
      req.oldest_wqe   = req.sq_send;
      req.oldest_start = req.next_psn - packets_before;
    end
    req.start_ring[req.next_psn[WINDOW_W-1:0]] = first;
    req.next_psn = req.next_psn + 1'b1;
    req.wqe_offset = last ? '0 : req.wqe_offset + MLEN_W'(MTU);
    if (last) req.sq_send = req.sq_send + 1'b1;
    req.outstanding = 1'b1;
    req.deadline = tick + TICK_W'(TIMEOUT);
    model_next++;
  endtask

  function automatic bit window_open();
    return !req.error && !req.retx_active && (model_next < msgs[$].first + msgs[$].packets) &&
        gdr_req_window_open(req);
  endfunction

  task automatic post_message(int packets);
    msg_t m;
    m.wqe = model_posted;
    m.first = (msgs.size() == 0) ? 0 : msgs[$].first + msgs[$].packets;
    m.packets = packets;
    msgs.push_back(m);
    model_posted++;
  endtask

  function automatic gdr_rx_event_t ack_event(logic [7:0] syndrome, longint epsn_seq,
                                              logic [PSN_W-1:0] nak_psn, int sack_count);
    gdr_rx_event_t rx;
    rx = '0;
    rx.kind = RXE_FULL;
    rx.head_cell = CELL_W'(next_cell);
    next_cell++;
    rx.opcode = OP_ACK;
    rx.qpn = QPN_W'(QPN);
    rx.crc_ok = 1'b1;
    rx.mac_ok = 1'b1;
    rx.ext.ack.syndrome = syndrome;
    rx.ext.ack.cum_psn = psn_of(epsn_seq) - 1'b1;
    rx.ext.ack.nak_psn = nak_psn;
    rx.ext.ack.sack_count = 8'(sack_count);
    return rx;
  endfunction

  // ACK with SACK ranges, lowest first on the wire
  function automatic gdr_rx_event_t sack_event(logic [7:0] syndrome, longint epsn_seq,
                                               logic [PSN_W-1:0] nak_psn, range_t ranges[$]);
    gdr_rx_event_t rx;
    rx = ack_event(syndrome, epsn_seq, nak_psn, ranges.size());
    foreach (ranges[k]) begin
      rx.ext.ack.sack[SACK_RANGES-1-k].start  = psn_of(ranges[k].first);
      rx.ext.ack.sack[SACK_RANGES-1-k].len_m1 = 8'(ranges[k].count - 1);
    end
    return rx;
  endfunction

  // Apply an ACK's cumulative PSN and marks to the model, as the specification orders them
  function automatic void model_ack(longint epsn_seq, range_t ranges[$]);
    bit shown;
    bit moved;
    moved = 1'b0;
    if (epsn_seq > model_acked && epsn_seq <= model_next) begin
      model_acked = epsn_seq;
      model_fallback_taken = 1'b0;
      moved = 1'b1;
    end
    foreach (model_marked[q]) if (q < model_acked) model_marked.delete(q);
    shown = 1'b0;
    foreach (ranges[k]) begin
      for (longint q = ranges[k].first; q < ranges[k].first + ranges[k].count; q++) begin
        if (q >= model_acked && q < model_next) shown = 1'b1;
      end
    end
    if (shown && !model_holds && model_pool_free > 0) begin
      model_holds = 1'b1;
      model_pool_free--;
    end
    if (shown && model_holds) begin
      foreach (ranges[k]) begin
        for (longint q = ranges[k].first; q < ranges[k].first + ranges[k].count; q++) begin
          if (q >= model_acked && q < model_next) model_marked[q] = 1'b1;
        end
      end
    end else if (shown && !model_fallback_taken) begin
      model_fallback_taken = 1'b1;
      model_fallbacks++;
    end
    if (model_holds && model_marked.size() == 0) begin
      model_holds = 1'b0;
      model_pool_free++;
    end
  endfunction

  task automatic send_sack(logic [7:0] syndrome, longint epsn_seq, range_t ranges[$],
                           logic [PSN_W-1:0] nak_psn = '0);
    exec_op(PB_RX, '0, sack_event(syndrome, epsn_seq, nak_psn, ranges));
    check_acked_broadcast(epsn_seq);
    check_marks_broadcast(epsn_seq, ranges);
    model_ack(epsn_seq, ranges);
  endtask

  // The scheduler also hears the SACK ranges that reach into the window
  function automatic void check_marks_broadcast(longint epsn_seq, range_t ranges[$]);
    longint floor;
    bit shown;
    if (req.error) return;
    floor = (epsn_seq > model_acked && epsn_seq <= model_next) ? epsn_seq : model_acked;
    if (epsn_seq > model_next) return;
    shown = 1'b0;
    foreach (ranges[k]) begin
      if (ranges[k].first < model_next && ranges[k].first + ranges[k].count > floor) shown = 1'b1;
    end
    check((marks_valid != '0) == shown && (!shown || acked_qpn == QPN_W'(op_qpn)), $sformatf(
          "SACK ranges broadcast to the scheduler %0d, expected %0d", marks_valid != '0, shown));
  endfunction

  // Cumulative ACK up to, not including, seq; the model moves only forward
  task automatic send_ack(logic [7:0] syndrome, longint epsn_seq, logic [PSN_W-1:0] nak_psn = '0,
                          int sack_count = 0);
    range_t none[$];
    exec_op(PB_RX, '0, ack_event(syndrome, epsn_seq, nak_psn, sack_count));
    check_acked_broadcast(epsn_seq);
    model_ack(epsn_seq, none);
  endtask

  // The scheduler hears every forward move of the acknowledged PSN a cycle after execute
  function automatic void check_acked_broadcast(longint epsn_seq);
    if (req.error) return;
    if (epsn_seq > model_acked && epsn_seq <= model_next) begin
      check(acked_valid && (acked_qpn == QPN_W'(op_qpn)) && (acked_psn == psn_of(epsn_seq)),
            "acknowledged PSN broadcast to the scheduler");
    end else begin
      check(!acked_valid, "no broadcast when the acknowledged PSN stays");
    end
  endfunction

  // Give the QP the turns the scheduler would while it wants them
  task automatic run_turns(int limit);
    for (int i = 0; i < limit && req.retx_active && !req.error; i++) begin
      exec_op(PB_RETX, AUX_W'(9), '0);
    end
  endtask

  task automatic timer_expiry();
    exec_op(PB_TIMER, AUX_W'(HANDLE), '0);
  endtask

  // ---------------------------------------------------------------------
  // Scheduler model for jobs: each job is confirmed a few cycles later
  // ---------------------------------------------------------------------

  typedef struct {
    logic [PSN_W-1:0] psn;
    int               tag;
    int               due;
  } pending_t;

  pending_t             pending              [$];
  int                   other_jobs = 0;
  int                   jobs_seen;
  longint               job_seqs             [$];
  int                   next_tag = 0;
  int                   expect_keep          [$];
  logic     [PSN_W-1:0] confirm_psns         [$];
  bit                   hold_confirms = 1'b0;
  bit                   hold_jobs = 1'b0;
  bit                   open_jobs = 1'b0;
  longint               exec_cycle;
  longint               job_cycle;

  // Cycle of the last operation in the execute stage, and of the first job after it
  always @(posedge clk) begin
    if (exec_valid) begin
      exec_cycle <= cycle;
      job_cycle  <= -1;
    end else if (job_valid && job_cycle < 0) begin
      job_cycle <= cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready && job.qpn != QPN_W'(QPN)) other_jobs++;
    if (rst_n && job_valid && job_ready && job.qpn == QPN_W'(QPN)) begin
      longint   s;
      int       i;
      pending_t p;
      s = seq_of(job.psn);
      i = msg_index_of(s);
      jobs_seen++;
      job_seqs.push_back(s);
      job_cycles.push_back(cycle);
      oldest_carried.push_back(job.oldest_psn);
      check(job.retx, "job is a retransmission");
      check(s < model_next, $sformatf("job PSN %0d was sent", s));
      check(i >= 0, "job PSN belongs to a message");
      if (i >= 0) begin
        check(job.wqe_index == WQE_IDX_W'(msgs[i].wqe), $sformatf(
              "job %0d WQE %0d, model %0d", s, job.wqe_index, msgs[i].wqe));
        check(job.msg_offset == MLEN_W'((s - msgs[i].first) * MTU), $sformatf(
              "job %0d offset %0d", s, job.msg_offset));
      end
      check(job.pay_len == PLEN_W'(MTU), "job carries the MTU as its payload cap");
      check(seq_of(job.oldest_psn) <= model_oldest(), $sformatf(
            "job %0d carries oldest PSN %0d past the oldest unacknowledged %0d",
            s,
            seq_of(
                job.oldest_psn
            ),
            model_oldest()
            ));
      check(job.qpn == QPN_W'(QPN) && job.slot == SLOT_W'(9), "job QP and slot");
      p.psn = job.psn;
      p.tag = next_tag;
      p.due = 3 + ($urandom % 6);
      next_tag = (next_tag + 1) % 8;
      pending.push_back(p);
    end
  end

  // Confirm verdicts follow the model at the moment the confirm executes
  always @(posedge clk) begin
    if (rst_n && confirm_valid) begin
      logic [PSN_W-1:0] psn;
      int keep;
      psn  = confirm_psns.pop_front();
      keep = expect_keep.pop_front();
      check(confirm_keep == keep[0], $sformatf(
            "confirm of %0d keep %0d, model %0d", seq_of(psn), confirm_keep, keep));
      if (confirm_keep) begin
        retx_kept.push_back(int'(seq_of(psn)));
        check(seq_of(psn) >= model_acked, "no acknowledged packet is sent again");
      end
    end
  end

  task automatic confirm_due(bit all);
    while (pending.size() != 0 && (all || pending[0].due <= 0) && !hold_confirms) begin
      pending_t p;
      longint   s;
      p = pending.pop_front();
      s = seq_of(p.psn);
      confirm_psns.push_back(p.psn);
      expect_keep.push_back(
          (!model_error && s >= model_acked && s < model_next && !model_marked.exists(s)) ? 1 : 0);
      exec_op(PB_CONFIRM, AUX_W'({24'(p.tag), 8'd0, p.psn}), '0);
    end
    foreach (pending[k]) pending[k].due--;
  endtask

  task automatic drain(int cycles);
    for (int i = 0; i < cycles; i++) begin
      confirm_due(1'b0);
      @(negedge clk);
    end
    confirm_due(1'b1);
    repeat (12) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Completions, error events and timer requests
  // ---------------------------------------------------------------------

  bit flush_expected = 1'b0;
  int flush_ok_end;
  logic [7:0] flush_status;

  // Entries taken from the table, by WQE index, with the opcode an OK entry must carry
  int taken_opcode[int];

  always @(posedge clk) begin
    if (rst_n && rd_cpl_valid) begin
      check(!taken_opcode.exists(int'(rd_cpl.wqe_index)), $sformatf(
            "WQE %0d asks the table twice", rd_cpl.wqe_index));
      if (model_held.exists(int'(rd_cpl.wqe_index))) begin
        taken_opcode[int'(rd_cpl.wqe_index)] = model_held[int'(rd_cpl.wqe_index)];
        model_held.delete(int'(rd_cpl.wqe_index));
      end else begin
        taken_opcode[int'(rd_cpl.wqe_index)] = 8'hFF;
      end
    end
    if (rst_n && cpl_valid && cpl_ready) begin
      int i;
      logic [7:0] want_opcode;
      want_opcode = 8'hFF;
      if (taken_opcode.exists(expect_cpl) && cpl.cqe.status == CQS_OK) begin
        want_opcode = 8'(taken_opcode[expect_cpl]);
      end
      taken_opcode.delete(expect_cpl);
      check(cpl.cqe.wqe_index == WQE_IDX_W'(expect_cpl), $sformatf(
            "completion of WQE %0d, expected %0d", cpl.cqe.wqe_index, expect_cpl));
      check(cpl.cqn == CQN_W'(CQN) && cpl.cqe.qpn == 32'(QPN) && !cpl.cqe.recv && !cpl.fenced,
            "completion fields");
      check(cpl.cqe.opcode == want_opcode, $sformatf(
            "completion of WQE %0d status %0d opcode %h, expected %h",
            expect_cpl,
            cpl.cqe.status,
            cpl.cqe.opcode,
            want_opcode
            ));
      i = -1;
      foreach (msgs[k]) if (msgs[k].wqe == expect_cpl) i = k;
      if (!flush_expected) begin
        check(cpl.cqe.status == CQS_OK, "completion status OK");
        check(i >= 0 && msgs[i].first + msgs[i].packets <= model_acked, $sformatf(
              "WQE %0d completes only when acknowledged", expect_cpl));
        check(i >= 0 && !model_open.exists(msgs[i].first), $sformatf(
              "WQE %0d completes only after its response", expect_cpl));
      end else if (expect_cpl < flush_ok_end) begin
        check(cpl.cqe.status == CQS_OK, $sformatf("acknowledged WQE %0d flushed OK", expect_cpl));
      end else if (expect_cpl == flush_ok_end) begin
        check(cpl.cqe.status == flush_status, $sformatf(
              "failing WQE %0d status %0d", expect_cpl, cpl.cqe.status));
      end else begin
        check(cpl.cqe.status == CQS_FLUSHED, $sformatf("WQE %0d flushed", expect_cpl));
      end
      expect_cpl++;
    end
    if (rst_n && err_valid && err_ready) begin
      pa_errors++;
      last_pa_status = err.aux[7:0];
      pa_from_b = err.aux[ERR_FROM_B];
      check(err.kind == PA_ERROR && err.qpn == QPN_W'(QPN), "error event to pipeline A");
    end
    if (rst_n && insert_valid && insert_ready) begin
      timer_inserts++;
      last_insert_deadline = insert_deadline;
      check(insert_handle == TMR_W'(HANDLE) && insert_qpn == QPN_W'(QPN), "re-insert entry");
    end
    if (rst_n && free_valid && free_ready) begin
      timer_frees++;
      check(free_handle == TMR_W'(HANDLE), "freed entry");
    end
    for (int k = 0; k < 10; k++) if (rst_n && stats[k]) stat_count[k]++;
    if (rst_n && drop_valid && drop_ready) begin
      drops_seen++;
      check(drop.kind == PL_DROP, "cell release is a drop");
      check(
          cells_owed.size() != 0 && int'(drop.qpn) * 65536 + int'(drop.head_cell) == cells_owed[0],
          $sformatf(
          "drop of QP %0d cell %0d, %0s expected",
          drop.qpn,
          drop.head_cell,
          cells_owed.size() != 0 ? $sformatf(
              "QP %0d cell %0d", cells_owed[0] / 65536, cells_owed[0] % 65536
          ) : "none"
          ));
      check(drop.pay_len == '0, "drop of a packet without payload");
      if (cells_owed.size() != 0) void'(cells_owed.pop_front());
    end
  end

  // A merged drop holds until taken
  gdr_place_req_t drop_last;
  bit             drop_waited = 1'b0;

  always @(posedge clk) begin
    if (rst_n && drop_waited) begin
      check(drop_valid && drop == drop_last, "an offered drop holds until placement takes it");
    end
    drop_waited <= rst_n && drop_valid && !drop_ready;
    drop_last   <= drop;
  end

  // Random backpressure on every output
  always @(negedge clk) begin
    job_ready <= !hold_jobs && (open_jobs || (($urandom % 4) != 0));
    lookup_ready <= ($urandom % 2) != 0;
    cpl_ready <= ($urandom % 3) != 0;
    err_ready <= ($urandom % 2) != 0;
    insert_ready <= ($urandom % 2) != 0;
    free_ready <= ($urandom % 2) != 0;
    drop_ready <= ($urandom % 3) != 0;
  end

  // ---------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------

  // Oldest unacknowledged PSN: the acknowledged PSN, or an open READ or atomic before it
  function automatic longint model_oldest();
    longint oldest;
    oldest = model_acked;
    foreach (model_open[q]) if (q < oldest) oldest = q;
    return oldest;
  endfunction

  task automatic fresh_qp(logic [PSN_W-1:0] start);
    msgs.delete();
    pending.delete();
    job_seqs.delete();
    model_open.delete();
    model_held.delete();
    taken_opcode.delete();
    lookup_seqs.delete();
    retx_kept.delete();
    psn_base = start;
    model_next = 0;
    model_acked = 0;
    model_posted = 0;
    expect_cpl = 0;
    model_error = 1'b0;
    flush_expected = 1'b0;
    check(req.bitmap_valid == model_holds, "bitmap held as the model holds it");
    model_marked.delete();
    if (model_holds) model_pool_free++;
    model_holds = 1'b0;
    model_fallback_taken = 1'b0;
    req = '0;
    req.next_psn = start;
    req.acked_psn = start;
    req.oldest_psn = start;
    req.cursor = start;
    req.round_end = start;
    req.timer_valid = 1'b1;
    req.timer = 16'(HANDLE);
    req.sq_producer = 16'(SQ_PRODUCER);
    cfg = '0;
    cfg.state = QPS_READY;
    cfg.mtu = MTU_1K;
    cfg.retry_limit = 8'(RETRY_LIMIT);
    cfg.timeout_ticks = 16'(TIMEOUT);
    cfg.rnr_retry_limit = 8'(RNR_LIMIT);
    cfg.rnr_delay = 16'(RNR_DELAY);
    cfg.sq_cqn = 8'(CQN);
    cfg.sq_log_size = 8'd6;
  endtask

  // Send while the window is open, answering with cumulative ACKs in random steps
  task automatic traffic(int acks);
    for (int a = 0; a < acks; a++) begin
      int burst;
      int pick;
      burst = 1 + ($urandom % 40);
      for (int b = 0; b < burst && window_open(); b++) send_packet();
      pick = $urandom % 8;
      unique case (pick)
        0: send_ack(SYN_ACK, model_acked);  // duplicate
        1: send_ack(SYN_ACK, model_acked - longint'($urandom % 3));  // stale
        2: begin
          // Beyond the next PSN, dropped
          exec_op(PB_RX, '0, ack_event(SYN_ACK, model_next + 1 + longint'($urandom % 5), '0, 0));
        end
        default:
        send_ack(SYN_ACK, model_acked + (longint'($urandom) % (model_next - model_acked + 1)));
      endcase
      run_turns(8);
    end
  endtask

  task automatic finish_all();
    while (model_acked < msgs[$].first + msgs[$].packets) begin
      while (window_open()) send_packet();
      send_ack(SYN_ACK, model_next);
      run_turns(400);
    end
    run_turns(400);
    drain(40);
  endtask

  task automatic test_completions(logic [PSN_W-1:0] start, string name);
    $display("tb_retx: %s", name);
    fresh_qp(start);
    for (int m = 0; m < 24; m++)
      post_message((m % 5 == 0) ? 1 + ($urandom % 700) : 1 + ($urandom % 4));
    traffic(60);
    finish_all();
    check(expect_cpl == model_posted, $sformatf(
          "%s: %0d of %0d WQEs completed", name, expect_cpl, model_posted));
    check(!req.outstanding && (req.oldest_psn == req.next_psn), "nothing left outstanding");
    check(req.oldest_wqe == req.sq_send, "walker reached the send index");
  endtask

  task automatic test_seq_nak();
    longint hole;
    longint before_round;
    $display("tb_retx: sequence NAK go-back with confirms after later ACKs");
    fresh_qp(24'h00_1000);
    for (int m = 0; m < 6; m++) post_message(3);
    for (int i = 0; i < 18; i++) send_packet();
    send_ack(SYN_ACK, 4);
    hole = 4;
    before_round = jobs_seen;
    job_seqs.delete();
    hold_confirms = 1'b1;
    send_ack(SYN_NAK_SEQ, hole, psn_of(hole));
    check(req.retx_active, "sequence NAK starts a round");
    run_turns(40);
    repeat (20) @(negedge clk);
    check(jobs_seen - before_round == 14, $sformatf(
          "go-back sent %0d jobs", jobs_seen - before_round));
    for (int k = 0; k < job_seqs.size(); k++) begin
      check(job_seqs[k] == hole + k, $sformatf("go-back job %0d is PSN %0d", k, job_seqs[k]));
    end
    // Packets acknowledged while their retransmissions wait are discarded at confirm
    send_ack(SYN_ACK, 10);
    hold_confirms = 1'b0;
    drain(40);
    foreach (retx_kept[k]) check(retx_kept[k] >= 10, "kept retransmission not acknowledged");
    check(retx_kept.size() == 8, $sformatf("%0d retransmissions kept", retx_kept.size()));
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after go-back");
  endtask

  task automatic test_sel_nak();
    int jobs_before;
    $display("tb_retx: selective NAK and receiver-not-ready NAK");
    fresh_qp(24'h20_0000);
    for (int m = 0; m < 4; m++) post_message(4);
    for (int i = 0; i < 16; i++) send_packet();
    job_seqs.delete();
    jobs_before = jobs_seen;
    send_ack(SYN_NAK_SEL, 2, psn_of(9));
    send_ack(SYN_NAK_RNR, 3, psn_of(3));
    send_ack(SYN_NAK_SEL, 3, psn_of(20));  // never sent, ignored
    run_turns(10);
    repeat (12) @(negedge clk);
    check(jobs_seen - jobs_before == 1 && job_seqs.size() == 1 && job_seqs[0] == 9,
          "selective NAK resends its PSN only");
    drain(20);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after selective NAK");
  endtask

  task automatic test_timer();
    int frees;
    int inserts;
    int jobs;
    int timeouts;
    $display("tb_retx: timer expiries");
    fresh_qp(24'h30_0000);
    for (int m = 0; m < 4; m++) post_message(2);

    // Nothing outstanding frees the entry
    frees = timer_frees;
    timer_expiry();
    repeat (30) @(negedge clk);
    check(timer_frees == frees + 1 && !req.timer_valid, "idle expiry frees the entry");

    // A moved deadline re-inserts
    req.timer_valid = 1'b1;
    for (int i = 0; i < 8; i++) send_packet();
    inserts = timer_inserts;
    tick = req.deadline - 10;
    timer_expiry();
    repeat (30) @(negedge clk);
    check(timer_inserts == inserts + 1 && last_insert_deadline == req.deadline, $sformatf(
          "moved deadline re-inserts: %0d inserts, deadline %0d, context %0d",
          timer_inserts - inserts,
          last_insert_deadline,
          req.deadline
          ));

    // Timeouts start rounds from the oldest PSN and count retries
    timeouts = stat_count[6];
    send_ack(SYN_ACK, 3);
    run_turns(4);
    for (int r = 1; r <= RETRY_LIMIT; r++) begin
      tick = req.deadline + 1;
      jobs = jobs_seen;
      timer_expiry();
      check(req.retry_count == 8'(r), $sformatf("retry count %0d", req.retry_count));
      check(req.retx_active && (req.cursor == req.oldest_psn), "timeout starts a round");
      run_turns(20);
      repeat (12) @(negedge clk);
      check(jobs_seen - jobs == 5, $sformatf("timeout round sent %0d jobs", jobs_seen - jobs));
      drain(20);
    end
    check(stat_count[6] - timeouts == RETRY_LIMIT, "timeouts counted");

    // Past the retry limit the QP moves to error and its WQEs are flushed
    tick = req.deadline + 1;
    flush_expected = 1'b1;
    flush_ok_end = 1;
    flush_status = CQS_RETRY_EXCEEDED;
    frees = timer_frees;
    timer_expiry();
    model_error = 1'b1;
    check(req.error && !req.retx_active, "retry limit moves the QP to error");
    repeat (200) @(negedge clk);
    check(pa_errors != 0 && last_pa_status == CQS_RETRY_EXCEEDED && pa_from_b,
          "error event sent to pipeline A");
    check(expect_cpl == SQ_PRODUCER, $sformatf("flushed up to the producer, %0d", expect_cpl));
    check(timer_frees == frees + 1, "retry error frees the entry");
    check(stat_count[7] == 1, "retry-limit error counted");
  endtask

  task automatic test_timeout_meets_ack(bit ack_first);
    $display("tb_retx: timeout and the ACK that fills the hole, %s first",
             ack_first ? "ACK" : "timeout");
    fresh_qp(24'hFF_FFF0);
    for (int m = 0; m < 4; m++) post_message(3);
    for (int i = 0; i < 12; i++) send_packet();
    send_ack(SYN_ACK, 2);
    tick = req.deadline + 1;
    hold_confirms = 1'b1;
    if (ack_first) begin
      send_ack(SYN_ACK, 12);
      timer_expiry();
    end else begin
      timer_expiry();
      send_ack(SYN_ACK, 12);
    end
    run_turns(40);
    repeat (12) @(negedge clk);
    hold_confirms = 1'b0;
    drain(30);
    check(retx_kept.size() == 0, "no acknowledged packet kept after the race");
    tick = tick + 1000;
    timer_expiry();
    repeat (30) @(negedge clk);
    check(!req.timer_valid, "entry freed once nothing is outstanding");
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the race");
  endtask

  task automatic test_access_nak();
    $display("tb_retx: access NAK moves the QP to error");
    fresh_qp(24'h40_0000);
    for (int m = 0; m < 5; m++) post_message(2);
    for (int i = 0; i < 10; i++) send_packet();
    send_ack(SYN_ACK, 4);
    run_turns(10);
    flush_expected = 1'b1;
    flush_ok_end = 3;
    flush_status = CQS_REMOTE_ACCESS;
    model_error = 1'b1;
    send_ack(SYN_NAK_ACCESS, 6, psn_of(6));
    repeat (200) @(negedge clk);
    check(req.error, "QP in error");
    check(expect_cpl == SQ_PRODUCER, $sformatf("flushed up to the producer, %0d", expect_cpl));
    check(last_pa_status == CQS_REMOTE_ACCESS, "access error sent to pipeline A");
  endtask

  function automatic void report_case(string name, int failed_before);
    $display("tb_retx: %s %s", name, (failed == failed_before) ? "passed" : "FAILED");
  endfunction

  // A queued retransmission whose ACK comes before its confirm, the ACK in the cycle before
  task automatic retx_confirm_drops_answered_atomic();
    int failed_before;
    int jobs_before;
    int retx_before;
    longint hole;
    pending_t p;
    failed_before = failed;
    $display("tb_retx: retx_confirm_drops_answered_atomic, WRITE form");
    fresh_qp(24'h50_0000);
    for (int m = 0; m < 4; m++) post_message(3);
    for (int i = 0; i < 12; i++) send_packet();
    send_ack(SYN_ACK, 4);
    hole = 6;

    // The selective NAK queues one retransmission, its confirm waits for the payload
    hold_confirms = 1'b1;
    job_seqs.delete();
    jobs_before = jobs_seen;
    send_ack(SYN_NAK_SEL, 4, psn_of(hole));
    run_turns(10);
    repeat (12) @(negedge clk);
    check(jobs_seen - jobs_before == 1 && job_seqs.size() == 1 && job_seqs[0] == hole,
          "selective NAK queued its PSN");
    check(pending.size() == 1, "one confirm waits");

    // The ACK covering it and the confirm in consecutive cycles
    retx_before = stat_count[5];
    p = pending.pop_front();
    model_acked = hole + 2;
    confirm_psns.push_back(p.psn);
    expect_keep.push_back(0);
    exec_pair(PB_RX, '0, ack_event(SYN_ACK, hole + 2, '0, 0), PB_CONFIRM, AUX_W'({
              24'(p.tag), 8'd0, p.psn}), '0);
    repeat (12) @(negedge clk);
    check(retx_kept.size() == 0, "confirm discarded the answered retransmission");
    hold_confirms = 1'b0;
    drain(20);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the discarded retransmission");
    report_case("retx_confirm_drops_answered_atomic", failed_before);
  endtask

  // A timer expiry and the ACK that fills the hole in consecutive cycles of pipeline B
  task automatic retx_timeout_meets_ack(bit ack_first);
    int failed_before;
    int frees;
    int inserts;
    failed_before = failed;
    $display("tb_retx: retx_timeout_meets_ack, %s in the first cycle",
             ack_first ? "ACK" : "timeout");
    fresh_qp(24'hFF_FFF4);
    for (int m = 0; m < 4; m++) post_message(3);
    for (int i = 0; i < 12; i++) send_packet();
    send_ack(SYN_ACK, 2);
    tick = req.deadline + 1;
    hold_confirms = 1'b1;
    frees = timer_frees;
    inserts = timer_inserts;
    if (ack_first) begin
      model_acked = 12;
      exec_pair(PB_RX, '0, ack_event(SYN_ACK, 12, '0, 0), PB_TIMER, AUX_W'(HANDLE), '0);
    end else begin
      exec_pair(PB_TIMER, AUX_W'(HANDLE), '0, PB_RX, '0, ack_event(SYN_ACK, 12, '0, 0));
      model_acked = 12;
    end
    check(req.acked_psn == req.next_psn, "ACK moved the cumulative PSN to the next PSN");
    run_turns(40);
    repeat (30) @(negedge clk);
    check(!req.outstanding && req.oldest_psn == req.next_psn, "walker reached the next PSN");
    check(req.retry_count == 8'd0, "retry count cleared once the oldest PSN moved");
    hold_confirms = 1'b0;
    drain(30);
    check(retx_kept.size() == 0, "no acknowledged packet kept after the race");

    // Every expiry either frees or re-inserts, exactly once
    check((timer_frees - frees) + (timer_inserts - inserts) == 1, $sformatf(
          "expiry freed %0d and re-inserted %0d", timer_frees - frees, timer_inserts - inserts));
    tick = tick + 1000;
    if (req.timer_valid) begin
      timer_expiry();
      repeat (30) @(negedge clk);
      check((timer_frees - frees) + (timer_inserts - inserts) == 2, "second expiry acted once");
    end
    check(!req.timer_valid && timer_frees - frees == 1, "entry freed once nothing is outstanding");
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the race");
    report_case("retx_timeout_meets_ack", failed_before);
  endtask


  // ---------------------------------------------------------------------
  // Selective acknowledgment
  // ---------------------------------------------------------------------

  function automatic range_t rng(longint first, int count);
    range_t r;
    r.first = first;
    r.count = count;
    return r;
  endfunction

  // Compare the jobs or lookups seen with the expected PSNs, in order
  function automatic void expect_seqs(longint seen[$], longint want[$], string kind, string what);
    string listed;
    listed = "";
    foreach (seen[k]) listed = {listed, $sformatf(" %0d", seen[k])};
    check(seen.size() == want.size(), $sformatf(
          "%s: %0d %ss, %0d expected, seen%s", what, seen.size(), kind, want.size(), listed));
    foreach (want[k]) begin
      if (k < seen.size()) begin
        check(seen[k] == want[k], $sformatf(
              "%s: %s %0d is PSN %0d, expected %0d", what, kind, k, seen[k], want[k]));
      end
    end
  endfunction

  // Expect exactly these jobs, in this order, since the last call
  function automatic void expect_jobs(longint want[$], string what);
    expect_seqs(job_seqs, want, "job", what);
    job_seqs.delete();
  endfunction

  task automatic settle();
    run_turns(400);
    repeat (40) @(negedge clk);
  endtask

  // Expect exactly these lookups of open requests, in this order, since the last call
  function automatic void expect_lookups(longint want[$], string what);
    expect_seqs(lookup_seqs, want, "lookup", what);
    lookup_seqs.delete();
  endfunction

  // Marks from ranges, holes resent once per round, confirm after a mark
  task automatic retx_sack_marks();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_sack_marks");
    fresh_qp(24'h60_0000);
    for (int m = 0; m < 5; m++) post_message(4);
    for (int i = 0; i < 20; i++) send_packet();
    job_seqs.delete();
    hold_confirms = 1'b1;

    // Mark 5, 6 and 9 to 12, resend the holes below them at once
    r = '{rng(5, 2), rng(9, 4)};
    send_sack(SYN_ACK, 2, r);
    settle();
    check(req.bitmap_valid && !req.retx_active, "bitmap borrowed, no walk needed");
    expect_jobs('{2, 3, 4, 7, 8}, "first round");

    // The same ranges again start nothing
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{}, "repeated ACK");

    // Mark 3 and 4 while their retransmissions wait, so their confirms discard them
    r = '{rng(3, 4), rng(9, 4)};
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{}, "ACK marking waiting holes");
    hold_confirms = 1'b0;
    drain(30);
    check(retx_kept.size() == 3, $sformatf("%0d retransmissions kept", retx_kept.size()));
    foreach (retx_kept[k]) begin
      check(!(retx_kept[k] inside {3, 4, 5, 6, 9, 10, 11, 12}), $sformatf(
            "marked PSN %0d sent again", retx_kept[k]));
    end

    // A later hole above the round's end starts a new round over it only
    r = '{rng(3, 4), rng(9, 4), rng(14, 2)};
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{13}, "hole above the last round");
    drain(30);

    // A timeout resends what is neither acknowledged nor marked
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    expect_jobs('{2, 7, 8, 13, 16, 17, 18, 19}, "timeout round");
    drain(30);
    finish_all();
    check(!req.bitmap_valid, "bitmap returned once nothing is marked");
    check(expect_cpl == model_posted, "all WQEs complete after SACK recovery");
    report_case("retx_sack_marks", failed_before);
  endtask

  // Holes, cursor steps and selective resends of a limited QP each add one MTU to its charge
  task automatic retx_hole_charge();
    int failed_before;
    int kept_before;
    logic [15:0] charge_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_hole_charge");
    fresh_qp(24'h64_0000);
    req.rate = 32'd4096;
    for (int m = 0; m < 4; m++) post_message(4);
    for (int i = 0; i < 16; i++) send_packet();
    job_seqs.delete();

    // Resend the five holes below the marks
    r = '{rng(5, 2), rng(9, 4)};
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{2, 3, 4, 7, 8}, "hole round");
    drain(30);
    check(retx_kept.size() == 5, $sformatf("%0d holes kept", retx_kept.size()));
    check(req.charge == 16'(5 * MTU), $sformatf(
          "charge %0d after five holes, %0d expected", req.charge, 5 * MTU));

    // Resend a selectively NAKed PSN above the marks
    charge_before = req.charge;
    send_sack(SYN_NAK_SEL, 2, r, psn_of(14));
    settle();
    expect_jobs('{14}, "selective resend");
    drain(30);
    check(
        req.charge == charge_before + 16'(MTU), $sformatf(
        "charge %0d after the selective resend, %0d expected", req.charge, charge_before + 16'(MTU)
        ));

    // Step the cursor of a timeout round over every unmarked PSN
    charge_before = req.charge;
    kept_before = retx_kept.size();
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    expect_jobs('{2, 3, 4, 7, 8, 13, 14, 15}, "timeout round");
    drain(30);
    check(req.charge == charge_before + 16'((retx_kept.size() - kept_before) * MTU), $sformatf(
          "charge %0d after %0d cursor steps, %0d expected",
          req.charge,
          retx_kept.size() - kept_before,
          charge_before + 16'((retx_kept.size() - kept_before) * MTU)
          ));
    finish_all();
    check(expect_cpl == model_posted, "all WQEs of the limited QP complete");
    report_case("retx_hole_charge", failed_before);
  endtask

  // A go-back round whose confirm passes one cycle before the ACK that marks its PSN: the
  // confirm keeps it, and the marks broadcast in the next cycle lets the transmit side withdraw
  // it before the framer takes it
  task automatic retx_mark_after_confirm();
    int failed_before;
    int index;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_mark_after_confirm");
    fresh_qp(24'h05_a8a8);
    for (int m = 0; m < 2; m++) post_message(3);
    for (int i = 0; i < 6; i++) send_packet();
    send_ack(SYN_ACK, 2);
    job_seqs.delete();
    hold_confirms = 1'b1;

    // Time out, then mark 3 while the round's jobs wait for their payload
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    expect_jobs('{2, 3, 4, 5}, "timeout round");
    r = '{rng(3, 1)};
    send_sack(SYN_ACK, 2, r);
    check(req.bitmap_valid, "bitmap borrowed for the mark");

    // Confirm 4 in the cycle before the ACK that marks it
    index = -1;
    foreach (pending[k]) if (seq_of(pending[k].psn) == 4) index = k;
    check(index >= 0, "job of PSN 4 waits for its confirm");
    if (index >= 0) begin
      pending_t p;
      p = pending[index];
      pending.delete(index);
      confirm_psns.push_back(p.psn);
      expect_keep.push_back(1);
      r = '{rng(3, 2)};
      exec_pair(PB_CONFIRM, AUX_W'({24'(p.tag), 8'd0, p.psn}), '0, PB_RX, '0, sack_event(
                SYN_ACK, 2, '0, r));
      check(marks_valid != '0 && acked_qpn == QPN_W'(QPN), "marks broadcast after the ACK");
      foreach (marks[k]) begin
        if (marks_valid[k]) begin
          check(marks[k].start == psn_of(3) && marks[k].len_m1 == 8'd1, $sformatf(
                "broadcast range %0d from %h, %0d more", k, marks[k].start, marks[k].len_m1));
        end
      end
      model_ack(2, r);
    end

    // The other confirms follow the marks: 2 and 5 kept, 3 discarded
    hold_confirms = 1'b0;
    drain(30);
    check(retx_kept.size() == 3, $sformatf("%0d retransmissions kept", retx_kept.size()));
    foreach (retx_kept[k]) begin
      check(retx_kept[k] != 3, "PSN 3, marked before its confirm, kept");
    end
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the marks");
    report_case("retx_mark_after_confirm", failed_before);
  endtask

  // A go-back round from a hole while the scheduler takes no jobs, as when its WQE reads are
  // slow: turns stop at the job queue's soft limit, ready stays high, and the ACKs that mark
  // PSNs of the round are processed at once, so no marked PSN is sent again
  task automatic retx_go_back_keeps_ready();
    int failed_before;
    int waits;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_go_back_keeps_ready");
    fresh_qp(24'h05_44f0);
    for (int m = 0; m < 10; m++) post_message(6);
    for (int i = 0; i < 60; i++) send_packet();
    job_seqs.delete();

    // Mark two runs above the hole at 0, then go back on a sequence NAK
    r = '{rng(10, 6), rng(30, 4)};
    send_sack(SYN_ACK, 0, r);
    settle();
    drain(30);
    job_seqs.delete();
    retx_kept.delete();
    hold_jobs = 1'b1;
    send_sack(SYN_NAK_SEQ, 0, r, psn_of(0));
    check(req.retx_active, "sequence NAK starts a go-back round");

    // Give many turns with the scheduler stalled, and stop at a ready held low
    waits = 0;
    for (int i = 0; i < 80 && waits < 50; i++) begin
      @(negedge clk);
      while (!exec_ready && waits < 50) begin
        waits++;
        @(negedge clk);
      end
      if (exec_ready) exec_op(PB_RETX, AUX_W'(9), '0);
    end
    check(waits == 0, $sformatf("ready low for %0d cycles during the stalled round", waits));
    check(int'(u_dut.job_count) <= JOB_SOFT_LIMIT, $sformatf(
          "%0d jobs queued, soft limit %0d", u_dut.job_count, JOB_SOFT_LIMIT));

    // Mark PSNs ahead of the cursor, with the scheduler still stalled
    r = '{rng(10, 6), rng(20, 4), rng(30, 4), rng(45, 3)};
    @(negedge clk);
    check(exec_ready, "ACK taken while the round waits for the scheduler");
    if (!exec_ready) hold_jobs = 1'b0;
    send_sack(SYN_ACK, 0, r);

    // Let the round run out and check that no marked PSN left
    hold_jobs = 1'b0;
    settle();
    drain(40);
    foreach (job_seqs[k]) begin
      check(!(job_seqs[k] inside {[10 : 15], [20 : 23], [30 : 33], [45 : 47]}), $sformatf(
            "job %0d for marked PSN %0d", k, job_seqs[k]));
    end
    foreach (retx_kept[k]) begin
      check(!(retx_kept[k] inside {[10 : 15], [20 : 23], [30 : 33], [45 : 47]}), $sformatf(
            "marked PSN %0d sent again", retx_kept[k]));
    end
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the stalled go-back");
    report_case("retx_go_back_keeps_ready", failed_before);
  endtask

  // Responder model of the stress case: PSNs it holds, by sequence number
  bit     peer_received[longint];
  longint peer_epsn;

  function automatic void peer_deliver(longint seq, int loss_percent);
    if (($urandom % 100) >= loss_percent) peer_received[seq] = 1'b1;
    while (peer_received.exists(peer_epsn)) peer_epsn++;
  endfunction

  // First four runs of held PSNs above the responder's ePSN, lowest first
  function automatic void peer_ranges(output range_t ranges[$]);
    longint q;
    ranges.delete();
    q = peer_epsn;
    while (q < model_next && ranges.size() < SACK_RANGES) begin
      if (peer_received.exists(q)) begin
        range_t r;
        r.first = q;
        r.count = 0;
        while (q < model_next && peer_received.exists(
            q
        ) && r.count < WINDOW) begin
          r.count++;
          q++;
        end
        ranges.push_back(r);
      end else begin
        q++;
      end
    end
  endfunction

  // Random loss, marks and go-back triggers: no marked PSN may pass its confirm
  task automatic retx_marks_then_go_back(int steps);
    int failed_before;
    int kept_seen;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_marks_then_go_back, %0d steps", steps);
    fresh_qp(PSN_W'($urandom));
    peer_received.delete();
    peer_epsn = 0;
    kept_seen = 0;
    for (int m = 0; m < 1500; m++) post_message(1 + ($urandom % 6));
    for (int step = 0; step < steps; step++) begin
      int pick;
      for (int b = 1 + ($urandom % 24); b > 0 && window_open(); b--) begin
        send_packet();
        peer_deliver(model_next - 1, 15);
      end
      while (kept_seen < retx_kept.size()) begin
        peer_deliver(longint'(retx_kept[kept_seen]), 15);
        kept_seen++;
      end
      peer_ranges(r);
      pick = $urandom % 10;
      unique case (pick)
        0: send_sack(SYN_NAK_SEQ, peer_epsn, r, psn_of(peer_epsn));
        1: begin
          tick = req.deadline + 1;
          if (req.timer_valid) timer_expiry();
        end
        2: send_sack(SYN_ACK, peer_epsn - longint'($urandom % 4), r);
        3: if (r.size() != 0) send_sack(SYN_NAK_SEL, peer_epsn, r, psn_of(peer_epsn));
        default: send_sack(SYN_ACK, peer_epsn, r);
      endcase
      run_turns($urandom % 12);
      for (int c = $urandom % 16; c > 0; c--) begin
        confirm_due(1'b0);
        @(negedge clk);
      end
    end
    drain(40);
    while (kept_seen < retx_kept.size()) begin
      peer_deliver(longint'(retx_kept[kept_seen]), 0);
      kept_seen++;
    end
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after random marks and go-backs");
    report_case("retx_marks_then_go_back", failed_before);
  endtask

  // A second selective NAK in one round waits for the timeout
  task automatic retx_sel_nak_once();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_sel_nak_once");
    fresh_qp(24'h70_0000);
    for (int m = 0; m < 4; m++) post_message(4);
    for (int i = 0; i < 16; i++) send_packet();
    job_seqs.delete();
    send_ack(SYN_NAK_SEL, 2, psn_of(9));
    settle();
    expect_jobs('{9}, "first selective NAK");
    send_ack(SYN_NAK_SEL, 2, psn_of(9));
    settle();
    expect_jobs('{}, "second selective NAK for the same PSN");
    drain(20);

    // A selective NAK inside a hole round is covered by it
    r = '{rng(5, 2)};
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{2, 3, 4}, "hole round");
    send_sack(SYN_NAK_SEL, 2, r, psn_of(3));
    settle();
    expect_jobs('{}, "selective NAK for a PSN the round resent");
    drain(20);

    // The timeout resends it
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    expect_jobs('{2, 3, 4, 7, 8, 9, 10, 11, 12, 13, 14, 15}, "timeout round");
    drain(30);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after selective NAKs");
    report_case("retx_sel_nak_once", failed_before);
  endtask

  // Selectively NAK one PSN with the ranges held and expect these jobs
  task automatic sel_nak_jobs(range_t ranges[$], longint seq, longint want[$], string what);
    send_sack(SYN_NAK_SEL, 2, ranges, psn_of(seq));
    settle();
    expect_jobs(want, what);
  endtask

  // Send 16 PSNs of four-packet messages and mark 5 and 6, which resends the holes 2 to 4
  task automatic start_marked_qp(logic [PSN_W-1:0] start, int messages, range_t r[$]);
    fresh_qp(start);
    for (int m = 0; m < messages; m++) post_message(4);
    for (int i = 0; i < 16; i++) send_packet();
    job_seqs.delete();
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{2, 3, 4}, "hole round");
    drain(20);
  endtask

  // Selective NAKs that alternate between two PSNs resend each once, and a timeout resends both
  task automatic retx_sel_nak_alternate();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_sel_nak_alternate");
    // Borrow a bitmap with marks below the NAKed PSNs
    r = '{rng(5, 2)};
    start_marked_qp(24'h71_0000, 5, r);

    // Resend each NAKed PSN once
    sel_nak_jobs(r, 10, '{10}, "first selective NAK for 10");
    sel_nak_jobs(r, 12, '{12}, "first selective NAK for 12");
    sel_nak_jobs(r, 10, '{}, "second selective NAK for 10 after one for 12");
    sel_nak_jobs(r, 12, '{}, "second selective NAK for 12 after one for 10");

    // Back to back, the second meets the first's write in the bitmap stages
    exec_pair(PB_RX, '0, sack_event(SYN_NAK_SEL, 2, psn_of(14), r), PB_RX, '0, sack_event(
              SYN_NAK_SEL, 2, psn_of(10), r));
    model_ack(2, r);
    model_ack(2, r);
    settle();
    expect_jobs('{14}, "selective NAKs for 14 and 10 back to back");
    drain(20);

    // The timeout round resends every unmarked PSN, and later PSNs are noted afresh
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    expect_jobs('{2, 3, 4, 7, 8, 9, 10, 11, 12, 13, 14, 15}, "timeout round");
    drain(30);
    for (int i = 0; i < 4; i++) send_packet();
    job_seqs.delete();
    sel_nak_jobs(r, 17, '{17}, "selective NAK for 17 after the timeout");
    sel_nak_jobs(r, 18, '{18}, "selective NAK for 18 after the timeout");
    sel_nak_jobs(r, 17, '{}, "second selective NAK for 17");
    drain(20);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after alternating selective NAKs");
    report_case("retx_sel_nak_alternate", failed_before);
  endtask

  // Selectively NAK PSNs first and second in turn, passes times, and expect each resent once
  task automatic sel_nak_alternate_plain(longint epsn_seq, longint first, longint second,
                                         int passes);
    longint seqs[2];
    seqs = '{first, second};
    for (int pass = 0; pass < passes; pass++) begin
      foreach (seqs[k]) begin
        longint want[$];
        if (pass == 0) want.push_back(seqs[k]);
        send_ack(SYN_NAK_SEL, epsn_seq, psn_of(seqs[k]));
        settle();
        expect_jobs(want, $sformatf("selective NAK %0d for %0d", pass + 1, seqs[k]));
      end
    end
  endtask

  // Without a bitmap, selective NAKs that alternate between two PSNs resend each once
  task automatic retx_sel_nak_alternate_no_bitmap();
    int failed_before;
    failed_before = failed;
    $display("tb_retx: retx_sel_nak_alternate_no_bitmap");
    fresh_qp(24'h72_0000);
    for (int m = 0; m < 5; m++) post_message(4);
    for (int i = 0; i < 16; i++) send_packet();
    job_seqs.delete();

    // Resend each NAKed PSN once, with no SACK range to borrow a bitmap
    sel_nak_alternate_plain(2, 10, 12, 3);
    check(!req.bitmap_valid, "no bitmap borrowed for selective NAKs");
    drain(20);

    // Keep the note of 12 when the acknowledged PSN passes 10
    send_ack(SYN_NAK_SEL, 11, psn_of(12));
    settle();
    expect_jobs('{}, "selective NAK for 12 after 10 was acknowledged");

    // The timeout starts the next round, in which each PSN may be resent once more
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    expect_jobs('{11, 12, 13, 14, 15}, "timeout round");
    drain(30);
    for (int i = 0; i < 4; i++) send_packet();
    job_seqs.delete();
    sel_nak_alternate_plain(11, 17, 18, 2);
    drain(20);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after alternating selective NAKs");
    report_case("retx_sel_nak_alternate_no_bitmap", failed_before);
  endtask

  // A bitmap given back and borrowed again in one round keeps the resends of the round
  task automatic retx_sel_nak_borrow_again();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_sel_nak_borrow_again");
    // Borrow a bitmap and resend two PSNs above its marks
    r = '{rng(5, 2)};
    start_marked_qp(24'h73_0000, 4, r);
    sel_nak_jobs(r, 12, '{12}, "first selective NAK for 12");
    sel_nak_jobs(r, 14, '{14}, "first selective NAK for 14");

    // Give the bitmap back, then borrow another with a mark at 8
    send_ack(SYN_ACK, 7);
    settle();
    check(!req.bitmap_valid, "bitmap returned at the highest mark");
    r = '{rng(8, 1)};
    send_sack(SYN_ACK, 7, r);
    settle();
    check(req.bitmap_valid, "bitmap borrowed again");
    expect_jobs('{7}, "hole round of the new bitmap");
    drain(20);
    sel_nak_jobs(r, 12, '{}, "second selective NAK for 12");
    sel_nak_jobs(r, 14, '{}, "second selective NAK for 14");
    sel_nak_jobs(r, 13, '{13}, "first selective NAK for 13");

    // Resend the rest on the timeout
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    expect_jobs('{7, 9, 10, 11, 12, 13, 14, 15}, "timeout round");
    drain(30);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the second borrow");
    report_case("retx_sel_nak_borrow_again", failed_before);
  endtask

  // Selective NAKs that alternate between two open READs look each of them up once
  task automatic retx_sel_nak_alternate_reads();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_sel_nak_alternate_reads");
    fresh_qp(24'h09_0000);
    post_message(2);
    for (int m = 0; m < 8; m++) post_message(1);
    for (int i = 0; i < 10; i++) send_packet();
    for (int s = 6; s < 10; s++) model_open[s] = 1'b1;
    job_seqs.delete();
    lookup_seqs.delete();

    // Mark PSNs 2 to 4, then NAK READs 7 and 9 in turn
    r = '{rng(2, 3)};
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{}, "no holes below the marks");
    sel_nak_jobs(r, 7, '{}, "first selective NAK for READ 7");
    expect_lookups('{7}, "first selective NAK for READ 7");
    sel_nak_jobs(r, 9, '{}, "first selective NAK for READ 9");
    expect_lookups('{9}, "first selective NAK for READ 9");
    sel_nak_jobs(r, 7, '{}, "second selective NAK for READ 7");
    expect_lookups('{}, "second selective NAK for READ 7");
    sel_nak_jobs(r, 9, '{}, "second selective NAK for READ 9");
    expect_lookups('{}, "second selective NAK for READ 9");
    model_open.delete();
    model_held.delete();
    drain(30);
    report_case("retx_sel_nak_alternate_reads", failed_before);
  endtask

  // A timeout and the ACK that fills the holes in consecutive cycles, with marks held
  task automatic retx_timeout_meets_fill(bit ack_first);
    int failed_before;
    range_t r[$];
    range_t none[$];
    failed_before = failed;
    $display("tb_retx: retx_timeout_meets_fill, %s in the first cycle",
             ack_first ? "ACK" : "timeout");
    fresh_qp(24'h80_0000);
    for (int m = 0; m < 4; m++) post_message(3);
    for (int i = 0; i < 12; i++) send_packet();
    job_seqs.delete();
    hold_confirms = 1'b1;
    r = '{rng(4, 8)};
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{2, 3}, "holes below the marks");
    tick = req.deadline + 1;
    if (ack_first) begin
      model_ack(12, none);
      exec_pair(PB_RX, '0, ack_event(SYN_ACK, 12, '0, 0), PB_TIMER, AUX_W'(HANDLE), '0);
    end else begin
      exec_pair(PB_TIMER, AUX_W'(HANDLE), '0, PB_RX, '0, ack_event(SYN_ACK, 12, '0, 0));
      model_ack(12, none);
    end
    settle();
    check(!req.bitmap_valid, "bitmap returned by the filling ACK");
    hold_confirms = 1'b0;
    drain(30);
    check(retx_kept.size() == 0, $sformatf("%0d acknowledged packets kept", retx_kept.size()));
    tick = tick + 1000;
    if (req.timer_valid) timer_expiry();
    repeat (30) @(negedge clk);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the race");
    report_case("retx_timeout_meets_fill", failed_before);
  endtask

  // Holes on both sides of the PSN wrap
  task automatic retx_wrap_holes();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_wrap_holes");
    fresh_qp(24'hFF_FFF8);
    for (int m = 0; m < 5; m++) post_message(4);
    for (int i = 0; i < 20; i++) send_packet();
    job_seqs.delete();
    r = '{rng(5, 2), rng(9, 2), rng(14, 2)};
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{2, 3, 4, 7, 8, 11, 12, 13}, "holes across the wrap");
    drain(30);
    r = '{rng(9, 2), rng(14, 2)};
    send_sack(SYN_ACK, 9, r);
    settle();
    expect_jobs('{}, "no hole resent twice in the round");
    check(req.bitmap_valid, "bitmap kept while marks remain");
    drain(30);
    finish_all();
    check(!req.bitmap_valid, "bitmap returned after the wrap");
    check(expect_cpl == model_posted, "all WQEs complete across the wrap");
    report_case("retx_wrap_holes", failed_before);
  endtask

  // Holes on both sides of the wrap on a line set up as software writes it, with the cursor and
  // round end zero, which lies inside the window
  task automatic retx_wrap_fresh_line();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_wrap_fresh_line");
    fresh_qp(24'hFF_FFF8);
    req.cursor = '0;
    req.round_end = '0;
    for (int m = 0; m < 4; m++) post_message(4);
    for (int i = 0; i < 16; i++) send_packet();
    job_seqs.delete();
    r = '{rng(3, 2), rng(6, 3), rng(10, 2), rng(13, 3)};
    send_sack(SYN_NAK_SEL, 2, r, psn_of(2));
    settle();
    expect_jobs('{2, 5, 9, 12}, "holes below and above PSN 0 on a fresh line");
    drain(30);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete on the fresh line");
    report_case("retx_wrap_fresh_line", failed_before);
  endtask

  // A selective NAK right behind an ACK that opened ten holes is resent after them
  task automatic retx_sel_behind_holes();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_sel_behind_holes");
    fresh_qp(24'hD0_0000);
    for (int m = 0; m < 5; m++) post_message(4);
    for (int i = 0; i < 20; i++) send_packet();
    job_seqs.delete();
    r = '{rng(12, 2)};
    exec_pair(PB_RX, '0, sack_event(SYN_ACK, 2, '0, r), PB_RX, '0, sack_event(
              SYN_NAK_SEL, 2, psn_of(14), r));
    model_ack(2, r);
    model_ack(2, r);
    settle();
    expect_jobs('{2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 14}, "holes, then the selective NAK");
    drain(30);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the ordered resends");
    report_case("retx_sel_behind_holes", failed_before);
  endtask

  // Seven ACKs, each marking one PSN higher and the last two back to back, while the scheduler
  // takes no jobs: the searches queue up behind the job queue's soft limit, and every round's
  // holes still leave once the scheduler takes jobs again, with no later ACK and no timeout
  task automatic retx_hole_rounds_queued();
    int failed_before;
    longint want[$];
    range_t r[$];
    range_t last[$];
    failed_before = failed;
    $display("tb_retx: retx_hole_rounds_queued");
    fresh_qp(24'h31_0000);
    for (int m = 0; m < 10; m++) post_message(4);
    for (int i = 0; i < 40; i++) send_packet();
    job_seqs.delete();
    hold_jobs = 1'b1;

    // Mark 5, 10, 15, 20 and 25, one ACK each, then 30 and 35 in consecutive cycles
    for (int k = 1; k <= 5; k++) begin
      r = '{rng(5 * k, 1)};
      send_sack(SYN_ACK, 0, r);
    end
    r = '{rng(30, 1)};
    last = '{rng(35, 1)};
    exec_pair(PB_RX, '0, sack_event(SYN_ACK, 0, '0, r), PB_RX, '0, sack_event(SYN_ACK, 0, '0, last
              ));
    model_ack(0, r);
    model_ack(0, last);
    for (int q = 0; q < 35; q++) if (q == 0 || q % 5 != 0) want.push_back(q);
    check(int'(u_dut.job_count) <= JOB_SOFT_LIMIT, $sformatf(
          "%0d jobs queued, soft limit %0d", u_dut.job_count, JOB_SOFT_LIMIT));

    // Let the scheduler take jobs again
    hold_jobs = 1'b0;
    repeat (100) @(negedge clk);
    expect_jobs(want, "holes of every round");
    drain(30);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the queued rounds");
    report_case("retx_hole_rounds_queued", failed_before);
  endtask

  // Every ACK, NAK, CNP and stale event frees its cell once, while a response leaves its cells
  // to the request table
  task automatic retx_event_cells();
    int failed_before;
    gdr_rx_event_t rx;
    failed_before = failed;
    $display("tb_retx: retx_event_cells");
    fresh_qp(24'hC0_0000);
    for (int m = 0; m < 8; m++) post_message(4);
    for (int i = 0; i < 24; i++) send_packet();
    for (int k = 0; k < 30; k++) begin
      send_ack(SYN_ACK, model_acked + (k % 3 == 0 ? 1 : 0));
      exec_op(PB_RX, '0, ack_event(SYN_ACK, model_next + 3, '0, 0));
    end
    rx = ack_event(SYN_ACK, model_acked, '0, 0);
    rx.opcode = OP_CNP;
    exec_op(PB_RX, '0, rx);
    rx = ack_event(SYN_ACK, model_acked, '0, 0);
    rx.opcode = OP_READ_RESP;
    exec_op(PB_RX, '0, rx);
    rx = ack_event(SYN_ACK, model_acked, '0, 0);
    rx.kind = RXE_HEAD;
    rx.opcode = OP_CNP;
    exec_op(PB_RX, '0, rx);
    rx.kind = RXE_TAIL;
    exec_op(PB_RX, '0, rx);
    repeat (100) @(negedge clk);
    check(cells_owed.size() == 0, $sformatf("%0d event cells never freed", cells_owed.size()));
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the cell drops");
    report_case("retx_event_cells", failed_before);
  endtask

  // Other QPs hold every bitmap, so SACK ranges start one go-back per acknowledged PSN
  gdr_req_t others[256];

  task automatic other_qp_op(int index, gdr_rx_event_t rx);
    gdr_req_t saved;
    saved = req;
    req = others[index];
    op_qpn = 1000 + index;
    exec_op(PB_RX, '0, rx);
    others[index] = req;
    req = saved;
    op_qpn = QPN;
  endtask

  task automatic retx_pool_exhausted();
    int failed_before;
    int fallbacks;
    int others_jobs;
    range_t r[$];
    gdr_rx_event_t rx;
    failed_before = failed;
    $display("tb_retx: retx_pool_exhausted");
    fresh_qp(24'h90_0000);
    for (int m = 0; m < 5; m++) post_message(4);
    for (int i = 0; i < 20; i++) send_packet();
    job_seqs.delete();
    fallbacks   = stat_count[9];
    others_jobs = other_jobs;

    // Each other QP marks the PSN at its acknowledged point and holds its bitmap
    for (int q = 0; q < 256; q++) begin
      others[q] = '0;
      others[q].next_psn = 24'h10;
      others[q].acked_psn = 24'h4;
      others[q].oldest_psn = 24'h4;
      others[q].oldest_start = 24'h4;
      others[q].outstanding = 1'b1;
      rx = ack_event(SYN_ACK, 0, '0, 1);
      rx.ext.ack.cum_psn = 24'h3;
      rx.ext.ack.sack[SACK_RANGES-1].start = 24'h4;
      rx.ext.ack.sack[SACK_RANGES-1].len_m1 = 8'd0;
      other_qp_op(q, rx);
      check(others[q].bitmap_valid, $sformatf("QP %0d borrowed a bitmap", q));
    end
    model_pool_free = 0;
    repeat (30) @(negedge clk);
    check(other_jobs == others_jobs, "other QPs resent nothing");

    // The pool is empty: go back from the acknowledged PSN once
    r = '{rng(5, 2)};
    send_sack(SYN_ACK, 2, r);
    check(!req.bitmap_valid && req.retx_active, "no bitmap, go-back round");
    settle();
    expect_jobs('{2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19}, "fallback");
    drain(30);
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{}, "second ACK at the same acknowledged PSN");
    check(stat_count[9] - fallbacks == 1 && model_fallbacks == 1, $sformatf(
          "%0d fallbacks counted", stat_count[9] - fallbacks));

    // A new acknowledged PSN allows one more
    r = '{rng(8, 2)};
    send_sack(SYN_ACK, 6, r);
    settle();
    expect_jobs('{6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19}, "fallback at the new PSN");
    drain(30);
    check(stat_count[9] - fallbacks == 2, "second fallback counted");

    // Free one bitmap, and the next ranges are marked
    rx = ack_event(SYN_ACK, 0, '0, 0);
    rx.ext.ack.cum_psn = 24'h4;
    other_qp_op(7, rx);
    check(!others[7].bitmap_valid, "other QP returned its bitmap");
    model_pool_free = 1;
    repeat (10) @(negedge clk);
    r = '{rng(8, 2)};
    send_sack(SYN_ACK, 7, r);
    settle();
    check(req.bitmap_valid, "bitmap borrowed once the pool has one");
    expect_jobs('{}, "holes already covered by the go-back round");
    drain(30);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the fallback");

    // Return every bitmap
    for (int q = 0; q < 256; q++) begin
      if (others[q].bitmap_valid) other_qp_op(q, rx);
    end
    model_pool_free = 256;
    report_case("retx_pool_exhausted", failed_before);
  endtask

  // The execute stage stays ready while the job queue has its reserve
  task automatic retx_ready_reserve();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_ready_reserve");
    fresh_qp(24'hA0_0000);
    for (int m = 0; m < 8; m++) post_message(4);
    for (int i = 0; i < 32; i++) send_packet();
    job_seqs.delete();
    hold_jobs = 1'b1;
    r = '{rng(31, 1)};
    send_sack(SYN_ACK, 0, r);
    repeat (60) @(negedge clk);
    check(u_dut.job_count == JOB_SOFT_LIMIT, $sformatf(
          "%0d jobs queued, %0d expected", u_dut.job_count, JOB_SOFT_LIMIT));
    check(exec_ready, "ready with the job queue at its soft limit and nothing in flight");
    hold_jobs = 1'b0;
    settle();
    drain(40);
    expect_jobs(
        '{
            0,
            1,
            2,
            3,
            4,
            5,
            6,
            7,
            8,
            9,
            10,
            11,
            12,
            13,
            14,
            15,
            16,
            17,
            18,
            19,
            20,
            21,
            22,
            23,
            24,
            25,
            26,
            27,
            28,
            29,
            30
        },
        "holes below the mark");
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the held queue");
    report_case("retx_ready_reserve", failed_before);
  endtask



  // Selective NAKs fill the job queue past the parser's ready limit while the scheduler holds
  // its jobs. A confirm must still execute, because the scheduler takes jobs again only after
  // pipeline B confirms the retransmissions it holds.
  task automatic retx_confirm_with_jobs_full();
    int failed_before;
    int naks;
    int waits;
    failed_before = failed;
    $display("tb_retx: retx_confirm_with_jobs_full");
    fresh_qp(24'h0E_0000);
    for (int m = 0; m < 24; m++) post_message(1);
    for (int i = 0; i < 24; i++) send_packet();
    job_seqs.delete();
    hold_jobs = 1'b1;

    // Send selective NAKs for distinct PSNs until parser events are held back
    naks = 0;
    for (int k = 1; k < 24 && exec_ready; k++) begin
      send_ack(SYN_NAK_SEL, 0, psn_of(k));
      naks++;
      repeat (12) @(negedge clk);
    end
    $display("tb_retx: %0d selective NAKs, %0d jobs queued", naks, u_dut.job_count);
    check(!exec_ready, $sformatf("parser events held back with %0d jobs queued", u_dut.job_count));

    // Execute a confirm of PSN 1 on the client ready alone
    waits = 0;
    @(negedge clk);
    while (!client_ready && waits < 50) begin
      waits++;
      @(negedge clk);
    end
    check(client_ready, $sformatf("client operations ready with %0d jobs queued", u_dut.job_count));
    if (client_ready) begin
      confirm_psns.push_back(psn_of(1));
      expect_keep.push_back(1);
      exec_valid = 1'b1;
      present_op(PB_CONFIRM, AUX_W'({24'(0), 8'd0, psn_of(1)}), '0);
      @(negedge clk);
      exec_valid = 1'b0;
    end
    repeat (20) @(negedge clk);
    check(confirm_psns.size() == 0, "confirm verdict with the job queue full");

    // Let the scheduler take the jobs and finish the QP
    hold_jobs = 1'b0;
    settle();
    drain(60);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the full job queue");
    report_case("retx_confirm_with_jobs_full", failed_before);
  endtask

  // Job latencies of the unit figures
  // Response of one READ or atomic request, whole and good
  function automatic gdr_rx_event_t response_event(longint seq, bit atomic);
    gdr_rx_event_t rx;
    rx = '0;
    rx.kind = RXE_FULL;
    rx.opcode = atomic ? OP_ATOMIC_RESP : OP_READ_RESP;
    rx.qpn = QPN_W'(QPN);
    rx.psn = psn_of(seq);
    rx.crc_ok = 1'b1;
    rx.mac_ok = 1'b1;
    return rx;
  endfunction

  // The table retires a request: it leaves the model and its report walks the QP on
  task automatic retire_request(longint seq, logic [7:0] status);
    model_open.delete(seq);
    @(negedge clk);
    report.qpn = QPN_W'(QPN);
    report.psn = psn_of(seq);
    report.status = status;
    report_valid = 1'b1;
    @(negedge clk);
    while (!report_ready) @(negedge clk);
    report_valid = 1'b0;
    check(rdreq_op_valid == 1'b0, "report taken once");
    exec_op(PB_RDREQ, AUX_W'({status, 8'd0, psn_of(seq)}), '0);
  endtask

  // WRITE 0 (2 packets), READ 1, WRITE 2 (2 packets), atomic 3, WRITE 4
  task automatic retx_read_waits_for_response();
    int failed_before;
    int jobs_before;
    int frees_before;
    failed_before = failed;
    $display("tb_retx: retx_read_waits_for_response");
    fresh_qp(24'hFF_FFFE);
    post_message(2);
    post_message(1);
    post_message(2);
    post_message(1);
    post_message(1);
    for (int i = 0; i < 7; i++) send_packet();
    model_open[2] = 1'b1;
    model_open[5] = 1'b1;

    // A selective NAK of the READ's PSN asks the table, not the scheduler
    jobs_before   = jobs_seen;
    send_ack(SYN_NAK_SEL, 2, psn_of(2));
    repeat (12) @(negedge clk);
    check(jobs_seen == jobs_before, "no job for an open READ");
    check(lookup_seqs.size() == 1 && lookup_seqs[0] == 2, "lookup of the NAKed READ");

    // Everything acknowledged, the walker stops at the READ and does not spin
    send_ack(SYN_ACK, 7);
    run_turns(20);
    repeat (20) @(negedge clk);
    check(expect_cpl == 1, $sformatf("only WQE 0 complete, %0d", expect_cpl));
    check(req.oldest_psn == psn_of(2), "oldest PSN held at the READ");
    check(!req.retx_active, "blocked walker leaves the QP idle");

    // The timer stays armed and its timeout looks up the READ and the atomic
    tick = req.deadline + 1;
    frees_before = timer_frees;
    timer_expiry();
    run_turns(20);
    repeat (30) @(negedge clk);
    check(timer_frees == frees_before && req.timer_valid, "timer kept for the open READ");
    check(req.retry_count == 8'd1, "timeout counted as a retry");
    check(lookup_seqs.size() == 3 && lookup_seqs[1] == 2 && lookup_seqs[2] == 5,
          "timeout looks up the open READ and atomic");
    check(jobs_seen == jobs_before, "timeout resends no acknowledged PSN");

    // The READ retires, and WQEs 1 and 2 complete behind it
    retire_request(2, CQS_OK);
    run_turns(20);
    repeat (30) @(negedge clk);
    check(expect_cpl == 3, $sformatf("WQEs up to the atomic complete, %0d", expect_cpl));
    check(req.oldest_psn == psn_of(5), "oldest PSN held at the atomic");

    // The atomic fails its placement: it completes with the error, the rest flushed
    flush_expected = 1'b1;
    flush_ok_end = 3;
    flush_status = CQS_LOCAL_ACCESS;
    model_error = 1'b1;
    retire_request(5, CQS_LOCAL_ACCESS);
    repeat (200) @(negedge clk);
    check(req.error, "failed atomic moves the QP to error");
    check(last_pa_status == CQS_LOCAL_ACCESS, "placement error sent to pipeline A");
    check(expect_cpl == SQ_PRODUCER, $sformatf("flushed up to the producer, %0d", expect_cpl));
    report_case("retx_read_waits_for_response", failed_before);
  endtask

  int kills = 0;
  int kept_kills = 0;

  always @(posedge clk) begin
    if (rst_n && kill_valid) begin
      kills++;
      if (kill_keep) kept_kills++;
      check(kill_qpn == QPN_W'(QPN), "kill of the bench QP");
    end
  end

  // ---------------------------------------------------------------------
  // Transmit order: the scheduler numbers every job and lookup as it is
  // pushed, and a lookup carries its number to the table
  // ---------------------------------------------------------------------

  longint push_order[$];
  int     hold_numbers[$];
  int     range_dones = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_seq <= '0;
    end else if (push_valid) begin
      push_seq <= push_seq + 1'b1;
    end
    if (rst_n && push_valid && push_qpn == QPN_W'(QPN)) begin
      if (push_hold) begin
        push_order.push_back(seq_of(u_dut.lookup_in.psn));
        hold_numbers.push_back(int'(push_seq));
      end else begin
        push_order.push_back(seq_of(u_dut.locate_job.psn));
      end
    end
    if (rst_n && lookup_valid && lookup_ready) begin
      check(hold_numbers.size() != 0 && int'(lookup.hold_seq) == hold_numbers[0], $sformatf(
            "lookup of PSN %0d carries number %0d, its push took %0d", seq_of(lookup.psn),
            lookup.hold_seq, hold_numbers.size() ? hold_numbers[0] : -1));
      if (hold_numbers.size() != 0) void'(hold_numbers.pop_front());
    end
    if (rst_n && range_done_valid) range_dones++;
  end

  // A go-back over WRITEs and an open READ pushes the READ's lookup in its PSN's place, between
  // the jobs of the PSNs around it
  task automatic retx_goback_order_with_read();
    int     failed_before;
    longint want[$];
    failed_before = failed;
    $display("tb_retx: retx_goback_order_with_read");
    fresh_qp(24'h00_0100);
    for (int i = 0; i < 6; i++) post_message(1);
    for (int i = 0; i < 6; i++) send_packet();
    model_open[2] = 1'b1;
    model_open[4] = 1'b1;
    repeat (8) @(negedge clk);
    push_order.delete();
    send_ack(SYN_NAK_SEQ, 0, psn_of(0));
    run_turns(20);
    repeat (30) @(negedge clk);
    for (longint s = 0; s < 6; s++) want.push_back(s);
    check(push_order == want, $sformatf("go-back pushes PSNs %p, expected %p", push_order, want));
    check(hold_numbers.size() == 0, "every lookup pushed reached the table");
    confirm_due(1);
    repeat (20) @(negedge clk);
    report_case("retx_goback_order_with_read", failed_before);
  endtask

  // The execute stage reports every re-request range it sees to the table
  task automatic retx_range_done_reported();
    int            failed_before;
    int            dones_before;
    ort_range_t    range;
    gdr_sched_pkg::send_aux_t aux;
    failed_before = failed;
    $display("tb_retx: retx_range_done_reported");
    dones_before = range_dones;
    aux = '0;
    aux.rereq = 1'b1;
    range = '0;
    range.tag = 32'd5;
    exec = '0;
    @(negedge clk);
    while (!exec_ready) @(negedge clk);
    exec_valid = 1'b1;
    exec.op.kind = PB_SEND;
    exec.op.qpn = QPN_W'(QPN);
    exec.op.aux = AUX_W'(aux);
    exec.op.rx.ext.raw[EXT_W-1-:$bits(ort_range_t)] = range;
    exec.cfg = cfg;
    exec.req = req;
    @(negedge clk);
    exec_valid = 1'b0;
    repeat (2) @(negedge clk);
    check(range_dones == dones_before + 1 && range_done_entry == ORT_W'(5), $sformatf(
          "%0d range reports for one re-request, entry %0d", range_dones - dones_before,
          range_done_entry));
    report_case("retx_range_done_reported", failed_before);
  endtask

  // Six READs of one PSN each, the first lost and the rest marked by the responder: the hole
  // round looks the open READ up instead of sending its job, and so does the timeout's round
  task automatic retx_hole_skips_open_read();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_hole_skips_open_read");
    fresh_qp(24'h08_0000);
    post_message(2);
    for (int m = 0; m < 6; m++) post_message(1);
    post_message(2);
    for (int i = 0; i < 10; i++) send_packet();
    for (int s = 2; s < 8; s++) model_open[s] = 1'b1;
    job_seqs.delete();
    lookup_seqs.delete();

    // WRITE 0 acknowledged, READ 2 lost, READs 3 to 7 held and marked, WRITE 8 lost
    r = '{rng(3, 5), rng(9, 1)};
    send_sack(SYN_ACK, 2, r);
    settle();
    expect_jobs('{8}, "hole round without the open READ");
    check(lookup_seqs.size() == 1 && lookup_seqs[0] == 2, $sformatf(
          "hole round looks up the lost READ, %0d lookups", lookup_seqs.size()));

    // The timeout's round looks the lost READ up again and leaves the marked ones alone
    lookup_seqs.delete();
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    expect_lookups('{2}, "timeout round");
    expect_jobs('{8}, "timeout round");
    model_open.delete();
    model_held.delete();
    drain(30);
    report_case("retx_hole_skips_open_read", failed_before);
  endtask

  // WRITE 0, READs 1 to 4, WRITEs 5 and 6. SACK ranges mark READs 1, 2 and 4 and WRITE 6, and
  // the timeout's round sends again only what is neither acknowledged nor marked. A marked
  // request is not looked up, whether its response is complete (READ 1), partly in (READ 2)
  // or not begun (READ 4). Once the acknowledged PSN passes the READs, the next timeout asks
  // for the missing ranges of the oldest one first.
  task automatic retx_timeout_skips_marked_read();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_timeout_skips_marked_read");
    fresh_qp(24'hA0_0000);
    for (int m = 0; m < 7; m++) post_message(1);
    for (int i = 0; i < 7; i++) send_packet();
    for (int s = 1; s < 5; s++) model_open[s] = 1'b1;
    job_seqs.delete();
    lookup_seqs.delete();

    // Mark READs 1, 2 and 4 and WRITE 6; the hole round resends WRITE 0 and 5 and looks up READ 3
    r = '{rng(1, 2), rng(4, 1), rng(6, 1)};
    send_sack(SYN_ACK, 0, r);
    settle();
    check(req.bitmap_valid, "bitmap borrowed for the marks");
    expect_jobs('{0, 5}, "hole round");
    expect_lookups('{3}, "hole round");
    drain(30);

    // READ 1 completes and READ 2 gets a response while the ACK covering them is lost
    exec_op(PB_RX, '0, response_event(1, 1'b0));
    exec_op(PB_RX, '0, response_event(2, 1'b0));
    check(req.acked_psn == psn_of(0), "responses leave the acknowledged PSN to the ACKs");
    retire_request(1, CQS_OK);
    settle();
    expect_jobs('{}, "retired READ");
    expect_lookups('{}, "retired READ");

    // The timeout's round resends 0 and 5 and looks up only the unmarked READ 3
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    check(req.retry_count == 8'd1, "timeout counted as a retry");
    expect_jobs('{0, 5}, "timeout round");
    expect_lookups('{3}, "timeout round");
    drain(30);

    // The ACK passes the READs, whose marks go, and the next timeout asks for the ranges of
    // READs 2 to 4
    r = '{rng(6, 1)};
    send_sack(SYN_ACK, 5, r);
    settle();
    expect_jobs('{}, "ACK past the READs");
    expect_lookups('{}, "ACK past the READs");
    check(req.oldest_psn == psn_of(2), "oldest PSN held at the open READ 2");
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    expect_lookups('{2, 3, 4}, "timeout below the acknowledged PSN");
    expect_jobs('{5}, "timeout below the acknowledged PSN");
    drain(30);

    // The READs complete and every WQE completes behind them
    for (int s = 2; s < 5; s++) begin
      exec_op(PB_RX, '0, response_event(s, 1'b0));
      retire_request(s, CQS_OK);
    end
    send_ack(SYN_ACK, 7);
    settle();
    drain(30);
    check(expect_cpl == model_posted, $sformatf("every WQE complete, %0d", expect_cpl));
    check(!req.bitmap_valid, "bitmap returned");
    report_case("retx_timeout_skips_marked_read", failed_before);
  endtask

  // WRITE 0, READs 1 to 5, an atomic 6 and READ 7 rung together. The responses of READs 1, 2
  // and 4 and of the atomic are lost, and READ 7's whole response acknowledges every PSN before
  // it. One timeout asks for all four in PSN order and resends nothing, and they complete on it.
  task automatic retx_timeout_sweeps_open_reads();
    int     failed_before;
    int     timeouts_before;
    longint answered       [$];
    longint lost           [$];
    failed_before = failed;
    answered = '{3, 5, 7};
    lost = '{1, 2, 4, 6};
    $display("tb_retx: retx_timeout_sweeps_open_reads");
    fresh_qp(24'h44_0000);
    for (int m = 0; m < 8; m++) post_message(1);
    for (int i = 0; i < 8; i++) send_packet();
    for (int s = 1; s < 8; s++) model_open[s] = 1'b1;
    job_seqs.delete();
    lookup_seqs.delete();

    // Answer WRITE 0 and READs 3, 5 and 7
    send_ack(SYN_ACK, 1);
    foreach (answered[k]) begin
      exec_op(PB_RX, '0, response_event(answered[k], 1'b0));
      retire_request(answered[k], CQS_OK);
    end
    model_acked = 8;
    settle();
    check(req.acked_psn == psn_of(8), "the last response acknowledges every PSN");
    check(req.oldest_psn == psn_of(1), "oldest PSN held at READ 1");
    expect_lookups('{}, "before the timeout");

    // One timeout looks up every open request below the acknowledged PSN
    timeouts_before = stat_count[6];
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    check(stat_count[6] == timeouts_before + 1, "one timeout");
    expect_lookups(lost, "timeout sweep");
    expect_jobs('{}, "timeout sweep");

    // The re-requests complete and every WQE completes behind them
    foreach (lost[k]) begin
      exec_op(PB_RX, '0, response_event(lost[k], lost[k] == 6));
      retire_request(lost[k], CQS_OK);
    end
    settle();
    drain(30);
    check(expect_cpl == model_posted, $sformatf("every WQE complete, %0d", expect_cpl));
    check(stat_count[6] == timeouts_before + 1, "no second timeout");
    report_case("retx_timeout_sweeps_open_reads", failed_before);
  endtask

  // WRITE 0, READ 1, fetch-and-add 2, WRITE 3, compare-and-swap 4: the table holds the
  // retired READ and atomics for their completion entries, which carry the WQE opcodes
  task automatic retx_read_completion_opcode();
    int failed_before;
    failed_before = failed;
    $display("tb_retx: retx_read_completion_opcode");
    fresh_qp(24'h30_0000);
    post_message(2);
    post_message(3);
    post_message(1);
    post_message(1);
    post_message(1);
    for (int i = 0; i < 8; i++) send_packet();
    model_open[2] = 1'b1;
    model_open[5] = 1'b1;
    model_open[7] = 1'b1;
    send_ack(SYN_ACK, 2);
    for (int s = 2; s < 6; s++) exec_op(PB_RX, '0, response_event(s, s == 5));
    model_acked   = 6;
    model_held[1] = WQE_READ;
    retire_request(2, CQS_OK);
    model_held[2] = WQE_FETCH_ADD;
    retire_request(5, CQS_OK);
    send_ack(SYN_ACK, 7);
    exec_op(PB_RX, '0, response_event(7, 1'b1));
    model_acked   = 8;
    model_held[4] = WQE_CMP_SWAP;
    retire_request(7, CQS_OK);
    run_turns(40);
    repeat (40) @(negedge clk);
    check(expect_cpl == 5, $sformatf("every WQE complete, %0d", expect_cpl));
    check(model_held.size() == 0, $sformatf(
          "%0d held requests never taken by their completion", model_held.size()));
    report_case("retx_read_completion_opcode", failed_before);
  endtask

  // A long READ at the oldest PSN times out once, then its data flows again: a whole response
  // of that READ clears the retry count and moves the deadline, one of a later READ does not
  // clear it
  task automatic retx_read_progress_clears_retry();
    int failed_before;
    failed_before = failed;
    $display("tb_retx: retx_read_progress_clears_retry");
    fresh_qp(24'h10_0000);
    post_message(1);
    post_message(1);
    for (int i = 0; i < 2; i++) send_packet();
    model_open[0] = 1'b1;
    model_open[1] = 1'b1;
    tick = req.deadline + 1;
    timer_expiry();
    run_turns(20);
    repeat (30) @(negedge clk);
    check(req.retry_count == 8'd1, "timeout of the open READ counted");
    tick = tick + 5;
    exec_op(PB_RX, '0, response_event(1, 1'b0));
    model_acked = 2;
    check(req.retry_count == 8'd1, "response of a later READ leaves the retry count");
    exec_op(PB_RX, '0, response_event(0, 1'b0));
    check(req.retry_count == 8'd0, "response of the oldest READ clears the retry count");
    check(req.deadline == tick + TICK_W'(TIMEOUT),
          "response of the oldest READ moves the deadline");
    check(req.oldest_psn == psn_of(0), "oldest PSN stays at the open READ");
    retire_request(0, CQS_OK);
    retire_request(1, CQS_OK);
    run_turns(20);
    repeat (30) @(negedge clk);
    check(expect_cpl == 2, $sformatf("both READs complete, %0d", expect_cpl));
    report_case("retx_read_progress_clears_retry", failed_before);
  endtask

  // A MODIFY to ERROR: the QP's next operation enters the error state, kills the open
  // requests, keeps the held ones for the flush run, and flushes every WQE up to the
  // producer. A held READ that completed OK keeps its opcode.
  task automatic retx_modify_error_flushes();
    int failed_before;
    int kills_before;
    int kept_before;
    failed_before = failed;
    $display("tb_retx: retx_modify_error_flushes");
    fresh_qp(24'h20_0000);
    post_message(1);
    post_message(2);
    post_message(1);
    post_message(2);
    for (int i = 0; i < 6; i++) send_packet();
    model_open[0] = 1'b1;
    model_open[3] = 1'b1;

    // The READ of WQE 0 retires, and its report reaches the QP only after the MODIFY
    exec_op(PB_RX, '0, response_event(0, 1'b0));
    model_acked = 1;
    send_ack(SYN_ACK, 3);
    check(req.oldest_psn == psn_of(0), "oldest PSN held at the open READ");
    model_open.delete(0);
    model_held[0] = WQE_READ;
    kills_before = kills;
    kept_before = kept_kills;
    cfg.state = QPS_ERROR;
    flush_expected = 1'b1;
    flush_ok_end = 2;
    flush_status = CQS_FLUSHED;
    model_error = 1'b1;
    timer_expiry();
    repeat (200) @(negedge clk);
    check(req.error, "MODIFY to ERROR enters the error state");
    check(kills == kills_before + 1 && kept_kills == kept_before + 1,
          "open requests killed, held ones kept for the flush run");
    check(expect_cpl == SQ_PRODUCER, $sformatf("flushed up to the producer, %0d", expect_cpl));
    check(model_held.size() == 0, "held READ taken by the flush run");
    model_open.delete();
    cfg.state = QPS_READY;
    report_case("retx_modify_error_flushes", failed_before);
  endtask

  // A MODIFY takes a QP with an open READ out of READY: its next operation
  // kills the table's entries, and an operation without open requests does not
  task automatic retx_modify_kills_open_requests();
    int failed_before;
    int kills_before;
    failed_before = failed;
    $display("tb_retx: retx_modify_kills_open_requests");
    fresh_qp(24'h70_0000);
    post_message(1);
    send_packet();
    model_open[0] = 1'b1;
    kills_before = kills;
    cfg.state = QPS_RESET;
    timer_expiry();
    repeat (4) @(negedge clk);
    check(kills == kills_before + 1, "open READ of a QP in RESET killed");
    model_open.delete();
    timer_expiry();
    repeat (4) @(negedge clk);
    check(kills == kills_before + 1, "no kill without open requests");
    cfg.state = QPS_READY;
    report_case("retx_modify_kills_open_requests", failed_before);
  endtask

  // WRITE 0 acknowledged and READ 1 sent and open
  task automatic acked_write_open_read(logic [PSN_W-1:0] start);
    fresh_qp(start);
    post_message(1);
    post_message(1);
    for (int i = 0; i < 2; i++) send_packet();
    model_open[1] = 1'b1;
    send_ack(SYN_ACK, 1);
    run_turns(10);
  endtask

  // A READ is open when its QP's line fails to fill. Operations on the failed line, which
  // reads RESET with REQ zero, free the cells of received events but keep the timer entry on
  // the wheel one turn ahead and the table's requests, so the QP resumes once MODIFY reads the
  // line back and the READ's timeout looks it up
  task automatic retx_failed_line_keeps_requests();
    int failed_before;
    int kills_before;
    int frees_before;
    int inserts_before;
    int dropped_before;
    gdr_req_t saved_req;
    gdr_cfg_t saved_cfg;
    failed_before = failed;
    $display("tb_retx: retx_failed_line_keeps_requests");
    acked_write_open_read(24'h90_0000);
    repeat (20) @(negedge clk);
    check(expect_cpl == 1 && req.oldest_psn == psn_of(1), "WRITE complete, READ open");
    lookup_seqs.delete();
    kills_before = kills;
    frees_before = timer_frees;
    inserts_before = timer_inserts;
    dropped_before = stat_count[4];

    // The line fails: the timer expires on it and a response and an ACK arrive
    saved_req = req;
    saved_cfg = cfg;
    req = '0;
    cfg = '0;
    exec_failed = 1'b1;
    timer_expiry();
    exec_op(PB_RX, '0, response_event(1, 1'b0));
    exec_op(PB_RX, '0, ack_event(SYN_ACK, 2, '0, 0));
    exec_failed = 1'b0;
    repeat (20) @(negedge clk);
    check(kills == kills_before, "requests of a failed line kept");
    check(timer_frees == frees_before, "timer entry of a failed line not freed");
    check(timer_inserts == inserts_before + 1 && last_insert_deadline == tick + TICK_W'(256),
          $sformatf(
          "timer entry of a failed line back on the wheel at %0d, expected %0d",
          last_insert_deadline,
          tick + TICK_W'(256)
          ));
    check(stat_count[4] == dropped_before + 2, "events on a failed line counted as dropped");
    expect_lookups('{}, "failed line");
    expect_jobs('{}, "failed line");

    // MODIFY reads the line back, and the READ's timeout looks it up
    req  = saved_req;
    cfg  = saved_cfg;
    tick = req.deadline + 1;
    timer_expiry();
    settle();
    check(req.retry_count == 8'd1, "timeout after the line is back");
    expect_lookups('{1}, "timeout after the line is back");
    exec_op(PB_RX, '0, response_event(1, 1'b0));
    model_acked = 2;
    retire_request(1, CQS_OK);
    settle();
    drain(30);
    check(expect_cpl == 2, $sformatf("READ complete after the line is back, %0d", expect_cpl));
    report_case("retx_failed_line_keeps_requests", failed_before);
  endtask

  // A READ request is lost behind an acknowledged WRITE: the timeout's round
  // looks it up once and resends nothing
  task automatic retx_read_request_lost();
    int failed_before;
    int jobs_before;
    failed_before = failed;
    $display("tb_retx: retx_read_request_lost");
    acked_write_open_read(24'h60_0000);
    jobs_before = jobs_seen;
    tick = req.deadline + 1;
    timer_expiry();
    run_turns(20);
    repeat (30) @(negedge clk);
    check(jobs_seen == jobs_before, "no job for the lost READ");
    check(lookup_seqs.size() == 1 && lookup_seqs[0] == 1, $sformatf(
          "one lookup of the lost READ, %0d", lookup_seqs.size()));
    check(expect_cpl == 1 && req.oldest_psn == psn_of(1), "WRITE complete, READ open");
    exec_op(PB_RX, '0, response_event(1, 1'b0));
    model_acked = 2;
    retire_request(1, CQS_OK);
    run_turns(20);
    repeat (30) @(negedge clk);
    check(expect_cpl == 2 && req.oldest_psn == req.next_psn, "READ completes on its report");
    report_case("retx_read_request_lost", failed_before);
  endtask

  // The ACK covering a READ and an atomic is lost while both responses arrive
  task automatic retx_lost_ack_after_read_responses();
    int failed_before;
    failed_before = failed;
    $display("tb_retx: retx_lost_ack_after_read_responses");
    fresh_qp(24'h50_0000);
    post_message(3);
    post_message(1);
    post_message(1);
    for (int i = 0; i < 5; i++) send_packet();
    model_open[3] = 1'b1;
    model_open[4] = 1'b1;
    exec_op(PB_RX, '0, response_event(3, 1'b0));
    exec_op(PB_RX, '0, response_event(4, 1'b1));
    model_acked = 5;
    check(req.acked_psn == psn_of(5), "responses acknowledge their PSNs");
    retire_request(3, CQS_OK);
    retire_request(4, CQS_OK);
    run_turns(40);
    repeat (40) @(negedge clk);
    check(expect_cpl == 3, $sformatf("every WQE complete, %0d", expect_cpl));
    check(!req.error && req.oldest_psn == req.next_psn, "QP done without error");
    tick = req.deadline + 1;
    timer_expiry();
    repeat (30) @(negedge clk);
    check(!req.timer_valid && req.retry_count == 0, "timer freed, no retry");
    report_case("retx_lost_ack_after_read_responses", failed_before);
  endtask

  // A go-back behind an open READ carries the READ's PSN as the oldest unacknowledged PSN,
  // not the acknowledged PSN past it
  task automatic retx_oldest_behind_open_read();
    int failed_before;
    int jobs_before;
    failed_before = failed;
    $display("tb_retx: retx_oldest_behind_open_read");
    fresh_qp(24'h60_0000);
    post_message(1);
    post_message(1);
    post_message(2);
    for (int i = 0; i < 4; i++) send_packet();
    model_open[1] = 1'b1;
    send_ack(SYN_ACK, 2);
    run_turns(10);
    repeat (10) @(negedge clk);
    check(req.oldest_psn == psn_of(1), "oldest PSN held at the open READ");
    jobs_before = jobs_seen;
    oldest_carried.delete();
    send_ack(SYN_NAK_SEQ, 2, psn_of(2));
    run_turns(20);
    repeat (20) @(negedge clk);
    check(jobs_seen - jobs_before == 2, $sformatf("go-back sent %0d jobs", jobs_seen - jobs_before
          ));
    foreach (oldest_carried[k]) begin
      check(oldest_carried[k] == psn_of(1), $sformatf(
            "go-back job %0d carries oldest PSN %h, expected the READ's %h",
            k,
            oldest_carried[k],
            psn_of(
                1
            )
            ));
    end
    model_open.delete(1);
    retire_request(1, CQS_OK);
    send_ack(SYN_ACK, 4);
    run_turns(20);
    repeat (30) @(negedge clk);
    check(expect_cpl == 3, $sformatf("every WQE complete, %0d", expect_cpl));
    report_case("retx_oldest_behind_open_read", failed_before);
  endtask

  // A QP that is not live counts each dropped packet once, at its HEAD, and a short frame
  // with a bad CRC or MAC status not at all
  task automatic retx_drop_state_once();
    int            failed_before;
    int            dropped_before;
    gdr_rx_event_t rx;
    gdr_cfg_t      saved_cfg;
    failed_before = failed;
    $display("tb_retx: retx_drop_state_once");
    fresh_qp(24'h70_0000);
    saved_cfg = cfg;
    cfg.state = QPS_RESET;
    dropped_before = stat_count[4];

    // A long READ response: HEAD and TAIL
    rx = response_event(0, 1'b0);
    rx.kind = RXE_HEAD;
    rx.crc_ok = 1'b0;
    rx.mac_ok = 1'b0;
    exec_op(PB_RX, '0, rx);
    rx.kind   = RXE_TAIL;
    rx.crc_ok = 1'b1;
    rx.mac_ok = 1'b1;
    exec_op(PB_RX, '0, rx);
    repeat (4) @(negedge clk);
    check(stat_count[4] == dropped_before + 1, $sformatf(
          "long response counted %0d times", stat_count[4] - dropped_before));

    // Short frames: bad CRC, MAC error, then a good one
    dropped_before = stat_count[4];
    rx = ack_event(SYN_ACK, 0, '0, 0);
    rx.crc_ok = 1'b0;
    exec_op(PB_RX, '0, rx);
    rx = ack_event(SYN_ACK, 0, '0, 0);
    rx.mac_ok = 1'b0;
    exec_op(PB_RX, '0, rx);
    rx = response_event(0, 1'b1);
    rx.crc_ok = 1'b0;
    exec_op(PB_RX, '0, rx);
    repeat (4) @(negedge clk);
    check(stat_count[4] == dropped_before, $sformatf(
          "damaged short frames counted %0d times", stat_count[4] - dropped_before));
    exec_op(PB_RX, '0, ack_event(SYN_ACK, 0, '0, 0));
    repeat (4) @(negedge clk);
    check(stat_count[4] == dropped_before + 1, "whole short frame counted once");
    cfg = saved_cfg;
    repeat (40) @(negedge clk);
    report_case("retx_drop_state_once", failed_before);
  endtask

  // A go-back over a READ: the round's later jobs wait until the table has issued the READ's
  // ranges, and holes behind a READ hole wait the same way
  // Check that the jobs after the READ's PSN came after its walk ended
  function automatic void expect_after_walk(string what);
    foreach (job_seqs[k]) begin
      if (job_seqs[k] > 2) begin
        check(job_cycles[k] > walk_release, $sformatf(
              "%s: job %0d at cycle %0d before the READ's walk ended at %0d",
              what,
              job_seqs[k],
              job_cycles[k],
              walk_release
              ));
      end
    end
  endfunction

  // A go-back over a READ: the round's later jobs wait until the table has issued the READ's
  // ranges, and holes behind a READ hole wait the same way
  task automatic retx_round_waits_for_lookup();
    int     failed_before;
    range_t r             [$];
    failed_before = failed;
    $display("tb_retx: retx_round_waits_for_lookup");
    emulate_walk = 1;
    for (int pass = 0; pass < 2; pass++) begin
      fresh_qp(24'h38_0000 + 24'(pass * 4096));
      for (int m = 0; m < 6; m++) post_message(1);
      for (int i = 0; i < 6; i++) send_packet();
      model_open[2] = 1'b1;
      job_seqs.delete();
      job_cycles.delete();
      lookup_seqs.delete();
      if (pass == 0) begin
        // A sequence NAK at 1 goes back over the READ at 2
        send_ack(SYN_NAK_SEQ, 1, psn_of(1));
      end else begin
        // Holes 1 and 3 around the READ at 2, with 4 and 5 marked
        r = '{rng(4, 2)};
        send_sack(SYN_ACK, 1, r);
      end
      settle();
      repeat (100) @(negedge clk);
      expect_after_walk(pass == 0 ? "go-back" : "holes");
      expect_lookups('{2}, "round over the READ");
      expect_jobs(pass == 0 ? '{1, 3, 4, 5} : '{1, 3}, "round over the READ");
      model_open.delete(2);
      retire_request(2, CQS_OK);
      send_ack(SYN_ACK, 6);
      settle();
      drain(30);
      check(expect_cpl == model_posted, $sformatf("every WQE complete, %0d", expect_cpl));
    end
    emulate_walk = 0;
    report_case("retx_round_waits_for_lookup", failed_before);
  endtask

  // A READ's lookup holds only its own QP: a turn of another QP at the same point of its round
  // sends its job while the walk still runs
  task automatic retx_lookup_holds_own_qp();
    int       failed_before;
    int       others_before;
    gdr_req_t saved;
    failed_before = failed;
    $display("tb_retx: retx_lookup_holds_own_qp");
    emulate_walk = 1;
    fresh_qp(24'h3C_0000);
    for (int m = 0; m < 6; m++) post_message(1);
    for (int i = 0; i < 6; i++) send_packet();
    model_open[2] = 1'b1;
    job_seqs.delete();
    job_cycles.delete();
    lookup_seqs.delete();
    send_ack(SYN_NAK_SEQ, 1, psn_of(1));
    for (int i = 0; i < 20 && !walk_busy; i++) exec_op(PB_RETX, AUX_W'(9), '0);
    check(walk_busy, "the go-back round looked up the READ");
    repeat (4) @(negedge clk);

    // Give the same round state a turn as another QP
    others_before = other_jobs;
    saved = req;
    op_qpn = 1000;
    exec_op(PB_RETX, AUX_W'(9), '0);
    req = saved;
    op_qpn = QPN;
    repeat (16) @(negedge clk);
    check(walk_busy, "the READ's walk still runs");
    check(other_jobs == others_before + 1, $sformatf(
          "the other QP's turn sent %0d jobs during the READ's walk, expected 1",
          other_jobs - others_before
          ));

    // The own QP still waits for the walk
    settle();
    repeat (100) @(negedge clk);
    expect_after_walk("own QP");
    expect_lookups('{2}, "go-back over the READ");
    expect_jobs('{1, 3, 4, 5}, "go-back over the READ");
    model_open.delete(2);
    retire_request(2, CQS_OK);
    send_ack(SYN_ACK, 6);
    settle();
    drain(30);
    check(expect_cpl == model_posted, $sformatf("every WQE complete, %0d", expect_cpl));
    emulate_walk = 0;
    report_case("retx_lookup_holds_own_qp", failed_before);
  endtask

  task automatic retx_job_latency();
    int failed_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_job_latency");
    fresh_qp(24'hB0_0000);
    for (int m = 0; m < 4; m++) post_message(4);
    for (int i = 0; i < 16; i++) send_packet();
    open_jobs = 1'b1;
    job_seqs.delete();
    send_ack(SYN_NAK_SEL, 2, psn_of(9));
    repeat (20) @(negedge clk);
    check(job_cycle - exec_cycle == 8, $sformatf(
          "selective resend job after %0d cycles, 8 expected", job_cycle - exec_cycle));
    r = '{rng(5, 2)};
    send_sack(SYN_ACK, 2, r);
    repeat (20) @(negedge clk);
    check(job_cycle - exec_cycle == 11, $sformatf(
          "first hole job after %0d cycles, 11 expected", job_cycle - exec_cycle));
    expect_jobs('{9, 2, 3, 4}, "latency jobs");
    open_jobs = 1'b0;
    drain(30);
    finish_all();
    check(expect_cpl == model_posted, "all WQEs complete after the latency case");
    report_case("retx_job_latency", failed_before);
  endtask

  // Start an RNR wait and check what the specification sets
  task automatic rnr_nak(longint epsn_seq, int count, string what);
    logic [TICK_W-1:0] start;
    start = tick;
    send_ack(SYN_NAK_RNR, epsn_seq, psn_of(epsn_seq));
    check(req.rnr_wait && req.rnr_psn == psn_of(epsn_seq), $sformatf(
          "%s: wait on PSN %0d", what, epsn_seq));
    check(req.rnr_count == 8'(count), $sformatf(
          "%s: RNR count %0d, expected %0d", what, req.rnr_count, count));
    check(req.deadline == start + TICK_W'(RNR_DELAY), $sformatf(
          "%s: deadline %0d, expected the RNR delay after %0d", what, req.deadline, start));
  endtask

  // The expiry at the deadline ends the wait without a timeout
  task automatic rnr_expiry(string what);
    int inserts;
    int timeouts;
    logic [7:0] retries;
    inserts = timer_inserts;
    timeouts = stat_count[6];
    retries = req.retry_count;
    tick = req.deadline;
    timer_expiry();
    check(!req.rnr_wait && req.retx_active, $sformatf("%s: wait over, round started", what));
    check(req.deadline == tick + TICK_W'(TIMEOUT), $sformatf("%s: timeout deadline again", what));
    check(req.retry_count == retries, $sformatf("%s: retry count kept", what));
    settle();
    check(timer_inserts == inserts + 1 && last_insert_deadline == tick + TICK_W'(TIMEOUT),
          $sformatf("%s: entry inserted at the timeout deadline", what));
    check(stat_count[6] == timeouts, $sformatf("%s: not counted as a timeout", what));
  endtask

  // An RNR NAK waits the delay, resends from its PSN, and the third in a row fails the QP
  task automatic retx_rnr_wait();
    int failed_before;
    int inserts;
    int errors_before;
    range_t r[$];
    failed_before = failed;
    $display("tb_retx: retx_rnr_wait");
    fresh_qp(24'hFF_FFFA);
    for (int m = 0; m < 4; m++) post_message(4);
    for (int i = 0; i < 16; i++) send_packet();
    send_ack(SYN_ACK, 2);
    settle();
    job_seqs.delete();
    tick = tick + 7;
    rnr_nak(5, 1, "first RNR NAK");
    settle();
    expect_jobs('{}, "RNR NAK");

    // Nothing is sent again while the QP waits
    r = '{rng(8, 2)};
    send_sack(SYN_ACK, 5, r);
    send_ack(SYN_NAK_SEQ, 5, psn_of(5));
    send_sack(SYN_NAK_SEL, 5, r, psn_of(6));
    send_ack(SYN_NAK_RNR, 5, psn_of(5));
    settle();
    expect_jobs('{}, "ACKs and NAKs during the wait");
    check(req.rnr_count == 8'd1 && req.deadline == tick + TICK_W'(RNR_DELAY),
          "an RNR NAK during the wait changes nothing");
    check(req.bitmap_valid, "marks taken during the wait");

    // An early expiry puts the entry back for the deadline
    inserts = timer_inserts;
    tick = req.deadline - 3;
    timer_expiry();
    settle();
    check(req.rnr_wait && timer_inserts == inserts + 1 && last_insert_deadline == req.deadline,
          "early expiry re-inserts the entry");
    expect_jobs('{}, "early expiry");

    rnr_expiry("first wait");
    expect_jobs('{5, 6, 7, 10, 11, 12, 13, 14, 15}, "round after the first wait");
    drain(30);

    tick = tick + 3;
    rnr_nak(5, 2, "second RNR NAK");
    settle();
    expect_jobs('{}, "second RNR NAK");
    rnr_expiry("second wait");
    expect_jobs('{5, 6, 7, 10, 11, 12, 13, 14, 15}, "round after the second wait");
    drain(30);

    // The limit is reached: the WQE of the refused PSN fails, the later ones are flushed
    errors_before = stat_count[8];
    flush_expected = 1'b1;
    flush_ok_end = 1;
    flush_status = CQS_RNR_EXCEEDED;
    model_error = 1'b1;
    send_ack(SYN_NAK_RNR, 5, psn_of(5));
    repeat (200) @(negedge clk);
    check(req.error && !req.rnr_wait && !req.retx_active, "RNR retry limit moves the QP to error");
    check(last_pa_status == CQS_RNR_EXCEEDED && pa_from_b, "RNR error sent to pipeline A");
    check(expect_cpl == SQ_PRODUCER, $sformatf("flushed up to the producer, %0d", expect_cpl));
    check(stat_count[8] == errors_before + 1, "QP error counted");
    check(!req.bitmap_valid, "bitmap returned by the error");
    model_holds = 1'b0;
    model_pool_free++;
    model_marked.delete();
    expect_jobs('{}, "RNR error");
    report_case("retx_rnr_wait", failed_before);
  endtask

  // The count starts over when the acknowledged PSN moves, and a late ACK ends a wait
  task automatic retx_rnr_count();
    int failed_before;
    failed_before = failed;
    $display("tb_retx: retx_rnr_count");
    fresh_qp(24'h12_3450);
    cfg.rnr_retry_limit = 8'd1;
    for (int m = 0; m < 3; m++) post_message(3);
    for (int i = 0; i < 9; i++) send_packet();
    job_seqs.delete();

    rnr_nak(2, 1, "RNR NAK moving the acknowledged PSN");
    rnr_expiry("first wait");
    expect_jobs('{2, 3, 4, 5, 6, 7, 8}, "round after the first wait");
    drain(30);
    rnr_nak(3, 1, "RNR NAK one PSN later");

    // An ACK past the refused PSN ends the wait with nothing sent
    send_ack(SYN_ACK, 4);
    check(!req.rnr_wait && req.rnr_count == 8'd0, "ACK past the refused PSN ends the wait");
    check(req.deadline == tick + TICK_W'(TIMEOUT), "timeout deadline after the early end");
    settle();
    expect_jobs('{}, "early end");

    // Stale and unsent PSNs act only as ACKs
    send_ack(SYN_NAK_RNR, 4, psn_of(3));
    send_ack(SYN_NAK_RNR, 4, psn_of(9));
    check(!req.rnr_wait && !req.error, "RNR NAK outside the span starts no wait");

    rnr_nak(4, 1, "RNR NAK after the ACK");
    rnr_expiry("second wait");
    expect_jobs('{4, 5, 6, 7, 8}, "round after the second wait");
    drain(30);
    flush_expected = 1'b1;
    flush_ok_end = 1;
    flush_status = CQS_RNR_EXCEEDED;
    model_error = 1'b1;
    send_ack(SYN_NAK_RNR, 4, psn_of(4));
    repeat (200) @(negedge clk);
    check(req.error && last_pa_status == CQS_RNR_EXCEEDED, "limit of 1 reached");
    check(expect_cpl == SQ_PRODUCER, $sformatf("flushed up to the producer, %0d", expect_cpl));
    report_case("retx_rnr_count", failed_before);
  endtask

  // Ring the send queue, taking the producer on the scheduler's rule
  task automatic doorbell(int producer, bit poke);
    gdr_sched_pkg::sq_db_aux_t aux;
    aux = '0;
    aux.poke = poke;
    aux.producer = WQE_IDX_W'(producer);
    exec_op(PB_SQ_DB, AUX_W'(aux), '0);
    if (!poke && cfg.state != QPS_RESET && gdr_sched_pkg::producer_newer(
            WQE_IDX_W'(producer), req.sq_producer
        )) begin
      req.sq_producer = WQE_IDX_W'(producer);
    end
  endtask

  // Send WQEs posted on a QP in error are flushed in order, once each
  task automatic retx_flush_after_error();
    int failed_before;
    failed_before = failed;
    $display("tb_retx: retx_flush_after_error");
    fresh_qp(24'h45_6700);
    for (int m = 0; m < 3; m++) post_message(2);
    for (int i = 0; i < 6; i++) send_packet();

    // A doorbell of a working QP completes nothing
    doorbell(SQ_PRODUCER + 2, 1'b0);
    repeat (40) @(negedge clk);
    check(expect_cpl == 0, "no completion for a doorbell of a working QP");
    send_ack(SYN_ACK, 2);
    flush_expected = 1'b1;
    flush_ok_end = 1;
    flush_status = CQS_REMOTE_INVALID;
    model_error = 1'b1;
    send_ack(SYN_NAK_INVALID, 3, psn_of(3));
    repeat (200) @(negedge clk);
    check(expect_cpl == SQ_PRODUCER + 2, $sformatf("error run up to %0d", expect_cpl));

    // Later doorbells flush exactly the WQEs they add
    flush_ok_end = -1;
    doorbell(SQ_PRODUCER + 5, 1'b0);
    doorbell(SQ_PRODUCER + 5, 1'b0);
    doorbell(SQ_PRODUCER + 3, 1'b0);
    doorbell(SQ_PRODUCER + 9, 1'b1);
    repeat (100) @(negedge clk);
    check(expect_cpl == SQ_PRODUCER + 5, $sformatf("flushed up to %0d", expect_cpl));
    cfg.state = QPS_ERROR;
    doorbell(SQ_PRODUCER + 7, 1'b0);
    cfg.state = QPS_RESET;
    doorbell(SQ_PRODUCER + 9, 1'b0);
    repeat (100) @(negedge clk);
    check(expect_cpl == SQ_PRODUCER + 7, $sformatf("flushed up to %0d in ERROR", expect_cpl));
    check(req.sq_producer == 16'(SQ_PRODUCER + 7), "doorbell ignored in RESET");
    expect_jobs('{}, "QP in error");
    cfg.state = QPS_READY;
    report_case("retx_flush_after_error", failed_before);
  endtask

  initial begin
    exec_valid = 1'b0;
    drop_ready = 1'b0;
    exec = '0;
    tick = '0;
    sched_err_valid = 1'b0;
    sched_err = '0;
    jobs_seen = 0;
    timer_frees = 0;
    timer_inserts = 0;
    pa_errors = 0;
    foreach (stat_count[k]) stat_count[k] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    foreach (stat_count[k])
    check(stat_count[k] == 0, $sformatf("counter %0d pulsed after reset", k));
    check(!job_valid && !cpl_valid && !err_valid && !insert_valid && !free_valid && !confirm_valid,
          "no output valid after reset");

    test_completions(24'h00_0000, "completions in WQE order, messages longer than the window");
    test_completions(24'hFF_FF00, "completions across the PSN wrap");
    test_seq_nak();
    test_sel_nak();
    test_timeout_meets_ack(1'b1);
    test_timeout_meets_ack(1'b0);
    test_access_nak();
    test_timer();

    // Directed cases from the protocol models
    retx_confirm_drops_answered_atomic();
    retx_timeout_meets_ack(1'b1);
    retx_timeout_meets_ack(1'b0);

    // Selective acknowledgment and the bitmap pool
    retx_sack_marks();
    retx_hole_charge();
    retx_mark_after_confirm();
    retx_go_back_keeps_ready();
    retx_marks_then_go_back(2000);
    retx_sel_nak_once();
    retx_sel_nak_alternate();
    retx_sel_nak_alternate_no_bitmap();
    retx_sel_nak_borrow_again();
    retx_timeout_meets_fill(1'b1);
    retx_timeout_meets_fill(1'b0);
    retx_wrap_holes();
    retx_wrap_fresh_line();
    retx_event_cells();
    retx_sel_behind_holes();
    retx_hole_rounds_queued();
    retx_pool_exhausted();
    retx_ready_reserve();
    retx_confirm_with_jobs_full();
    retx_job_latency();
    retx_read_waits_for_response();
    retx_oldest_behind_open_read();
    retx_drop_state_once();
    retx_round_waits_for_lookup();
    retx_lookup_holds_own_qp();
    retx_lost_ack_after_read_responses();
    retx_read_request_lost();
    retx_modify_kills_open_requests();
    retx_failed_line_keeps_requests();
    retx_read_completion_opcode();
    retx_hole_skips_open_read();
    retx_sel_nak_alternate_reads();
    retx_goback_order_with_read();
    retx_range_done_reported();
    retx_timeout_skips_marked_read();
    retx_timeout_sweeps_open_reads();
    retx_read_progress_clears_retry();
    retx_modify_error_flushes();

    // Receiver-not-ready wait and the flush of a QP in error
    retx_rnr_wait();
    retx_rnr_count();
    retx_flush_after_error();

    repeat (60) @(negedge clk);
    check(cells_owed.size() == 0, $sformatf(
          "%0d event cells never freed at the end", cells_owed.size()));
    $display("tb_retx: %0d cell drops", drops_seen);
    $display("tb_retx: counters ack %0d nak %0d stale %0d retx %0d timeouts %0d", stat_count[0],
             stat_count[1], stat_count[3], stat_count[5], stat_count[6]);
    $display("tb_retx: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_retx: %0d checks failed", failed);
    $finish;
  end

endmodule
