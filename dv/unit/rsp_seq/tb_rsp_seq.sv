// Sequence tracker testbench

module tb_rsp_seq;
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
  import gdr_recv_pkg::*;
  import gdr_rdat_pkg::*;

  localparam int QPS = 8;
  localparam int POOL_QPS = 272;
  localparam int ANSWER_DELAY = TRACK_STAGES + 1;
  localparam int EXEC_DELAY = 4;
  localparam int ARM_CREDITS = 4;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int ERR_FROM_B = 8;
  localparam int ERR_SEND_SIDE = 9;

  // Counter pulses
  localparam int C_WINDOW = 0;
  localparam int C_DUPLICATE = 1;
  localparam int C_QP_STATE = 2;
  localparam int C_NO_BITMAP = 3;
  localparam int C_RESOURCE = 4;
  localparam int C_RNR = 5;
  localparam int C_ACCESS = 6;
  localparam int C_QP_ERROR = 7;
  localparam int N_COUNT = 8;
  localparam string COUNT_NAMES[N_COUNT] = '{
      "window drops",
      "duplicates",
      "QP state drops",
      "no-bitmap drops",
      "resource drops",
      "RNR drops",
      "access errors",
      "QP errors"
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT ports
  logic                                                exec_valid;
  gdr_pa_exec_t                                        exec;
  gdr_rsp_t                                            rsp_next;
  logic                                                exec_ready;
  logic                                                exec_queue_ready;
  logic                                                spare_ready;
  logic                                                exec_place_ready;
  logic           [              7:0]                  regs_ack_count;
  logic           [       TICK_W-1:0]                  regs_cnp_interval;
  logic           [       TICK_W-1:0]                  regs_tick_count;
  logic                                                place_valid;
  logic                                                place_ready;
  gdr_place_req_t                                      place;
  logic                                                ack_valid;
  logic                                                ack_ready;
  gdr_ack_req_t                                        ack;
  logic                                                arm_credit;
  logic                                                cpl_valid;
  logic                                                cpl_ready;
  gdr_cpl_req_t                                        cpl;
  logic                                                err_valid;
  logic                                                err_ready;
  gdr_pb_op_t                                          err;
  logic           [      N_COUNT-1:0]                  counts;
  logic                                                advance_valid;
  logic                                                advance_ready;
  gdr_pa_op_t                                          advance;
  gdr_rec_t                     exec_rec;
  gdr_rec_t                     rec_next;
  logic                         rdat_req_valid;
  logic                         rdat_req_ready;
  gdr_rdat_req_t                rdat_req;
  logic [RDAT_COUNT_W-1:0]      rdat_free_count;
  logic                         rdat_release_valid;
  logic                         rdat_release_ready;
  gdr_rdat_release_t            rdat_release;
  logic                         rdat_flush_valid;
  logic                         cmd_flush_valid;
  logic [QPN_W-1:0]             cmd_flush_qpn;
  int                           cmd_flushes[$];
  logic [QPN_W-1:0]             rdat_flush_qpn;
  logic                         rdat_replay_valid;
  logic                         rdat_replay_ready;
  gdr_tx_desc_t                 rdat_replay;
  logic [31:0]                  rdat_handover_valid;
  logic [31:0][QPN_W-1:0]       rdat_handover_qpn;

  // Placement outcome driven by the bench in the failure storms
  bit                           storm_mode;
  logic [TICKET_W-1:0]          storm_known;
  bit                           known_held;
  logic                         storm_fail_valid;
  logic [TICKET_W-1:0]          storm_fail_ticket;
  logic [QPN_W-1:0]             storm_fail_qpn;
  logic                         fail_access_pulse;

  // Receive queue: no WQE is ever loaded here, so only fetches and flushes show
  logic                                                fetch_valid;
  rq_fetch_t                                           fetch;
  logic                                                read_valid;
  logic           [  RQ_HANDLE_W-1:0]                  read_handle;
  logic           [RQ_FREE_LANES-1:0]                  free_valid;
  logic           [RQ_FREE_LANES-1:0][RQ_HANDLE_W-1:0] free_handle;

  gdr_rsp_seq #(
      .EXEC_SLACK (EXEC_DELAY),
      .OUT_DEPTH  (32),
      .ARM_CREDITS(ARM_CREDITS)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctx_rspseq_exec_valid     (exec_valid),
      .ctx_rspseq_exec           (exec),
      .rspseq_ctx_rsp_next       (rsp_next),
      .rspseq_ctx_exec_ready     (exec_queue_ready),
      .rspseq_ctx_place_ready    (exec_place_ready),
      .rspseq_ctx_spare_ready    (spare_ready),
      .regs_ack_count            (regs_ack_count),
      .regs_cnp_interval         (regs_cnp_interval),
      .regs_tick_count           (regs_tick_count),
      .rspseq_place_req_valid    (place_valid),
      .rspseq_place_req_ready    (place_ready),
      .rspseq_place_req          (place),
      .place_rspseq_known_ticket ((storm_mode || known_held) ? storm_known : u_dut.u_track.ticket_q),
      .place_rspseq_fail_valid   (storm_fail_valid),
      .place_rspseq_fail_ticket  (storm_fail_ticket),
      .place_rspseq_fail_qpn     (storm_fail_qpn),
      .place_rspseq_fail_status  (8'(CQS_LOCAL_ACCESS)),
      .rspseq_ackgen_req_valid   (ack_valid),
      .rspseq_ackgen_req_ready   (ack_ready),
      .rspseq_ackgen_req         (ack),
      .ackgen_rspseq_arm_credit  (arm_credit),
      .rspseq_cpl_req_valid      (cpl_valid),
      .rspseq_cpl_req_ready      (cpl_ready),
      .rspseq_cpl_req            (cpl),
      .rspseq_ctx_advance_valid  (advance_valid),
      .rspseq_ctx_advance_ready  (advance_ready),
      .rspseq_ctx_advance        (advance),
      .rspseq_ctx_err_valid      (err_valid),
      .rspseq_ctx_err_ready      (err_ready),
      .rspseq_ctx_err            (err),
      .rspseq_regs_drop_window   (counts[C_WINDOW]),
      .rspseq_regs_duplicate     (counts[C_DUPLICATE]),
      .rspseq_regs_drop_qp_state (counts[C_QP_STATE]),
      .rspseq_regs_drop_no_bitmap(counts[C_NO_BITMAP]),
      .rspseq_regs_drop_resource (counts[C_RESOURCE]),
      .rspseq_regs_drop_rnr      (counts[C_RNR]),
      .rspseq_regs_access_err    (counts[C_ACCESS]),
      .rspseq_regs_qp_error      (counts[C_QP_ERROR]),
      .rspseq_regs_fail_access_err(fail_access_pulse),
      .recv_rq_fetch_valid       (fetch_valid),
      .recv_rq_fetch             (fetch),
      .rq_recv_fetch_room        (1'b1),
      .rq_recv_len_valid         (1'b0),
      .rq_recv_len_handle        ('0),
      .rq_recv_len               ('0),
      .recv_rq_read_valid        (read_valid),
      .recv_rq_read_handle       (read_handle),
      .rq_recv_read_wqe          ('0),
      .recv_rq_free_valid        (free_valid),
      .recv_rq_free_handle       (free_handle),
      .ctx_rspseq_exec_rec       (exec_rec),
      .rspseq_ctx_rec_next       (rec_next),
      .ctx_rspseq_cmd_flush_valid(cmd_flush_valid),
      .ctx_rspseq_cmd_flush_qpn  (cmd_flush_qpn),
      .rspseq_rdat_req_valid     (rdat_req_valid),
      .rdat_rspseq_req_ready     (rdat_req_ready),
      .rspseq_rdat_req           (rdat_req),
      .rdat_rspseq_free_count    (rdat_free_count),
      .rspseq_rdat_release_valid (rdat_release_valid),
      .rdat_rspseq_release_ready (rdat_release_ready),
      .rspseq_rdat_release       (rdat_release),
      .rspseq_rdat_flush_valid   (rdat_flush_valid),
      .rspseq_rdat_flush_qpn     (rdat_flush_qpn),
      .rspseq_rdat_replay_valid  (rdat_replay_valid),
      .rdat_rspseq_replay_ready  (rdat_replay_ready),
      .rspseq_rdat_replay        (rdat_replay),
      .rspseq_rdat_handover_valid(rdat_handover_valid),
      .rspseq_rdat_handover_qpn  (rdat_handover_qpn)
  );

  // Offer every kind only while all of its queues have room
  assign exec_ready = exec_queue_ready && exec_place_ready;

  // Model of the READ and atomic responder's table: entries taken by
  // requests, held ones run at their release, running ones leave after a
  // while, and a finished atomic sends its atomic-done event
  typedef enum int {
    RD_REQUEST,
    RD_RELEASE,
    RD_FLUSH,
    RD_REPLAY
  } rdat_event_e;

  typedef struct {
    rdat_event_e   kind;
    gdr_rdat_req_t req;
  } rdat_expect_t;

  typedef struct {
    gdr_rdat_req_t req;
    bit            held;
    bit            dead;
    int            leave_at;
  } rdat_entry_t;

  rdat_expect_t exp_rdat[$];
  rdat_entry_t  table_entries[$];
  gdr_pa_op_t   done_due[$];
  int           model_used;
  int           held_psns     [int][$];  // held requests of each QP, by PSN
  int           release_busy;
  bit           rdat_room_check;
  int seen_rdat_request, seen_rdat_held, seen_rdat_release, seen_rdat_flush, seen_replay;
  int seen_again, seen_atomic_done, seen_record_evict, seen_record_clear, seen_silent_atomic;
  int seen_rdat_refused;
  int seen_refused_ahead;
  int replay_before, silent_before, held_before, refused_before, requests_before;

  // Bench state: contexts as the cache holds them, and the sender's view
  gdr_cfg_t             cfg_mem         [POOL_QPS];
  gdr_rsp_t             rsp_mem         [POOL_QPS];
  gdr_rec_t             rec_mem         [POOL_QPS];
  logic     [PSN_W-1:0] sender_psn      [POOL_QPS];

  // Model of the bitmap pool: owner and marks of every handle
  logic     [MAP_W-1:0] model_map       [ BITMAPS];
  int                   model_owner     [ BITMAPS];
  int                   model_free;

  // Message-end records held per bitmap, by PSN, and the free ones
  typedef struct {
    bit           filled;
    gdr_cpl_req_t cpl;
  } end_entry_t;
  end_entry_t model_ends[BITMAPS][logic [PSN_W-1:0]];
  bit         model_head_refused[BITMAPS];
  int         model_end_free;
  int         seen_end_taken;
  int         seen_end_refused;
  int         seen_exec_refused;
  int         exec_refused_before;
  int         seen_end_done;
  int         seen_end_dropped;
  int         end_taken_before;
  int         end_refused_before;
  int         end_done_before;
  int         advance_before;
  int         seen_early_pass;
  int         seen_early_end;
  int         early_before;
  int         seen_multi_pass;
  int                   free_before;
  int                   advance_percent;
  int seen_rq_fetch, seen_rq_flush;
  int seen_borrow, seen_release, seen_advance, seen_ahead_duplicate, seen_sack, seen_long_run;
  gdr_pa_op_t                    script        [         $];
  gdr_pa_op_t                    line_op       [EXEC_DELAY];
  logic                          line_valid    [EXEC_DELAY];

  // Expected outputs
  gdr_place_req_t                exp_place     [         $];
  gdr_ack_req_t                  exp_ack       [         $];
  gdr_ack_req_t                  exp_cnp       [         $];
  gdr_cpl_req_t                  exp_cpl       [         $];
  gdr_cpl_req_t                  exp_flush     [         $];
  rq_fetch_t                     exp_fetch     [         $];
  gdr_err_event_t                exp_err       [         $];
  logic                          exp_err_side  [         $];

  // Model registers
  logic           [TICKET_W-1:0] model_ticket;
  int                            model_credits;
  logic           [  TICK_W-1:0] tick_prev;
  int                            credit_delay  [         $];
  bit                            hold_credits;
  int                            ready_percent;

  int                            passed;
  int                            failed;
  int                            cycle;
  int                            model_count   [   N_COUNT];
  int                            seen_count    [   N_COUNT];
  int seen_cnp, seen_commit, seen_arm, seen_cpl, seen_flush_ack;
  int seen_back_to_back;
  int spare_nak_dropped;
  int seen_latency;
  int seen_stale_flush;
  int seen_duplicate_read;
  int flush_due[$];
  gdr_pa_op_t advance_taken[$];
  int flush_qpn[$];
  logic [TICK_W-1:0] flush_tick[$];
  bit expect_answer_q[ANSWER_DELAY];
  int last_exec_qpn;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
      if (failed > 20) $fatal(1, "tb_rsp_seq: too many failures");
    end
  endfunction

  // Follow-ups owed to a full queue, for coverage only
  int seen_owed;
  always @(posedge clk) if (rst_n && u_dut.u_track.owed_new) seen_owed <= seen_owed + 1;

  // The hand-over mirror names the QP of every atomic that runs at once and
  // every release while it waits at the head for the responder
  always @(posedge clk) begin
    if (rst_n && ((rdat_req_valid && !rdat_req.held && rdat_req.kind != RDAT_READ) ||
                  rdat_release_valid)) begin
      logic [QPN_W-1:0] qpn;
      bit named;
      qpn = rdat_release_valid ? rdat_release.qpn : rdat_req.qpn;
      named = 0;
      for (int h = 0; h < 32; h++) begin
        if (rdat_handover_valid[h] && rdat_handover_qpn[h] == qpn) named = 1;
      end
      check(named, $sformatf("hand-over mirror names QP %0d at the head", qpn));
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_rsp_seq: watchdog expired at cycle %0d", cycle);
  end

  // First unmarked PSN at or after a PSN, in a bitmap of the window
  function automatic logic [PSN_W-1:0] first_unmarked(logic [MAP_W-1:0] map,
                                                      logic [PSN_W-1:0] from);
    logic [PSN_W-1:0] psn;
    psn = from;
    for (int i = 0; i < WINDOW; i++) begin
      if (!map[psn[7:0]]) return psn;
      psn++;
    end
    return psn;
  endfunction

  // Fill cum_psn and the SACK ranges from a bitmap, as the spec lists them
  function automatic void fill_sack(ref gdr_ack_req_t a, input logic [MAP_W-1:0] map,
                                    input logic [PSN_W-1:0] epsn, input bit names_epsn);
    logic [PSN_W-1:0] expected;
    logic [PSN_W-1:0] psn;
    int count;
    int run;
    expected  = first_unmarked(map, epsn);
    a.cum_psn = expected - 1;
    if (names_epsn) a.nak_psn = expected;
    a.sack_count = 0;
    a.sack = '0;
    count = 0;
    run = 0;
    // Walk the window above the expected PSN, up to the old ePSN's far end
    psn = expected;
    for (int i = 0; i <= WINDOW; i++) begin
      bit inside_window;
      bit bit_set;
      inside_window = (24'(psn - epsn) < 24'(WINDOW));
      bit_set = inside_window && map[psn[7:0]];
      if (bit_set) begin
        if (run == 0 && count < SACK_RANGES) a.sack[SACK_RANGES-1-count].start = psn;
        run++;
      end else if (run != 0) begin
        if (count < SACK_RANGES) a.sack[SACK_RANGES-1-count].len_m1 = 8'(run - 1);
        count++;
        run = 0;
      end
      psn++;
    end
    a.sack_count = 8'(count > SACK_RANGES ? SACK_RANGES : count);
    if (count > 0) seen_sack++;
  endfunction

  // An answer that gives the bitmap back on an error still follows the
  // marked run, but stops below a PSN it names inside the run
  function automatic void cut_answer(ref gdr_ack_req_t a, input logic [MAP_W-1:0] map,
                                     input logic [PSN_W-1:0] epsn, input bit names_epsn);
    logic [PSN_W-1:0] expected;
    expected = first_unmarked(map, epsn);
    a.cum_psn = expected - 1;
    if (names_epsn) a.nak_psn = expected;
    else if (24'(a.nak_psn - epsn) < 24'(expected - epsn)) a.cum_psn = a.nak_psn - 1;
  endfunction

  // Every PSN from ePSN up to but not including a PSN is marked, so the PSN
  // is at the true ePSN whatever the context shows
  function automatic bit marked_up_to(int handle, logic [PSN_W-1:0] epsn, logic [PSN_W-1:0] psn);
    for (logic [PSN_W-1:0] p = epsn; p != psn; p++) begin
      if (!model_map[handle][p[7:0]]) return 0;
    end
    return 1;
  endfunction

  // Complete a held message end that is passed, and give its record back
  task automatic pass_end(int handle, logic [PSN_W-1:0] psn);
    gdr_cpl_req_t c;
    check(model_ends[handle][psn].filled, $sformatf("passes unfilled record of PSN %h", psn));
    c = model_ends[handle][psn].cpl;
    c.ticket = model_ticket;
    exp_cpl.push_back(c);
    model_ends[handle].delete(psn);
    model_end_free++;
    seen_end_done++;
    seen_cpl++;
  endtask

  // A message end at the true ePSN passes the held ones before it, whose
  // completions go first, in PSN order
  task automatic pass_ends_before(int handle, logic [PSN_W-1:0] epsn, logic [PSN_W-1:0] psn);
    for (logic [PSN_W-1:0] p = epsn; p != psn; p++) begin
      if (model_ends[handle].exists(p)) begin
        pass_end(handle, p);
        seen_early_pass++;
      end
    end
  endtask

  // Completion of a WRITE with immediate, fenced on the tickets so far
  function automatic gdr_cpl_req_t write_imm_completion(gdr_pa_op_t op, gdr_cfg_t cfg);
    gdr_cpl_req_t c;
    c = '0;
    c.cqn = cfg.rq_cqn;
    c.cqe.opcode = WQE_WRITE_IMM;
    c.cqe.status = CQS_OK;
    c.cqe.recv = 1;
    c.cqe.imm_valid = 1;
    c.cqe.qpn = 32'(op.qpn);
    c.cqe.byte_len = op.rx.ext.write.msg_len;
    c.cqe.imm = op.rx.ext.write.imm;
    c.ticket = model_ticket;
    c.fenced = 1;
    return c;
  endfunction

  // Record of a PSN, or -1
  function automatic int record_of(gdr_rec_t rec, logic [PSN_W-1:0] psn);
    for (int i = 0; i < REPLAY_RECORDS; i++) begin
      if (rec.record[i].valid && rec.record[i].psn == psn) return i;
    end
    return -1;
  endfunction

  // Clear records before a request's oldest PSN, when that PSN is not after
  // ePSN and at most 255 before the request's own
  function automatic gdr_rec_t clear_stale(gdr_rec_t rec, logic [PSN_W-1:0] psn,
                                           logic [PSN_W-1:0] oldest, logic [PSN_W-1:0] epsn);
    logic [PSN_W-1:0] span;
    logic [PSN_W-1:0] past;
    span = psn - oldest;
    past = oldest - epsn;
    if ((past != 0 && past < 24'h800000) || span > 255) return rec;
    for (int i = 0; i < REPLAY_RECORDS; i++) begin
      logic [PSN_W-1:0] behind;
      behind = oldest - rec.record[i].psn;
      if (rec.record[i].valid && behind != 0 && !behind[PSN_W-1]) begin
        rec.record[i].valid = 0;
        seen_record_clear++;
      end
    end
    return rec;
  endfunction

  // A new atomic takes a free record, else the one of the oldest PSN
  function automatic gdr_rec_t take_record(gdr_rec_t rec, logic [PSN_W-1:0] psn,
                                           logic [PSN_W-1:0] epsn);
    int pick;
    longint best;
    pick = -1;
    for (int i = 0; i < REPLAY_RECORDS; i++) begin
      if (!rec.record[i].valid && pick < 0) pick = i;
    end
    if (pick < 0) begin
      best = 1 << 30;
      for (int i = 0; i < REPLAY_RECORDS; i++) begin
        longint distance;
        distance = longint'(24'(rec.record[i].psn - epsn));
        if (distance >= 64'h800000) distance -= 64'h1000000;
        if (distance < best) begin
          best = distance;
          pick = i;
        end
      end
      seen_record_evict++;
    end
    rec.record[pick].valid = 1;
    rec.record[pick].done = 0;
    rec.record[pick].psn = psn;
    rec.record[pick].result = '0;
    return rec;
  endfunction

  // Expected traffic to the READ and atomic responder
  function automatic void expect_request(gdr_pa_op_t op, gdr_cfg_t cfg, bit held);
    rdat_expect_t x;
    gdr_rx_event_t ev;
    ev = op.rx;
    x.kind = RD_REQUEST;
    x.req = '0;
    x.req.held = held;
    x.req.qpn = op.qpn;
    x.req.psn = ev.psn;
    x.req.pd = cfg.pd;
    x.req.mtu = cfg.mtu;
    x.req.peer = gdr_peer_from_cfg(cfg);
    x.req.ticket = model_ticket;
    if (ev.opcode == OP_READ_REQ) begin
      x.req.kind = RDAT_READ;
      x.req.tag = ev.ext.read_req.tag;
      x.req.vaddr = ev.ext.read_req.raddr;
      x.req.len = ev.ext.read_req.len;
      x.req.offset = ev.ext.read_req.offset;
      x.req.rkey = ev.ext.read_req.rkey;
    end else begin
      x.req.kind = (ev.opcode == OP_CMP_SWAP) ? RDAT_CMP_SWAP : RDAT_FETCH_ADD;
      x.req.tag = ev.ext.atomic.tag;
      x.req.vaddr = ev.ext.atomic.raddr;
      x.req.len = 8;
      x.req.rkey = ev.ext.atomic.rkey;
      x.req.swap_add = ev.ext.atomic.swap_add;
      x.req.compare = ev.ext.atomic.compare;
    end
    exp_rdat.push_back(x);
    model_used++;
    seen_rdat_request++;
    if (held) begin
      seen_rdat_held++;
      held_psns[int'(op.qpn)].push_back(ev.psn);
    end
  endfunction

  // A QP takes an entry ahead of ePSN only while it holds fewer than eight
  localparam int HELD_LIMIT = 8;

  function automatic int held_of(logic [QPN_W-1:0] qpn);
    return held_psns.exists(int'(qpn)) ? held_psns[int'(qpn)].size() : 0;
  endfunction

  function automatic void expect_release(logic [QPN_W-1:0] qpn, logic [PSN_W-1:0] epsn);
    rdat_expect_t x;
    x.kind = RD_RELEASE;
    x.req = '0;
    x.req.qpn = qpn;
    x.req.psn = epsn;
    x.req.ticket = model_ticket;
    exp_rdat.push_back(x);
    seen_rdat_release++;
    if (held_psns.exists(int'(qpn))) begin
      for (int i = held_psns[int'(qpn)].size() - 1; i >= 0; i--) begin
        if (gdr_psn_before(held_psns[int'(qpn)][i], epsn)) held_psns[int'(qpn)].delete(i);
      end
    end
  endfunction

  function automatic void expect_flush(logic [QPN_W-1:0] qpn);
    rdat_expect_t x;
    x.kind = RD_FLUSH;
    x.req = '0;
    x.req.qpn = qpn;
    exp_rdat.push_back(x);
    seen_rdat_flush++;
    held_psns.delete(int'(qpn));
  endfunction

  function automatic void expect_replay(gdr_pa_op_t op, gdr_cfg_t cfg, logic [63:0] value);
    rdat_expect_t x;
    x.kind = RD_REPLAY;
    x.req = '0;
    x.req.qpn = op.qpn;
    x.req.psn = op.rx.psn;
    x.req.tag = op.rx.ext.atomic.tag;
    x.req.peer = gdr_peer_from_cfg(cfg);
    x.req.compare = value;
    exp_rdat.push_back(x);
  endfunction

  // Model of one operation: classification, commit, ACK and CNP rules
  task automatic model_exec(input gdr_pa_op_t op, input gdr_cfg_t cfg, input gdr_rsp_t rsp,
                            input gdr_rsp_t got, output gdr_rsp_t next, input gdr_rec_t rec,
                            output gdr_rec_t rec_out);
    gdr_rx_event_t    ev;
    logic [PSN_W-1:0] delta;
    bit usable, head, tail, full, good, accepted, commit, answered, prot_ok;
    bit is_write, is_send, is_read, is_atomic, rights, lengths;
    int mtu;
    bit due, cnp_ok;
    logic [TICK_W-1:0] since;
    gdr_ack_req_t a;
    gdr_place_req_t p;
    gdr_cpl_req_t c;
    gdr_err_event_t e;
    int limit;
    bit held, tracked, borrow, room, needs_record, duplicate_ahead, late_duplicate;
    bit released, names_epsn, head_answer, defer_answer, refused_ahead;
    bit rdat_new, clear_records, end_held, end_refused;
    int handle;
    int found;

    next = rsp;
    ev = op.rx;
    usable = (cfg.state == QPS_READY) && !rsp.error;
    accepted = 0;
    answered = 0;
    held = rsp.bitmap_valid;
    handle = int'(rsp.bitmap);
    borrow = 0;
    duplicate_ahead = 0;
    late_duplicate = 0;
    names_epsn = 1;
    head_answer = 0;
    defer_answer = 0;
    refused_ahead = 0;
    rdat_new = 0;
    clear_records = 0;
    rec_out = rec;

    a = '0;
    a.now = 1;
    a.opcode = OP_ACK;
    a.qpn = op.qpn;
    a.syndrome = SYN_ACK;
    a.cum_psn = rsp.epsn - 1;
    a.nak_psn = rsp.epsn;
    a.peer = gdr_peer_from_cfg(cfg);

    if (held)
      check(model_owner[handle] == int'(op.qpn), $sformatf(
            "QP %0d holds bitmap %0d owned by %0d", op.qpn, handle, model_owner[handle]));

    case (op.kind)
      PA_RX: begin
        head  = (ev.kind == RXE_HEAD) || (ev.kind == RXE_FULL);
        needs_record = ev.opcode inside {OP_WRITE_LAST_IMM, OP_WRITE_ONLY_IMM};
        tail  = (ev.kind == RXE_TAIL) || (ev.kind == RXE_FULL);
        full  = (ev.kind == RXE_FULL);
        good  = ev.crc_ok && ev.mac_ok;
        delta = ev.psn - rsp.epsn;

        if (head && cfg.state != QPS_READY) expect_flush(op.qpn);
        if (head) begin
          if (full && !good) begin
            // nothing but freeing the cells
          end else if (!usable) begin
            model_count[C_QP_STATE]++;
          end else begin
            prot_ok = !op.prot.checked || (op.prot.key_ok && op.prot.bounds_ok &&
                op.prot.rights_ok && op.prot.pd == cfg.pd);
            if (delta > 24'h800000 && ev.opcode == OP_READ_REQ && !prot_ok) begin
              // A duplicate READ would run again, so its region is checked
              a.syndrome = SYN_NAK_ACCESS;
              a.nak_psn = ev.psn;
              names_epsn = 0;
              answered = 1;
              next.error = 1;
              e.qpn = op.qpn;
              e.status = CQS_REMOTE_ACCESS;
              exp_err.push_back(e);
              exp_err_side.push_back(1'b0);
              model_count[C_ACCESS]++;
              model_count[C_QP_ERROR]++;
              expect_flush(op.qpn);
              clear_records = 1;
            end else if (delta > 24'h800000) begin
              // A duplicate READ runs again with a spare entry, a duplicate
              // atomic is answered only from a done record
              model_count[C_DUPLICATE]++;
              clear_records = 1;
              found = record_of(rec, ev.psn);
              if (ev.opcode == OP_READ_REQ) begin
                seen_duplicate_read++;
                if (model_used <= RDAT_ENTRIES - 2) begin
                  answered = 1;
                  expect_request(op, cfg, 0);
                  seen_again++;
                end else begin
                  model_count[C_RESOURCE]++;
                end
              end else if (ev.opcode inside {OP_CMP_SWAP, OP_FETCH_ADD}) begin
                if (found >= 0 && rec.record[found].done) begin
                  answered = 1;
                  expect_replay(op, cfg, rec.record[found].result);
                  seen_replay++;
                end else begin
                  seen_silent_atomic++;
                end
              end else begin
                answered = 1;
              end
            end else if (delta >= 256) begin
              model_count[C_WINDOW]++;
            end else begin
              // New packet: QP rights, lengths, region, then the window position
              mtu = (cfg.mtu == MTU_1K) ? 1024 : (cfg.mtu == MTU_2K) ? 2048 : 4096;
              is_write = ev.opcode inside {[OP_WRITE_FIRST : OP_WRITE_ONLY_IMM]};
              is_send = ev.opcode inside {[OP_SEND_FIRST : OP_SEND_ONLY_IMM]};
              is_read = ev.opcode == OP_READ_REQ;
              is_atomic = ev.opcode inside {OP_CMP_SWAP, OP_FETCH_ADD};
              needs_record = ev.opcode inside {OP_WRITE_LAST_IMM, OP_WRITE_ONLY_IMM};
              rights = !(is_write && !cfg.remote_write) && !(is_read && !cfg.remote_read) &&
                  !(is_atomic && !cfg.remote_atomic);
              if (ev.opcode inside {OP_SEND_FIRST, OP_SEND_MIDDLE, OP_WRITE_FIRST, OP_WRITE_MIDDLE})
                lengths = int'(ev.pay_len) == mtu;
              else lengths = int'(ev.pay_len) <= mtu;
              if (is_read)
                lengths = lengths && ev.ext.read_req.len != 0 &&
                    longint'(ev.ext.read_req.len) <= longint'(mtu) * 256;
              room = (delta == 0) || held || (model_free > 0);
              clear_records = 1;
              if ((!rights || !lengths || !prot_ok) && delta != 0) begin
                // Refused ahead of ePSN: dropped until it comes back at ePSN
                model_count[C_NO_BITMAP]++;
                seen_refused_ahead++;
                if (!held && !rsp.nak_sent) begin
                  a.syndrome = SYN_NAK_SEQ;
                  a.nak_psn = rsp.epsn;
                  answered = 1;
                  next.nak_sent = 1;
                end
              end else if (!rights || !lengths || !prot_ok) begin
                a.syndrome = (!rights || !lengths) ? SYN_NAK_INVALID : SYN_NAK_ACCESS;
                a.nak_psn = ev.psn;
                names_epsn = 0;
                answered = 1;
                next.error = 1;
                e.qpn = op.qpn;
                e.status = (!rights || !lengths) ? CQS_REMOTE_INVALID : CQS_REMOTE_ACCESS;
                exp_err.push_back(e);
                exp_err_side.push_back(1'b0);
                model_count[C_ACCESS]++;
                model_count[C_QP_ERROR]++;
                expect_flush(op.qpn);
              end else if (!room) begin
                model_count[C_NO_BITMAP]++;
                if (!rsp.nak_sent) begin
                  a.syndrome = SYN_NAK_SEQ;
                  a.nak_psn = rsp.epsn;
                  answered = 1;
                  next.nak_sent = 1;
                end
              end else if (is_write) begin
                accepted = 1;
                borrow   = (delta != 0) && !held;
              end else if ((is_read || is_atomic) &&
                           (model_used <= RDAT_ENTRIES - ((delta == 0) ? 1 : 2)) &&
                           (delta == 0 || held_of(op.qpn) < HELD_LIMIT)) begin
                // One READ response entry is kept for the request at ePSN
                accepted = 1;
                rdat_new = 1;
                borrow   = (delta != 0) && !held;
              end else if (is_send &&
                           !(16'(rsp.rq_producer - ev.ext.send.ssn[15:0]) inside {[1 : 16'h7fff]})) begin
                a.syndrome = SYN_NAK_RNR;
                a.nak_psn  = ev.psn;
                names_epsn = 0;
                answered   = 1;
                model_count[C_RNR]++;
              end else if (is_send) begin
                // The receive WQE is posted but not loaded: dropped silently
                model_count[C_RESOURCE]++;
                next.recv_wait = 1;
              end else begin
                a.syndrome = SYN_NAK_SEL;
                a.nak_psn  = ev.psn;
                names_epsn = 0;
                answered   = 1;
                model_count[C_RESOURCE]++;
                if (is_read || is_atomic) seen_rdat_refused++;
              end
            end

            // Congestion notification, at most one per interval
            since  = tick_prev - regs_cnp_interval - rsp.cnp_time;
            cnp_ok = !since[TICK_W-1];
            if (ev.ecn_ce && cnp_ok) begin
              gdr_ack_req_t n;
              n = '0;
              n.now = 1;
              n.opcode = OP_CNP;
              n.qpn = op.qpn;
              n.cum_psn = rsp.epsn - 1;
              n.peer = gdr_peer_from_cfg(cfg);
              exp_cnp.push_back(n);
              next.cnp_time = tick_prev;
              seen_cnp++;
            end
          end

          // A message end that would borrow a bitmap cannot be at the true
          // ePSN, so it is refused at once when the pool keeps too few
          // records, and borrows nothing
          if (borrow && needs_record && model_end_free < 2) begin
            accepted = 0;
            borrow = 0;
            refused_ahead = 1;
            model_count[C_RESOURCE]++;
            seen_end_refused++;
            seen_exec_refused++;
          end

          // Borrow the handle the tracker chose, which must be free
          if (borrow) begin
            handle = int'(got.bitmap);
            check(model_owner[handle] < 0, $sformatf("borrowed bitmap %0d is not free", handle));
            model_owner[handle] = int'(op.qpn);
            model_map[handle]   = '0;
            model_head_refused[handle] = 0;
            model_free--;
            next.bitmap_valid = 1;
            next.bitmap = got.bitmap;
            seen_borrow++;
          end
          tracked = held || borrow;

          // A message end ahead of ePSN takes a record while two are free
          // and its QP holds fewer than eight, unless every PSN before it
          // is marked
          if (accepted && tracked && needs_record && delta != 0 &&
              !model_map[handle][ev.psn[7:0]] && marked_up_to(handle, rsp.epsn, ev.psn)) begin
            seen_early_end++;
          end else if (accepted && tracked && needs_record && delta != 0 &&
              !model_map[handle][ev.psn[7:0]]) begin
            if (model_end_free >= 2 && model_ends[handle].num() < 8) begin
              model_ends[handle][ev.psn] = '{filled: 0, cpl: '0};
              model_end_free--;
              seen_end_taken++;
            end else begin
              refused_ahead = 1;
              model_count[C_RESOURCE]++;
              seen_end_refused++;
              if (!full) model_head_refused[handle] = 1;
            end
          end

          // A marked PSN ahead of ePSN is a duplicate, ACK at once
          if (refused_ahead) begin
            head_answer = 1;
            a.syndrome  = SYN_NAK_SEL;
            a.nak_psn   = ev.psn;
            names_epsn  = 0;
          end else if (accepted && tracked && model_map[handle][ev.psn[7:0]]) begin
            duplicate_ahead = 1;
            head_answer = 1;
            model_count[C_DUPLICATE]++;
            seen_ahead_duplicate++;
          end

          // A new READ or atomic goes to the responder, held unless it
          // commits here; an atomic takes a record unless its PSN has one
          if (rdat_new && !duplicate_ahead) begin
            expect_request(op, cfg, tracked || delta != 0);
          end
          if (rdat_new && ev.opcode inside {OP_CMP_SWAP, OP_FETCH_ADD} &&
              record_of(rec, ev.psn) < 0) begin
            if (clear_records) rec_out = clear_stale(rec_out, ev.psn, ev.oldest_psn, rsp.epsn);
            clear_records = 0;
            rec_out = take_record(rec_out, ev.psn, rsp.epsn);
          end

          p = '0;
          p.kind = (accepted && !duplicate_ahead && !refused_ahead && !rdat_new) ? PL_PLACE :
              PL_DROP;
          p.qpn = op.qpn;
          p.head_cell = ev.head_cell;
          p.pay_offset = ev.pay_offset;
          p.pay_len = ev.pay_len;
          p.vaddr = ev.ext.write.raddr;
          p.key = ev.ext.write.rkey;
          p.pd = cfg.pd;
          p.ticket = model_ticket;
          exp_place.push_back(p);
          if (accepted && !duplicate_ahead && !refused_ahead && !rdat_new) model_ticket++;
        end
        tracked = held || borrow;

        next.head_accepted = (ev.kind == RXE_HEAD) && accepted;

        if (tail) begin
          commit = full ? accepted : (rsp.head_accepted && good && usable && delta < 256);
          needs_record = ev.opcode inside {OP_WRITE_LAST_IMM, OP_WRITE_ONLY_IMM};
          end_held = tracked && needs_record && !model_map[handle][ev.psn[7:0]] &&
              model_ends[handle].exists(ev.psn) && !model_ends[handle][ev.psn].filled;
          end_refused = tracked && needs_record && !model_map[handle][ev.psn[7:0]] &&
              (full ? refused_ahead : (rsp.head_accepted && model_head_refused[handle]));
          if (!full && tracked && needs_record && rsp.head_accepted)
            model_head_refused[handle] = 0;
          if (end_refused) begin
            // The refused message end commits nothing
            if (commit) begin
              answered = 1;
              if (!full) defer_answer = 1;
            end
          end else if (end_held && !commit) begin
            // A TAIL that fails gives its record back
            model_ends[handle].delete(ev.psn);
            model_end_free++;
            seen_end_dropped++;
          end else if (commit && tracked) begin
            // Mark, or find the PSN already marked by an earlier copy
            seen_commit++;
            if (model_map[handle][ev.psn[7:0]]) begin
              late_duplicate = 1;
              if (!full) defer_answer = 1;
            end
            model_map[handle][ev.psn[7:0]] = 1'b1;
            answered = 1;
            if (!late_duplicate && end_held) begin
              model_ends[handle][ev.psn].filled = 1;
              model_ends[handle][ev.psn].cpl = write_imm_completion(op, cfg);
            end else if (!late_duplicate && needs_record) begin
              check(marked_up_to(handle, rsp.epsn, ev.psn), $sformatf(
                    "QP %0d message end %h completes at once ahead of ePSN %h", op.qpn, ev.psn,
                    rsp.epsn));
              pass_ends_before(handle, rsp.epsn, ev.psn);
              c = write_imm_completion(op, cfg);
              exp_cpl.push_back(c);
              seen_cpl++;
            end
          end else if (commit) begin
            seen_commit++;
            next.epsn = rsp.epsn + 1;
            next.nak_sent = 0;
            limit = (regs_ack_count == 0) ? 1 : int'(regs_ack_count);
            due = ev.ack_req || (int'(rsp.ack_count) + 1 >= limit) ||
                (!rsp.ack_pending && model_credits == 0);
            a.cum_psn = rsp.epsn;
            a.nak_psn = rsp.epsn + 1;
            if (due) begin
              answered = 1;
            end else begin
              next.ack_pending = 1;
              next.ack_count   = rsp.ack_count + 1;
              if (!rsp.ack_pending) begin
                a.now = 0;
                exp_ack.push_back(a);
                next.ack_time = tick_prev;
                model_credits--;
                seen_arm++;
              end
            end
            if (gdr_op_is_write(ev.opcode) && gdr_op_has_imm(ev.opcode)) begin
              c = write_imm_completion(op, cfg);
              exp_cpl.push_back(c);
              seen_cpl++;
            end
          end
        end
      end

      PA_ACK_FLUSH: begin
        since = op.aux[TICK_W-1:0] - rsp.ack_time;
        if (rsp.ack_pending) begin
          if (usable) begin
            // A flush armed before the pending commit is stale
            if (!since[TICK_W-1]) begin
              answered = 1;
              seen_flush_ack++;
            end else begin
              seen_stale_flush++;
            end
          end else begin
            next.ack_pending = 0;
            next.ack_count   = 0;
          end
        end
      end

      PA_ERROR: begin
        next.error = 1;
        if (!rsp.error) expect_flush(op.qpn);
        if (!rsp.error && !op.aux[ERR_FROM_B]) begin
          e.qpn = op.qpn;
          e.status = op.aux[7:0];
          exp_err.push_back(e);
          exp_err_side.push_back(op.aux[ERR_SEND_SIDE]);
          model_count[C_QP_ERROR]++;
          if (cfg.state == QPS_READY && !op.aux[ERR_SEND_SIDE] &&
              (u_dut.ack_room || !op.aux[ERR_AUX_NAK_SPARE])) begin
            a.syndrome = SYN_NAK_ACCESS;
            a.nak_psn  = rsp.epsn;
            answered   = 1;
          end
        end
      end

      PA_RQ_DB: begin
        // Only a later index counts, modulo 2^16, and never in RESET
        if (cfg.state != QPS_RESET && 16'(op.aux[15:0] - rsp.rq_producer) inside {[1 : 16'h7fff]})
          next.rq_producer = op.aux[15:0];
      end

      PA_ADVANCE: begin
        logic [PSN_W-1:0] target;
        logic [PSN_W-1:0] distance;
        target   = op.aux[23:0];
        distance = target - rsp.epsn;
        if (held && usable && int'(op.aux[31:24]) == handle && !op.aux[33] && distance != 0 &&
            distance <= 24'(WINDOW)) begin
          // ePSN passes only marked PSNs, which leave the bitmap, and
          // every held message end among them completes in PSN order
          found = 0;
          for (logic [PSN_W-1:0] psn = rsp.epsn; psn != target; psn++) begin
            check(model_map[handle][psn[7:0]], $sformatf(
                  "QP %0d ePSN passes unmarked PSN %h", op.qpn, psn));
            model_map[handle][psn[7:0]] = 1'b0;
            if (model_ends[handle].exists(psn)) begin
              pass_end(handle, psn);
              found++;
            end
          end
          if (found > 1) seen_multi_pass++;
          next.epsn = target;
          next.nak_sent = 0;
          seen_advance++;
          expect_release(op.qpn, target);
          if (distance > 24'd100) seen_long_run++;
        end
      end

      PA_ATOMIC_DONE: begin
        found = record_of(rec, op.rx.psn);
        if (found >= 0 && !rec.record[found].done) begin
          rec_out.record[found].done = 1;
          rec_out.record[found].result = op.aux;
        end
        seen_atomic_done++;
      end

      default: ;
    endcase

    // Take a MODIFY to ERROR on the next operation and tell pipeline B
    if (cfg.state == QPS_ERROR && !rsp.error && !next.error && op.kind != PA_ERROR) begin
      next.error = 1;
      e.qpn = op.qpn;
      e.status = CQS_FLUSHED;
      exp_err.push_back(e);
      exp_err_side.push_back(0);
      model_count[C_QP_ERROR]++;
    end

    // Records behind a sane oldest PSN of a request are cleared
    if (clear_records) rec_out = clear_stale(rec_out, ev.psn, ev.oldest_psn, rsp.epsn);

    // The bitmap goes back when the QP leaves READY or its last hole closes
    released = 0;
    if (held && (!usable || op.kind == PA_ERROR || next.error)) begin
      released = 1;
    end else if (held && op.kind == PA_ADVANCE && !got.bitmap_valid) begin
      check(op.aux[32] && next.epsn == rsp.epsn && !rsp.head_accepted && model_map[handle] == '0,
            $sformatf("QP %0d gave back bitmap %0d early", op.qpn, handle));
      released = 1;
    end
    if (released) begin
      model_end_free += model_ends[handle].num();
      model_ends[handle].delete();
      model_head_refused[handle] = 0;
      next.bitmap_valid   = 0;
      next.head_accepted  = 0;
      model_owner[handle] = -1;
      model_free++;
      seen_release++;
    end

    // A tracked answer reports the marked runs, at once
    if (head_answer || (answered && !defer_answer)) begin
      a.now = 1;
      if (tracked && !released) fill_sack(a, model_map[handle], next.epsn, names_epsn);
      else if (held && released) cut_answer(a, model_map[handle], rsp.epsn, names_epsn);
      exp_ack.push_back(a);
    end
    if (answered) begin
      next.ack_pending = 0;
      next.ack_count   = 0;
    end
  endtask

  // Model of the receive queue: fetch up to four WQEs past the consumer,
  // complete every posted WQE as flushed once the QP is in error, and forget
  // the fetched ones in RESET
  task automatic model_rq(input gdr_pa_op_t op, input gdr_cfg_t cfg, input gdr_rsp_t rsp,
                          inout gdr_rsp_t next);
    int ahead;
    int posted;
    int count;
    if ((next.error || cfg.state == QPS_ERROR) && cfg.state != QPS_RESET) begin
      for (logic [15:0] index = rsp.rq_consumer; index != next.rq_producer; index++) begin
        gdr_cpl_req_t c;
        c = '0;
        c.cqn = cfg.rq_cqn;
        c.cqe.opcode = 8'hFF;
        c.cqe.status = CQS_FLUSHED;
        c.cqe.recv = 1;
        c.cqe.qpn = 32'(op.qpn);
        c.cqe.wqe_index = index;
        exp_flush.push_back(c);
        seen_rq_flush++;
      end
      next.rq_consumer = next.rq_producer;
      next.rq_prefetch = next.rq_producer;
      next.rq_loaded   = '0;
    end else if (cfg.state == QPS_RESET) begin
      next.rq_prefetch = rsp.rq_consumer;
      next.rq_loaded   = '0;
    end else if (cfg.state == QPS_READY) begin
      ahead  = int'(16'(rsp.rq_prefetch - rsp.rq_consumer));
      posted = int'(16'(next.rq_producer - rsp.rq_prefetch));
      count  = (ahead >= 4) ? 0 : 4 - ahead;
      if (posted < count) count = posted;
      if (count > 0) begin
        rq_fetch_t f;
        f.qpn = op.qpn;
        f.base = cfg.rq_base;
        f.log_size = cfg.rq_log_size[3:0];
        f.first = rsp.rq_prefetch;
        f.count = 3'(count);
        exp_fetch.push_back(f);
        next.rq_prefetch = rsp.rq_prefetch + 16'(count);
        seen_rq_fetch++;
      end
    end
  endtask

  // Execute stage: the cache's delay line and forwarding
  task automatic drive_cycle();
    gdr_pa_op_t op;
    gdr_rsp_t   expect_next;
    int         q;
    bit         quiet;

    // Move the delay line; the head reaches the execute stage
    exec_valid = line_valid[EXEC_DELAY-1];
    op = line_op[EXEC_DELAY-1];
    for (int stage = EXEC_DELAY - 1; stage > 0; stage--) begin
      line_valid[stage] = line_valid[stage-1];
      line_op[stage] = line_op[stage-1];
    end
    line_valid[0] = 0;
    // Timer flushes of the ACK generator join the operations in front
    if (flush_due.size() != 0 && flush_due[0] <= cycle) begin
      gdr_pa_op_t flush;
      flush = '0;
      flush.kind = PA_ACK_FLUSH;
      flush.qpn = QPN_W'(flush_qpn.pop_front());
      flush.aux = AUX_W'(flush_tick.pop_front());
      void'(flush_due.pop_front());
      script.push_front(flush);
    end
    // Follow-up operations of the tracker join in front as well, and so do
    // the responder's atomic-done events
    while (advance_taken.size() != 0) script.push_front(advance_taken.pop_front());
    while (done_due.size() != 0) script.push_front(done_due.pop_front());
    // Write errors and atomic-done events issue on their own ready
    if ((exec_ready || (spare_ready && script.size() != 0 &&
                        ((script[0].kind == PA_ERROR && script[0].aux[ERR_AUX_NAK_SPARE]) ||
                         script[0].kind == PA_ATOMIC_DONE))) &&
        script.size() != 0 && ($urandom_range(99) < 85)) begin
      line_valid[0] = 1;
      line_op[0] = script.pop_front();
    end

    // A QP command's flush takes an execute slot left empty
    cmd_flush_valid = 0;
    if (!exec_valid && cmd_flushes.size() != 0) begin
      cmd_flush_valid = 1;
      cmd_flush_qpn = QPN_W'(cmd_flushes.pop_front());
      expect_flush(cmd_flush_qpn);
    end

    q = op.qpn;
    exec = '0;
    if (exec_valid) begin
      exec.slot = 10'(q);
      exec.op   = op;
      exec.cfg  = cfg_mem[q];
      exec.rsp  = rsp_mem[q];
      exec_rec  = rec_mem[q];
      if (q == last_exec_qpn) seen_back_to_back++;
      if (op.kind == PA_ERROR && op.aux[ERR_AUX_NAK_SPARE] && !u_dut.ack_room) spare_nak_dropped++;
      last_exec_qpn = q;
    end else begin
      last_exec_qpn = -1;
    end

    // An answer from an idle tracker reaches the ACK generator a fixed time later
    if (expect_answer_q[ANSWER_DELAY-1]) begin
      check(ack_valid, $sformatf("ACK request %0d cycles after the execute stage", ANSWER_DELAY));
    end
    for (int stage = ANSWER_DELAY - 1; stage > 0; stage--) begin
      expect_answer_q[stage] = expect_answer_q[stage-1];
    end
    expect_answer_q[0] = 0;
    quiet = !ack_valid && exp_ack.size() == 0 && exp_cnp.size() == 0;
    for (int stage = 1; stage < ANSWER_DELAY; stage++) quiet = quiet && !expect_answer_q[stage];

    #1;
    if (exec_valid) begin
      gdr_rec_t expect_rec;
      model_exec(op, cfg_mem[q], rsp_mem[q], rsp_next, expect_next, rec_mem[q], expect_rec);
      model_rq(op, cfg_mem[q], rsp_mem[q], expect_next);
      check(rec_next == expect_rec, $sformatf(
            "replay records of QP %0d after op %0d PSN %h: got %h, expected %h", q, op.kind,
            op.rx.psn, rec_next.record, expect_rec.record));
      rec_mem[q] = rec_next;
      if (rdat_room_check)
        check(model_used <= RDAT_ENTRIES - 3, "random traffic keeps responder entries spare");
      if (quiet && !known_held && exp_ack.size() != 0 && exp_ack[0].now) begin
        expect_answer_q[0] = 1;
        seen_latency++;
      end
      check(rsp_next == expect_next, $sformatf(
            "next state of QP %0d after op %0d: got epsn %h flags %b count %0d, expected epsn %h flags %b count %0d",
            q,
            op.kind,
            rsp_next.epsn,
            {
              rsp_next.head_accepted, rsp_next.ack_pending, rsp_next.nak_sent, rsp_next.error
            },
            rsp_next.ack_count,
            expect_next.epsn,
            {
              expect_next.head_accepted,
              expect_next.ack_pending,
              expect_next.nak_sent,
              expect_next.error
            },
            expect_next.ack_count
            ));
      rsp_mem[q] = rsp_next;
    end
  endtask

  // Credits come back from the ACK generator after a while
  task automatic credit_cycle();
    arm_credit = 0;
    if (!hold_credits && credit_delay.size() != 0) begin
      if (credit_delay[0] <= cycle) begin
        void'(credit_delay.pop_front());
        arm_credit = 1;
      end
    end
  endtask

  // Output monitors
  always @(posedge clk) begin
    if (rst_n && !storm_mode) begin
      if (place_valid && place_ready) begin
        if (exp_place.size() == 0) check(0, "unexpected placement request");
        else begin
          gdr_place_req_t p;
          p = exp_place.pop_front();
          check(place == p, $sformatf(
                "placement request QP %0d kind %0d ticket %0d, expected QP %0d kind %0d ticket %0d",
                place.qpn,
                place.kind,
                place.ticket,
                p.qpn,
                p.kind,
                p.ticket
                ));
        end
      end
      if (ack_valid && ack_ready) begin
        if (ack.opcode == OP_CNP) begin
          if (exp_cnp.size() == 0) check(0, "unexpected CNP");
          else check(ack == exp_cnp.pop_front(), "CNP request");
        end else if (exp_ack.size() == 0) begin
          check(0, $sformatf("unexpected ACK QP %0d syndrome %0d", ack.qpn, ack.syndrome));
        end else begin
          gdr_ack_req_t a;
          a = exp_ack.pop_front();
          check(
              ack.now == a.now && ack.qpn == a.qpn, $sformatf(
              "ACK request QP %0d now %0d, expected QP %0d now %0d", ack.qpn, ack.now, a.qpn, a.now
              ));
          if (a.now) begin
            check(ack.sack_count == a.sack_count && ack.sack == a.sack, $sformatf(
                  "ACK QP %0d SACK count %0d ranges %h, expected count %0d ranges %h",
                  ack.qpn,
                  ack.sack_count,
                  ack.sack,
                  a.sack_count,
                  a.sack
                  ));
            check(ack.syndrome == a.syndrome && ack.cum_psn == a.cum_psn && ack.peer == a.peer,
                  $sformatf(
                  "ACK QP %0d syndrome %0d cum %h, expected syndrome %0d cum %h",
                  ack.qpn,
                  ack.syndrome,
                  ack.cum_psn,
                  a.syndrome,
                  a.cum_psn
                  ));
            if (a.syndrome != SYN_ACK) check(ack.nak_psn == a.nak_psn, "NAK PSN");
          end else begin
            credit_delay.push_back(cycle + $urandom_range(40, 2));
            flush_due.push_back(cycle + $urandom_range(60, 5));
            flush_qpn.push_back(int'(ack.qpn));
            flush_tick.push_back(regs_tick_count);
          end
        end
      end
      if (cpl_valid && cpl_ready && cpl.cqe.status == CQS_FLUSHED) begin
        if (exp_flush.size() == 0) check(0, "unexpected flushed receive completion");
        else check(cpl == exp_flush.pop_front(), "flushed receive completion");
      end else if (cpl_valid && cpl_ready) begin
        if (exp_cpl.size() == 0) check(0, "unexpected completion");
        else check(cpl == exp_cpl.pop_front(), "completion request");
      end
      if (fetch_valid) begin
        if (exp_fetch.size() == 0) check(0, "unexpected receive WQE fetch");
        else check(fetch == exp_fetch.pop_front(), "receive WQE fetch");
      end
      check(free_valid == '0, "no receive WQE is loaded, freed or completed");
      if (err_valid && err_ready) begin
        if (exp_err.size() == 0) check(0, "unexpected error event");
        else begin
          gdr_err_event_t e;
          logic side;
          e = exp_err.pop_front();
          side = exp_err_side.pop_front();
          check(
              err.kind == PB_ERROR && err.qpn == e.qpn &&
                err.aux == (AUX_W'(e.status) | (AUX_W'(side) << ERR_SEND_SIDE)),
              "error event");
        end
      end
      for (int k = 0; k < N_COUNT; k++) seen_count[k] += int'(counts[k]);
      if (advance_valid && advance_ready) begin
        check(advance.kind == PA_ADVANCE, "follow-up operation kind");
        advance_taken.push_back(advance);
      end
      rdat_monitor();
    end
  end

  // Traffic to the responder, in the order of the operations
  function automatic void rdat_monitor();
    rdat_expect_t x;
    bit fired;
    fired = (rdat_req_valid && rdat_req_ready) || (rdat_release_valid && rdat_release_ready) ||
        rdat_flush_valid || (rdat_replay_valid && rdat_replay_ready);
    check($onehot0(
          {
            rdat_req_valid, rdat_release_valid, rdat_flush_valid, rdat_replay_valid
          }), "one responder port at a time");
    if (!fired) return;
    if (exp_rdat.size() == 0) begin
      check(0, "unexpected traffic to the responder");
      return;
    end
    x = exp_rdat.pop_front();
    if (rdat_req_valid) begin
      rdat_entry_t entry;
      check(x.kind == RD_REQUEST && rdat_req == x.req, $sformatf(
            "responder request QP %0d PSN %h held %0d ticket %0d, expected kind %0d QP %0d PSN %h held %0d ticket %0d",
            rdat_req.qpn,
            rdat_req.psn,
            rdat_req.held,
            rdat_req.ticket,
            x.kind,
            x.req.qpn,
            x.req.psn,
            x.req.held,
            x.req.ticket
            ));
      entry.req = rdat_req;
      entry.held = rdat_req.held;
      entry.dead = 0;
      entry.leave_at = cycle + $urandom_range(40, 3);
      table_entries.push_back(entry);
    end else if (rdat_release_valid) begin
      int found;
      check(x.kind == RD_RELEASE && rdat_release.qpn == x.req.qpn &&
                rdat_release.epsn == x.req.psn && rdat_release.ticket == x.req.ticket,
            $sformatf(
            "responder release QP %0d ePSN %h ticket %0d, expected kind %0d QP %0d ePSN %h ticket %0d",
            rdat_release.qpn,
            rdat_release.epsn,
            rdat_release.ticket,
            x.kind,
            x.req.qpn,
            x.req.psn,
            x.req.ticket
            ));
      found = 0;
      foreach (table_entries[i]) begin
        if (table_entries[i].held && table_entries[i].req.qpn == rdat_release.qpn &&
            gdr_psn_before(table_entries[i].req.psn, rdat_release.epsn)) begin
          table_entries[i].held = 0;
          table_entries[i].leave_at = cycle + $urandom_range(40, 3);
          found++;
        end
      end
      release_busy = 2 + 2 * found;
    end else if (rdat_flush_valid) begin
      check(x.kind == RD_FLUSH && rdat_flush_qpn == x.req.qpn, $sformatf(
            "responder flush QP %0d, expected kind %0d QP %0d", rdat_flush_qpn, x.kind, x.req.qpn));
      for (int i = table_entries.size() - 1; i >= 0; i--) begin
        if (table_entries[i].req.qpn == rdat_flush_qpn) begin
          if (table_entries[i].held) begin
            table_entries.delete(i);
            model_used--;
          end else begin
            table_entries[i].dead = 1;
          end
        end
      end
    end else begin
      check(x.kind == RD_REPLAY && rdat_replay.tx_class == TXC_RESP &&
                rdat_replay.opcode == OP_ATOMIC_RESP && rdat_replay.qpn == x.req.qpn &&
                rdat_replay.psn == x.req.psn && rdat_replay.peer == x.req.peer &&
                rdat_replay.ext.atomic_resp.tag == x.req.tag &&
                rdat_replay.ext.atomic_resp.orig == x.req.compare, $sformatf(
            "answer from a record QP %0d PSN %h value %h, expected kind %0d QP %0d PSN %h value %h",
            rdat_replay.qpn,
            rdat_replay.psn,
            rdat_replay.ext.atomic_resp.orig,
            x.kind,
            x.req.qpn,
            x.req.psn,
            x.req.compare
            ));
    end
  endfunction

  // Running entries leave; a finished atomic sends its atomic-done event.
  // The free count reaches the DUT two cycles after the table changes.
  logic [RDAT_COUNT_W-1:0] free_count_next;

  task automatic table_cycle();
    for (int i = table_entries.size() - 1; i >= 0; i--) begin
      if (!table_entries[i].held && table_entries[i].leave_at <= cycle) begin
        if (!table_entries[i].dead && table_entries[i].req.kind != RDAT_READ) begin
          gdr_pa_op_t done;
          done = '0;
          done.kind = PA_ATOMIC_DONE;
          done.qpn = table_entries[i].req.qpn;
          done.rx.psn = table_entries[i].req.psn;
          done.aux = {$urandom, $urandom};
          done_due.push_back(done);
        end
        table_entries.delete(i);
        model_used--;
      end
    end
    rdat_free_count = free_count_next;
    free_count_next = RDAT_COUNT_W'(RDAT_ENTRIES - table_entries.size());
    rdat_req_ready = (table_entries.size() < RDAT_ENTRIES);
    if (release_busy > 0) release_busy--;
    rdat_release_ready = (release_busy == 0) && ($urandom_range(99) < 80);
    rdat_replay_ready = ($urandom_range(99) < ready_percent);
  endtask

  // Event builders
  function automatic gdr_pa_op_t rx_op(int q, gdr_rx_kind_e kind, logic [PSN_W-1:0] psn,
                                       logic [7:0] opcode, bit ack_req);
    gdr_pa_op_t op;
    op = '0;
    op.kind = PA_RX;
    op.qpn = QPN_W'(q);
    op.rx.kind = kind;
    op.rx.head_cell = CELL_W'($urandom);
    op.rx.pay_offset = 6'($urandom);
    op.rx.pay_len = PLEN_W'($urandom_range(mtu_of(q)));
    if (opcode inside {OP_SEND_FIRST, OP_SEND_MIDDLE, OP_WRITE_FIRST, OP_WRITE_MIDDLE})
      op.rx.pay_len = PLEN_W'(mtu_of(q));
    if (!gdr_op_has_payload(opcode)) op.rx.pay_len = '0;
    op.rx.opcode = opcode;
    op.rx.ack_req = ack_req;
    op.rx.qpn = QPN_W'(q);
    op.rx.psn = psn;
    op.rx.oldest_psn = psn - PSN_W'($urandom_range(300));
    op.rx.ext.write.raddr = {$urandom, $urandom};
    op.rx.ext.write.rkey = $urandom;
    op.rx.ext.write.msg_len = $urandom;
    op.rx.ext.write.imm = $urandom;
    if (opcode inside {OP_CMP_SWAP, OP_FETCH_ADD}) begin
      op.rx.ext.atomic.tag = $urandom;
      op.rx.ext.atomic.swap_add = {$urandom, $urandom};
      op.rx.ext.atomic.compare = {$urandom, $urandom};
    end
    if (opcode == OP_READ_REQ) begin
      op.rx.ext.read_req.tag = $urandom;
      op.rx.ext.read_req.offset = $urandom;
      op.rx.ext.read_req.len = $urandom_range(mtu_of(q) * 256, 1);
    end
    op.rx.crc_ok = (kind != RXE_HEAD);
    op.rx.mac_ok = (kind != RXE_HEAD);
    op.prot.checked = gdr_op_is_write(opcode) || (opcode == OP_READ_REQ) ||
        (opcode == OP_CMP_SWAP) || (opcode == OP_FETCH_ADD);
    op.prot.key_ok = 1;
    op.prot.bounds_ok = 1;
    op.prot.rights_ok = 1;
    op.prot.pd = cfg_mem[q].pd;
    return op;
  endfunction

  function automatic int mtu_of(int q);
    return (cfg_mem[q].mtu == MTU_1K) ? 1024 : (cfg_mem[q].mtu == MTU_2K) ? 2048 : 4096;
  endfunction

  // One packet: HEAD and TAIL, or one FULL event
  task automatic packet(int q, logic [PSN_W-1:0] psn, logic [7:0] opcode, bit ack_req, bit split,
                        bit tail_good = 1, bit ecn = 0, int prot_fail = 0);
    gdr_pa_op_t head_op;
    gdr_pa_op_t tail_op;
    head_op = rx_op(q, split ? RXE_HEAD : RXE_FULL, psn, opcode, ack_req);
    head_op.rx.ecn_ce = ecn;
    case (prot_fail)
      1: head_op.prot.key_ok = 0;
      2: head_op.prot.bounds_ok = 0;
      3: head_op.prot.rights_ok = 0;
      4: head_op.prot.pd = head_op.prot.pd ^ 16'h0001;
      5: head_op.rx.pay_len = PLEN_W'(mtu_of(q) + 1);
      default: ;
    endcase
    if (!split) begin
      head_op.rx.crc_ok = tail_good || $urandom_range(1);
      head_op.rx.mac_ok = tail_good || !head_op.rx.crc_ok;
      script.push_back(head_op);
      return;
    end
    tail_op = head_op;
    tail_op.rx.kind = RXE_TAIL;
    tail_op.rx.crc_ok = tail_good || $urandom_range(1);
    tail_op.rx.mac_ok = tail_good || !tail_op.rx.crc_ok;
    script.push_back(head_op);
    script.push_back(tail_op);
  endtask

  function automatic logic [7:0] write_opcode(int index, int count, bit imm);
    if (count == 1) return imm ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
    if (index == 0) return OP_WRITE_FIRST;
    if (index == count - 1) return imm ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
    return OP_WRITE_MIDDLE;
  endfunction

  // A WRITE message sent in order
  task automatic message(int q, int count, bit imm, bit acked = 1);
    for (int i = 0; i < count; i++) begin
      packet(q, sender_psn[q], write_opcode(i, count, imm), acked && (i == count - 1),
             $urandom_range(1));
      sender_psn[q]++;
    end
  endtask

  // Placement's DMA write error, whose NAK is spare
  function automatic gdr_pa_op_t write_error(int q);
    gdr_pa_op_t op;
    op = '0;
    op.kind = PA_ERROR;
    op.qpn = QPN_W'(q);
    op.aux = AUX_W'(CQS_DMA_ERROR) | (AUX_W'(1) << ERR_AUX_NAK_SPARE);
    return op;
  endfunction

  task automatic simple_op(int q, gdr_pa_kind_e kind, logic [AUX_W-1:0] aux);
    gdr_pa_op_t op;
    op = '0;
    op.kind = kind;
    op.qpn = QPN_W'(q);
    op.aux = aux;
    script.push_back(op);
  endtask

  // Run until the script and every output drain
  // One bench cycle
  task automatic step();
    @(posedge clk);
    #1;
    regs_tick_count = regs_tick_count + TICK_W'(cycle % 4 == 0);
    place_ready = ($urandom_range(99) < ready_percent);
    ack_ready = ($urandom_range(99) < ready_percent);
    cpl_ready = ($urandom_range(99) < ready_percent);
    err_ready = ($urandom_range(99) < ready_percent);
    advance_ready = ($urandom_range(99) < advance_percent);
    table_cycle();
    credit_cycle();
    tick_prev_update();
    drive_cycle();
    if (arm_credit) model_credits++;
  endtask

  task automatic run_until_idle(string name);
    int idle;
    idle = 0;
    while (idle < 60) begin
      step();
      if (script.size() == 0 && !exec_valid && flush_due.size() == 0 && exp_place.size() == 0 &&
          !advance_valid && advance_taken.size() == 0 && exp_ack.size() == 0 &&
          exp_cnp.size() == 0 && exp_cpl.size() == 0 && exp_err.size() == 0 &&
          exp_flush.size() == 0 && exp_fetch.size() == 0 && exp_rdat.size() == 0 &&
          done_due.size() == 0 && cmd_flushes.size() == 0)
        idle++;
      else idle = 0;
      if (hold_credits && script.size() == 0) hold_credits = 0;
    end
    arm_credit = 0;
    check_settled();
    $display("tb_rsp_seq: %s done at cycle %0d, %0d checks passed", name, cycle, passed);
  endtask

  // Every bitmap is free after reset
  task automatic reset_pool();
    for (int h = 0; h < BITMAPS; h++) begin
      model_owner[h] = -1;
      model_map[h]   = '0;
      model_ends[h].delete();
      model_head_refused[h] = 0;
    end
    model_free = BITMAPS;
    model_end_free = END_RECORDS;
  endtask

  // Once idle, a held bitmap has a hole at ePSN and marks above it
  task automatic check_settled();
    for (int q = 0; q < POOL_QPS; q++) begin
      if (rsp_mem[q].bitmap_valid) begin
        check(
            model_map[rsp_mem[q].bitmap] != '0 &&
                  !model_map[rsp_mem[q].bitmap][rsp_mem[q].epsn[7:0]],
            $sformatf(
            "QP %0d idle with bitmap %0d not settled at ePSN %h",
            q,
            rsp_mem[q].bitmap,
            rsp_mem[q].epsn
            ));
      end
    end
  endtask

  // READ request of a given length, one FULL event
  task automatic read_request(int q, logic [PSN_W-1:0] psn, logic [MLEN_W-1:0] length);
    gdr_pa_op_t op;
    op = rx_op(q, RXE_FULL, psn, OP_READ_REQ, 1);
    op.rx.ext.read_req.len = length;
    script.push_back(op);
  endtask

  // Atomic request, one FULL event, with a chosen oldest PSN
  task automatic atomic_request(int q, logic [PSN_W-1:0] psn, logic [7:0] opcode,
                                logic [PSN_W-1:0] oldest);
    gdr_pa_op_t op;
    op = rx_op(q, RXE_FULL, psn, opcode, 1);
    op.rx.oldest_psn = oldest;
    script.push_back(op);
  endtask

  // Out-of-order packets at the given offsets from the sender's next PSN
  task automatic ahead(int q, int offsets[$], bit imm = 0);
    foreach (offsets[i]) begin
      packet(q, sender_psn[q] + PSN_W'(offsets[i]), imm ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY,
             $urandom_range(1), $urandom_range(1));
    end
  endtask

  // Reset in the middle of traffic. Everything in flight is lost, the cache
  // forgets its lines and software reloads the contexts.
  task automatic reset_in_traffic(int cycles_before);
    repeat (cycles_before) step();
    rst_n = 0;
    exec_valid = 0;
    arm_credit = 0;
    for (int stage = 0; stage < EXEC_DELAY; stage++) line_valid[stage] = 0;
    repeat (3) @(posedge clk);
    #1;
    exp_place = {};
    exp_ack = {};
    exp_cnp = {};
    exp_cpl = {};
    exp_flush = {};
    exp_fetch = {};
    exp_err = {};
    exp_err_side = {};
    exp_rdat = {};
    table_entries = {};
    done_due = {};
    model_used = 0;
    release_busy = 0;
    credit_delay = {};
    flush_due = {};
    flush_qpn = {};
    flush_tick = {};
    for (int stage = 0; stage < ANSWER_DELAY; stage++) expect_answer_q[stage] = 0;
    model_ticket  = '0;
    model_credits = ARM_CREDITS;
    model_count   = seen_count;
    reset_pool();
    load_contexts(24'($urandom));
    rst_n = 1;
    $display("tb_rsp_seq: reset released at cycle %0d with %0d operations waiting", cycle,
             script.size());
  endtask

  // The DUT registers the tick once, so the model uses last cycle's value
  logic [TICK_W-1:0] tick_now;
  task automatic tick_prev_update();
    tick_prev = tick_now;
    tick_now  = regs_tick_count;
  endtask

  // Fresh context for every QP
  task automatic load_contexts(logic [PSN_W-1:0] base);
    for (int q = 0; q < POOL_QPS; q++) begin
      cfg_mem[q] = '0;
      cfg_mem[q].state = QPS_READY;
      cfg_mem[q].pd = 16'h0100 + 16'(q);
      cfg_mem[q].rq_cqn = 8'(q);
      cfg_mem[q].remote_qpn = 32'h000a00 + 32'(q);
      cfg_mem[q].remote_mac = {$urandom, 16'(q)};
      cfg_mem[q].remote_ip = {4{$urandom}};
      cfg_mem[q].udp_src_port = 16'(q + 1000);
      cfg_mem[q].mtu = 8'($urandom_range(2));
      cfg_mem[q].remote_write = 1;
      cfg_mem[q].remote_read = 1;
      cfg_mem[q].remote_atomic = 1;
      rsp_mem[q] = '0;
      rec_mem[q] = '0;
      rsp_mem[q].epsn = base + PSN_W'(q * 1000);
      sender_psn[q] = rsp_mem[q].epsn;
    end
  endtask

  // Merge per-QP work in random order, keeping each QP's order
  task automatic merge(ref gdr_pa_op_t lanes[QPS][$]);
    int left;
    int q;
    left = 0;
    for (int i = 0; i < QPS; i++) left += lanes[i].size();
    while (left > 0) begin
      q = $urandom_range(QPS - 1);
      if (lanes[q].size() != 0) begin
        script.push_back(lanes[q].pop_front());
        left--;
      end
    end
  endtask

  // Build per-QP random traffic in lanes, then merge
  task automatic random_traffic(int ops);
    gdr_pa_op_t lanes[QPS][$];
    gdr_pa_op_t keep[$];
    int q;
    int pick;
    keep = script;
    for (int i = 0; i < ops; i++) begin
      q = $urandom_range(QPS - 1);
      script = {};
      pick = $urandom_range(99);
      if (pick < 50) begin
        message(q, $urandom_range(4, 1), $urandom_range(3) == 0, $urandom_range(3) != 0);
      end else if (pick < 58) begin
        packet(q, sender_psn[q] - PSN_W'($urandom_range(300, 1)), OP_WRITE_MIDDLE, 0,
               $urandom_range(1));
      end else if (pick < 66) begin
        packet(q, sender_psn[q] + PSN_W'($urandom_range(255, 1)), OP_WRITE_ONLY, 1, $urandom_range(1
               ));
      end else if (pick < 70) begin
        packet(q, sender_psn[q] + PSN_W'($urandom_range(24'h7fffff, 256)), OP_WRITE_ONLY, 1,
               $urandom_range(1));
      end else if (pick < 76) begin
        packet(q, sender_psn[q], OP_WRITE_ONLY, 1, 1, 0);
      end else if (pick < 82) begin
        packet(q, sender_psn[q], OP_WRITE_ONLY, $urandom_range(1), $urandom_range(1), 1, 1);
        sender_psn[q]++;
      end else if (pick < 88) begin
        simple_op(q, PA_ACK_FLUSH, AUX_W'(regs_tick_count + TICK_W'($urandom_range(20)) - 10));
      end else if (pick < 91) begin
        simple_op(q, PA_RQ_DB, AUX_W'(rsp_mem[q].rq_producer + 16'($urandom_range(40)) - 16'd8));
      end else if (pick < 94) begin
        packet(q, sender_psn[q], $urandom_range(1) ? OP_SEND_ONLY : OP_READ_REQ, 1, $urandom_range(1
               ));
        if ($urandom_range(1)) begin
          // READs and atomics at ePSN, or duplicates of older ones
          atomic_request(q, sender_psn[q], $urandom_range(1) ? OP_CMP_SWAP : OP_FETCH_ADD,
                         sender_psn[q] - PSN_W'($urandom_range(8)));
          sender_psn[q]++;
          atomic_request(q, sender_psn[q] - PSN_W'($urandom_range(6, 1)),
                         $urandom_range(1) ? OP_CMP_SWAP : OP_FETCH_ADD, sender_psn[q] - 10);
          read_request(q, sender_psn[q], MLEN_W'($urandom_range(9000, 1)));
          sender_psn[q]++;
          read_request(q, sender_psn[q] - PSN_W'($urandom_range(4, 1)), MLEN_W'($urandom_range(
                       9000, 1)));
        end
      end else if (pick < 96 && $urandom_range(4) == 0) begin
        packet(q, sender_psn[q] + PSN_W'($urandom_range(1)), OP_WRITE_ONLY, 1, $urandom_range(1), 1,
               0, $urandom_range(5, 1));
      end else if (pick < 98 && $urandom_range(4) == 0) begin
        simple_op(q, PA_ERROR, AUX_W'($urandom_range(6, 1)) | (AUX_W'($urandom_range(1
                  )) << ERR_SEND_SIDE) | (AUX_W'($urandom_range(1)) << ERR_FROM_B) |
                  (AUX_W'($urandom_range(1)) << ERR_AUX_NAK_SPARE));
      end else begin
        packet(q, sender_psn[q], OP_WRITE_ONLY, 1, $urandom_range(1), 0);
      end
      lanes[q] = {lanes[q], script};
    end
    script = keep;
    merge(lanes);
  endtask

  // Translation failures on many QPs at once. The bench stands in for
  // placement and pipeline A: it holds the known ticket while the WRITEs
  // take their tickets, then joins one ticket a cycle, and every WRITE of
  // the storm fails. A refused WRITE is sent again after its selective NAK.
  typedef struct {
    logic [TICKET_W-1:0] ticket;
    logic [QPN_W-1:0]    qpn;
  } storm_ticket_t;

  storm_ticket_t storm_tickets[$];
  gdr_ack_req_t  storm_acks   [$];
  gdr_pa_op_t    storm_follow [$];
  int            storm_access;
  int            storm_resource;
  int            storm_listed_peak;

  always @(posedge clk) begin
    if (rst_n && storm_mode) begin
      if (place_valid && place_ready && place.kind == PL_PLACE) begin
        storm_ticket_t t;
        t.ticket = place.ticket;
        t.qpn = place.qpn;
        storm_tickets.push_back(t);
      end
      if (ack_valid && ack_ready) storm_acks.push_back(ack);
      if (advance_valid && advance_ready) storm_follow.push_back(advance);
      check(!cpl_valid, "no completion in a failure storm");
      storm_access += int'(fail_access_pulse);
      storm_resource += int'(counts[C_RESOURCE]);
      if ($countones(u_dut.fail_valid_q) > storm_listed_peak)
        storm_listed_peak = $countones(u_dut.fail_valid_q);
    end
  end

  // One cycle of a storm, every output taken at once
  task automatic storm_step();
    @(posedge clk);
    #1;
    place_ready = 1;
    ack_ready = 1;
    cpl_ready = 1;
    err_ready = 1;
    advance_ready = 1;
    cmd_flush_valid = 0;
  endtask

  // Execute one operation on its QP's context and keep the next state
  task automatic storm_exec(gdr_pa_op_t op);
    int q;
    q = int'(op.qpn);
    exec.slot = 10'(q);
    exec.op = op;
    exec.cfg = cfg_mem[q];
    exec.rsp = rsp_mem[q];
    exec_rec = rec_mem[q];
    #1;
    rsp_mem[q] = rsp_next;
    rec_mem[q] = rec_next;
  endtask

  task automatic failure_storm(int first_q, int count);
    logic [PSN_W-1:0] psn         [int];
    int               access_naks [int];
    int               resends     [$];
    int               sent;
    int               refused;
    int               stalled;
    int               idle;
    int               follow_errors;
    int               limit;
    bit               hold;

    $display("tb_rsp_seq: %0d translation failures at once", count);
    for (int q = first_q; q < first_q + count; q++) begin
      cfg_mem[q].state = QPS_READY;
      rsp_mem[q] = '0;
      rsp_mem[q].epsn = 24'h400000 + PSN_W'(q * 64);
      rec_mem[q] = '0;
      psn[q] = rsp_mem[q].epsn;
      access_naks[q] = 0;
      resends.push_back(q);
    end

    // Hand the known ticket to the bench at the point the tracker reached
    storm_tickets = {};
    storm_acks = {};
    storm_follow = {};
    storm_access = 0;
    storm_listed_peak = 0;
    storm_fail_valid = 0;
    storm_known = u_dut.u_track.ticket_q;
    storm_mode = 1;
    sent = 0;
    refused = 0;
    stalled = 0;
    idle = 0;
    follow_errors = 0;
    limit = cycle + 20000;
    hold = 1;

    while (idle < 200) begin
      gdr_pa_op_t op;
      bit         busy;
      int         q;

      storm_step();

      // Join one ticket a cycle once released, each a failure
      storm_fail_valid = 0;
      if (!hold && storm_tickets.size() != 0) begin
        storm_ticket_t t;
        t = storm_tickets.pop_front();
        check(t.ticket == storm_known, "tickets join in order");
        storm_known = t.ticket + 1'b1;
        storm_fail_valid = 1;
        storm_fail_ticket = t.ticket;
        storm_fail_qpn = t.qpn;
      end

      // Release the joins once every WRITE went out or the stage stalls
      stalled = exec_ready ? 0 : stalled + 1;
      if (hold && (sent >= count || stalled > 20)) begin
        hold = 0;
        $display("tb_rsp_seq: joins released at cycle %0d with %0d tickets waiting", cycle,
                 storm_tickets.size());
      end

      // Answers: access NAKs counted per QP, a selective NAK sends the WRITE again
      while (storm_acks.size() != 0) begin
        gdr_ack_req_t a;
        a = storm_acks.pop_front();
        q = int'(a.qpn);
        if (!psn.exists(q)) begin
          check(0, $sformatf("answer to QP %0d outside the storm", q));
        end else if (a.syndrome == SYN_NAK_ACCESS) begin
          access_naks[q]++;
          check(a.nak_psn == psn[q] && a.cum_psn == psn[q] - 1'b1, $sformatf(
                "access NAK of QP %0d names PSN %h cum %h, expected PSN %h cum %h", q, a.nak_psn,
                a.cum_psn, psn[q], psn[q] - 1'b1));
        end else if (a.syndrome == SYN_NAK_SEL) begin
          refused++;
          check(a.nak_psn == psn[q] && a.cum_psn == psn[q] - 1'b1, $sformatf(
                "selective NAK of QP %0d names PSN %h cum %h", q, a.nak_psn, a.cum_psn));
          resends.push_back(q);
        end else begin
          check(0, $sformatf("QP %0d answered with syndrome %0d cum %h over its failed WRITE %h",
                             q, a.syndrome, a.cum_psn, psn[q]));
        end
      end

      // Follow-ups first, then the WRITEs
      exec_valid = 0;
      exec = '0;
      busy = 0;
      if (exec_ready && storm_follow.size() != 0) begin
        op = storm_follow.pop_front();
        if (op.kind == PA_ERROR) follow_errors++;
        exec_valid = 1;
      end else if (exec_ready && resends.size() != 0) begin
        q = resends.pop_front();
        op = rx_op(q, RXE_FULL, psn[q], OP_WRITE_ONLY, 1);
        op.rx.pay_len = PLEN_W'($urandom_range(500, 1));
        op.rx.ecn_ce = 0;
        exec_valid = 1;
        sent++;
      end
      if (exec_valid) begin
        storm_exec(op);
        busy = 1;
      end

      busy = busy || hold || storm_tickets.size() != 0 || storm_follow.size() != 0 ||
          resends.size() != 0 || ack_valid || advance_valid || err_valid ||
          (u_dut.fail_valid_q != '0);
      idle = busy ? 0 : idle + 1;
      if (cycle >= limit) begin
        check(0, "failure storm drains");
        break;
      end
    end
    exec_valid = 0;
    exec = '0;
    storm_fail_valid = 0;
    #1;

    foreach (access_naks[q]) begin
      check(access_naks[q] == 1, $sformatf("QP %0d drew %0d access NAKs, expected 1", q,
                                           access_naks[q]));
    end
    check(follow_errors == count, $sformatf("%0d error events of failed translations, expected %0d",
                                            follow_errors, count));
    check(storm_access == count, $sformatf("RX_ACCESS_ERRORS pulses %0d, expected %0d",
                                           storm_access, count));
    $display("tb_rsp_seq: %0d failures, at most %0d listed at once, %0d WRITEs refused and sent again",
             count, storm_listed_peak, refused);
    storm_mode = 0;
    $display("tb_rsp_seq: %0d failures done at cycle %0d, %0d checks passed", count, cycle, passed);
  endtask


  // A stream on one QP while no translation is known. Once the tickets not
  // yet known fill the failure list, every HEAD is refused with a selective
  // NAK until translations become known again, and the stream completes.
  task automatic ticket_room_step(int q, int packets);
    logic [PSN_W-1:0] base;
    logic [PSN_W-1:0] resends  [$];
    logic [      7:0] ack_count;
    int               refused;
    int               stalled;
    int               idle;
    int               limit;
    int               unknown_at_refusal;
    bit               hold;

    $display("tb_rsp_seq: %0d WRITEs on one QP with no translation known", packets);

    // Coalesce by count beyond the stream, so only refusals fill the ACK queue
    ack_count = regs_ack_count;
    regs_ack_count = 8'd255;
    repeat (2) @(posedge clk);
    cfg_mem[q].state = QPS_READY;
    rsp_mem[q] = '0;
    rsp_mem[q].epsn = 24'h600000;
    rec_mem[q] = '0;
    base = rsp_mem[q].epsn;
    for (int i = 0; i < packets; i++) resends.push_back(base + PSN_W'(i));

    storm_tickets = {};
    storm_acks = {};
    storm_follow = {};
    storm_resource = 0;
    storm_fail_valid = 0;
    storm_known = u_dut.u_track.ticket_q;
    storm_mode = 1;
    refused = 0;
    stalled = 0;
    idle = 0;
    unknown_at_refusal = -1;
    limit = cycle + 20000;
    hold = 1;

    while (idle < 200) begin
      gdr_pa_op_t op;
      bit         busy;

      storm_step();

      // Join one good ticket a cycle once released
      storm_fail_valid = 0;
      if (!hold && storm_tickets.size() != 0) begin
        storm_ticket_t t;
        t = storm_tickets.pop_front();
        storm_known = t.ticket + 1'b1;
      end
      stalled = exec_ready ? 0 : stalled + 1;
      // Count unknown tickets at ticket width to stay right across the wrap
      if (storm_resource > 0 && unknown_at_refusal < 0)
        unknown_at_refusal = int'(TICKET_W'(u_dut.u_track.ticket_q - storm_known));
      if (hold && (resends.size() == 0 || stalled > 20)) begin
        hold = 0;
        $display("tb_rsp_seq: joins released at cycle %0d with %0d tickets waiting", cycle,
                 storm_tickets.size());
      end

      // A selective NAK sends its PSN again, acknowledged this time
      while (storm_acks.size() != 0) begin
        gdr_ack_req_t a;
        a = storm_acks.pop_front();
        check(int'(a.qpn) == q, $sformatf("answer to QP %0d outside the stream", a.qpn));
        if (a.syndrome == SYN_NAK_SEL) begin
          refused++;
          resends.push_back(a.nak_psn);
        end else if (a.syndrome == SYN_NAK_SEQ) begin
          resends.push_back(a.nak_psn);
        end else begin
          check(a.syndrome == SYN_ACK, $sformatf("stream answered with syndrome %0d",
                                                 a.syndrome));
        end
      end

      exec_valid = 0;
      exec = '0;
      busy = 0;
      if (exec_ready && storm_follow.size() != 0) begin
        op = storm_follow.pop_front();
        exec_valid = 1;
      end else if (exec_ready && resends.size() != 0) begin
        logic [PSN_W-1:0] psn;
        psn = resends.pop_front();
        op = rx_op(q, RXE_FULL, psn, OP_WRITE_ONLY, refused > 0);
        op.rx.pay_len = PLEN_W'($urandom_range(500, 1));
        op.rx.ecn_ce = 0;
        exec_valid = 1;
      end
      if (exec_valid) begin
        storm_exec(op);
        busy = 1;
      end

      busy = busy || hold || storm_tickets.size() != 0 || storm_follow.size() != 0 ||
          resends.size() != 0 || ack_valid || advance_valid;
      idle = busy ? 0 : idle + 1;
      if (cycle >= limit) begin
        check(0, "stream with no translation known drains");
        break;
      end
    end
    exec_valid = 0;
    exec = '0;
    #1;

    check(refused > 0, "the tickets not yet known fill the failure list");
    check(storm_resource == refused, $sformatf("RX_DROP_RESOURCE pulses %0d, expected %0d",
                                               storm_resource, refused));
    check(unknown_at_refusal >= FAIL_ENTRIES - FAIL_SLACK - 3 &&
              unknown_at_refusal <= FAIL_ENTRIES, $sformatf(
          "first refusal with %0d tickets not known", unknown_at_refusal));
    check(rsp_mem[q].epsn == base + PSN_W'(packets), $sformatf(
          "stream ends at ePSN %h, expected %h", rsp_mem[q].epsn, base + PSN_W'(packets)));
    regs_ack_count = ack_count;
    $display("tb_rsp_seq: %0d WRITEs refused, the first with %0d tickets not known", refused,
             unknown_at_refusal);
    storm_mode = 0;
    $display("tb_rsp_seq: stream done at cycle %0d, %0d checks passed", cycle, passed);
  endtask

  initial begin
    passed = 0;
    storm_mode = 0;
    storm_fail_valid = 0;
    storm_fail_ticket = '0;
    storm_fail_qpn = '0;
    storm_known = '0;
    known_held = 0;
    seen_owed = 0;
    failed = 0;
    cycle = 0;
    exec_valid = 0;
    exec = '0;
    cmd_flush_valid = 0;
    cmd_flush_qpn = '0;
    place_ready = 1;
    exec_rec = '0;
    rdat_free_count = RDAT_COUNT_W'(RDAT_ENTRIES);
    free_count_next = RDAT_COUNT_W'(RDAT_ENTRIES);
    rdat_req_ready = 1;
    rdat_release_ready = 1;
    rdat_replay_ready = 1;
    model_used = 0;
    release_busy = 0;
    rdat_room_check = 1;
    ack_ready = 1;
    cpl_ready = 1;
    err_ready = 1;
    arm_credit = 0;
    regs_ack_count = 8'd4;
    regs_cnp_interval = 32'd50;
    regs_tick_count = 32'd1000;
    tick_now = regs_tick_count;
    tick_prev = regs_tick_count;
    model_ticket = '0;
    model_credits = ARM_CREDITS;
    hold_credits = 0;
    ready_percent = 100;
    last_exec_qpn = -1;
    seen_latency = 0;
    seen_stale_flush = 0;
    seen_duplicate_read = 0;
    for (int stage = 0; stage < ANSWER_DELAY; stage++) expect_answer_q[stage] = 0;
    for (int stage = 0; stage < EXEC_DELAY; stage++) line_valid[stage] = 0;
    advance_ready = 1;
    advance_percent = 70;
    seen_borrow = 0;
    seen_release = 0;
    seen_advance = 0;
    seen_ahead_duplicate = 0;
    seen_sack = 0;
    seen_long_run = 0;
    reset_pool();
    load_contexts(24'h000100);

    repeat (5) @(posedge clk);
    #1 rst_n = 1;

    // In-order WRITE messages, acknowledged at message end
    $display("tb_rsp_seq: in-order stream");
    for (int round = 0; round < 20; round++) begin
      for (int q = 0; q < QPS; q++) message(q, $urandom_range(5, 1), round % 3 == 0);
    end
    run_until_idle("in-order stream");

    // Back to back on one QP with coalescing by count and flushes
    $display("tb_rsp_seq: coalescing by count");
    for (int i = 0; i < 40; i++) message(2, 1, 0, 0);
    simple_op(2, PA_ACK_FLUSH, AUX_W'(regs_tick_count + 32'd100000));
    simple_op(2, PA_ACK_FLUSH, AUX_W'(regs_tick_count + 32'd100000));
    run_until_idle("coalescing");

    // Timer credits used up: unsolicited ACKs go out at once
    $display("tb_rsp_seq: timer credits exhausted");
    hold_credits = 1;
    for (int q = 0; q < QPS; q++) message(q, 3, 0, 0);
    run_until_idle("credits exhausted");
    for (int q = 0; q < QPS; q++) simple_op(q, PA_ACK_FLUSH, AUX_W'(regs_tick_count + 32'd100000));
    run_until_idle("flush after credits");

    // Duplicates, out of window, out of order with one sequence NAK
    $display("tb_rsp_seq: duplicates, window and sequence NAK");
    packet(1, sender_psn[1] - 1, OP_WRITE_ONLY, 1, 1);
    packet(1, sender_psn[1] - 200, OP_WRITE_ONLY, 1, 0);
    packet(1, sender_psn[1] + 256, OP_WRITE_ONLY, 1, 1);
    packet(1, sender_psn[1] + 24'h7fffff, OP_WRITE_ONLY, 1, 0);
    packet(1, sender_psn[1] + 3, OP_WRITE_ONLY, 1, 1);
    packet(1, sender_psn[1] + 4, OP_WRITE_ONLY, 1, 0);
    packet(1, sender_psn[1] + 255, OP_WRITE_ONLY, 1, 1);
    message(1, 1, 0);
    packet(1, sender_psn[1] + 1, OP_WRITE_ONLY, 1, 1);
    packet(1, sender_psn[1] + 2, OP_WRITE_ONLY, 1, 0);
    run_until_idle("duplicates and sequence NAK");

    // Bad CRC and MAC error at TAIL commit nothing, the resend does
    $display("tb_rsp_seq: bad CRC and MAC error");
    for (int i = 0; i < 6; i++) packet(3, sender_psn[3], OP_WRITE_ONLY, 1, 1, 0);
    for (int i = 0; i < 4; i++) packet(3, sender_psn[3], OP_WRITE_ONLY, 1, 0, 0);
    message(3, 2, 1);
    run_until_idle("bad CRC");

    // SEND and READ have no receive WQE or responder entry yet
    $display("tb_rsp_seq: SEND and READ answers");
    packet(4, sender_psn[4], OP_SEND_ONLY, 1, 1);
    simple_op(4, PA_RQ_DB, AUX_W'(3));
    packet(4, sender_psn[4], OP_SEND_ONLY, 1, 1);
    packet(4, sender_psn[4], OP_READ_REQ, 1, 0);
    packet(4, sender_psn[4], OP_FETCH_ADD, 1, 0);
    packet(4, sender_psn[4] + 5, OP_CMP_SWAP, 1, 0);
    packet(4, sender_psn[4] - 3, OP_READ_REQ, 1, 1);
    packet(4, sender_psn[4] - 4, OP_READ_REQ, 1, 0, 1, 0, 1);
    message(4, 2, 0);
    run_until_idle("SEND and READ");

    // Rights of the QP: READ refused with an invalid-request NAK
    $display("tb_rsp_seq: QP rights");
    cfg_mem[6].remote_read = 0;
    packet(6, sender_psn[6], OP_READ_REQ, 1, 0);
    message(6, 1, 0);
    run_until_idle("QP rights");
    cfg_mem[6].remote_read = 1;

    // ECN marks with the CNP interval
    $display("tb_rsp_seq: ECN");
    for (int i = 0; i < 60; i++) begin
      packet(5, sender_psn[5], OP_WRITE_ONLY, 1, $urandom_range(1), 1, 1);
      sender_psn[5]++;
      simple_op(5, PA_RQ_DB, AUX_W'(i));
    end
    run_until_idle("ECN");

    // Protection failures move the QP to error
    $display("tb_rsp_seq: protection failures");
    for (int kind = 1; kind <= 5; kind++) begin
      packet(kind + 2, sender_psn[kind+2] + PSN_W'(kind % 2), OP_WRITE_ONLY, 1, kind % 2, 1, 0,
             kind);
      message(kind + 2, 2, 0);
    end
    run_until_idle("protection");

    // Error events from pipeline B and from placement, and software error state
    $display("tb_rsp_seq: QP error");
    simple_op(0, PA_ERROR, AUX_W'(CQS_RETRY_EXCEEDED) | (AUX_W'(1) << ERR_FROM_B));
    message(0, 2, 0);
    simple_op(1, PA_ERROR, AUX_W'(CQS_DMA_ERROR));
    simple_op(1, PA_ERROR, AUX_W'(CQS_DMA_ERROR));
    simple_op(3, PA_ERROR, AUX_W'(CQS_LOCAL_ACCESS) | (AUX_W'(1) << ERR_SEND_SIDE));
    message(1, 2, 0);
    run_until_idle("error events");
    cfg_mem[2].state = QPS_ERROR;
    message(2, 3, 0);
    simple_op(2, PA_RQ_DB, AUX_W'(rsp_mem[2].rq_producer + 16'd5));
    cfg_mem[0].state = QPS_RESET;
    simple_op(0, PA_RQ_DB, AUX_W'(rsp_mem[0].rq_producer + 16'd5));
    message(0, 2, 0);
    run_until_idle("software error state");

    // Placement's write errors while the ACK queue waits for tickets
    $display("tb_rsp_seq: write errors with the ACK queue full");
    load_contexts(24'h005000);
    ready_percent = 0;
    for (int i = 0; i < 40; i++) message(i % 4, 1, 0);
    begin
      int closed;
      int start_dropped;
      closed = 0;
      for (int i = 0; i < 2000 && closed < 20; i++) begin
        step();
        closed = exec_queue_ready ? 0 : closed + 1;
      end
      check(!exec_queue_ready, "the ACK queue closes the execute ready");
      $display("tb_rsp_seq: ACK queue holds %0d entries, execute ready low", u_dut.ack_fill);
      start_dropped = spare_nak_dropped;
      for (int q = 4; q < 8; q++) script.push_front(write_error(q));
      for (int i = 0; i < 400; i++) step();
      $display("tb_rsp_seq: %0d write errors executed without their NAK", spare_nak_dropped -
                                                                             start_dropped);
      check(spare_nak_dropped - start_dropped == 4,
            "every write error executes with the ACK queue full, without its NAK");
      for (int q = 4; q < 8; q++) begin
        check(rsp_mem[q].error, $sformatf("QP %0d in error after its write error", q));
      end
    end
    ready_percent = 100;
    run_until_idle("write errors with the ACK queue full");

    // Placement's write errors flush receive queues while a completion waits for its ticket
    write_errors_flush_behind_held_completion(120);

    // Error events between the HEAD and the TAIL of a packet on a held bitmap
    $display("tb_rsp_seq: error between a HEAD and its TAIL");
    load_contexts(24'h003000);
    for (int q = 0; q < 2; q++) begin
      gdr_pa_op_t head_op;
      gdr_pa_op_t tail_op;
      packet(q, sender_psn[q] + 2, OP_WRITE_ONLY, 1, 0);
      head_op = rx_op(q, RXE_HEAD, sender_psn[q] + 4, OP_WRITE_ONLY, 1);
      tail_op = head_op;
      tail_op.rx.kind = RXE_TAIL;
      script.push_back(head_op);
      simple_op(q, PA_ERROR, AUX_W'(CQS_REMOTE_ACCESS) | (AUX_W'(q == 0) << ERR_FROM_B));
      script.push_back(tail_op);
    end
    run_until_idle("error between a HEAD and its TAIL");
    for (int q = 0; q < 2; q++) begin
      check(rsp_mem[q].error && !rsp_mem[q].bitmap_valid && !rsp_mem[q].head_accepted,
            $sformatf("QP %0d in error with its bitmap back and no HEAD left open", q));
    end

    // Sequence-number wrap with packets on both sides
    $display("tb_rsp_seq: PSN wrap");
    load_contexts(24'hfffff0 - 24'(QPS * 1000));
    for (int q = 0; q < QPS; q++) begin
      rsp_mem[q].epsn = 24'hfffff8 + 24'(q % 3);
      sender_psn[q]   = rsp_mem[q].epsn;
    end
    for (int q = 0; q < QPS; q++) begin
      message(q, 6, q % 2 == 0);
      packet(q, sender_psn[q] - 12, OP_WRITE_ONLY, 1, 1);
      packet(q, sender_psn[q] + 200, OP_WRITE_ONLY, 1, 0);
      message(q, 6, 0);
    end
    run_until_idle("PSN wrap");

    // Out-of-order acceptance, then the hole fills and ePSN passes the run
    $display("tb_rsp_seq: out-of-order acceptance and hole fill");
    load_contexts(24'h001000);
    ahead(1, '{1, 2, 3, 5});
    message(1, 1, 1);
    run_until_idle("hole fill");
    check(rsp_mem[1].epsn == sender_psn[1] + 3 && rsp_mem[1].bitmap_valid,
          "ePSN stops at the second hole");
    sender_psn[1] = rsp_mem[1].epsn;
    message(1, 1, 0);
    run_until_idle("second hole fill");
    check(!rsp_mem[1].bitmap_valid, "bitmap returned once no hole is left");

    // A run of 250 marked PSNs passed by one fill
    $display("tb_rsp_seq: long marked run");
    for (int i = 1; i <= 250; i++) begin
      packet(2, sender_psn[2] + PSN_W'(i), OP_WRITE_ONLY, 0, 0);
    end
    message(2, 1, 0);
    run_until_idle("long run");
    check(rsp_mem[2].epsn == sender_psn[2] + 250, "ePSN past the long run");
    sender_psn[2] = rsp_mem[2].epsn;

    // Duplicates found in the bitmap, split and short, and a bad-CRC TAIL
    $display("tb_rsp_seq: duplicates against the bitmap and bad CRC");
    ahead(3, '{3, 3, 4, 3});
    packet(3, sender_psn[3] + 6, OP_WRITE_ONLY, 1, 1, 0);
    packet(3, sender_psn[3] + 6, OP_WRITE_ONLY, 1, 1, 0);
    packet(3, sender_psn[3] + 6, OP_WRITE_ONLY, 1, 1);
    packet(3, sender_psn[3] + 6, OP_WRITE_ONLY, 1, 0);
    ahead(3, '{2}, 1);
    message(3, 3, 0);
    ahead(3, '{0, 1, 2});
    run_until_idle("bitmap duplicates");
    sender_psn[3] = rsp_mem[3].epsn;
    message(3, 2, 1);
    run_until_idle("after bitmap duplicates");

    // More runs than an ACK can carry
    $display("tb_rsp_seq: SACK ranges");
    ahead(4, '{2, 4, 5, 8, 10, 11, 12, 20, 30, 31, 255});
    message(4, 1, 0);
    for (int i = 0; i < 4; i++) begin
      packet(4, sender_psn[4] + PSN_W'(i * 2), OP_WRITE_ONLY, 1, 1);
    end
    run_until_idle("SACK ranges");
    sender_psn[4] = rsp_mem[4].epsn;
    for (int i = 0; i < 256; i++) message(4, 1, 0);
    run_until_idle("SACK holes filled");

    // Holes on both sides of the PSN wrap
    $display("tb_rsp_seq: PSN wrap with holes");
    rsp_mem[6].epsn = 24'hfffffa;
    sender_psn[6]   = 24'hfffffa;
    ahead(6, '{2, 4, 6, 7, 9, 12});
    run_until_idle("wrap holes open");
    for (int i = 0; i < 14; i++) message(6, 1, i % 3 == 0);
    run_until_idle("wrap holes filled");
    check(rsp_mem[6].epsn == 24'h000008 && !rsp_mem[6].bitmap_valid, "ePSN across the wrap");

    // Nine message ends behind a hole: eight take the QP's records, the
    // ninth is refused, and the fill completes the eight in PSN order
    $display("tb_rsp_seq: message-end records");
    end_taken_before = seen_end_taken;
    end_refused_before = seen_end_refused;
    end_done_before = seen_end_done;
    packet(5, sender_psn[5] + 1, OP_WRITE_ONLY_IMM, 1, 1, 0);
    run_until_idle("message end with a bad TAIL");
    check(seen_end_dropped > 0 && model_end_free == END_RECORDS,
          "a bad TAIL gives its record back");
    end_taken_before = seen_end_taken;
    ahead(5, '{1, 2, 3, 4, 5, 6, 7, 8, 9}, 1);
    run_until_idle("message ends ahead");
    check(seen_end_taken == end_taken_before + 8 && seen_end_refused == end_refused_before + 1,
          "eight records for one QP, the ninth message end refused");
    advance_before = seen_advance;
    message(5, 1, 0);
    run_until_idle("message ends passed");
    check(seen_end_done == end_done_before + 8 && rsp_mem[5].epsn == sender_psn[5] + 8,
          "eight message ends completed as ePSN passed them");
    check(seen_advance == advance_before + 1, $sformatf(
          "one advance passes the whole run and its eight message ends (%0d advances)",
          seen_advance - advance_before));
    sender_psn[5] = rsp_mem[5].epsn;
    message(5, 1, 1);
    run_until_idle("refused message end sent again");
    check(!rsp_mem[5].bitmap_valid && model_end_free == END_RECORDS, "every record back");

    // The message end after a filled run arrives while the advance that
    // moves the context there still waits. It is at the true ePSN, so it
    // takes no record although the QP holds eight, and its completion
    // follows theirs.
    $display("tb_rsp_seq: message end at the true ePSN, its advance on the way");
    end_refused_before = seen_end_refused;
    early_before = seen_early_end;
    ahead(5, '{1, 2, 3, 4, 5, 6, 7, 8}, 1);
    run_until_idle("eight message ends ahead again");
    advance_percent = 0;
    message(5, 1, 0);
    repeat (40) step();
    packet(5, sender_psn[5] + 8, OP_WRITE_ONLY_IMM, 1, 0);
    repeat (40) step();
    advance_percent = 70;
    run_until_idle("message end at the true ePSN");
    check(seen_end_refused == end_refused_before && seen_early_end == early_before + 1, $sformatf(
          "message end at the true ePSN accepted without a record (%0d refused)",
          seen_end_refused - end_refused_before));
    check(rsp_mem[5].epsn == sender_psn[5] + 9 && !rsp_mem[5].bitmap_valid &&
              model_end_free == END_RECORDS, "ePSN past the run and every record back");
    sender_psn[5] = rsp_mem[5].epsn;

    // 32 QPs with eight message ends each meet the pool less its kept record
    $display("tb_rsp_seq: message-end pool");
    end_refused_before = seen_end_refused;
    end_done_before = seen_end_done;
    for (int q = QPS; q < QPS + 32; q++) begin
      for (int i = 1; i <= 8; i++) begin
        packet(q, sender_psn[q] + PSN_W'(i), OP_WRITE_ONLY_IMM, 1, $urandom_range(1));
      end
    end
    run_until_idle("message-end pool full");
    check(seen_end_refused == end_refused_before + 1 && model_end_free == 1,
          "one message end refused, one record kept");

    // A message end that would borrow a bitmap finds the pool at its kept
    // record and is refused before it writes RSP
    exec_refused_before = seen_exec_refused;
    packet(QPS + 32, sender_psn[QPS+32] + 1, OP_WRITE_ONLY_IMM, 1, 1);
    run_until_idle("message end refused at its execute stage");
    check(seen_exec_refused == exec_refused_before + 1 && !rsp_mem[QPS+32].bitmap_valid &&
              !rsp_mem[QPS+32].head_accepted && model_end_free == 1,
          "the refused message end borrowed no bitmap and left no accepted HEAD");
    for (int q = QPS; q < QPS + 32; q++) message(q, 1, 0);
    run_until_idle("message-end pool drained");
    for (int q = QPS; q < QPS + 32; q++) begin
      sender_psn[q] = rsp_mem[q].epsn;
      message(q, 1, 1);
    end
    run_until_idle("message-end pool refilled");
    check(seen_end_done == end_done_before + 255 && model_end_free == END_RECORDS,
          "255 message ends completed and every record back");
    for (int q = QPS; q < QPS + 32; q++) begin
      check(!rsp_mem[q].bitmap_valid, $sformatf("QP %0d gave its bitmap back", q));
      sender_psn[q] = rsp_mem[q].epsn;
    end

    // More QPs with holes than bitmaps in the pool
    $display("tb_rsp_seq: bitmap pool exhausted");
    free_before = model_free;
    advance_percent = 3;
    for (int q = QPS; q < POOL_QPS; q++) begin
      packet(q, sender_psn[q] + 2, OP_WRITE_ONLY, 1, $urandom_range(1));
      packet(q, sender_psn[q] + 3, OP_WRITE_ONLY, 1, $urandom_range(1));
    end
    run_until_idle("pool exhausted");
    check(model_free == 0, "pool exhausted");
    for (int q = QPS; q < POOL_QPS; q++) message(q, 4, 0);
    run_until_idle("pool refilled");
    advance_percent = 70;
    check(model_free == free_before, "every bitmap back in the pool");

    // A READ of exactly 256 MTUs is valid, one byte more is not
    $display("tb_rsp_seq: READ length limit");
    read_request(7, sender_psn[7], MLEN_W'(mtu_of(7) * 256));
    read_request(7, sender_psn[7], MLEN_W'(mtu_of(7) * 256 + 1));
    run_until_idle("READ length limit");
    cfg_mem[7].state = QPS_READY;
    rsp_mem[7].error = 0;

    // READs and atomics in order go to the responder at once, and atomics
    // take replay records that their atomic-done events fill
    $display("tb_rsp_seq: READ and atomic hand-over");
    replay_before = seen_replay;
    silent_before = seen_silent_atomic;
    held_before = seen_rdat_held;
    refused_before = seen_rdat_refused;
    for (int q = 0; q < QPS; q++) begin
      cfg_mem[q].state = QPS_READY;
      rsp_mem[q].error = 0;
      sender_psn[q] = rsp_mem[q].epsn;
    end
    atomic_request(1, sender_psn[1], OP_FETCH_ADD, sender_psn[1]);
    sender_psn[1]++;
    read_request(1, sender_psn[1], MLEN_W'(5000));
    sender_psn[1]++;
    run_until_idle("hand-over in order");

    // Duplicates older than ePSN: a READ runs again, an atomic with a done
    // record is answered from it, one without a record is dropped
    atomic_request(1, sender_psn[1] - 2, OP_FETCH_ADD, sender_psn[1] - 2);
    read_request(1, sender_psn[1] - 1, MLEN_W'(100));
    atomic_request(1, sender_psn[1] - 50, OP_CMP_SWAP, sender_psn[1] - 50);
    run_until_idle("older duplicates");
    check(seen_replay == replay_before + 1 && seen_again > 0 &&
              seen_silent_atomic == silent_before + 1,
          "answer from a done record, READ run again, stale atomic dropped");

    // An atomic whose result is still out is not answered again
    atomic_request(1, sender_psn[1], OP_CMP_SWAP, sender_psn[1] - 1);
    sender_psn[1]++;
    atomic_request(1, sender_psn[1] - 1, OP_CMP_SWAP, sender_psn[1] - 2);
    run_until_idle("atomic still running");
    check(seen_silent_atomic == silent_before + 2, "duplicate of a running atomic dropped");

    // Held behind a hole, duplicates ahead of ePSN only acknowledged, and
    // the fill releases them
    read_request(1, sender_psn[1] + 1, MLEN_W'(3000));
    atomic_request(1, sender_psn[1] + 2, OP_CMP_SWAP, sender_psn[1] - 1);
    read_request(1, sender_psn[1] + 1, MLEN_W'(3000));
    atomic_request(1, sender_psn[1] + 2, OP_CMP_SWAP, sender_psn[1] - 1);
    run_until_idle("held behind a hole");
    check(seen_rdat_held == held_before + 2, "two requests held ahead of ePSN");
    message(1, 1, 0);
    sender_psn[1] += 2;
    run_until_idle("hole filled");
    check(seen_rdat_release > 0 && rsp_mem[1].epsn == sender_psn[1], "held requests released");

    // Five atomics with no record cleared: the fifth takes the oldest's
    for (int i = 0; i < 5; i++) begin
      atomic_request(3, sender_psn[3], OP_FETCH_ADD, sender_psn[3] - 300);
      sender_psn[3]++;
    end
    run_until_idle("records reused");
    check(seen_record_evict > 0, "oldest record taken");
    // A request whose oldest PSN passed them clears the records
    atomic_request(3, sender_psn[3], OP_FETCH_ADD, sender_psn[3]);
    sender_psn[3]++;
    run_until_idle("records cleared");
    check(seen_record_clear > 0, "records behind the oldest PSN cleared");

    // Twelve READs behind a hole: the QP holds eight and the rest are
    // refused, and the READ at ePSN still runs
    rdat_room_check = 0;
    for (int i = 1; i <= 12; i++) read_request(2, sender_psn[2] + PSN_W'(i), MLEN_W'(64));
    run_until_idle("READs behind a hole");
    check(seen_rdat_refused == refused_before + 4 && model_used == HELD_LIMIT,
          "a QP holds at most eight entries ahead of ePSN");
    requests_before = seen_rdat_request;
    read_request(2, sender_psn[2], MLEN_W'(64));
    run_until_idle("READ at ePSN");
    check(seen_rdat_request == requests_before + 1 && rsp_mem[2].epsn == sender_psn[2] + 9,
          "the READ at ePSN runs and releases the eight");
    sender_psn[2] = rsp_mem[2].epsn;
    run_until_idle("entries back");
    check(model_used == 0, "every entry back after the release");

    // Four QPs at the limit: the entries run out for the last READ ahead,
    // but the request at ePSN still finds the one kept for it
    refused_before = seen_rdat_refused;
    for (int q = 4; q < 8; q++) begin
      sender_psn[q] = rsp_mem[q].epsn;
      for (int i = 1; i <= HELD_LIMIT; i++) read_request(q, sender_psn[q] + PSN_W'(i), MLEN_W'(64));
    end
    run_until_idle("four QPs behind holes");
    check(seen_rdat_refused == refused_before + 1 && model_used == RDAT_ENTRIES - 1,
          "the last entry is not given to a READ ahead of ePSN");
    requests_before = seen_rdat_request;
    read_request(7, sender_psn[7], MLEN_W'(64));
    run_until_idle("READ at ePSN with one entry left");
    check(seen_rdat_request == requests_before + 1 && rsp_mem[7].epsn == sender_psn[7] + 8,
          "the READ at ePSN takes the kept entry");
    for (int q = 4; q < 7; q++) read_request(q, sender_psn[q], MLEN_W'(64));
    run_until_idle("the other holes filled");
    for (int q = 4; q < 8; q++) sender_psn[q] = rsp_mem[q].epsn;
    run_until_idle("entries back after the four");
    check(model_used == 0, "every entry back after the releases");

    // An error frees the held entries of its QP at once
    for (int i = 1; i <= 4; i++) read_request(2, sender_psn[2] + PSN_W'(i), MLEN_W'(64));
    run_until_idle("held before the error");
    simple_op(2, PA_ERROR, AUX_W'(CQS_DMA_ERROR));
    run_until_idle("flush");
    check(model_used == 0 && seen_rdat_flush > 0, "held entries flushed");
    cfg_mem[2].state = QPS_READY;
    rsp_mem[2].error = 0;

    // A MODIFY that resets the QP frees its held entries at once, with no packet of the QP
    // following
    for (int i = 1; i <= 4; i++) read_request(4, sender_psn[4] + PSN_W'(i), MLEN_W'(64));
    run_until_idle("held before the reset");
    check(model_used == 4, "four READs held ahead of ePSN");
    cfg_mem[4].state = QPS_RESET;
    cmd_flushes.push_back(4);
    run_until_idle("reset by a command");
    check(model_used == 0, "held entries freed by the command");
    cfg_mem[4].state = QPS_READY;
    rdat_room_check = 1;

    // Random traffic with output backpressure
    $display("tb_rsp_seq: random traffic");
    load_contexts(24'($urandom));
    for (int round = 0; round < 6; round++) begin
      ready_percent = (round % 2 == 0) ? 40 : 90;
      regs_ack_count = 8'($urandom_range(5));
      regs_cnp_interval = 32'($urandom_range(100));
      repeat (3) @(posedge clk);
      random_traffic(400);
      run_until_idle($sformatf("random round %0d", round));
      for (int q = 0; q < QPS; q++) begin
        if (rsp_mem[q].error || cfg_mem[q].state != QPS_READY) begin
          cfg_mem[q].state = QPS_READY;
          rsp_mem[q].error = 0;
        end
        sender_psn[q] = rsp_mem[q].epsn;
      end
    end

    // Reset under traffic, then traffic from the first cycle after it
    $display("tb_rsp_seq: reset in mid-traffic");
    ready_percent = 50;
    random_traffic(300);
    reset_in_traffic(150);
    script = {};
    random_traffic(200);
    run_until_idle("traffic after reset");

    refusal_ahead_held();
    refusal_ahead_alone();

    // Counters against the model
    for (int k = 0; k < N_COUNT; k++) begin
      check(seen_count[k] == model_count[k], $sformatf(
            "%s %0d, expected %0d", COUNT_NAMES[k], seen_count[k], model_count[k]));
      check(model_count[k] > 0, $sformatf("no %s in the run", COUNT_NAMES[k]));
      $display("tb_rsp_seq: %s %0d", COUNT_NAMES[k], model_count[k]);
    end

    // Every case was reached
    check(
        seen_cnp > 0 && seen_arm > 0 && seen_cpl > 0 && seen_flush_ack > 0 &&
              seen_stale_flush > 0 && seen_back_to_back > 0 && seen_latency > 0 &&
              seen_duplicate_read > 0 && seen_borrow > 0 && seen_release > 0 && seen_advance > 0 &&
              seen_ahead_duplicate > 0 && seen_sack > 0 && seen_long_run > 0 && seen_owed > 0 &&
              seen_rdat_request > 0 && seen_rdat_held > 0 && seen_rdat_release > 0 &&
              seen_rdat_flush > 0 && seen_replay > 0 && seen_again > 0 && seen_atomic_done > 0 &&
              seen_record_evict > 0 && seen_record_clear > 0 && seen_silent_atomic > 0 &&
              seen_rdat_refused > 0 && seen_end_taken > 0 && seen_end_refused > 0 &&
              seen_end_done > 0 && seen_end_dropped > 0 && seen_multi_pass > 0 &&
              seen_early_end > 0 && seen_early_pass > 0 && seen_refused_ahead > 0,
        "coverage of every case");
    $display("tb_rsp_seq: message-end records taken %0d, refused %0d, completed %0d, dropped %0d",
             seen_end_taken, seen_end_refused, seen_end_done, seen_end_dropped);
    $display("tb_rsp_seq: advances that passed more than one message end %0d", seen_multi_pass);
    $display("tb_rsp_seq: message ends at the true ePSN %0d, records they passed %0d",
             seen_early_end, seen_early_pass);
    $display("tb_rsp_seq: responder requests %0d, held %0d, releases %0d, flushes %0d, refused %0d",
             seen_rdat_request, seen_rdat_held, seen_rdat_release, seen_rdat_flush,
             seen_rdat_refused);
    $display("tb_rsp_seq: READs run again %0d, answers from records %0d, atomics dropped %0d",
             seen_again, seen_replay, seen_silent_atomic);
    $display("tb_rsp_seq: atomic-done events %0d, records taken over %0d, records cleared %0d",
             seen_atomic_done, seen_record_evict, seen_record_clear);
    $display("tb_rsp_seq: bitmaps borrowed %0d, returned %0d, advances %0d, long runs %0d",
             seen_borrow, seen_release, seen_advance, seen_long_run);
    $display("tb_rsp_seq: duplicates ahead of ePSN %0d, ACKs with SACK ranges %0d",
             seen_ahead_duplicate, seen_sack);
    $display("tb_rsp_seq: follow-ups owed to a full queue %0d", seen_owed);
    $display("tb_rsp_seq: %0d flushes answered, %0d stale flushes ignored", seen_flush_ack,
             seen_stale_flush);
    $display("tb_rsp_seq: commits %0d, arms %0d, completions %0d, CNPs %0d, back to back %0d",
             seen_commit, seen_arm, seen_cpl, seen_cnp, seen_back_to_back);
    $display("tb_rsp_seq: %0d answers timed from the execute stage", seen_latency);
    check(seen_rq_fetch > 0 && seen_rq_flush > 0, "receive WQE fetches and flushes");
    $display("tb_rsp_seq: receive WQE fetches %0d, flushed receive WQEs %0d", seen_rq_fetch,
             seen_rq_flush);

    // Bring the tickets near their wrap on one fresh QP, then leave them unknown across it
    $display("tb_rsp_seq: placement tickets near the wrap");
    reopen(100, 24'h200000);
    for (int remaining = (1 << TICKET_W) - 20 - int'(u_dut.u_track.ticket_q); remaining > 8;
         remaining = (1 << TICKET_W) - 20 - int'(u_dut.u_track.ticket_q)) begin
      for (; remaining > 0; remaining -= 64) message(100, (remaining < 64) ? remaining : 64, 0);
      run_until_idle("tickets near the wrap");
    end
    $display("tb_rsp_seq: next ticket %0d", u_dut.u_track.ticket_q);
    ticket_room_step(100, 80);

    // Translation failures on more QPs than a short list holds
    failure_storm(16, 8);
    failure_storm(32, 64);
    ticket_room_step(100, 80);

    $display("tb_rsp_seq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rsp_seq: failures");
    $finish;
  end

  // Hold the known ticket behind a WRITE with immediate, so its completion blocks the
  // completion queue and with it the walk of flushed receive WQEs. Write errors on QPs with
  // posted receive WQEs must still execute, each leaving one flush in the queue.
  task automatic write_errors_flush_behind_held_completion(int errors);
    localparam int FIRST_QP = 100;
    int executed;
    $display("tb_rsp_seq: %0d write errors flushing receive queues behind a held completion",
             errors);
    load_contexts(24'h006000);
    storm_known = u_dut.u_track.ticket_q;
    known_held = 1;
    message(0, 1, 1);
    for (int i = 0; i < 100; i++) step();
    check(u_dut.cpl_fill != 0, "the WRITE's completion waits for its ticket");

    // Offer the write errors, four posted WQEs each
    for (int q = FIRST_QP; q < FIRST_QP + errors; q++) begin
      rsp_mem[q].rq_producer = 16'd4;
      script.push_back(write_error(q));
    end
    for (int i = 0; i < 20 * errors && script.size() != 0; i++) step();
    for (int i = 0; i < 100; i++) step();

    // Count the errors that executed with the completion still held
    executed = 0;
    for (int q = FIRST_QP; q < FIRST_QP + errors; q++) executed += int'(rsp_mem[q].error);
    $display("tb_rsp_seq: %0d of %0d write errors executed, %0d flushes queued, execute ready %0b",
             executed, errors, u_dut.u_recv_exec.flush_fill, exec_queue_ready);
    check(executed == errors, $sformatf(
          "%0d of %0d write errors executed while a completion waited for its ticket", executed,
          errors));

    // Release the ticket and let every flushed WQE complete
    known_held = 0;
    run_until_idle("write errors flushing receive queues");
  endtask

  // Bring a QP left in error back to READY at a fresh ePSN
  task automatic reopen(int q, logic [PSN_W-1:0] epsn);
    cfg_mem[q].state = QPS_READY;
    rsp_mem[q] = '0;
    rsp_mem[q].epsn = epsn;
    sender_psn[q] = epsn;
  endtask

  // WRITEs arrive at p+1, p, p+2 and p+3, and p+2 fails its region check
  // while the advance over p and p+1 is still due. The refusal waits until
  // p+2 comes back at ePSN, and its access NAK then acknowledges p and p+1.
  task automatic refusal_ahead_held();
    int q;
    int access_before;
    int dropped_before;
    logic [PSN_W-1:0] first;
    $display("tb_rsp_seq: refusal ahead of ePSN with a bitmap held");
    q = QPS;
    first = sender_psn[q];
    access_before = model_count[C_ACCESS];
    dropped_before = model_count[C_NO_BITMAP];
    advance_percent = 0;
    packet(q, first + 1, OP_WRITE_ONLY, 1, 1);
    packet(q, first, OP_WRITE_ONLY, 1, 1);
    packet(q, first + 2, OP_WRITE_ONLY, 1, 1, 1, 0, 1);
    packet(q, first + 3, OP_WRITE_ONLY, 1, 1);
    while (script.size() != 0 || exec_valid) step();
    repeat (20) step();
    check(!rsp_mem[q].error && model_count[C_ACCESS] == access_before &&
          model_count[C_NO_BITMAP] == dropped_before + 1,
          "refusal ahead of ePSN dropped without an error");

    // Let ePSN reach the refused PSN, then send it again
    advance_percent = 70;
    run_until_idle("refusal ahead, advance to the hole");
    check(rsp_mem[q].epsn == first + 2 && rsp_mem[q].bitmap_valid && !rsp_mem[q].error,
          "ePSN stops at the refused PSN");
    packet(q, first + 2, OP_WRITE_ONLY, 1, 1, 1, 0, 1);
    run_until_idle("refusal at ePSN");
    check(rsp_mem[q].error && !rsp_mem[q].bitmap_valid && model_count[C_ACCESS] == access_before + 1,
          "QP in error once the refused PSN arrives at ePSN, bitmap given back");
    reopen(q, first + 4);
  endtask

  // A READ too long for the MTU arrives ahead of ePSN with no bitmap held.
  // It draws a sequence NAK, and the invalid-request NAK comes only when it
  // arrives again at ePSN.
  task automatic refusal_ahead_alone();
    int q;
    int access_before;
    logic [PSN_W-1:0] first;
    $display("tb_rsp_seq: refusal ahead of ePSN with no bitmap");
    q = QPS;
    first = sender_psn[q];
    access_before = model_count[C_ACCESS];
    read_request(q, first + 1, MLEN_W'(32'h0020_0000));
    run_until_idle("refusal ahead, sequence NAK");
    check(!rsp_mem[q].error && !rsp_mem[q].bitmap_valid && rsp_mem[q].nak_sent &&
          model_count[C_ACCESS] == access_before, "refused READ ahead of ePSN draws a sequence NAK");

    // Fill the hole, then the refused READ arrives at ePSN
    packet(q, first, OP_WRITE_ONLY, 1, 0);
    read_request(q, first + 1, MLEN_W'(32'h0020_0000));
    run_until_idle("refused READ at ePSN");
    check(rsp_mem[q].error && rsp_mem[q].epsn == first + 1 && model_count[C_ACCESS] == access_before + 1,
          "invalid-request NAK once the READ arrives at ePSN");
    reopen(q, first + 2);
  endtask

endmodule
