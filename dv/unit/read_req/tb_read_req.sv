// Outstanding-request table testbench

module tb_read_req;
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int RANDOM_STEPS = 6000;
  localparam int QPS = 8;

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME           ("tb_read_req"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // DUT ports
  logic                             offer_valid;
  logic           [     RTAG_W-1:0] offer_tag;
  logic                             alloc_valid;
  ort_alloc_t                       alloc;
  logic                             target_valid;
  ort_target_t                      target;
  logic                             event_valid;
  logic                             event_ready;
  ort_event_t                       event_in;
  logic                             lookup_valid;
  logic                             lookup_ready;
  ort_lookup_t                      lookup;
  logic                             kill_valid;
  logic                             kill_keep;
  logic           [      QPN_W-1:0] kill_qpn;
  logic                             cpl_valid;
  ort_cpl_t                         cpl;
  logic                             cpl_hit;
  logic           [            7:0] cpl_opcode;
  ort_probe_t                       probe;
  ort_probe_hit_t                   probe_hit;
  ort_lookup_t                      job_probe;
  logic                             job_open;
  logic                             place_valid;
  logic                             place_ready;
  ort_place_t                       place;
  logic                             place_cancel;
  logic                             done_valid;
  logic           [      ORT_W-1:0] done_entry;
  logic           [            7:0] done_status;
  logic                             report_valid;
  logic                             report_ready;
  ort_report_t                      report;
  logic                             range_valid;
  logic                             range_ready;
  ort_range_t                       range;
  logic           [     RTAG_W-1:0] open_tag;
  logic                             open;
  logic                             framer_open;
  logic                             check_valid;
  logic           [     RTAG_W-1:0] check_tag;
  logic           [           31:0] check_offset;
  logic                             check_have;
  logic                             stale;
  logic                             job_busy;
  logic           [        ORT_W:0] free_count;
  logic                             init_done;
  logic                             range_done_valid;
  logic           [      ORT_W-1:0] range_done_entry;
  logic                             hold_done_valid;
  logic           [ORDER_SEQ_W-1:0] hold_done_seq;

  gdr_read_req u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .rdreq_sched_alloc_valid    (offer_valid),
      .rdreq_sched_alloc_tag      (offer_tag),
      .sched_rdreq_alloc_valid    (alloc_valid),
      .sched_rdreq_alloc          (alloc),
      .sched_rdreq_target_valid   (target_valid),
      .sched_rdreq_target         (target),
      .retx_rdreq_event_valid     (event_valid),
      .retx_rdreq_event_ready     (event_ready),
      .retx_rdreq_event           (event_in),
      .retx_rdreq_lookup_valid    (lookup_valid),
      .retx_rdreq_lookup_ready    (lookup_ready),
      .retx_rdreq_lookup          (lookup),
      .retx_rdreq_probe           (probe),
      .rdreq_retx_probe           (probe_hit),
      .retx_rdreq_job_probe       (job_probe),
      .rdreq_retx_job_open        (job_open),
      .rdreq_retx_job_busy        (job_busy),
      .retx_rdreq_range_done_valid(range_done_valid),
      .retx_rdreq_range_done_entry(range_done_entry),
      .rdreq_sched_hold_done_valid(hold_done_valid),
      .rdreq_sched_hold_done_seq  (hold_done_seq),
      .retx_rdreq_kill_valid      (kill_valid),
      .retx_rdreq_kill_keep       (kill_keep),
      .retx_rdreq_kill_qpn        (kill_qpn),
      .retx_rdreq_cpl_valid       (cpl_valid),
      .retx_rdreq_cpl             (cpl),
      .rdreq_retx_cpl_hit         (cpl_hit),
      .rdreq_retx_cpl_opcode      (cpl_opcode),
      .rdreq_place_req_valid      (place_valid),
      .rdreq_place_req_ready      (place_ready),
      .rdreq_place_req            (place),
      .rdreq_place_req_cancel     (place_cancel),
      .place_rdreq_done_valid     (done_valid),
      .place_rdreq_done_entry     (done_entry),
      .place_rdreq_done_status    (done_status),
      .rdreq_retx_report_valid    (report_valid),
      .rdreq_retx_report_ready    (report_ready),
      .rdreq_retx_report          (report),
      .rdreq_sched_range_valid    (range_valid),
      .rdreq_sched_range_ready    (range_ready),
      .rdreq_sched_range          (range),
      .sched_rdreq_open_tag       (open_tag),
      .rdreq_sched_open           (open),
      .framer_rdreq_open_tag      (open_tag),
      .rdreq_framer_open          (framer_open),
      .sched_rdreq_check_valid    (check_valid),
      .sched_rdreq_check_tag      (check_tag),
      .sched_rdreq_check_offset   (check_offset),
      .rdreq_sched_check_have     (check_have),
      .rdreq_regs_stale           (stale),
      .rdreq_free_count           (free_count),
      .rdreq_init_done            (init_done)
  );

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
      if (failed > 20) $fatal(1, "tb_read_req: too many failures");
    end
  endfunction

  // ---------------------------------------------------------------------
  // Reference model of the requests
  // ---------------------------------------------------------------------

  typedef struct {
    int         qpn;
    int         psn;
    bit         atomic;
    int         shift;
    int         last;
    int         len;
    longint     start;
    longint     vaddr;
    int         lkey;
    int         pd;
    int         wqe;
    int         entry;
    int         gen;
    bit [255:0] claimed;
    bit [255:0] asked;
    int         committed;
    int         pending;
    bit         killed;
    bit         failed;
    bit         complete;
    int         status;
    bit         settled;
    bit         reported;
    longint     alloc_cycle;
    int         opcode;
    bit         wqe_last;
    bit         held;
    bit         released;
    longint     release_cycle;
    bit         acked;
    longint     acked_cycle;
    bit         resend;
    bit         swept;
    longint     swept_cycle;
    bit         drawn;
    longint     drawn_cycle;
  } request_t;

  typedef struct {
    int         rid;
    ort_range_t range;
  } expect_range_t;

  typedef struct {
    int rid;
    bit optional;
  } expect_report_t;

  request_t       requests        [          $];
  int             holder          [ORT_ENTRIES];
  int             last_gen        [ORT_ENTRIES];
  ort_place_t     expect_place    [          $];
  int             expect_place_rid[          $];
  expect_range_t  expect_ranges   [          $];
  expect_report_t expect_reports  [          $];
  int             model_stale;
  int             dut_stale;
  int             next_psn        [        QPS];
  bit             qp_dead         [        QPS];
  int             next_cell;
  longint         quiet_until;
  longint         last_accept;

  // WQE opcode and last-request flag of the next allocation
  int             alloc_opcode;
  bit             alloc_last;
  int             alloc_wqe;

  // Open HEAD of each QP in the model
  bit             open_valid      [        QPS];
  bit             open_accepted   [        QPS];
  int             open_rid        [        QPS];
  int             open_index      [        QPS];

  // Placements waiting for their done
  int             inflight_rid    [          $];
  int             inflight_entry  [          $];
  longint         inflight_due    [          $];

  function automatic int mtu_code(int shift);
    return shift - 10;
  endfunction

  function automatic bit live_request_of(request_t r);
    return !r.killed && !r.failed && !r.complete;
  endfunction

  function automatic bit live_request(int rid);
    return !requests[rid].killed && !requests[rid].failed && !requests[rid].complete;
  endfunction

  // An incomplete request that an ACK passed sends ranges only for a sweep or its last response
  function automatic bit withdrawn_of(request_t r);
    return r.acked && !r.complete && !r.swept && !r.drawn;
  endfunction

  // An expected range whose responses all arrived or were asked for by another range
  function automatic bit range_answered(expect_range_t e);
    request_t r;
    r = requests[e.rid];
    for (
        longint b = e.range.offset;
        b < longint'(e.range.offset) + e.range.len;
        b += (longint'(1) << r.shift)
    ) begin
      if (!r.claimed[b>>r.shift] && !r.asked[b>>r.shift]) return 0;
    end
    return 1;
  endfunction

  // Expect a report once a request is settled and its writes are done
  function automatic void settle(int rid);
    request_t r;
    r = requests[rid];
    if (r.settled || r.pending != 0 || !(r.complete || r.failed || r.killed)) return;
    requests[rid].settled = 1;
    if (!r.killed) expect_reports.push_back('{rid: rid, optional: 0});

    // A request that completed OK waits for its ACK, and the last request of a WQE then for
    // the WQE's completion entry
    if (!r.killed && !r.failed && r.wqe_last && r.acked) requests[rid].held = 1;
  endfunction

  // A request that completed OK and waits for the ACK covering its PSN
  function automatic bit waiting_now(int rid);
    request_t r;
    r = requests[rid];
    return r.settled && !r.failed && !r.killed && !r.acked;
  endfunction

  // The QP's acknowledged PSN passes every request of the QP before it
  function automatic void model_acked(int qpn, logic [PSN_W-1:0] acked);
    foreach (requests[rid]) begin
      request_t r;
      r = requests[rid];
      if (r.qpn != qpn || r.acked || holder[r.entry] != rid) continue;
      if (!gdr_psn_before(PSN_W'(r.psn), acked)) continue;
      requests[rid].acked = 1;
      requests[rid].acked_cycle = cycle;
      if (r.settled && !r.failed && !r.killed && r.wqe_last) requests[rid].held = 1;
    end
  endfunction

  function automatic bit held_now(int rid);
    return requests[rid].held && !requests[rid].released;
  endfunction

  // A failed request stays in the table, open, until its QP is killed
  function automatic bit failed_kept(int rid);
    return requests[rid].settled && requests[rid].failed && !requests[rid].killed;
  endfunction

  // Expect one range of a request, in bytes from the request start
  function automatic void expect_range(int rid, longint offset, longint len);
    request_t r;
    expect_range_t e;
    r = requests[rid];
    e.rid = rid;
    e.range.qpn = QPN_W'(r.qpn);
    e.range.psn = PSN_W'(r.psn);
    e.range.tag = {18'd0, 8'(r.gen), 6'(r.entry)};
    e.range.wqe_index = WQE_IDX_W'(r.wqe);
    e.range.kind = r.atomic ? ORT_ATOMIC : ORT_READ;
    e.range.start = MLEN_W'(r.start);
    e.range.offset = 32'(offset);
    e.range.len = 32'(len);
    expect_ranges.push_back(e);
  endfunction

  // Expect the missing runs of a request, in offset order
  function automatic void expect_walk(int rid);
    request_t r;
    int index;
    r = requests[rid];
    index = 0;
    while (index <= r.last) begin
      if (r.claimed[index]) begin
        index++;
      end else begin
        int first;
        longint end_bytes;
        first = index;
        while (index <= r.last && !r.claimed[index]) index++;
        end_bytes = longint'(index) << r.shift;
        if (end_bytes > r.len) end_bytes = r.len;
        expect_range(rid, longint'(first) << r.shift, end_bytes - (longint'(first) << r.shift));
      end
    end
  endfunction

  function automatic int response_len(int rid, int index);
    request_t r;
    r = requests[rid];
    if (r.atomic) return 0;
    if (index < r.last) return 1 << r.shift;
    return r.len - (r.last << r.shift);
  endfunction

  function automatic void commit(int rid, int index);
    requests[rid].claimed[index] = 1;
    requests[rid].committed++;
    if (index == requests[rid].last && !requests[rid].drawn) begin
      requests[rid].drawn = 1;
      requests[rid].drawn_cycle = cycle;
    end
    if (requests[rid].committed == requests[rid].last + 1) begin
      requests[rid].complete = 1;
    end else if (index == requests[rid].last) begin
      expect_walk(rid);
    end
  endfunction

  function automatic void expect_placement(int rid, ort_event_t ev, bit accept);
    ort_place_t p;
    p = '0;
    p.kind = accept ? PL_PLACE : PL_DROP;
    p.qpn = ev.qpn;
    p.head_cell = ev.head_cell;
    p.pay_offset = ev.pay_offset;
    p.pay_len = ev.pay_len;
    if (accept) begin
      request_t r;
      r = requests[rid];
      p.atomic = r.atomic;
      p.entry = ORT_W'(r.entry);
      p.vaddr = r.vaddr + longint'(ev.offset);
      p.key = r.lkey;
      p.pd = PD_W'(r.pd);
      if (r.atomic) p.data = ev.orig;
      requests[rid].pending++;
    end
    expect_place.push_back(p);
    expect_place_rid.push_back(accept ? rid : -1);
  endfunction

  // Apply one accepted event to the model
  function automatic void model_event(ort_event_t ev);
    int entry;
    int gen;
    int rid;
    bit ok;
    bit shape;
    int index;
    bit claimed;
    entry = int'(ev.tag[ORT_W-1:0]);
    gen = int'(ev.tag[ORT_W+:ORT_GEN_W]);
    rid = holder[entry];
    ok = (rid >= 0) && ev.live && (ev.tag[RTAG_W-1:ORT_TAG_USED_W] == 0);
    if (ok) begin
      ok = (requests[rid].gen == gen) && (requests[rid].qpn == int'(ev.qpn)) &&
          (requests[rid].psn == int'(ev.psn)) && !requests[rid].killed &&
          !requests[rid].failed;
    end
    shape   = 0;
    index   = 0;
    claimed = 0;
    if (ok) begin
      request_t r;
      r = requests[rid];
      if (ev.opcode == OP_READ_RESP && !r.atomic) begin
        index = int'(ev.offset >> r.shift);
        shape = ((ev.offset & ((32'd1 << r.shift) - 1)) == 0) && (index <= r.last) &&
            (int'(ev.pay_len) == response_len(rid, index));
      end else if (ev.opcode == OP_ATOMIC_RESP && r.atomic) begin
        shape = (ev.offset == 0);
      end
      if (shape) claimed = r.claimed[index];
    end
    unique case (ev.kind)
      RXE_HEAD: begin
        bit accept;
        accept = ok && shape && !claimed && (ev.opcode == OP_READ_RESP);
        expect_placement(rid, ev, accept);
        if (accept) requests[rid].claimed[index] = 1;
        if (ev.live && !accept) model_stale++;
        check(!open_valid[ev.qpn], "model: HEAD inside an open response of its QP");
        open_valid[ev.qpn] = 1;
        open_accepted[ev.qpn] = accept;
        open_rid[ev.qpn] = rid;
        open_index[ev.qpn] = index;
      end
      RXE_TAIL: begin
        check(open_valid[ev.qpn], "model: TAIL without HEAD");
        if (open_accepted[ev.qpn]) begin
          if (ev.good) commit(open_rid[ev.qpn], open_index[ev.qpn]);
          else requests[open_rid[ev.qpn]].claimed[open_index[ev.qpn]] = 0;
        end
        open_valid[ev.qpn] = 0;
      end
      default: begin
        bit accept;
        accept = ok && shape && !claimed && ev.good;
        if (ev.opcode == OP_READ_RESP || accept) expect_placement(rid, ev, accept);
        if (accept) commit(rid, index);
        if (ev.live && ev.good && !accept) model_stale++;
      end
    endcase
  endfunction

  function automatic void model_lookup(int qpn, int psn);
    foreach (requests[rid]) begin
      request_t r;
      r = requests[rid];
      if (r.qpn != qpn || r.psn != psn || holder[r.entry] != rid) continue;
      if (live_request(rid)) begin
        expect_walk(rid);
      end else if (r.complete && !r.killed && !r.failed && !r.acked) begin
        // Sent again whole, since no ACK covers it yet
        expect_range(rid, 0, r.len);
        requests[rid].resend = 1;
      end
    end
  endfunction

  function automatic void model_kill(int qpn, bit keep);
    foreach (requests[rid]) begin
      // A held request stays for the flush run when kept, and is freed otherwise
      if (requests[rid].qpn == qpn && held_now(rid)) begin
        if (!keep) begin
          requests[rid].released = 1;
          requests[rid].release_cycle = cycle;
        end
      end else if (requests[rid].qpn == qpn && !requests[rid].killed) begin
        // A request already settled may have retired and reported before the kill
        foreach (expect_reports[i]) begin
          if (expect_reports[i].rid == rid) expect_reports[i].optional = 1;
        end
        requests[rid].killed = 1;
        settle(rid);
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Output monitors
  // ---------------------------------------------------------------------

  int range_psns[$];
  bit place_stall;
  bit place_hold;
  bit report_stall;
  bit range_stall;
  bit range_hold;
  int place_seen;
  int report_seen;
  int range_seen;

  function automatic bit same_place(ort_place_t a, ort_place_t b);
    if (a.kind != b.kind || a.qpn != b.qpn || a.head_cell != b.head_cell ||
        a.pay_offset != b.pay_offset || a.pay_len != b.pay_len)
      return 0;
    if (a.kind == PL_DROP) return 1;
    if (a.atomic != b.atomic || a.entry != b.entry || a.vaddr != b.vaddr || a.key != b.key ||
        a.pd != b.pd)
      return 0;
    return !a.atomic || (a.data == b.data);
  endfunction

  always @(posedge clk) begin
    if (rst_n && stale) dut_stale++;

    // Placement requests, in event order
    if (rst_n && place_valid && place_ready) begin
      place_seen++;
      if (expect_place.size() == 0) begin
        check(0, "placement request with none expected");
      end else begin
        ort_place_t e;
        int rid;
        e   = expect_place.pop_front();
        rid = expect_place_rid.pop_front();

        // A placement of a killed request may be cancelled, and no done comes back
        if (place_cancel) begin
          check(e.kind == PL_PLACE && rid >= 0 && requests[rid].killed, $sformatf(
                "placement %0d cancelled but its request was not killed", place_seen));
        end
        if (e.kind == PL_PLACE && rid >= 0 && requests[rid].killed && place_cancel) begin
          requests[rid].pending--;
          settle(rid);
          rid = -1;
        end
        check(same_place(place, e), $sformatf(
              "placement %0d: got kind %0d cell %0d len %0d vaddr %h, expected kind %0d cell %0d len %0d vaddr %h",
              place_seen,
              place.kind,
              place.head_cell,
              place.pay_len,
              place.vaddr,
              e.kind,
              e.head_cell,
              e.pay_len,
              e.vaddr
              ));
        if (place.kind == PL_PLACE && rid >= 0) begin
          inflight_rid.push_back(rid);
          inflight_entry.push_back(int'(place.entry));
          inflight_due.push_back(cycle + 2 + longint'($urandom_range(0, 30)));
        end
      end
    end

    // Reports, in any order among those expected
    if (rst_n && report_valid && report_ready) begin
      int found;
      report_seen++;
      found = -1;
      foreach (expect_reports[i]) begin
        request_t r;
        r = requests[expect_reports[i].rid];
        if (found < 0 && r.qpn == int'(report.qpn) && r.psn == int'(report.psn)) found = i;
      end
      if (found < 0) begin
        check(0, $sformatf("report of QPN %0d PSN %0d not expected", report.qpn, report.psn));
      end else begin
        request_t r;
        r = requests[expect_reports[found].rid];
        check(int'(report.status) == (r.failed ? r.status : int'(CQS_OK)), $sformatf(
              "report of QPN %0d PSN %0d: status %0d", report.qpn, report.psn, report.status));
        requests[expect_reports[found].rid].reported = 1;
        expect_reports.delete(found);
      end
    end

    // Every range lies inside an expected one. A walk deferred while the range queue was full
    // runs later, so ranges may come out of trigger order and leave out responses that
    // arrived meanwhile, and two deferred walks of one request give one walk.
    if (rst_n && range_valid && !u_dut.walk_pending[range.tag[ORT_W-1:0]])
      check(0, "a range waits while the table reports no walk of its entry");
    if (rst_n && range_valid && range_ready) begin
      int found;
      range_seen++;
      range_psns.push_back(int'(range.psn));
      found = -1;
      foreach (expect_ranges[i]) begin
        ort_range_t e;
        e = expect_ranges[i].range;
        if (found < 0 && e.qpn == range.qpn && e.psn == range.psn && e.tag == range.tag &&
            e.wqe_index == range.wqe_index && e.kind == range.kind && e.start == range.start &&
            range.offset >= e.offset && range.len != 0 &&
            longint'(range.offset) + range.len <= longint'(e.offset) + e.len) begin
          found = i;
        end
      end
      check(found >= 0, $sformatf(
            "range of QPN %0d PSN %0d offset %0d len %0d not expected",
            range.qpn,
            range.psn,
            range.offset,
            range.len
            ));
      if (found >= 0) begin
        int rid;
        rid = expect_ranges[found].rid;
        for (
            longint b = range.offset;
            b < longint'(range.offset) + range.len;
            b += (longint'(1) << requests[rid].shift)
        ) begin
          requests[rid].asked[b>>requests[rid].shift] = 1'b1;
        end
        expect_ranges.delete(found);
      end
    end
  end

  // Apply random backpressure on the outputs
  always @(posedge clk) begin
    place_stall  <= ($urandom_range(0, 3) == 0);
    report_stall <= ($urandom_range(0, 3) == 0);
    range_stall  <= ($urandom_range(0, 3) == 0);
  end

  assign place_ready  = !place_stall && !place_hold;
  assign report_ready = !report_stall;
  assign range_ready  = !range_stall && !range_hold;

  // ---------------------------------------------------------------------
  // Places in the job order: pipeline B executes every taken range after a
  // delay, in order, and each lookup's place is let go once, after the
  // ranges that fill it have executed
  // ---------------------------------------------------------------------

  logic   [ORDER_SEQ_W-1:0] hold_next;
  bit                       holds_open   [int];
  int                       hold_flight  [int];
  int                       exec_entry   [$];
  int                       exec_seq     [$];
  longint                   exec_due     [$];
  int                       holds_closed;
  int                       hold_fills;

  function automatic void open_hold();
    holds_open[int'(hold_next)] = 1;
    hold_next = hold_next + 1'b1;
  endfunction

  function automatic int first_open_hold();
    int seq;
    if (holds_open.first(seq)) return seq;
    return -1;
  endfunction

  always @(posedge clk) begin
    range_done_valid <= 1'b0;

    // Execute the oldest range that is due
    if (rst_n && exec_entry.size() != 0 && exec_due[0] <= cycle) begin
      range_done_valid <= 1'b1;
      range_done_entry <= ORT_W'(exec_entry[0]);
      if (exec_seq[0] >= 0) hold_flight[exec_seq[0]]--;
      void'(exec_entry.pop_front());
      void'(exec_seq.pop_front());
      void'(exec_due.pop_front());
    end

    // Follow each taken range to its execute stage
    if (rst_n && range_valid && range_ready) begin
      int     seq;
      longint due;
      seq = -1;
      if (range.hold.valid) begin
        seq = int'(range.hold.seq);
        hold_fills++;
        check(
            holds_open.exists(seq), $sformatf(
            "range of QPN %0d PSN %0d fills place %0d, which is not held", range.qpn, range.psn, seq
            ));
        if (!hold_flight.exists(seq)) hold_flight[seq] = 0;
        hold_flight[seq]++;
      end
      due = cycle;
      if (exec_due.size() != 0 && exec_due[$] > due) due = exec_due[$];
      exec_entry.push_back(int'(range.tag[ORT_W-1:0]));
      exec_seq.push_back(seq);
      exec_due.push_back(due + 1 + longint'($urandom_range(0, 12)));
    end

    // Check every place let go
    if (rst_n && hold_done_valid) begin
      int seq;
      seq = int'(hold_done_seq);
      check(holds_open.exists(seq), $sformatf("place %0d let go, which is not held", seq));
      check(!hold_flight.exists(seq) || hold_flight[seq] == 0, $sformatf(
            "place %0d let go with ranges that fill it not yet executed", seq));
      check(!(range_valid && range.hold.valid && int'(range.hold.seq) == seq), $sformatf(
            "place %0d let go while a range that fills it is offered", seq));
      holds_open.delete(seq);
      holds_closed++;
    end
  end

  // ---------------------------------------------------------------------
  // Placement model: each write is done after a random delay
  // ---------------------------------------------------------------------

  bit allow_errors;
  int force_error_rid = -1;

  always @(posedge clk) begin
    done_valid <= 1'b0;
    if (rst_n && inflight_rid.size() != 0) begin
      int pick;
      pick = $urandom_range(0, inflight_rid.size() - 1);
      if (inflight_due[pick] <= cycle) begin
        bit error;
        int rid;
        rid = inflight_rid[pick];
        error = (rid == force_error_rid) || allow_errors && (requests[rid].qpn != 0) &&
            ($urandom_range(0, 9) == 0) && (cycle > quiet_until) && (cycle > last_accept + 3) &&
            !event_valid && !lookup_valid;
        begin
          done_valid  <= 1'b1;
          done_entry  <= ORT_W'(inflight_entry[pick]);
          done_status <= error ? CQS_DMA_ERROR : CQS_OK;
          requests[rid].pending--;
          if (error && !requests[rid].failed) begin
            requests[rid].failed = 1;
            requests[rid].status = CQS_DMA_ERROR;
            quiet_until = cycle + 3;
          end
          settle(rid);
          inflight_rid.delete(pick);
          inflight_entry.delete(pick);
          inflight_due.delete(pick);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Probe model: a request is open from its allocation until it retires or
  // its QP is killed. Between the model's settle and the report the table may
  // answer either way.
  // ---------------------------------------------------------------------

  longint last_kill_cycle = -10;
  int     probe_checks = 0;
  bit     auto_ack = 1;
  int     force_ack_rid = -1;

  function automatic int psn_distance(int psn, logic [PSN_W-1:0] base);
    return int'(PSN_W'(PSN_W'(psn) - base));
  endfunction

  always @(negedge clk) begin
    if (rst_n && init_done && requests.size() != 0) begin
      int             pick;
      int             oldest;
      int             span;
      int             ack_rid;
      ort_probe_hit_t must;
      ort_probe_hit_t may;
      pick = $urandom_range(0, requests.size() - 1);

      // Acknowledge a complete request as pipeline B would, through a probe of a live QP
      ack_rid = -1;
      if (auto_ack) begin
        foreach (requests[i]) begin
          if (ack_rid < 0 && requests[i].complete && !requests[i].acked && !requests[i].killed &&
              holder[requests[i].entry] == i && requests[i].alloc_cycle < cycle)
            ack_rid = i;
        end
      end
      if (force_ack_rid >= 0) begin
        ack_rid = force_ack_rid;
        force_ack_rid = -1;
      end
      if (ack_rid >= 0) pick = ack_rid;
      probe.live = (ack_rid >= 0);
      probe.qpn = QPN_W'(requests[pick].qpn);
      probe.base = PSN_W'(requests[pick].psn) - PSN_W'($urandom_range(0, 3));

      // Take the base below every open request of the QP, as the walker keeps it
      span = 0;
      foreach (requests[i]) begin
        if (requests[i].qpn == requests[pick].qpn && !requests[i].killed &&
            !requests[i].reported) begin
          oldest = psn_distance(requests[i].psn, probe.base);
          if (oldest >= (1 << (PSN_W - 1))) probe.base = PSN_W'(requests[i].psn);
        end
      end
      foreach (requests[i]) begin
        if (requests[i].qpn == requests[pick].qpn && !requests[i].killed &&
            !requests[i].reported && psn_distance(
                requests[i].psn, probe.base
            ) > span)
          span = psn_distance(requests[i].psn, probe.base);
      end
      probe.job   = probe.base + PSN_W'($urandom_range(0, 8));
      probe.acked = probe.base + PSN_W'($urandom_range(0, 8));
      if (ack_rid >= 0) probe.acked = PSN_W'(requests[ack_rid].psn + 1);
      #1;
      must = '0;
      may = '0;
      may.walking = 1'b1;
      foreach (requests[i]) begin
        request_t r;
        bit       sure;
        bit       maybe;
        bit       waits;
        int       d;
        r = requests[i];
        if (r.qpn != int'(probe.qpn)) continue;
        d = psn_distance(r.psn, probe.base);
        sure = !r.killed && (!r.settled || r.failed) && (r.alloc_cycle < cycle);
        maybe = (!r.reported || r.failed) && (!r.killed || cycle <= last_kill_cycle + 1);

        // A request that completed OK stays a job's until its ACK, but is no longer open
        waits = r.settled && !r.failed && (!r.killed || cycle <= last_kill_cycle + 1) &&
            (!r.acked || cycle <= r.acked_cycle + 1);
        for (int k = 0; k < PROBE_PSNS; k++) begin
          if (d == k) begin
            must.block[k] |= sure;
            may.block[k] |= maybe;
          end
        end
        if (d == psn_distance(int'(probe.job), probe.base)) begin
          must.job |= sure || (waiting_now(i) && r.alloc_cycle < cycle);
          may.job |= maybe || waits;
        end
        if (d < psn_distance(int'(probe.acked), probe.base)) begin
          must.below |= sure;
          may.below |= maybe;
        end
        must.any |= sure;
        may.any |= maybe;
        // A released request leaves the table a few cycles after its completion or kill
        may.held |= held_now(i) || (r.held && cycle <= r.release_cycle + 3) || waits;
      end
      if (span < 256) begin
        probe_checks++;
        check((must & ~probe_hit) == '0 && (probe_hit & ~may) == '0, $sformatf(
              "probe of QPN %0d base %0d: %b, model at least %b, at most %b",
              probe.qpn,
              probe.base,
              probe_hit,
              must,
              may
              ));
      end
      if (ack_rid >= 0) model_acked(requests[ack_rid].qpn, probe.acked);
    end
  end

  // Open answer by tag: a live request is open, and a retired one never is
  int open_checks = 0;
  int withdrawn_checks = 0;

  always @(negedge clk) begin
    if (rst_n && init_done && requests.size() != 0) begin
      request_t r;
      bit       sure_open;
      bit       unsure;
      r = requests[$urandom_range(0, requests.size()-1)];
      open_tag = {18'd0, 8'(r.gen), 6'(r.entry)};
      #1;
      sure_open = live_request_of(r) && (r.alloc_cycle < cycle) && (cycle > last_kill_cycle + 1);
      unsure = (r.acked && cycle <= r.acked_cycle + 1) || (r.drawn && cycle <= r.drawn_cycle + 8) ||
          (r.swept && cycle <= r.swept_cycle + 8);
      if (sure_open && withdrawn_of(r)) begin
        sure_open = 0;
        withdrawn_checks++;
      end
      if ((live_request_of(r) || r.reported) && !r.resend && !unsure) begin
        open_checks++;
        check(open == sure_open, $sformatf(
              "open answer for entry %0d generation %0d of QPN %0d PSN %0d is %0b (acked %0b at %0d, swept %0b, drawn %0b, table %0b%0b%0b)",
              r.entry, r.gen, r.qpn, r.psn, open, r.acked, r.acked_cycle, r.swept, r.drawn,
              u_dut.acked_q[r.entry], u_dut.swept_q[r.entry], u_dut.drawn_q[r.entry]));
        check(framer_open == open, "the framer's open answer matches the range check's");
      end
    end
  end

  // ---------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------

  task automatic wait_quiet();
    while (cycle <= quiet_until) @(posedge clk);
  endtask

  // Take the offered entry for a new request, or return -1 when none is offered
  task automatic new_request(int qpn, bit atomic, int shift, int len, output int rid);
    request_t r;
    ort_tag_t tag;
    @(negedge clk);
    if (!offer_valid) begin
      rid = -1;
      return;
    end
    tag = ort_tag_t'(offer_tag);
    check(holder[tag.entry] < 0 || (requests[holder[tag.entry]].settled && !held_now(
          holder[tag.entry]) && !failed_kept(holder[tag.entry]) && !waiting_now(holder[tag.entry])),
          $sformatf("entry %0d offered while held", tag.entry));
    if (last_gen[tag.entry] >= 0) begin
      check(
          int'(tag.gen) == ((last_gen[tag.entry] + 1) % 256), $sformatf(
          "entry %0d offered with generation %0d after %0d", tag.entry, tag.gen, last_gen[tag.entry]
          ));
    end
    r = '{default: 0};
    r.qpn = qpn;
    r.psn = next_psn[qpn];
    next_psn[qpn] = (next_psn[qpn] + 1 + $urandom_range(0, 3)) % (1 << PSN_W);
    r.atomic = atomic;
    r.shift = shift;
    r.len = atomic ? ATOMIC_BYTES : len;
    r.last = atomic ? 0 : ((len == 0) ? 0 : (len - 1) >> shift);
    r.start = longint'($urandom_range(0, 7)) << (shift + 8);
    r.vaddr = {$urandom, $urandom} & 64'h0000_7fff_ffff_fff8;
    r.lkey = $urandom;
    r.pd = $urandom_range(0, 65535);
    r.wqe = (alloc_wqe >= 0) ? alloc_wqe : $urandom_range(0, 65535);
    r.entry = tag.entry;
    r.gen = tag.gen;
    r.alloc_cycle = cycle;
    r.opcode = alloc_opcode;
    r.wqe_last = alloc_last;
    requests.push_back(r);
    rid = requests.size() - 1;
    holder[tag.entry] = rid;
    last_gen[tag.entry] = tag.gen;
    alloc_valid = 1'b1;
    alloc.qpn = QPN_W'(qpn);
    alloc.psn = PSN_W'(r.psn);
    alloc.wqe_index = WQE_IDX_W'(r.wqe);
    alloc.kind = atomic ? ORT_ATOMIC : ORT_READ;
    alloc.mtu = 8'(mtu_code(shift));
    alloc.last_index = RESP_IDX_W'(r.last);
    alloc.len = REQ_LEN_W'(r.len);
    alloc.start = MLEN_W'(r.start);
    alloc.opcode = 8'(r.opcode);
    alloc.wqe_last = r.wqe_last;
    @(negedge clk);
    alloc_valid = 1'b0;
    target_valid = 1'b1;
    target.entry = ORT_W'(r.entry);
    target.vaddr = r.vaddr;
    target.lkey = r.lkey;
    target.pd = PD_W'(r.pd);
    @(negedge clk);
    target_valid = 1'b0;
  endtask

  // Present one event and apply it to the model when taken
  task automatic push_event(ort_event_t ev);
    @(negedge clk);
    while (cycle <= quiet_until) @(negedge clk);
    event_valid = 1'b1;
    event_in = ev;
    @(posedge clk);
    while (!event_ready) @(posedge clk);
    last_accept = cycle;
    model_event(ev);
    @(negedge clk);
    event_valid = 1'b0;
  endtask

  function automatic ort_event_t make_event(int rid, int index, bit good);
    ort_event_t ev;
    request_t   r;
    r = requests[rid];
    ev = '0;
    ev.live = !qp_dead[r.qpn];
    ev.qpn = QPN_W'(r.qpn);
    ev.psn = PSN_W'(r.psn);
    ev.opcode = r.atomic ? OP_ATOMIC_RESP : OP_READ_RESP;
    ev.tag = {18'd0, 8'(r.gen), 6'(r.entry)};
    ev.offset = r.atomic ? 0 : 32'(index << r.shift);
    ev.pay_offset = 6'($urandom_range(0, 63));
    ev.pay_len = PLEN_W'(response_len(rid, index));
    ev.good = good;
    ev.orig = {$urandom, $urandom};
    ev.head_cell = CELL_W'(next_cell);
    next_cell = (next_cell + 1) % CELLS;
    return ev;
  endfunction

  // Send one response as FULL, or as HEAD and TAIL when long
  task automatic respond(int rid, int index, bit good, ort_event_t ev);
    if (ev.pay_len > 128 && !requests[rid].atomic) begin
      ort_event_t head;
      head = ev;
      head.kind = RXE_HEAD;
      head.good = 1'b0;
      push_event(head);
      ev.kind = RXE_TAIL;
      push_event(ev);
    end else begin
      ev.kind = RXE_FULL;
      push_event(ev);
    end
  endtask

  task automatic respond_plain(int rid, int index, bit good);
    respond(rid, index, good, make_event(rid, index, good));
  endtask

  task automatic send_lookup(int qpn, int psn);
    @(negedge clk);
    while (cycle <= quiet_until) @(negedge clk);
    lookup_valid = 1'b1;
    lookup.qpn = QPN_W'(qpn);
    lookup.psn = PSN_W'(psn);
    lookup.hold_seq = hold_next;
    @(posedge clk);
    while (!lookup_ready) @(posedge clk);
    last_accept = cycle;
    open_hold();
    model_lookup(qpn, psn);
    @(negedge clk);
    lookup_valid = 1'b0;
  endtask

  // Sweep the open requests of a QP from one PSN up to another, as a timeout asks
  task automatic send_sweep(int qpn, int psn, int sweep_end);
    @(negedge clk);
    while (cycle <= quiet_until) @(negedge clk);
    lookup_valid = 1'b1;
    lookup.qpn = QPN_W'(qpn);
    lookup.psn = PSN_W'(psn);
    lookup.sweep = 1'b1;
    lookup.sweep_end = PSN_W'(sweep_end);
    lookup.hold_seq = hold_next;
    @(posedge clk);
    while (!lookup_ready) @(posedge clk);
    last_accept = cycle;
    open_hold();
    foreach (requests[rid]) begin
      if (requests[rid].qpn == qpn && holder[requests[rid].entry] == rid && live_request(
              rid
          ) && psn_distance(
              requests[rid].psn, PSN_W'(psn)
          ) < psn_distance(
              sweep_end, PSN_W'(psn)
          )) begin
        expect_walk(rid);
        requests[rid].swept = 1;
        requests[rid].swept_cycle = cycle;
      end
    end
    @(negedge clk);
    lookup_valid = 1'b0;
    lookup.sweep = 1'b0;
    lookup.sweep_end = '0;
  endtask

  task automatic kill(int qpn, bit keep = 0);
    @(negedge clk);
    while (cycle <= last_accept + 3) @(negedge clk);
    kill_valid = 1'b1;
    kill_keep = keep;
    kill_qpn = QPN_W'(qpn);
    last_kill_cycle = cycle;
    qp_dead[qpn] = 1;
    model_kill(qpn, keep);
    quiet_until = cycle + 3;
    @(negedge clk);
    kill_valid = 1'b0;
    kill_keep  = 1'b0;
  endtask

  // Ask for the request held for a WQE, and take it when asked to
  task automatic completion(int qpn, int wqe, bit take, output bit hit, output int opcode);
    @(negedge clk);
    cpl.qpn = QPN_W'(qpn);
    cpl.wqe_index = WQE_IDX_W'(wqe);
    cpl_valid = take;
    #1;
    hit = cpl_hit;
    opcode = int'(cpl_opcode);
    if (take) begin
      foreach (requests[rid]) begin
        if (requests[rid].qpn == qpn && requests[rid].wqe == wqe && held_now(rid)) begin
          requests[rid].released = 1;
          requests[rid].release_cycle = cycle;
        end
      end
    end
    @(negedge clk);
    cpl_valid = 1'b0;
  endtask

  // Ask whether a job at a request's QPN and PSN would find it open
  task automatic job_is_open(int rid, output bit open);
    job_probe.qpn = QPN_W'(requests[rid].qpn);
    job_probe.psn = PSN_W'(requests[rid].psn);
    #1;
    open = job_open;
  endtask

  // Expect the held request of a WQE, or none, with the opcode it was allocated with
  task automatic expect_completion(int rid, bit want, bit take, string what);
    bit hit;
    int opcode;
    completion(requests[rid].qpn, requests[rid].wqe, take, hit, opcode);
    check(hit == want && (!want || opcode == requests[rid].opcode), $sformatf(
          "%s: completion of QPN %0d WQE %0d found %0d opcode %0d, expected %0d opcode %0d",
          what,
          requests[rid].qpn,
          requests[rid].wqe,
          hit,
          opcode,
          want,
          requests[rid].opcode
          ));
  endtask

  // Ask whether a response of a request has arrived, as a range about to leave does
  task automatic range_arrived(int rid, int index, output bit have);
    @(negedge clk);
    check_valid = 1'b1;
    check_tag = {18'd0, 8'(requests[rid].gen), 6'(requests[rid].entry)};
    check_offset = 32'(index << requests[rid].shift);
    @(negedge clk);
    check_valid = 1'b0;
    have = check_have;
  endtask

  task automatic drain();
    int idle;
    idle = 0;
    while (idle < 60) begin
      @(posedge clk);
      if (inflight_rid.size() == 0 && !place_valid && !report_valid && !range_valid &&
          exec_entry.size() == 0)
        idle++;
      else idle = 0;
    end
  endtask

  // Count what the table still holds in the model
  function automatic int held_in_model();
    int held;
    held = 0;
    foreach (holder[e]) begin
      if (holder[e] >= 0 && (!requests[holder[e]].settled || held_now(
              holder[e]
          ) || failed_kept(
              holder[e]
          ) || waiting_now(
              holder[e]
          )))
        held++;
    end
    return held;
  endfunction

  task automatic check_settled(string phase);
    int mandatory;
    drain();
    mandatory = 0;
    foreach (expect_reports[i]) if (!expect_reports[i].optional) mandatory++;
    check(mandatory == 0, $sformatf("%s: %0d reports missing", phase, mandatory));
    expect_reports.delete();
    foreach (expect_ranges[i]) begin
      check(!live_request(expect_ranges[i].rid) || range_answered(expect_ranges[i]) || withdrawn_of(
            requests[expect_ranges[i].rid]), $sformatf(
            "%s: range of QPN %0d PSN %0d offset %0d missing",
            phase,
            expect_ranges[i].range.qpn,
            expect_ranges[i].range.psn,
            expect_ranges[i].range.offset
            ));
    end
    expect_ranges.delete();
    check(expect_place.size() == 0, $sformatf(
          "%s: %0d placements missing", phase, expect_place.size()));
    check(dut_stale == model_stale, $sformatf(
          "%s: RX_STALE %0d, model %0d", phase, dut_stale, model_stale));
    check(int'(free_count) == ORT_ENTRIES - held_in_model(), $sformatf(
          "%s: %0d entries free, model holds %0d", phase, free_count, held_in_model()));
    check(holds_open.num() == 0, $sformatf(
          "%s: %0d places in the job order still held, first %0d",
          phase,
          holds_open.num(),
          first_open_hold()
          ));
    $display("tb_read_req: %s done at cycle %0d, %0d placements, %0d reports, %0d ranges", phase,
             cycle, place_seen, report_seen, range_seen);
  endtask

  // ---------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------

  task automatic phase_in_order();
    int rid;
    new_request(0, 0, 10, 3 * 1024 - 100, rid);
    for (int i = 0; i <= requests[rid].last; i++) respond_plain(rid, i, 1);
    new_request(0, 1, 12, 8, rid);
    respond_plain(rid, 0, 1);
    check_settled("in order");
  endtask

  // Responses of several QPs interleave between a HEAD and its TAIL, as pipeline B's replay
  // of a missed QP allows
  task automatic phase_interleaved_qps();
    int         rid_a;
    int         rid_b;
    int         rid_c;
    int         rid_d;
    ort_event_t ev_a;
    ort_event_t ev_b;
    ort_event_t ev_d;
    new_request(2, 0, 10, 2 * 1024, rid_a);
    new_request(3, 0, 11, 2 * 2048, rid_b);
    new_request(4, 1, 12, 8, rid_c);
    new_request(5, 0, 10, 1024, rid_d);
    for (int i = 0; i < 2; i++) begin
      ev_a = make_event(rid_a, i, 1);
      ev_b = make_event(rid_b, i, i == 0);
      ev_d = make_event(rid_d, 0, 1);
      ev_a.kind = RXE_HEAD;
      push_event(ev_a);
      ev_b.kind = RXE_HEAD;
      push_event(ev_b);
      if (i == 0) respond_plain(rid_c, 0, 1);
      ev_b.kind = RXE_TAIL;
      push_event(ev_b);
      if (i == 1) begin
        ev_d.kind = RXE_HEAD;
        push_event(ev_d);
      end
      ev_a.kind = RXE_TAIL;
      push_event(ev_a);
      if (i == 1) begin
        ev_d.kind = RXE_TAIL;
        push_event(ev_d);
      end
    end
    respond_plain(rid_b, 1, 1);
    check_settled("interleaved QPs");
    check(
        requests[rid_a].complete && requests[rid_b].complete && requests[rid_c].complete &&
          requests[rid_d].complete,
        "interleaved responses complete every request");
  endtask

  // A request whose write fails reports, and stays open to the probe until its QP is killed,
  // so the completion walk cannot pass it before pipeline B has taken the report
  task automatic phase_failed_stays_open();
    int rid;
    bit open_now;
    int waited;
    new_request(6, 0, 10, 1024, rid);
    force_error_rid = rid;
    respond_plain(rid, 0, 1);
    waited = 0;
    while (!requests[rid].reported && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    check(requests[rid].reported, "failed request reported");
    repeat (20) @(negedge clk);
    job_is_open(rid, open_now);
    check(open_now, "failed request still open after its report");
    check(int'(free_count) == ORT_ENTRIES - held_in_model(), "failed request keeps its entry");
    kill(6);
    repeat (10) @(negedge clk);
    job_is_open(rid, open_now);
    check(!open_now, "failed request closed by the kill of its QP");
    force_error_rid = -1;
    check_settled("failed request kept");

    // Create the QP again for later phases
    qp_dead[6] = 0;
  endtask

  // A request whose response is complete but which no ACK covers stays in the table. A lookup
  // sends it again whole, past the range check, and its ACK frees it.
  task automatic phase_resend_unacked();
    int read_rid;
    int atomic_rid;
    int ranges_before;
    bit open_now;
    bit have;
    auto_ack = 0;
    new_request(4, 0, 10, 2 * 1024 + 100, read_rid);
    new_request(4, 1, 12, 8, atomic_rid);
    for (int i = 0; i <= requests[read_rid].last; i++) respond_plain(read_rid, i, 1);
    respond_plain(atomic_rid, 0, 1);
    check_settled("complete requests wait for their ACK");
    check(requests[read_rid].reported && requests[atomic_rid].reported,
          "complete requests reported");
    job_is_open(read_rid, open_now);
    check(open_now, "a job finds the unacknowledged READ");
    job_is_open(atomic_rid, open_now);
    check(open_now, "a job finds the unacknowledged atomic");

    // The round's lookups send both again whole
    ranges_before = range_seen;
    send_lookup(4, requests[read_rid].psn);
    send_lookup(4, requests[atomic_rid].psn);
    repeat (30) @(negedge clk);
    check(range_seen - ranges_before == 2, $sformatf(
          "%0d whole requests sent again, expected 2", range_seen - ranges_before));
    check(expect_ranges.size() == 0, "whole ranges as expected");
    @(posedge clk);
    open_tag = {18'd0, 8'(requests[read_rid].gen), 6'(requests[read_rid].entry)};
    #1;
    check(open, "the whole READ passes the open check");
    range_arrived(read_rid, 0, have);
    check(!have, "the whole READ passes the range check");

    // The duplicate's responses are stale, and the ACK frees both
    respond_plain(read_rid, 0, 1);
    auto_ack = 1;
    check_settled("ACK after the whole requests");
    job_is_open(read_rid, open_now);
    check(!open_now, "acknowledged READ closed");
  endtask

  // A lookup holds only its own QP's jobs, from the lookup to the scheduler's take of its range
  task automatic phase_walk_per_qp();
    int rid;
    int other_rid;
    bit busy_own;
    bit busy_other;
    bit saw_own;
    bit saw_other;
    new_request(5, 0, 10, 3 * 1024, rid);
    new_request(6, 0, 10, 3 * 1024, other_rid);
    respond_plain(rid, 1, 1);
    respond_plain(other_rid, 1, 1);
    range_hold = 1'b1;
    saw_own = 0;
    saw_other = 0;
    send_lookup(5, requests[rid].psn);
    repeat (20) begin
      @(negedge clk);
      job_probe.qpn = QPN_W'(5);
      #1;
      busy_own = job_busy;
      job_probe.qpn = QPN_W'(6);
      #1;
      busy_other = job_busy;
      saw_own |= busy_own;
      saw_other |= busy_other;
      check(busy_own, "the looked-up QP shows its lookup until the scheduler takes the range");
    end
    check(saw_own && !saw_other, $sformatf(
          "lookup of QPN 5 shows as QPN 5 busy %0d, QPN 6 busy %0d", saw_own, saw_other));
    range_hold = 1'b0;
    drain();
    job_probe.qpn = QPN_W'(5);
    #1;
    check(!job_busy, "no lookup shown once its ranges are taken");
    for (int i = 0; i <= requests[rid].last; i++) if (i != 1) respond_plain(rid, i, 1);
    for (int i = 0; i <= requests[other_rid].last; i++) if (i != 1) respond_plain(other_rid, i, 1);
    check_settled("lookup held per QP");
  endtask

  // A timeout's sweep asks for the missing ranges of every open request of its QP below the
  // acknowledged PSN, in PSN order, and leaves complete requests, later ones and other QPs alone
  task automatic phase_timeout_sweep();
    int rids[$];
    int rid;
    int other_rid;
    int want[$];
    int seen[$];
    auto_ack = 0;
    for (int i = 0; i < 7; i++) begin
      new_request(5, i == 3, (i == 3) ? 12 : 10, (i == 3) ? 8 : (i % 3 + 1) * 1024 + 5, rid);
      rids.push_back(rid);
    end
    new_request(6, 0, 10, 2048, other_rid);
    for (int i = 0; i <= requests[rids[1]].last; i++) respond_plain(rids[1], i, 1);
    respond_plain(rids[4], 0, 1);
    respond_plain(rids[5], 1, 1);
    drain();
    range_psns.delete();
    send_sweep(5, requests[rids[0]].psn, requests[rids[6]].psn);
    repeat (40) @(negedge clk);
    drain();
    foreach (rids[i]) if (i != 1 && i != 6) want.push_back(requests[rids[i]].psn);
    foreach (range_psns[i])
      if (seen.size() == 0 || seen[$] != range_psns[i]) seen.push_back(range_psns[i]);
    check(seen == want, $sformatf("sweep ranges of PSNs %p, expected %p", seen, want));
    check(expect_ranges.size() == 0, $sformatf("%0d swept ranges missing", expect_ranges.size()));
    foreach (rids[i]) begin
      for (int k = 0; k <= requests[rids[i]].last; k++) respond_plain(rids[i], k, 1);
    end
    for (int k = 0; k <= requests[other_rid].last; k++) respond_plain(other_rid, k, 1);
    auto_ack = 1;
    check_settled("timeout sweep");
  endtask

  // Every lookup holds a place in the job order, which its ranges fill. The place is let go
  // once, after the last of them has executed, or at once when the lookup finds nothing.
  task automatic phase_order_places();
    int rids[$];
    int rid;
    int closed;
    int fills;
    closed = holds_closed;
    send_lookup(7, 12345);
    drain();
    check(holds_closed == closed + 1, "a lookup that finds no request lets its place go");

    new_request(7, 0, 10, 6 * 1024, rid);
    rids.push_back(rid);
    respond_plain(rid, 2, 1);
    drain();
    fills = hold_fills;
    closed = holds_closed;
    send_lookup(7, requests[rid].psn);
    drain();
    check(hold_fills == fills + 2, $sformatf(
          "two ranges of a lookup fill its place, %0d did", hold_fills - fills));
    check(holds_closed == closed + 1, "the place of a lookup with ranges is let go");

    // One place for a whole sweep, let go behind its last range
    auto_ack = 0;
    for (int i = 0; i < 3; i++) begin
      new_request(7, i == 1, 10, 2 * 1024, rid);
      rids.push_back(rid);
    end
    drain();
    fills = hold_fills;
    closed = holds_closed;
    send_sweep(7, requests[rids[1]].psn, requests[rids[3]].psn + 1);
    drain();
    check(hold_fills == fills + 3, $sformatf(
          "three ranges of a sweep fill its place, %0d did", hold_fills - fills));
    check(holds_closed == closed + 1, "the place of a sweep is let go once");
    foreach (rids[i]) begin
      for (int k = 0; k <= requests[rids[i]].last; k++) respond_plain(rids[i], k, 1);
    end
    auto_ack = 1;
    check_settled("places in the job order");
  endtask

  // An ACK that passes an incomplete request withdraws its ranges. Its last response, or a
  // timeout's sweep, sends them again.
  task automatic phase_acked_withdraw();
    int rid;
    int swept_rid;
    int seen;
    auto_ack = 0;
    new_request(4, 0, 10, 4 * 1024, rid);
    new_request(4, 0, 10, 3 * 1024, swept_rid);
    respond_plain(rid, 1, 1);
    respond_plain(swept_rid, 0, 1);
    drain();
    force_ack_rid = swept_rid;
    repeat (4) @(negedge clk);
    check(requests[rid].acked && requests[swept_rid].acked, "ACK passes both requests");

    seen = range_seen;
    send_lookup(4, requests[rid].psn);
    drain();
    check(range_seen == seen, $sformatf(
          "a go-back sends %0d ranges of a request an ACK passed", range_seen - seen));

    seen = range_seen;
    respond_plain(rid, 3, 1);
    drain();
    check(range_seen == seen + 2, $sformatf(
          "the last response draws %0d ranges after the ACK, expected 2", range_seen - seen));

    seen = range_seen;
    send_sweep(4, requests[swept_rid].psn, requests[swept_rid].psn + 1);
    drain();
    check(range_seen == seen + 1, $sformatf(
          "a sweep sends %0d ranges of a request an ACK passed, expected 1", range_seen - seen));

    for (int k = 0; k <= requests[rid].last; k++) respond_plain(rid, k, 1);
    for (int k = 0; k <= requests[swept_rid].last; k++) respond_plain(swept_rid, k, 1);
    auto_ack = 1;
    check_settled("ranges withdrawn after an ACK");
  endtask

  task automatic phase_reorder_duplicates();
    int rid;
    new_request(1, 0, 11, 5 * 2048, rid);
    respond_plain(rid, 3, 1);
    respond_plain(rid, 0, 1);
    respond_plain(rid, 3, 1);
    respond_plain(rid, 1, 1);
    respond_plain(rid, 2, 1);
    respond_plain(rid, 4, 1);
    respond_plain(rid, 4, 1);
    check_settled("reorder and duplicates");
  endtask

  task automatic phase_gap_and_lookup();
    int rid;
    int atomic_rid;
    new_request(2, 0, 10, 6 * 1024 + 7, rid);
    respond_plain(rid, 0, 1);
    respond_plain(rid, 2, 0);
    respond_plain(rid, 3, 1);
    respond_plain(rid, 6, 1);
    new_request(2, 1, 10, 8, atomic_rid);
    send_lookup(2, requests[atomic_rid].psn);
    send_lookup(2, requests[rid].psn);
    drain();
    for (int i = 1; i <= 5; i++) if (i != 3) respond_plain(rid, i, 1);
    respond_plain(atomic_rid, 0, 1);
    check_settled("gap and lookup");
  endtask

  task automatic phase_stale_tags();
    int rid;
    ort_event_t ev;
    new_request(3, 0, 12, 4096, rid);
    respond_plain(rid, 0, 1);
    drain();
    ev = make_event(rid, 0, 1);
    respond(rid, 0, 1, ev);
    ev = make_event(rid, 0, 1);
    ev.tag[ORT_W+:ORT_GEN_W] = ev.tag[ORT_W+:ORT_GEN_W] + 1'b1;
    respond(rid, 0, 1, ev);
    new_request(3, 0, 10, 2048, rid);
    ev = make_event(rid, 0, 1);
    ev.psn = ev.psn + 1'b1;
    respond(rid, 0, 1, ev);
    ev = make_event(rid, 0, 1);
    ev.offset = 32'd512;
    respond(rid, 0, 1, ev);
    ev = make_event(rid, 1, 1);
    ev.pay_len = ev.pay_len - 1'b1;
    respond(rid, 1, 1, ev);
    ev = make_event(rid, 0, 1);
    ev.offset = 32'd4096;
    respond(rid, 0, 1, ev);
    respond_plain(rid, 0, 1);
    respond_plain(rid, 1, 1);
    check_settled("stale tags");
  endtask

  task automatic phase_kill_in_flight();
    int rid;
    int other;
    new_request(4, 0, 10, 4 * 1024, rid);
    new_request(5, 0, 10, 2 * 1024, other);
    respond_plain(rid, 0, 1);
    respond_plain(rid, 1, 1);
    respond_plain(other, 0, 1);
    kill(4);
    respond_plain(rid, 2, 1);
    respond_plain(other, 1, 1);
    check_settled("kill with writes in flight");
  endtask

  // Kill a QP while the placement of its response waits at the output
  task automatic phase_kill_held_placement();
    int rid;
    int waited;
    place_hold = 1'b1;
    new_request(8, 0, 10, 1024, rid);
    respond_plain(rid, 0, 1);
    waited = 0;
    while (!place_valid && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    check(place_valid, "placement of the response offered while held back");
    kill(8);
    repeat (4) @(posedge clk);
    @(negedge clk);
    place_hold = 1'b0;
    check_settled("kill with a placement held at the output");
  endtask

  // A range whose first response arrived while its WQE was read again is found out
  task automatic phase_range_check();
    int rid;
    int atomic_rid;
    bit have;
    new_request(1, 0, 11, 4 * 2048, rid);
    respond_plain(rid, 2, 1);
    drain();
    range_arrived(rid, 2, have);
    check(have, "range check finds response 2, which arrived");
    range_arrived(rid, 0, have);
    check(!have, "range check finds response 0 missing");
    range_arrived(rid, 3, have);
    check(!have, "range check finds response 3 missing");

    // Ask every other cycle while the response arrives
    fork
      respond_plain(rid, 3, 1);
      begin
        have = 1'b0;
        for (int i = 0; i < 40 && !have; i++) range_arrived(rid, 3, have);
      end
    join
    check(have, "range check finds response 3 while it arrives");
    respond_plain(rid, 0, 1);
    respond_plain(rid, 1, 1);

    new_request(1, 1, 11, 8, atomic_rid);
    range_arrived(atomic_rid, 0, have);
    check(!have, "range check finds the atomic result missing");
    respond_plain(atomic_rid, 0, 1);
    range_arrived(atomic_rid, 0, have);
    check(have, "range check finds the atomic result arrived");
    check_settled("range check");
  endtask

  // A kill while a response's HEAD is open must not free its entry before the TAIL
  task automatic phase_kill_under_open_head();
    int rid;
    int free_before;
    ort_event_t ev;
    ort_event_t head;
    new_request(3, 0, 10, 3 * 1024, rid);
    ev = make_event(rid, 0, 1);
    head = ev;
    head.kind = RXE_HEAD;
    head.good = 1'b0;
    push_event(head);

    // Let the HEAD's writes finish, so only the open HEAD holds the entry
    repeat (60) @(posedge clk);
    free_before = int'(free_count);
    kill(3);
    repeat (20) @(posedge clk);
    check(int'(free_count) == free_before, "entry freed under an open HEAD");
    ev.kind = RXE_TAIL;
    ev.good = 1'b0;
    push_event(ev);
    check_settled("kill under an open HEAD");
  endtask

  task automatic phase_exhaust();
    int rids[$];
    int rid;
    int qpn;
    qpn = 5;
    for (int i = 0; i < ORT_ENTRIES; i++) begin
      new_request(qpn, i % 3 == 0, 10, 1024, rid);
      check(rid >= 0, $sformatf("entry %0d of %0d not offered", i, ORT_ENTRIES));
      rids.push_back(rid);
    end
    @(negedge clk);
    check(!offer_valid, "an entry is offered with the table full");
    foreach (rids[i]) respond_plain(rids[i], 0, 1);
    check_settled("table full");
  endtask

  // The last request of a WQE stays held until the WQE's completion entry takes it, and
  // answers with the WQE's opcode
  task automatic phase_completion_hold();
    int read_rid;
    int other_rid;
    int split_rid;
    int atomic_rid;
    int swap_rid;
    bit hit;
    int opcode;

    // A READ in two requests: the first is freed at once, the last is held
    alloc_opcode = WQE_READ;
    alloc_last = 0;
    alloc_wqe = 77;
    new_request(0, 0, 10, 2048, split_rid);
    alloc_last = 1;
    alloc_wqe  = 78;
    new_request(0, 0, 10, 3000, read_rid);
    alloc_wqe = -1;
    for (int i = 0; i <= requests[split_rid].last; i++) respond_plain(split_rid, i, 1);
    for (int i = 0; i <= requests[read_rid].last; i++) respond_plain(read_rid, i, 1);
    check_settled("READ held for its completion");
    expect_completion(split_rid, 0, 0, "first request of a split READ");
    job_is_open(read_rid, hit);
    check(!hit, "a held request is no job's open request");
    completion(0, 78, 0, hit, opcode);
    check(hit && opcode == WQE_READ, "held READ found by QPN and WQE index");
    completion(1, 78, 0, hit, opcode);
    check(!hit, "no completion found on another QP");
    completion(0, 79, 0, hit, opcode);
    check(!hit, "no completion found for another WQE");
    expect_completion(read_rid, 1, 1, "held READ taken");
    check_settled("READ freed by its completion");
    expect_completion(read_rid, 0, 0, "taken READ");

    // A fetch-and-add kept through the kill of a QP whose flush run follows
    alloc_opcode = WQE_FETCH_ADD;
    new_request(6, 1, 12, 8, atomic_rid);
    @(negedge clk);
    job_is_open(atomic_rid, hit);
    check(hit, "a job finds the open fetch-and-add");
    job_probe.psn = PSN_W'(requests[atomic_rid].psn + 1);
    #1;
    check(!job_open, "a job at the next PSN finds nothing open");
    respond_plain(atomic_rid, 0, 1);
    alloc_opcode = WQE_READ;
    new_request(6, 0, 10, 1024, other_rid);
    check_settled("fetch-and-add held");
    kill(6, 1);
    check_settled("kill that keeps the held request");
    expect_completion(atomic_rid, 1, 1, "fetch-and-add taken by the flush");
    check_settled("fetch-and-add freed by the flush");

    // A compare-and-swap freed by a kill without a flush run
    alloc_opcode = WQE_CMP_SWAP;
    new_request(7, 1, 12, 8, swap_rid);
    respond_plain(swap_rid, 0, 1);
    check_settled("compare-and-swap held");
    kill(7, 0);
    check_settled("kill that frees the held request");
    expect_completion(swap_rid, 0, 0, "compare-and-swap after the kill");
    alloc_opcode = 0;
    alloc_last = 0;
    alloc_wqe = -1;
  endtask

  // A retransmission that meets an atomic whose result is in, while the result is written and
  // once the atomic is held for its completion: no range, no open job, and the result found
  task automatic phase_completed_atomic();
    int rid;
    bit open;
    bit have;
    alloc_opcode = WQE_FETCH_ADD;
    alloc_last = 1;
    alloc_wqe = 90;
    new_request(2, 1, 12, 8, rid);
    respond_plain(rid, 0, 1);
    repeat (3) @(negedge clk);
    send_lookup(2, requests[rid].psn);
    range_arrived(rid, 0, have);
    check(have, "range check finds the completed atomic's result");
    check_settled("lookup of a completed atomic");

    // Ask again once the atomic is held
    job_is_open(rid, open);
    check(!open, "a job finds the held atomic not open");
    send_lookup(2, requests[rid].psn);
    range_arrived(rid, 0, have);
    check(have, "range check finds the held atomic's result");
    check_settled("lookup of a held atomic");
    expect_completion(rid, 1, 1, "held atomic taken");
    check_settled("held atomic freed");
    alloc_opcode = 0;
    alloc_last = 0;
    alloc_wqe = -1;
  endtask

  // Wait for a handshake, and let the ranges go when the table is stuck on them
  task automatic wait_taken_with_hold(bit response, string what);
    int waited;
    waited = 0;
    @(posedge clk);
    while (!(response ? event_ready : lookup_ready)) begin
      @(posedge clk);
      waited++;
      if (waited == 64) begin
        check(0, $sformatf("%s not taken within 64 cycles while ranges are held", what));
        range_hold <= 1'b0;
      end
    end
  endtask

  // The scheduler holds the table's ranges while more lookups of incomplete requests arrive
  // than the range queue and walker hold, as when pipeline B waits for the lookup queue. The
  // table must still take every lookup and response, and send the deferred ranges later.
  task automatic phase_ranges_held();
    int rids[$];
    int rid;
    int read_rid;
    int qpns[$];
    foreach (qp_dead[q]) if (!qp_dead[q]) qpns.push_back(q);
    check(qpns.size() != 0, "a live QP for the held-range requests");
    for (int i = 0; i < 12 && qpns.size() != 0; i++) begin
      new_request(qpns[i%qpns.size()], 1, 12, 8, rid);
      check(rid >= 0, "entry offered for a held-range request");
      if (rid >= 0) rids.push_back(rid);
    end
    new_request(qpns[0], 0, 10, 3 * 1024 - 100, read_rid);
    check(read_rid >= 0, "entry offered for a held-range READ");
    wait_quiet();
    range_hold = 1'b1;

    // Look every request up while the ranges are held
    foreach (rids[i]) begin
      @(negedge clk);
      lookup_valid = 1'b1;
      lookup.qpn   = QPN_W'(requests[rids[i]].qpn);
      lookup.psn   = PSN_W'(requests[rids[i]].psn);
      lookup.hold_seq = hold_next;
      wait_taken_with_hold(0, $sformatf("lookup %0d", i));
      last_accept = cycle;
      open_hold();
      model_lookup(requests[rids[i]].qpn, requests[rids[i]].psn);
      @(negedge clk);
      lookup_valid = 1'b0;
    end

    // A response still completes its request
    begin
      ort_event_t ev;
      ev = make_event(rids[0], 0, 1);
      ev.kind = RXE_FULL;
      @(negedge clk);
      event_valid = 1'b1;
      event_in = ev;
      wait_taken_with_hold(1, "response");
      last_accept = cycle;
      model_event(ev);
      @(negedge clk);
      event_valid = 1'b0;
    end

    // The last response of a READ whose others are missing walks its gap later
    if (read_rid >= 0) begin
      ort_event_t ev;
      ev = make_event(read_rid, requests[read_rid].last, 1);
      ev.kind = RXE_FULL;
      @(negedge clk);
      event_valid = 1'b1;
      event_in = ev;
      wait_taken_with_hold(1, "last response of a READ with a gap");
      last_accept = cycle;
      model_event(ev);
      @(negedge clk);
      event_valid = 1'b0;
    end
    repeat (20) @(negedge clk);
    range_hold = 1'b0;
    check_settled("lookups while ranges are held");

    // Answer the rest
    for (int i = 1; i < rids.size(); i++) respond_plain(rids[i], 0, 1);
    if (read_rid >= 0) begin
      for (int i = 0; i < requests[read_rid].last; i++) respond_plain(read_rid, i, 1);
    end
    check_settled("answers after the held ranges");
  endtask

  // Lookups of one QP in PSN order, the first ones walked, the next ones deferred while the
  // ranges are held, and the last ones taken as the range queue drains. A later lookup must
  // not walk ahead of an earlier deferred one, so the QP's ranges leave in PSN order.
  task automatic phase_deferred_order();
    int rids[$];
    int rid;
    int qpn;
    int psns[$];
    int back;
    bit watch;
    qpn = -1;
    foreach (qp_dead[q]) if (!qp_dead[q] && qpn < 0) qpn = q;
    check(qpn >= 0, "a live QP for the deferred walks");
    for (int i = 0; i < 12; i++) begin
      new_request(qpn, 1, 12, 8, rid);
      check(rid >= 0, "entry offered for a deferred-walk request");
      if (rid >= 0) rids.push_back(rid);
    end
    wait_quiet();
    watch = 1;
    fork
      while (watch) begin
        @(posedge clk);
        if (range_valid && range_ready && (int'(range.qpn) == qpn)) psns.push_back(int'(range.psn));
      end
    join_none
    range_hold = 1'b1;
    $display("tb_read_req: %0d lookups of QPN %0d, the first %0d while ranges are held", rids.size(),
             qpn, rids.size() - 4);
    foreach (rids[i]) begin
      if (i == rids.size() - 4) range_hold = 1'b0;
      send_lookup(requests[rids[i]].qpn, requests[rids[i]].psn);
    end
    repeat (200) @(negedge clk);
    watch = 0;
    back = 0;
    for (int i = 1; i < psns.size(); i++) begin
      if (((psns[i] - psns[i-1]) & ((1 << PSN_W) - 1)) >= (1 << (PSN_W - 1))) back++;
    end
    $display("tb_read_req: %0d ranges of QPN %0d, %0d steps back in PSN order", psns.size(), qpn,
             back);
    check(psns.size() == rids.size() && back == 0, $sformatf(
          "ranges of one QP in the order of its lookups (%0d ranges, %0d steps back)",
          psns.size(), back));
    check_settled("deferred walks in lookup order");
    foreach (rids[i]) respond_plain(rids[i], 0, 1);
    check_settled("answers after the deferred walks");
  endtask

  task automatic phase_random();
    int live[$];
    allow_errors = 1;
    for (int step = 0; step < RANDOM_STEPS; step++) begin
      int choice;
      choice = $urandom_range(0, 99);
      // Drop settled requests from the working set
      for (int i = live.size() - 1; i >= 0; i--) begin
        if (requests[live[i]].settled) live.delete(i);
      end

      // Kill the QP of a failed request once it has reported, as pipeline B does
      foreach (requests[rid]) begin
        if (failed_kept(rid) && requests[rid].reported && !qp_dead[requests[rid].qpn]) begin
          kill(requests[rid].qpn);
          break;
        end
      end
      if (choice < 12 || live.size() == 0) begin
        int rid;
        int qpn;
        int shift;
        qpn = $urandom_range(0, QPS - 1);
        if (qp_dead[qpn]) qpn = 0;
        shift = 10 + $urandom_range(0, 2);
        new_request(qpn, $urandom_range(0, 3) == 0, shift, $urandom_range(
                    1, (1 << shift) * $urandom_range(1, 6)), rid);
        if (rid >= 0 && !qp_dead[qpn]) live.push_back(rid);
      end else if (choice < 85) begin
        int rid;
        int index;
        ort_event_t ev;
        rid = live[$urandom_range(0, live.size()-1)];
        index = $urandom_range(0, requests[rid].last);
        ev = make_event(rid, index, $urandom_range(0, 9) != 0);
        if ($urandom_range(0, 19) == 0) ev.tag[ORT_W+:ORT_GEN_W] = ev.tag[ORT_W+:ORT_GEN_W] + 1'b1;
        respond(rid, index, ev.good, ev);
      end else if (choice < 95) begin
        int rid;
        rid = live[$urandom_range(0, live.size()-1)];
        send_lookup(requests[rid].qpn, requests[rid].psn);
      end else if (choice < 96) begin
        int qpn;
        qpn = $urandom_range(1, QPS - 1);
        if (!qp_dead[qpn]) kill(qpn);
      end else begin
        repeat ($urandom_range(1, 20)) @(posedge clk);
      end
    end
    allow_errors = 0;
    check_settled("random traffic");
  endtask

  // ---------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------

  initial begin
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    alloc = '0;
    target_valid = 1'b0;
    target = '0;
    event_valid = 1'b0;
    event_in = '0;
    lookup_valid = 1'b0;
    lookup = '0;
    kill_valid = 1'b0;
    kill_keep = 1'b0;
    kill_qpn = '0;
    cpl_valid = 1'b0;
    cpl = '0;
    job_probe = '0;
    check_valid = 1'b0;
    check_tag = '0;
    check_offset = '0;
    alloc_opcode = 0;
    alloc_last = 0;
    alloc_wqe = -1;
    range_hold = 1'b0;
    hold_next = '0;
    allow_errors = 0;
    quiet_until = 0;
    last_accept = 0;
    next_cell = 0;
    foreach (holder[e]) holder[e] = -1;
    foreach (last_gen[e]) last_gen[e] = -1;
    foreach (next_psn[q]) next_psn[q] = (q * 1000 + 16_777_000) % (1 << PSN_W);
    foreach (qp_dead[q]) qp_dead[q] = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_read_req: reset released");

    // Nothing moves before the free list is filled
    @(negedge clk);
    check(!offer_valid && !event_ready, "table accepts work during its sweep");
    wait (init_done);
    $display("tb_read_req: free list filled at cycle %0d", cycle);
    check(free_count == ORT_ENTRIES, "free list not full after the sweep");

    phase_deferred_order();
    phase_in_order();
    phase_interleaved_qps();
    phase_failed_stays_open();
    phase_resend_unacked();
    phase_walk_per_qp();
    phase_timeout_sweep();
    phase_order_places();
    phase_acked_withdraw();
    phase_reorder_duplicates();
    phase_gap_and_lookup();
    phase_stale_tags();
    phase_range_check();
    phase_completion_hold();
    phase_completed_atomic();
    phase_ranges_held();
    phase_kill_in_flight();
    phase_kill_held_placement();
    phase_exhaust();
    phase_kill_under_open_head();
    phase_random();

    check(probe_checks > 1000, $sformatf("%0d probes checked", probe_checks));
    $display("tb_read_req: %0d probes checked against the model", probe_checks);
    check(open_checks > 1000, $sformatf("%0d open answers checked", open_checks));
    $display("tb_read_req: %0d open answers checked against the model", open_checks);
    check(withdrawn_checks > 0, "open answers of withdrawn requests checked");
    $display("tb_read_req: %0d open answers of withdrawn requests, %0d places filled, %0d let go",
             withdrawn_checks, hold_fills, holds_closed);
    $display("tb_read_req: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
