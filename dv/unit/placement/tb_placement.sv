// Placement testbench for the request table's requests

module tb_placement;
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int REQUESTS = 600;
  localparam int DROPS = 200;
  localparam int XLATE_LATENCY = 6;
  localparam logic [KEY_W-1:0] BAD_KEY = KEY_W'(32'hDEAD_0001);
  localparam logic [ADDR_W-1:0] HOST_OFFSET = ADDR_W'(64'h0000_0010_0000_0000);
  // Page whose page-table entry is not valid
  localparam logic [ADDR_W-1:0] HOLE_VADDR = ADDR_W'(64'h0000_0400_0000_3000);

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME           ("tb_placement"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // DUT ports
  logic                                                         rspseq_valid;
  logic                                                         rspseq_ready;
  gdr_place_req_t                                               rspseq_req;
  logic                                                         drop_valid;
  logic                                                         drop_ready;
  gdr_place_req_t                                               drop_req;
  logic                                                         retx_drop_valid;
  logic                                                         retx_drop_ready;
  gdr_place_req_t                                               retx_drop_req;
  logic                                                         rdreq_valid;
  logic                                                         rdreq_ready;
  ort_place_t                                                   rdreq_req;
  logic                                                         rdreq_cancel;
  logic                                                         done_valid;
  logic                            [   ORT_W-1:0]               done_entry;
  logic                            [         7:0]               done_status;
  gdr_rx_progress_t                                             progress;
  logic                                                         rd_valid;
  logic                            [  CELL_W-1:0]               rd_cell;
  logic                                                         rd_data_valid;
  logic                            [  DATA_W-1:0]               rd_data;
  logic                            [  CELL_W-1:0]               rd_next;
  logic                                                         free_valid;
  logic                            [  CELL_W-1:0]               free_cell;
  logic                                                         xlate_valid;
  logic                                                         xlate_ready;
  gdr_xlate_req_t                                               xlate;
  logic                                                         xlate_rsp_valid;
  gdr_xlate_rsp_t                                               xlate_rsp;
  logic                                                         aw_valid;
  logic                                                         aw_ready;
  gdr_dma_req_t                                                 aw;
  logic                                                         w_valid;
  logic                                                         w_ready;
  gdr_dma_wdata_t                                               w;
  logic                                                         wr_done_valid;
  logic                                                         wr_done_err;
  logic                            [TICKET_W-1:0]               done_ticket;
  gdr_place_pkg::gdr_place_guard_t                              guard;
  logic                                                         err_valid;
  logic                                                         err_ready;
  gdr_pa_op_t                                                   err;
  logic                            [TICKET_W-1:0]               known_ticket;
  logic                                                         fail_valid_out;
  logic                            [TICKET_W-1:0]               fail_ticket_out;
  logic                            [         7:0]               fail_status_out;
  logic                            [   QPN_W-1:0]               fail_qpn_out;
  logic                            [         3:0]               block_valid = '0;
  logic                            [         3:0][   QPN_W-1:0] block_qpn = '0;

  gdr_placement u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rspseq_place_req_valid   (rspseq_valid),
      .rspseq_place_req_ready   (rspseq_ready),
      .rspseq_place_req         (rspseq_req),
      .ctx_place_drop_valid     (drop_valid),
      .ctx_place_drop_ready     (drop_ready),
      .ctx_place_drop           (drop_req),
      .retx_place_drop_valid    (retx_drop_valid),
      .retx_place_drop_ready    (retx_drop_ready),
      .retx_place_drop          (retx_drop_req),
      .rdreq_place_req_valid    (rdreq_valid),
      .rdreq_place_req_ready    (rdreq_ready),
      .rdreq_place_req          (rdreq_req),
      .rdreq_place_req_cancel   (rdreq_cancel),
      .place_rdreq_done_valid   (done_valid),
      .place_rdreq_done_entry   (done_entry),
      .place_rdreq_done_status  (done_status),
      .parser_place_progress    (progress),
      .place_rxbuf_rd_valid     (rd_valid),
      .place_rxbuf_rd_cell      (rd_cell),
      .rxbuf_place_rd_data_valid(rd_data_valid),
      .rxbuf_place_rd_data      (rd_data),
      .rxbuf_place_rd_next      (rd_next),
      .place_rxbuf_free_valid   (free_valid),
      .place_rxbuf_free_cell    (free_cell),
      .place_mpt_xlate_req_valid(xlate_valid),
      .place_mpt_xlate_req_ready(xlate_ready),
      .place_mpt_xlate_req      (xlate),
      .mpt_place_xlate_rsp_valid(xlate_rsp_valid),
      .mpt_place_xlate_rsp      (xlate_rsp),
      .place_dma_wr_req_valid   (aw_valid),
      .place_dma_wr_req_ready   (aw_ready),
      .place_dma_wr_req         (aw),
      .place_dma_wr_data_valid  (w_valid),
      .place_dma_wr_data_ready  (w_ready),
      .place_dma_wr_data        (w),
      .dma_place_wr_done_valid  (wr_done_valid),
      .dma_place_wr_done_err    (wr_done_err),
      .rdat_place_guard         (guard),
      .place_known_ticket       (known_ticket),
      .rspseq_place_block_valid (block_valid),
      .rspseq_place_block_qpn   (block_qpn),
      .place_xlate_fail_valid   (fail_valid_out),
      .place_xlate_fail_ticket  (fail_ticket_out),
      .place_xlate_fail_status  (fail_status_out),
      .place_xlate_fail_qpn     (fail_qpn_out),
      .place_done_ticket        (done_ticket),
      .place_ctx_err_valid      (err_valid),
      .place_ctx_err_ready      (err_ready),
      .place_ctx_err            (err)
  );

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_placement: FAIL at cycle %0d: %s", cycle, what);
      if (failed > 20) $fatal(1, "tb_placement: too many failures");
    end
  endfunction

  // ---------------------------------------------------------------------
  // Receive buffer model: cells with their links, each freed exactly once
  // ---------------------------------------------------------------------

  logic [DATA_W-1:0] cell_data      [1024];
  logic [CELL_W-1:0] cell_next      [1024];
  bit                cell_used      [1024];
  int                cells_held = 0;

  always @(posedge clk) begin
    rd_data_valid <= rst_n && rd_valid;
    if (rd_valid) begin
      check(cell_used[rd_cell], $sformatf("read of free cell %0d", rd_cell));
      rd_data <= cell_data[rd_cell];
      rd_next <= cell_next[rd_cell];
    end
    if (rst_n && free_valid) begin
      check(cell_used[free_cell], $sformatf("cell %0d freed twice", free_cell));
      cell_used[free_cell] = 1'b0;
      cells_held--;
    end
  end

  // Chain a payload into cells, the first byte at pay_offset of the head cell
  task automatic make_chain(byte unsigned payload[$], int pay_offset, output int head);
    int cells;
    int prev;
    cells = (payload.size() == 0) ? 1 : (pay_offset + payload.size() + 63) / 64;
    prev  = -1;
    head  = -1;
    for (int c = 0; c < cells; c++) begin
      int cell_index;
      cell_index = $urandom_range(0, 1023);
      while (cell_used[cell_index]) cell_index = (cell_index + 1) % 1024;
      cell_used[cell_index] = 1'b1;
      cells_held++;
      cell_data[cell_index] = {16{$urandom}};
      for (int lane = 0; lane < 64; lane++) begin
        int index;
        index = c * 64 + lane - pay_offset;
        if (index >= 0 && index < payload.size()) cell_data[cell_index][lane*8+:8] = payload[index];
      end
      if (prev < 0) head = cell_index;
      else cell_next[prev] = CELL_W'(cell_index);
      prev = cell_index;
    end
  endtask

  // ---------------------------------------------------------------------
  // Translation model: in order after a fixed delay, one key always fails
  // ---------------------------------------------------------------------

  gdr_xlate_rsp_t xlate_queue[$];
  longint         xlate_due  [$];

  always @(posedge clk) begin
    xlate_rsp_valid <= 1'b0;
    if (rst_n && xlate_valid && xlate_ready) begin
      gdr_xlate_rsp_t r;
      check(xlate.access == ACC_LOCAL_WRITE, "responses translate with local_write");
      r.status = (xlate.key == BAD_KEY) ? XS_KEY : XS_OK;
      if ((xlate.vaddr >> 12) == (HOLE_VADDR >> 12)) r.status = XS_PTE;
      r.paddr = xlate.vaddr + HOST_OFFSET;
      xlate_queue.push_back(r);
      xlate_due.push_back(cycle + XLATE_LATENCY);
    end
    if (xlate_queue.size() != 0 && xlate_due[0] <= cycle) begin
      xlate_rsp_valid <= 1'b1;
      xlate_rsp <= xlate_queue.pop_front();
      void'(xlate_due.pop_front());
    end
  end

  // ---------------------------------------------------------------------
  // DMA model: writes land in host memory, each answered after a delay
  // ---------------------------------------------------------------------

  byte unsigned host    [longint];
  gdr_dma_req_t aw_queue[$];
  int           w_beat;
  longint       wr_due  [$];

  always @(posedge clk) begin
    wr_done_valid <= 1'b0;
    wr_done_err   <= 1'b0;
    if (rst_n && aw_valid && aw_ready) aw_queue.push_back(aw);
    if (rst_n && w_valid && w_ready) begin
      gdr_dma_req_t a;
      longint base;
      check(aw_queue.size() != 0, "write data before its request");
      a = aw_queue[0];
      base = longint'({a.addr[ADDR_W-1:6], 6'd0}) + longint'(w_beat) * 64;
      for (int lane = 0; lane < 64; lane++) begin
        if (w.strb[lane]) begin
          longint at;
          at = base + lane;
          check(at >= longint'(a.addr) && at < longint'(a.addr) + longint'(a.len), $sformatf(
                "byte %h outside the write at %h of %0d", at, a.addr, a.len));
          host[at] = w.data[lane*8+:8];
        end
      end
      w_beat++;
      if (w.last) begin
        void'(aw_queue.pop_front());
        w_beat = 0;
        wr_due.push_back(cycle + longint'($urandom_range(2, 40)));
      end
    end
    if (wr_due.size() != 0 && wr_due[0] <= cycle) begin
      wr_done_valid <= 1'b1;
      void'(wr_due.pop_front());
    end
  end

  // Random backpressure. Write data is taken only behind its request, as the
  // DMA unit does.
  always @(negedge clk) begin
    xlate_ready <= ($urandom % 4) != 0;
    aw_ready <= ($urandom % 3) != 0;
    w_ready <= (($urandom % 3) != 0) && (aw_queue.size() != 0);
    err_ready <= 1'b1;
  end

  // ---------------------------------------------------------------------
  // Requests and their expected results
  // ---------------------------------------------------------------------

  typedef struct {
    int           entry;
    bit           placed;
    logic [7:0]   status;
    longint       vaddr;
    byte unsigned bytes[$];
  } expect_t;

  expect_t expects             [$];
  expect_t done_order          [$];
  int      dones = 0;
  int      tickets_retired = 0;

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      expect_t e;
      dones++;
      check(done_order.size() != 0, "done with no placed request");
      if (done_order.size() != 0) begin
        e = done_order.pop_front();
        check(int'(done_entry) == e.entry && done_status == e.status, $sformatf(
              "done of entry %0d status %0d, expected entry %0d status %0d",
              done_entry,
              done_status,
              e.entry,
              e.status
              ));
      end
    end
    if (rst_n) begin
      check(!err_valid || qp_errors_allowed, "a failed response raises no QP error in placement");
      if (err_valid && err_ready) qp_errors++;
      check(done_ticket == tickets_retired, "placement tickets retire only in the guard step");
    end
  end

  task automatic send(ort_place_t p, bit cancel = 0);
    @(negedge clk);
    rdreq_valid  = 1'b1;
    rdreq_req    = p;
    rdreq_cancel = cancel;
    @(posedge clk);
    while (!rdreq_ready) @(posedge clk);
    @(negedge clk);
    rdreq_valid  = 1'b0;
    rdreq_cancel = 1'b0;
  endtask

  // Host ranges of cancelled placements, which must stay unwritten
  longint cancelled_vaddr[$];
  int     cancelled_len[$];

  task automatic one_request(int index);
    ort_place_t   p;
    expect_t      e;
    byte unsigned payload[$];
    int           kind;
    int           head;
    int           offset;
    int           len;
    bit           bad;
    bit           cancel;
    kind = $urandom_range(0, 9);
    cancel = 0;
    bad = ($urandom_range(0, 9) == 0);
    offset = $urandom_range(0, 63);
    p = '0;
    p.qpn = QPN_W'($urandom_range(0, 15));
    p.entry = ORT_W'(index % ORT_ENTRIES);
    p.key = bad ? BAD_KEY : KEY_W'($urandom);
    p.pd = PD_W'($urandom);
    e.entry = index % ORT_ENTRIES;
    e.vaddr = 64'h0000_0100_0000_0000 + longint'(index) * 64'h4000 +
        longint'($urandom_range(0, 4095));
    e.bytes = {};
    if (kind < 6) begin
      // READ response of 1 byte to 4 KB, often across a page
      len = (kind == 0) ? $urandom_range(1, 64) : $urandom_range(1, 4096);
      for (int i = 0; i < len; i++) payload.push_back(8'($urandom));
      p.kind = PL_PLACE;
      p.pay_len = PLEN_W'(len);
      e.placed = 1;
      e.bytes = payload;
    end else if (kind < 9) begin
      // Atomic result, 8-byte aligned but for one in four
      logic [63:0] orig;
      orig = {$urandom, $urandom};
      if (kind != 8) e.vaddr = e.vaddr & ~longint'(7);
      p.kind = PL_PLACE;
      p.atomic = 1'b1;
      p.data = orig;
      p.pay_len = '0;
      e.placed = 1;
      for (int i = 0; i < 8; i++) e.bytes.push_back(orig[i*8+:8]);
    end else begin
      // Stale response, or the placement of a killed entry cancelled, cells freed only
      len = $urandom_range(0, 2000);
      for (int i = 0; i < len; i++) payload.push_back(8'($urandom));
      cancel = $urandom_range(0, 1);
      p.kind = cancel ? PL_PLACE : PL_DROP;
      p.atomic = cancel && (len == 0);
      p.data = {$urandom, $urandom};
      p.pay_len = PLEN_W'(len);
      e.placed = 0;
      if (cancel) begin
        cancelled_vaddr.push_back(e.vaddr);
        cancelled_len.push_back(p.atomic ? 8 : len);
      end
    end
    make_chain(payload, offset, head);
    p.head_cell = CELL_W'(head);
    p.pay_offset = 6'(offset);
    p.vaddr = ADDR_W'(e.vaddr);
    e.status = (e.placed && bad && e.bytes.size() != 0) ? 8'(CQS_LOCAL_ACCESS) : 8'(CQS_OK);
    if (bad) e.bytes = {};
    expects.push_back(e);
    if (e.placed) done_order.push_back(e);
    send(p, cancel);
  endtask

  // Drops of the cache (packets of any length) and of the retransmission unit (events
  // without payload), each held on its port until placement takes it
  int drops_sent[2] = '{0, 0};

  task automatic drop_stream(bit from_retx, int count);
    for (int k = 0; k < count; k++) begin
      byte unsigned   payload[$];
      int             head;
      int             offset;
      gdr_place_req_t d;
      repeat ($urandom_range(0, 40)) @(posedge clk);
      offset = from_retx ? 0 : $urandom_range(0, 63);
      if (!from_retx) begin
        for (int i = $urandom_range(0, 1500); i > 0; i--) payload.push_back(8'($urandom));
      end
      make_chain(payload, offset, head);
      d = '0;
      d.kind = PL_DROP;
      d.qpn = QPN_W'(from_retx ? 16'h0200 + k : 16'h0100 + k);
      d.head_cell = CELL_W'(head);
      d.pay_offset = 6'(offset);
      d.pay_len = PLEN_W'(payload.size());
      @(negedge clk);
      if (from_retx) {retx_drop_valid, retx_drop_req} = {1'b1, d};
      else {drop_valid, drop_req} = {1'b1, d};
      do @(posedge clk); while (!(from_retx ? retx_drop_ready : drop_ready));
      @(negedge clk);
      if (from_retx) retx_drop_valid = 1'b0;
      else drop_valid = 1'b0;
      drops_sent[from_retx]++;
    end
  endtask

  // ---------------------------------------------------------------------
  // Atomic guard: ticketed packets wait for earlier atomics of their QP
  // ---------------------------------------------------------------------

  int next_ticket = 0;

  // Send one ticketed packet of a SEND or WRITE and return its expectation
  task automatic place_packet(int qpn, longint vaddr, int len, output expect_t e,
                              input bit bad = 0);
    byte unsigned   payload[$];
    int             head;
    int             offset;
    gdr_place_req_t r;
    for (int i = 0; i < len; i++) payload.push_back(8'($urandom));
    offset = $urandom_range(0, 63);
    make_chain(payload, offset, head);
    r = '0;
    r.kind = PL_PLACE;
    r.qpn = QPN_W'(qpn);
    r.head_cell = CELL_W'(head);
    r.pay_offset = 6'(offset);
    r.pay_len = PLEN_W'(len);
    r.vaddr = ADDR_W'(vaddr);
    r.key = bad ? BAD_KEY : KEY_W'(32'h0000_0777);
    r.ticket = TICKET_W'(next_ticket);
    r.local_write = 1'b1;
    next_ticket++;
    e.entry  = -1;
    e.placed = 1;
    e.status = 8'(CQS_OK);
    e.vaddr  = vaddr;
    e.bytes  = payload;
    if (!bad) expects.push_back(e);
    @(negedge clk);
    rspseq_valid = 1'b1;
    rspseq_req   = r;
    @(posedge clk);
    while (!rspseq_ready) @(posedge clk);
    @(negedge clk);
    rspseq_valid = 1'b0;
  endtask

  // Count the packet's ticket as retired once it is, or report that it is
  // still held after the given number of cycles
  task automatic expect_retired(int ticket, int cycles, bit retired, string what);
    int waited;
    waited = 0;
    while (int'(done_ticket) <= ticket && waited < cycles) begin
      @(posedge clk);
      waited++;
    end
    check(retired == (int'(done_ticket) > ticket), $sformatf(
          "%s: ticket %0d %s after %0d cycles",
          what,
          ticket,
          retired ? "not retired" : "retired",
          waited
          ));
    if (int'(done_ticket) > ticket) tickets_retired = ticket + 1;
  endtask

  // Set one slot of the guard; an unknown word has no translation yet
  function automatic void guard_slot(int slot, bit valid, bit known, int qpn, int ticket,
                                     longint vaddr);
    guard.slot_valid[slot]  = valid;
    guard.slot_known[slot]  = known;
    guard.slot_qpn[slot]    = QPN_W'(qpn);
    guard.slot_ticket[slot] = TICKET_W'(ticket);
    guard.slot_word[slot]   = (ADDR_W'(vaddr) + HOST_OFFSET) >> 3;
  endfunction

  task automatic guard_step();
    expect_t e;
    longint  base;
    base = 64'h0000_0200_0000_0000;
    $display("tb_placement: atomic guard step");

    // A WRITE over the word of an earlier atomic of its QP waits for it
    guard_slot(0, 1, 1, 7, 0, base + 64'h108);
    place_packet(7, base + 64'h100, 64, e);
    expect_retired(0, 300, 0, "WRITE over an atomic's word");
    guard_slot(0, 0, 0, 0, 0, 0);
    expect_retired(0, 300, 1, "WRITE after the atomic's write response");

    // An atomic released after the packet, another QP and another word do
    // not hold it
    guard_slot(0, 1, 1, 7, 5, base + 64'h208);
    place_packet(7, base + 64'h200, 64, e);
    expect_retired(1, 300, 1, "WRITE ticketed before the atomic");
    guard_slot(0, 1, 1, 7, 0, base + 64'h308);
    place_packet(8, base + 64'h308, 8, e);
    expect_retired(2, 300, 1, "WRITE of another QP");
    place_packet(7, base + 64'h310, 200, e);
    expect_retired(3, 300, 1, "WRITE next to the atomic's word");

    // The word's last byte counts, the byte before its first does not
    guard_slot(0, 1, 1, 7, 0, base + 64'h808);
    place_packet(7, base + 64'h800, 8, e);
    expect_retired(4, 300, 1, "WRITE of the word before");
    place_packet(7, base + 64'h80f, 1, e);
    expect_retired(5, 300, 0, "WRITE of the word's last byte");
    guard_slot(0, 0, 0, 0, 0, 0);
    expect_retired(5, 300, 1, "WRITE of the word's last byte after the atomic");

    // An atomic not yet translated holds every packet of its QP after it
    guard_slot(1, 1, 0, 7, 5, base + 64'h5000);
    place_packet(7, base + 64'h400, 16, e);
    expect_retired(6, 300, 0, "WRITE behind an untranslated atomic");
    guard_slot(1, 1, 1, 7, 5, base + 64'h5000);
    expect_retired(6, 300, 1, "WRITE once the atomic's word is known elsewhere");

    // The second piece of a packet across a page is compared too
    guard_slot(1, 1, 1, 7, 5, base + 64'h1010);
    place_packet(7, base + 64'hfc0, 200, e);
    expect_retired(7, 300, 0, "second piece over an atomic's word");
    guard_slot(1, 0, 0, 0, 0, 0);
    expect_retired(7, 300, 1, "second piece after the atomic");

    // An atomic queued in the responder's table holds the later packets of
    // its own QP only
    guard.queued_valid[3]  = 1'b1;
    guard.queued_qpn[3]    = QPN_W'(9);
    guard.queued_ticket[3] = TICKET_W'(9);
    place_packet(9, base + 64'h600, 64, e);
    expect_retired(8, 300, 1, "packet ticketed before a queued atomic");
    place_packet(10, base + 64'h680, 64, e);
    expect_retired(9, 300, 1, "packet of another QP after a queued atomic");
    place_packet(9, base + 64'h700, 64, e);
    expect_retired(10, 300, 0, "packet after a queued atomic of its QP");
    guard.queued_valid[3] = 1'b0;
    expect_retired(10, 300, 1, "packet once the queued atomic has a slot");

    // So do a release being scanned and an event in the hand-over queue
    guard.scan_valid  = 1'b1;
    guard.scan_qpn    = QPN_W'(11);
    guard.scan_ticket = TICKET_W'(11);
    place_packet(12, base + 64'h900, 64, e);
    expect_retired(11, 300, 1, "packet of another QP during a release scan");
    place_packet(11, base + 64'h980, 64, e);
    expect_retired(12, 300, 0, "packet of the QP whose release is scanned");
    guard.scan_valid = 1'b0;
    expect_retired(12, 300, 1, "packet after the release scan");
    guard.handover_valid[17] = 1'b1;
    guard.handover_qpn[17]   = QPN_W'(13);
    place_packet(14, base + 64'ha00, 64, e);
    expect_retired(13, 300, 1, "packet of another QP beside a hand-over event");
    place_packet(13, base + 64'ha80, 64, e);
    expect_retired(14, 300, 0, "packet of the QP of a hand-over event");
    guard.handover_valid[17] = 1'b0;
    expect_retired(14, 300, 1, "packet once the hand-over event has left");
  endtask

  // Translation outcomes in ticket order
  int                    fails_seen = 0;
  logic   [TICKET_W-1:0] fail_ticket_seen;
  logic   [         7:0] fail_status_seen;
  logic   [   QPN_W-1:0] fail_qpn_seen;
  longint                rsp_cycle = 0;
  longint                known_cycle = 0;
  logic   [TICKET_W-1:0] known_prev = '0;
  bit                    qp_errors_allowed = 0;
  int                    qp_errors = 0;
  bit                    list_failures = 0;
  logic   [   QPN_W-1:0] list_qpn = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fail_valid_out) begin
        fails_seen++;
        fail_ticket_seen = fail_ticket_out;
        fail_status_seen = fail_status_out;
        fail_qpn_seen = fail_qpn_out;
      end

      // List a reported failure in the next cycle, as the sequence tracker does
      if (fail_valid_out && list_failures) begin
        block_valid[0]  <= 1'b1;
        block_qpn[0]    <= fail_qpn_out;
      end
      if (xlate_rsp_valid) rsp_cycle = cycle;
      if (known_ticket != known_prev) known_cycle = cycle;
      known_prev = known_ticket;
      check(int'(known_ticket) <= next_ticket, "only handed-out tickets are known");
      check(gdr_ticket_reached(known_ticket, done_ticket), "a ticket is known before it retires");
    end
  end

  task automatic wait_known(int ticket);
    int waited;
    waited = 0;
    while (int'(known_ticket) < ticket && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    check(int'(known_ticket) >= ticket, $sformatf("ticket %0d known", ticket - 1));
  endtask

  // A ticket is known one cycle after its translation arrives, and a failed
  // translation is reported with its ticket
  task automatic known_step();
    expect_t e;
    longint  base;
    int      fails_before;
    int      ticket;
    base = 64'h0000_0300_0000_0000;
    $display("tb_placement: translation outcome step");
    fails_before = fails_seen;
    ticket = next_ticket;
    place_packet(11, base + 64'h40, 100, e);
    wait_known(ticket + 1);
    repeat (2) @(posedge clk);
    check(fails_seen == fails_before, "a good translation reports no failure");
    check(
        known_cycle - rsp_cycle == 1, $sformatf(
        "the ticket was known %0d cycles after its translation, expected 1", known_cycle - rsp_cycle
        ));
    expect_retired(ticket, 300, 1, "packet with a good translation");

    // A reported failure raises no QP error when its packet retires
    qp_errors_allowed = 1;
    ticket = next_ticket;
    place_packet(11, base + 64'h2000, 64, e, 1);
    wait_known(ticket + 1);
    repeat (2) @(posedge clk);
    check(
        fails_seen == fails_before + 1 && int'(fail_ticket_seen) == ticket &&
              fail_status_seen == 8'(CQS_LOCAL_ACCESS),
        $sformatf(
        "failed translation reported (%0d reports, ticket %0d, status %0d)",
        fails_seen - fails_before,
        fail_ticket_seen,
        fail_status_seen
        ));
    expect_retired(ticket, 300, 1, "packet with a reported failed translation");
    repeat (20) @(posedge clk);
    check(qp_errors == 0, $sformatf(
          "the reported failure raised %0d QP errors when it retired, expected 0", qp_errors));
    qp_errors_allowed = 0;
  endtask

  // Bytes written to host memory in a range of virtual addresses
  function automatic int host_bytes(longint vaddr, int len);
    int count;
    count = 0;
    for (int b = 0; b < len; b++) begin
      if (host.exists(vaddr + b + longint'(HOST_OFFSET))) count++;
    end
    return count;
  endfunction

  // A packet whose translation fails writes none of its bytes, and no packet
  // of its QP after it in ticket order writes any while the failure is
  // listed, even with a good translation
  task automatic block_step();
    expect_t e;
    int      ticket;
    int      fails_before;
    longint  good;
    $display("tb_placement: failed translation step");
    good = 64'h0000_0400_0000_8000;
    fails_before = fails_seen;
    qp_errors_allowed = 1;
    qp_errors = 0;

    // A packet whose second page is the hole, and one right behind it
    list_failures = 1;
    list_qpn = QPN_W'(21);
    ticket = next_ticket;
    place_packet(21, HOLE_VADDR - 64'h40, 300, e);
    void'(expects.pop_back());
    place_packet(21, good, 200, e);
    void'(expects.pop_back());
    expect_retired(ticket, 300, 1, "packet with a failed page");
    expect_retired(ticket + 1, 300, 1, "packet behind the failed translation");
    check(
        fails_seen == fails_before + 1 && int'(fail_ticket_seen) == ticket &&
              fail_status_seen == 8'(CQS_LOCAL_ACCESS) && fail_qpn_seen == list_qpn,
        $sformatf(
        "failure across a page reported (%0d reports, ticket %0d, status %0d, QP %0d)",
        fails_seen - fails_before,
        fail_ticket_seen,
        fail_status_seen,
        fail_qpn_seen
        ));
    check(host_bytes(HOLE_VADDR - 64'h40, 300) == 0, $sformatf(
          "%0d bytes of the packet with a failed page written", host_bytes(HOLE_VADDR - 64'h40, 300)
          ));
    check(host_bytes(good, 200) == 0, $sformatf(
          "%0d bytes of the packet behind the failure written", host_bytes(good, 200)));

    // While the sequence tracker lists the failure, later packets of the QP
    // write nothing, and those of another QP do
    @(negedge clk);
    block_valid[2] = 1'b1;
    block_qpn[2] = QPN_W'(21);
    place_packet(21, good + 64'h400, 100, e);
    void'(expects.pop_back());
    place_packet(22, good + 64'h800, 100, e);
    expect_retired(ticket + 2, 300, 1, "later packet of the failed QP");
    expect_retired(ticket + 3, 300, 1, "packet of another QP");
    check(host_bytes(good + 64'h400, 100) == 0, $sformatf(
          "%0d bytes of a later packet of the failed QP written", host_bytes(good + 64'h400, 100)));
    check(host_bytes(good + 64'h800, 100) == 100, $sformatf(
          "%0d of 100 bytes of another QP's packet written", host_bytes(good + 64'h800, 100)));

    // Once the entry is gone, the QP writes again
    @(negedge clk);
    list_failures = 0;
    block_valid = '0;
    place_packet(21, good + 64'hc00, 100, e);
    expect_retired(ticket + 4, 300, 1, "packet of the QP after its failure left the list");
    check(host_bytes(good + 64'hc00, 100) == 100, $sformatf(
          "%0d of 100 bytes written once the failure left the list", host_bytes(good + 64'hc00, 100)
          ));
    repeat (20) @(posedge clk);
    check(qp_errors == 0, $sformatf(
          "the listed failure and the packets behind it raised %0d QP errors", qp_errors));
    qp_errors_allowed = 0;
  endtask

  initial begin
    rst_n = 1'b0;
    rspseq_valid = 1'b0;
    rspseq_req = '0;
    drop_valid = 1'b0;
    drop_req = '0;
    retx_drop_valid = 1'b0;
    retx_drop_req = '0;
    rdreq_valid = 1'b0;
    rdreq_req = '0;
    rdreq_cancel = 1'b0;
    progress = '0;
    progress.done = 1'b1;
    guard = '0;
    w_beat = 0;
    foreach (cell_used[c]) cell_used[c] = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_placement: reset released");

    fork
      drop_stream(1'b0, DROPS);
      drop_stream(1'b1, DROPS);
      for (int i = 0; i < REQUESTS; i++) begin
        one_request(i);
        if (i % 100 == 99) $display("tb_placement: %0d requests sent", i + 1);
        if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 30)) @(posedge clk);
      end
    join
    $display("tb_placement: %0d cache drops and %0d retransmission-unit drops sent", drops_sent[0],
             drops_sent[1]);

    // Wait for the last done and the last freed cell
    while ((done_order.size() != 0 || cells_held != 0) && cycle < WATCHDOG_CYCLES - 1000) begin
      @(posedge clk);
    end
    guard_step();
    known_step();
    block_step();
    repeat (50) @(posedge clk);
    check(done_order.size() == 0, $sformatf("%0d dones missing", done_order.size()));
    check(cells_held == 0, $sformatf("%0d cells never freed", cells_held));

    // Compare host memory with every placed byte
    foreach (expects[i]) begin
      int wrong;
      wrong = 0;
      foreach (expects[i].bytes[b]) begin
        longint at;
        at = expects[i].vaddr + b + longint'(HOST_OFFSET);
        if (!host.exists(at) || host[at] != expects[i].bytes[b]) wrong++;
      end
      check(wrong == 0, $sformatf(
            "request %0d: %0d of %0d bytes wrong", i, wrong, expects[i].bytes.size()));
    end
    foreach (cancelled_vaddr[i]) begin
      check(host_bytes(cancelled_vaddr[i], cancelled_len[i]) == 0, $sformatf(
            "%0d bytes of cancelled placement %0d written", host_bytes(
            cancelled_vaddr[i], cancelled_len[i]), i));
    end
    $display("tb_placement: %0d cancelled placements wrote nothing", cancelled_vaddr.size());
    check(host.num() == 0 || dones > 0, "dones seen");
    $display("tb_placement: %0d requests, %0d dones, %0d host bytes written", expects.size(),
             dones, host.num());
    $display("tb_placement: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_placement: %0d checks failed", failed);
    $finish;
  end

endmodule
