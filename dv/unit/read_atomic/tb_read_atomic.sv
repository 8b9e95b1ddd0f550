// READ and atomic responder testbench

module tb_read_atomic;
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int HOLD_PERIOD_W = 13;
  localparam int CELL_COUNT_W = CELL_W + 1;
  localparam logic [KEY_W-1:0] BAD_KEY = 32'hDEAD_0001;
  localparam logic [ADDR_W-1:0] READ_BASE = 64'h0000_1000_0000_0000;
  localparam logic [ADDR_W-1:0] ATOMIC_BASE = 64'h0000_2000_0000_0000;
  localparam logic [ADDR_W-1:0] PHYS_OFFSET = 64'h0000_0080_0000_0000;
  localparam int LINE_RATE_PERCENT = 73;  // 200 Gb/s of 273 Gb/s

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT ports
  logic                                 req_valid;
  logic                                 req_ready;
  gdr_rdat_req_t                        req;
  logic              [RDAT_COUNT_W-1:0] free_count;
  logic                                 release_valid;
  logic                                 release_ready;
  gdr_rdat_release_t                    release_event;
  logic                                 flush_valid;
  logic              [       QPN_W-1:0] flush_qpn;
  logic                                 replay_valid;
  logic                                 replay_ready;
  gdr_tx_desc_t                         replay;
  logic              [    TICKET_W-1:0] done_ticket;
  logic                                 op_valid;
  logic                                 op_ready;
  gdr_pa_op_t                           op;
  logic                                 xlate_req_valid;
  logic                                 xlate_req_ready;
  gdr_xlate_req_t                       xlate_req;
  logic                                 xlate_rsp_valid;
  gdr_xlate_rsp_t                       xlate_rsp;
  logic                                 rdrsp_rd_req_valid;
  logic                                 rdrsp_rd_req_ready;
  gdr_dma_req_t                         rdrsp_rd_req;
  logic                                 rdrsp_rd_data_valid;
  gdr_dma_rdata_t                       rdrsp_rd_data;
  logic                                 atomic_rd_req_valid;
  logic                                 atomic_rd_req_ready;
  gdr_dma_req_t                         atomic_rd_req;
  logic                                 atomic_rd_data_valid;
  gdr_dma_rdata_t                       atomic_rd_data;
  logic                                 atomic_wr_req_valid;
  logic                                 atomic_wr_req_ready;
  gdr_dma_req_t                         atomic_wr_req;
  logic                                 atomic_wr_data_valid;
  logic                                 atomic_wr_data_ready;
  gdr_dma_wdata_t                       atomic_wr_data;
  logic                                 atomic_wr_done_valid;
  logic                                 atomic_wr_done_err;
  logic              [CELL_COUNT_W-1:0] txbuf_free_count;
  logic              [CELL_COUNT_W-1:0] txbuf_reserved;
  logic              [      CELL_W-1:0] txbuf_alloc_cell;
  logic                                 txbuf_wr_grant;
  logic                                 other_writer_idle;
  logic                                 txbuf_wr_valid;
  logic              [      CELL_W-1:0] txbuf_wr_cell;
  logic              [      DATA_W-1:0] txbuf_wr_data;
  logic                                 txbuf_link_valid;
  logic              [      CELL_W-1:0] txbuf_link_cell;
  logic              [      CELL_W-1:0] txbuf_link_next;
  logic                                 txbuf_free_valid;
  logic                                 txbuf_free_ready;
  logic              [      CELL_W-1:0] txbuf_free_cell;
  logic                                 desc_valid;
  logic                                 desc_ready;
  gdr_tx_desc_t                         desc;
  gdr_place_pkg::gdr_place_guard_t                      guard;
  logic              [RDAT_ENTRIES-1:0]              handover_valid;
  logic              [RDAT_ENTRIES-1:0][  QPN_W-1:0] handover_qpn;

  gdr_read_atomic #(
      .HOLD_PERIOD_W(HOLD_PERIOD_W)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rspseq_rdat_req_valid    (req_valid),
      .rdat_rspseq_req_ready    (req_ready),
      .rspseq_rdat_req          (req),
      .rdat_rspseq_free_count   (free_count),
      .rspseq_rdat_release_valid(release_valid),
      .rdat_rspseq_release_ready(release_ready),
      .rspseq_rdat_release      (release_event),
      .rspseq_rdat_flush_valid  (flush_valid),
      .rspseq_rdat_flush_qpn    (flush_qpn),
      .rspseq_rdat_handover_valid(handover_valid),
      .rspseq_rdat_handover_qpn (handover_qpn),
      .place_done_ticket        (done_ticket),
      .rdat_place_guard         (guard),
      .rspseq_rdat_replay_valid (replay_valid),
      .rdat_rspseq_replay_ready (replay_ready),
      .rspseq_rdat_replay       (replay),
      .rdat_ctx_op_valid        (op_valid),
      .rdat_ctx_op_ready        (op_ready),
      .rdat_ctx_op              (op),
      .rdat_mpt_xlate_req_valid (xlate_req_valid),
      .rdat_mpt_xlate_req_ready (xlate_req_ready),
      .rdat_mpt_xlate_req       (xlate_req),
      .mpt_rdat_xlate_rsp_valid (xlate_rsp_valid),
      .mpt_rdat_xlate_rsp       (xlate_rsp),
      .rdrsp_dma_rd_req_valid   (rdrsp_rd_req_valid),
      .rdrsp_dma_rd_req_ready   (rdrsp_rd_req_ready),
      .rdrsp_dma_rd_req         (rdrsp_rd_req),
      .dma_rdrsp_rd_data_valid  (rdrsp_rd_data_valid),
      .dma_rdrsp_rd_data        (rdrsp_rd_data),
      .atomic_dma_rd_req_valid  (atomic_rd_req_valid),
      .atomic_dma_rd_req_ready  (atomic_rd_req_ready),
      .atomic_dma_rd_req        (atomic_rd_req),
      .dma_atomic_rd_data_valid (atomic_rd_data_valid),
      .dma_atomic_rd_data       (atomic_rd_data),
      .atomic_dma_wr_req_valid  (atomic_wr_req_valid),
      .atomic_dma_wr_req_ready  (atomic_wr_req_ready),
      .atomic_dma_wr_req        (atomic_wr_req),
      .atomic_dma_wr_data_valid (atomic_wr_data_valid),
      .atomic_dma_wr_data_ready (atomic_wr_data_ready),
      .atomic_dma_wr_data       (atomic_wr_data),
      .dma_atomic_wr_done_valid (atomic_wr_done_valid),
      .dma_atomic_wr_done_err   (atomic_wr_done_err),
      .txbuf_rdat_free_count    (txbuf_free_count),
      .rdat_txbuf_reserved      (txbuf_reserved),
      .txbuf_rdat_alloc_cell    (txbuf_alloc_cell),
      .txbuf_rdat_wr_grant      (txbuf_wr_grant),
      .rdat_txbuf_wr_valid      (txbuf_wr_valid),
      .rdat_txbuf_wr_cell       (txbuf_wr_cell),
      .rdat_txbuf_wr_data       (txbuf_wr_data),
      .rdat_txbuf_link_valid    (txbuf_link_valid),
      .rdat_txbuf_link_cell     (txbuf_link_cell),
      .rdat_txbuf_link_next     (txbuf_link_next),
      .rdat_txbuf_free_valid    (txbuf_free_valid),
      .txbuf_rdat_free_ready    (txbuf_free_ready),
      .rdat_txbuf_free_cell     (txbuf_free_cell),
      .resp_framer_desc_valid   (desc_valid),
      .resp_framer_desc_ready   (desc_ready),
      .resp_framer_desc         (desc)
  );

  // Memory, as the DUT changes it and as the reference model expects it
  byte unsigned dut_mem[logic [ADDR_W-1:0]];
  byte unsigned ref_mem[logic [ADDR_W-1:0]];

  // Background bytes of untouched memory
  function automatic byte unsigned background(logic [ADDR_W-1:0] addr);
    logic [31:0] h;
    h = addr[31:0] ^ addr[63:32];
    h = (h ^ (h >> 13)) * 32'h5BD1_E995;
    return byte'(h ^ (h >> 15));
  endfunction

  function automatic byte unsigned dut_get(logic [ADDR_W-1:0] addr);
    return dut_mem.exists(addr) ? dut_mem[addr] : background(addr);
  endfunction

  function automatic byte unsigned ref_get(logic [ADDR_W-1:0] addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : background(addr);
  endfunction

  // Pages are scattered, so a response that crosses a page needs two reads
  function automatic logic [ADDR_W-1:0] translate(logic [ADDR_W-1:0] vaddr);
    logic [ADDR_W-PAGE_SHIFT-1:0] frame;
    frame = vaddr[ADDR_W-1:PAGE_SHIFT] ^ (ADDR_W - PAGE_SHIFT)'(20'h5A5A5);
    return {frame, vaddr[PAGE_SHIFT-1:0]} + PHYS_OFFSET;
  endfunction

  // Expected outputs
  byte unsigned exp_read[string][$];
  logic [63:0] exp_atomic[string];
  gdr_pa_op_t exp_op[$];
  int expected_responses;
  int seen_responses;
  int seen_bytes;
  int seen_atomics;
  int seen_errors;
  bit flushed_qp[int];
  int after_flush[int];

  // Tickets the DUT must wait for
  logic [TICKET_W-1:0] ticket_issued;
  logic [TICKET_W-1:0] page_ticket[logic [ADDR_W-PAGE_SHIFT-1:0]];
  logic [TICKET_W-1:0] word_ticket[logic [ADDR_W-1:0]][$];

  int passed;
  int failed;
  int cycle;
  int percent_ready;
  int read_latency;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
      if (failed > 20) $fatal(1, "tb_read_atomic: too many failures");
    end
  endfunction

  function automatic string key_of(int qpn, logic [PSN_W-1:0] psn, logic [31:0] offset);
    return $sformatf("%0d/%0d/%0d", qpn, psn, offset);
  endfunction

  function automatic bit passed_ticket(logic [TICKET_W-1:0] ticket);
    logic [TICKET_W-1:0] d;
    d = done_ticket - ticket;
    return !d[TICKET_W-1];
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_read_atomic: watchdog expired at cycle %0d", cycle);
  end

  // ---------------------------------------------------------------------
  // Translation model: in order, a few cycles each
  // ---------------------------------------------------------------------
  typedef struct {
    int             due;
    gdr_xlate_rsp_t rsp;
  } xlate_item_t;
  xlate_item_t xlate_q[$];

  always @(posedge clk) begin
    xlate_rsp_valid <= 1'b0;
    if (rst_n && xlate_req_valid && xlate_req_ready) begin
      xlate_item_t item;
      item.due = cycle + 3 + $urandom_range(0, 6);
      if (xlate_q.size() != 0 && item.due < xlate_q[$].due) item.due = xlate_q[$].due;
      item.rsp.paddr  = translate(xlate_req.vaddr);
      item.rsp.status = (xlate_req.key == BAD_KEY) ? XS_KEY : XS_OK;
      check(xlate_req.len != 0 && 32'(xlate_req.vaddr[PAGE_SHIFT-1:0]) + 32'(xlate_req.len) <= 4096,
            "translation piece inside one page");
      check(xlate_req.access == ACC_REMOTE_READ || xlate_req.access == ACC_ATOMIC,
            "translation access kind");
      xlate_q.push_back(item);
    end
    if (rst_n && xlate_q.size() != 0 && xlate_q[0].due <= cycle) begin
      xlate_rsp_valid <= 1'b1;
      xlate_rsp <= xlate_q.pop_front().rsp;
    end
    xlate_req_ready <= ($urandom_range(0, 99) < 85);
  end

  // ---------------------------------------------------------------------
  // DMA model: one read beat a cycle over both clients, in order per client
  // ---------------------------------------------------------------------
  typedef struct {
    int                due;
    logic [DATA_W-1:0] data;
    bit                last;
  } beat_t;
  beat_t rdrsp_beats[$];
  beat_t atomic_beats[$];
  gdr_dma_req_t write_addr_q[$];
  int write_done_due[$];

  // Atomics that placement must see in the guard until their write response:
  // in a slot of their QP and ticket, with their word once translated, queued
  // in the table with their QP and ticket, or in the hand-over queue
  typedef struct {
    logic [QPN_W-1:0]    qpn;
    logic [TICKET_W-1:0] ticket;
    logic [ADDR_W-1:0]   word;
    longint              from;
  } watched_t;

  watched_t          watched        [$];
  logic [ADDR_W-1:0] write_done_word[$];
  bit                guard_watch = 0;
  bit                op_stopped = 0;
  int                atomic_writes = 0;
  int                guard_covered = 0;

  function automatic void unwatch(logic [ADDR_W-1:0] word);
    foreach (watched[i]) begin
      if (watched[i].word == word) begin
        watched.delete(i);
        return;
      end
    end
  endfunction

  bit prefer_atomic;

  function automatic void queue_read(gdr_dma_req_t r, bit to_atomic);
    logic [ADDR_W-1:0] base;
    int beats;
    int due;
    base  = {r.addr[ADDR_W-1:6], 6'd0};
    beats = (int'(r.addr[5:0]) + int'(r.len) + 63) / 64;
    due   = cycle + read_latency;
    check(r.len != 0 && r.len <= 4096, "DMA read length");
    check((r.addr & 64'hFFF) + 64'(r.len) <= 64'h1000, "DMA read inside 4 KB");
    for (int b = 0; b < beats; b++) begin
      beat_t bt;
      bt.due  = due;
      bt.last = (b == beats - 1);
      for (int k = 0; k < 64; k++) bt.data[8*k+:8] = dut_get(base + 64'(64 * b + k));
      if (to_atomic) atomic_beats.push_back(bt);
      else rdrsp_beats.push_back(bt);
    end
  endfunction

  always @(posedge clk) begin
    bit take_atomic;
    rdrsp_rd_data_valid  <= 1'b0;
    atomic_rd_data_valid <= 1'b0;
    atomic_wr_done_valid <= 1'b0;
    atomic_wr_done_err   <= 1'b0;
    if (rst_n) begin
      // Requests, each checked against the ticket it waits for
      if (rdrsp_rd_req_valid && rdrsp_rd_req_ready) begin
        logic [ADDR_W-PAGE_SHIFT-1:0] frame;
        frame = rdrsp_rd_req.addr[ADDR_W-1:PAGE_SHIFT];
        check(page_ticket.exists(frame), "READ reads a page of a request");
        if (page_ticket.exists(frame)) begin
          check(passed_ticket(page_ticket[frame]), "READ waits for its placement ticket");
        end
        queue_read(rdrsp_rd_req, 1'b0);
      end
      if (atomic_rd_req_valid && atomic_rd_req_ready) begin
        check(atomic_rd_req.len == 8 && atomic_rd_req.addr[2:0] == 3'd0, "atomic read of 8 bytes");
        if (word_ticket.exists(
                atomic_rd_req.addr
            ) && word_ticket[atomic_rd_req.addr].size() != 0) begin
          check(passed_ticket(word_ticket[atomic_rd_req.addr].pop_front()),
                "atomic waits for its placement ticket");
        end else begin
          check(0, "atomic read of an unknown address");
        end
        queue_read(atomic_rd_req, 1'b1);
      end
      if (atomic_wr_req_valid && atomic_wr_req_ready) begin
        check(atomic_wr_req.len == 8 && atomic_wr_req.addr[2:0] == 3'd0, "atomic write of 8 bytes");
        write_addr_q.push_back(atomic_wr_req);
      end
      if (atomic_wr_data_valid && atomic_wr_data_ready) begin
        gdr_dma_req_t w;
        logic [ADDR_W-1:0] base;
        check(write_addr_q.size() != 0, "atomic write data follows its address");
        if (write_addr_q.size() != 0) begin
          w = write_addr_q.pop_front();
          base = {w.addr[ADDR_W-1:6], 6'd0};
          check(atomic_wr_data.strb == (64'hFF << w.addr[5:0]), "atomic write strobes");
          for (int k = 0; k < 64; k++) begin
            if (atomic_wr_data.strb[k]) dut_mem[base+64'(k)] = atomic_wr_data.data[8*k+:8];
          end
          write_done_due.push_back(cycle + read_latency);
          write_done_word.push_back(w.addr >> 3);
        end
      end

      // Return one read beat a cycle, taking turns
      take_atomic = (atomic_beats.size() != 0 && atomic_beats[0].due <= cycle) &&
          (prefer_atomic || !(rdrsp_beats.size() != 0 && rdrsp_beats[0].due <= cycle));
      if (take_atomic) begin
        beat_t bt;
        bt = atomic_beats.pop_front();
        atomic_rd_data_valid <= 1'b1;
        atomic_rd_data.data  <= bt.data;
        atomic_rd_data.last  <= bt.last;
        atomic_rd_data.err   <= 1'b0;
      end else if (rdrsp_beats.size() != 0 && rdrsp_beats[0].due <= cycle) begin
        beat_t bt;
        bt = rdrsp_beats.pop_front();
        rdrsp_rd_data_valid <= 1'b1;
        rdrsp_rd_data.data  <= bt.data;
        rdrsp_rd_data.last  <= bt.last;
        rdrsp_rd_data.err   <= 1'b0;
      end
      prefer_atomic <= !prefer_atomic;
      if (write_done_due.size() != 0 && write_done_due[0] <= cycle) begin
        void'(write_done_due.pop_front());
        unwatch(write_done_word.pop_front());
        atomic_wr_done_valid <= 1'b1;
        atomic_writes++;
      end
    end
    rdrsp_rd_req_ready   <= ($urandom_range(0, 99) < 90);
    atomic_rd_req_ready  <= ($urandom_range(0, 99) < 80);
    atomic_wr_req_ready  <= ($urandom_range(0, 99) < 80);
    atomic_wr_data_ready <= ($urandom_range(0, 99) < 80);
  end

  // ---------------------------------------------------------------------
  // Transmit buffer and framer models
  // ---------------------------------------------------------------------
  logic [DATA_W-1:0] cell_data[CELLS];
  logic [CELL_W-1:0] cell_next[CELLS];
  logic [CELL_W-1:0] free_cells[$];
  bit cell_used[CELLS];

  // The scheduler's writes take the port in cycles without a response beat
  assign txbuf_wr_grant = rdrsp_rd_data_valid || other_writer_idle;


  task automatic framer_take(gdr_tx_desc_t d);
    string k;
    int qpn;
    qpn = int'(d.qpn);
    check(d.tx_class == TXC_RESP, "response class");
    if (flushed_qp.exists(qpn)) after_flush[qpn]++;
    if (d.opcode == OP_READ_RESP) begin
      int cells;
      logic [CELL_W-1:0] c;
      byte unsigned got[$];
      k = key_of(qpn, d.psn, d.ext.read_resp.offset);
      cells = (int'(d.pay_len) + 63) / 64;
      c = d.head_cell;
      for (int i = 0; i < cells; i++) begin
        check(cell_used[c], "response cell was written");
        for (int b = 0; b < 64 && 64 * i + b < int'(d.pay_len); b++)
        got.push_back(cell_data[c][8*b+:8]);
        cell_used[c] = 0;
        free_cells.push_back(c);
        c = cell_next[c];
      end
      seen_bytes += int'(d.pay_len);
      if (!exp_read.exists(k)) begin
        check(flushed_qp.exists(qpn), $sformatf("unexpected READ response %s", k));
      end else begin
        bit same;
        same = (got.size() == exp_read[k].size());
        for (int i = 0; same && i < got.size(); i++) same = (got[i] == exp_read[k][i]);
        check(same, $sformatf("READ response %s payload, %0d bytes", k, d.pay_len));
        check(d.ext.read_resp.tag == 32'(qpn * 1000 + int'(d.psn)), "READ response tag");
        exp_read.delete(k);
        seen_responses++;
      end
    end else begin
      check(d.opcode == OP_ATOMIC_RESP && d.pay_len == 0, "atomic response opcode");
      k = key_of(qpn, d.psn, 0);
      if (!exp_atomic.exists(k)) begin
        check(flushed_qp.exists(qpn), $sformatf("unexpected atomic response %s", k));
      end else begin
        check(d.ext.atomic_resp.orig == exp_atomic[k], $sformatf(
              "atomic %s returned %h, expected %h", k, d.ext.atomic_resp.orig, exp_atomic[k]));
        exp_atomic.delete(k);
        seen_responses++;
        seen_atomics++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      free_cells = {};
      for (int c = 0; c < CELLS; c++) begin
        free_cells.push_back(CELL_W'(c));
        cell_used[c] = 0;
      end
    end else begin
      if (txbuf_wr_valid) begin
        check(free_cells.size() != 0 && txbuf_wr_cell == free_cells[0],
              "write takes the free cell");
        void'(free_cells.pop_front());
        cell_data[txbuf_wr_cell] = txbuf_wr_data;
        cell_used[txbuf_wr_cell] = 1;
      end
      if (txbuf_link_valid) cell_next[txbuf_link_cell] = txbuf_link_next;
      if (txbuf_free_valid && txbuf_free_ready) begin
        check(cell_used[txbuf_free_cell], "freed cell was in use");
        cell_used[txbuf_free_cell] = 0;
        free_cells.push_back(txbuf_free_cell);
      end
      if (desc_valid && desc_ready) framer_take(desc);
    end
    txbuf_alloc_cell <= (free_cells.size() != 0) ? free_cells[0] : '0;
    txbuf_free_count <= CELL_COUNT_W'(free_cells.size());
    txbuf_free_ready <= ($urandom_range(0, 99) < 70);
    other_writer_idle <= ($urandom_range(0, 99) < 70);
    desc_ready <= ($urandom_range(0, 99) < percent_ready);
  end

  // ---------------------------------------------------------------------
  // Pipeline A events
  // ---------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && op_valid && op_ready) begin
      int found;
      found = -1;
      foreach (exp_op[i]) begin
        if (found < 0 && exp_op[i].kind == op.kind && exp_op[i].qpn == op.qpn &&
            (op.kind == PA_ERROR || exp_op[i].rx.psn == op.rx.psn)) begin
          found = i;
        end
      end
      // Answer an error as pipeline A does, by flushing the QP
      if (op.kind == PA_ERROR && !flushed_qp.exists(int'(op.qpn))) begin
        flushed_qp[int'(op.qpn)]  = 1;
        after_flush[int'(op.qpn)] = 0;
        flush_q.push_back(op.qpn);
      end
      if (found < 0) begin
        check(op.kind == PA_ERROR && flushed_qp.exists(int'(op.qpn)), $sformatf(
              "unexpected event kind %0d QP %0d", op.kind, op.qpn));
      end else begin
        check(
            op.aux == exp_op[found].aux, $sformatf(
            "event kind %0d QP %0d aux %h, expected %h", op.kind, op.qpn, op.aux, exp_op[found].aux
            ));
        if (op.kind == PA_ERROR) seen_errors++;
        exp_op.delete(found);
      end
    end
    op_ready <= !op_stopped && ($urandom_range(0, 99) < 80);
  end


  always @(posedge clk) begin
    if (rst_n && guard_watch) begin
      foreach (watched[i]) begin
        logic [TICKET_W-1:0] distance;
        bit covered;
        if (watched[i].from > cycle) continue;
        covered = 0;
        for (int h = 0; h < RDAT_ENTRIES; h++) begin
          if (guard.handover_valid[h] && guard.handover_qpn[h] == watched[i].qpn) covered = 1;
          if (guard.queued_valid[h] && guard.queued_qpn[h] == watched[i].qpn &&
              guard.queued_ticket[h] == watched[i].ticket) begin
            covered = 1;
          end
        end
        distance = watched[i].ticket - guard.scan_ticket;
        if (guard.scan_valid && guard.scan_qpn == watched[i].qpn && !distance[TICKET_W-1]) begin
          covered = 1;
        end
        for (int s = 0; s < ATOMIC_SLOTS; s++) begin
          if (guard.slot_valid[s] && guard.slot_qpn[s] == watched[i].qpn &&
              guard.slot_ticket[s] == watched[i].ticket &&
              (!guard.slot_known[s] || 64'(guard.slot_word[s]) == watched[i].word)) begin
            covered = 1;
          end
        end
        check(covered, $sformatf("atomic of QP %0d ticket %0d word %h missing from the guard",
                                 watched[i].qpn, watched[i].ticket, watched[i].word));
        if (covered) guard_covered++;
      end
    end
  end

  // Requests and releases, each held until taken
  gdr_rdat_req_t req_q[$];
  gdr_rdat_release_t release_q[$];

  // Show the waiting atomics and releases as the hand-over queue does
  always @(negedge clk) begin
    int n;
    n = 0;
    handover_valid = '0;
    foreach (req_q[i]) begin
      if (n < RDAT_ENTRIES && req_q[i].kind != RDAT_READ && !req_q[i].held) begin
        handover_valid[n] = 1'b1;
        handover_qpn[n] = req_q[i].qpn;
        n++;
      end
    end
    foreach (release_q[i]) begin
      if (n < RDAT_ENTRIES) begin
        handover_valid[n] = 1'b1;
        handover_qpn[n] = release_q[i].qpn;
        n++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) void'(req_q.pop_front());
      if (release_valid && release_ready) void'(release_q.pop_front());
    end
    req_valid <= req_q.size() != 0;
    if (req_q.size() != 0) req <= req_q[0];
    release_valid <= rst_n && release_q.size() != 0;
    if (release_q.size() != 0) release_event <= release_q[0];
  end

  // Answers from replay records, each held until taken
  gdr_tx_desc_t replay_q[$];

  always @(posedge clk) begin
    if (rst_n && replay_valid && replay_ready) void'(replay_q.pop_front());
    replay_valid <= rst_n && replay_q.size() != 0;
    if (replay_q.size() != 0) replay <= replay_q[0];
  end

  // Flushes, one a cycle
  logic [QPN_W-1:0] flush_q[$];

  always @(posedge clk) begin
    flush_valid <= 1'b0;
    if (rst_n && flush_q.size() != 0) begin
      flush_valid <= 1'b1;
      flush_qpn   <= flush_q.pop_front();
    end
  end

  // Placement tickets retire slowly
  always @(posedge clk) begin
    if (!rst_n) done_ticket <= '0;
    else if (done_ticket != ticket_issued && $urandom_range(0, 3) == 0)
      done_ticket <= done_ticket + 1'b1;
  end

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------
  function automatic gdr_rdat_req_t make_read(int qpn, logic [PSN_W-1:0] psn,
                                              logic [ADDR_W-1:0] vaddr, int len, int offset,
                                              logic [7:0] mtu);
    gdr_rdat_req_t r;
    r = '0;
    r.kind = RDAT_READ;
    r.qpn = QPN_W'(qpn);
    r.psn = psn;
    r.tag = 32'(qpn * 1000 + int'(psn));
    r.vaddr = vaddr;
    r.len = 32'(len);
    r.offset = 32'(offset);
    r.rkey = 32'h0000_1234;
    r.pd = 16'h77;
    r.mtu = mtu;
    r.peer.dst_qpn = 24'(qpn + 100);
    return r;
  endfunction

  function automatic gdr_rdat_req_t make_atomic(int qpn, logic [PSN_W-1:0] psn,
                                                logic [ADDR_W-1:0] vaddr, bit add,
                                                logic [63:0] swap_add, logic [63:0] compare);
    gdr_rdat_req_t r;
    r = '0;
    r.kind = add ? RDAT_FETCH_ADD : RDAT_CMP_SWAP;
    r.qpn = QPN_W'(qpn);
    r.psn = psn;
    r.tag = 32'(qpn * 1000 + int'(psn));
    r.vaddr = vaddr;
    r.rkey = 32'h0000_5678;
    r.pd = 16'h77;
    r.swap_add = swap_add;
    r.compare = compare;
    return r;
  endfunction

  // Record what a request must produce once it runs
  task automatic expect_run(gdr_rdat_req_t r);
    if (r.rkey == BAD_KEY) begin
      gdr_pa_op_t e;
      e = '0;
      e.kind = PA_ERROR;
      e.qpn = r.qpn;
      e.aux = AUX_W'(CQS_REMOTE_ACCESS);
      exp_op.push_back(e);
    end else if (r.kind == RDAT_READ) begin
      int mtu;
      int done;
      mtu  = int'(gdr_mtu_bytes(r.mtu));
      done = 0;
      while (done < int'(r.len)) begin
        int n;
        byte unsigned bytes[$];
        n = (int'(r.len) - done < mtu) ? int'(r.len) - done : mtu;
        for (int i = 0; i < n; i++) bytes.push_back(ref_get(translate(r.vaddr + 64'(done + i))));
        exp_read[key_of(int'(r.qpn), r.psn, r.offset+32'(done))] = bytes;
        expected_responses++;
        done += n;
      end
    end else begin
      logic [ADDR_W-1:0] pa;
      logic [63:0] value;
      logic [63:0] next;
      gdr_pa_op_t e;
      pa = translate(r.vaddr);
      for (int i = 0; i < 8; i++) value[8*i+:8] = ref_get(pa + 64'(i));
      if (r.kind == RDAT_FETCH_ADD) next = value + r.swap_add;
      else next = (value == r.compare) ? r.swap_add : value;
      for (int i = 0; i < 8; i++) ref_mem[pa+64'(i)] = next[8*i+:8];
      exp_atomic[key_of(int'(r.qpn), r.psn, 0)] = value;
      expected_responses++;
      e = '0;
      e.kind = PA_ATOMIC_DONE;
      e.qpn = r.qpn;
      e.rx.psn = r.psn;
      e.aux = value;
      exp_op.push_back(e);
    end
  endtask

  // Note the ticket of every page or word the request reads
  task automatic note_tickets(gdr_rdat_req_t r, logic [TICKET_W-1:0] ticket);
    if (r.rkey == BAD_KEY) return;
    if (r.kind == RDAT_READ) begin
      for (
          logic [ADDR_W-1:0] v = {r.vaddr[ADDR_W-1:PAGE_SHIFT], 12'd0};
          v < r.vaddr + 64'(r.len);
          v += 64'h1000
      ) begin
        page_ticket[translate(v)>>PAGE_SHIFT] = ticket;
      end
    end else begin
      word_ticket[translate(r.vaddr)].push_back(ticket);
    end
  endtask

  task automatic submit(gdr_rdat_req_t r);
    ticket_issued = ticket_issued + TICKET_W'($urandom_range(0, 2));
    r.ticket = ticket_issued;
    req_q.push_back(r);
    if (guard_watch && r.kind != RDAT_READ && !r.held) begin
      watched.push_back('{qpn: r.qpn, ticket: r.ticket, word: translate(r.vaddr) >> 3,
                          from: cycle + 3});
    end
    @(posedge clk);
    if (!r.held) begin
      note_tickets(r, r.ticket);
      expect_run(r);
    end
  endtask

  task automatic release_qp(int qpn, logic [PSN_W-1:0] epsn, gdr_rdat_req_t held_reqs[$]);
    gdr_rdat_release_t e;
    ticket_issued = ticket_issued + 1'b1;
    e.qpn = QPN_W'(qpn);
    e.epsn = epsn;
    e.ticket = ticket_issued;
    while (req_q.size() != 0) @(posedge clk);
    release_q.push_back(e);
    @(posedge clk);
    foreach (held_reqs[i]) begin
      note_tickets(held_reqs[i], ticket_issued);
      expect_run(held_reqs[i]);
    end
  endtask

  task automatic drain(string what, int limit, int held_left = 0);
    int start;
    start = cycle;
    while ((req_q.size() != 0 || release_q.size() != 0 || replay_q.size() != 0 || exp_read.size() != 0 || exp_atomic.size() != 0 || exp_op.size() != 0 ||
            free_count != RDAT_COUNT_W'(RDAT_ENTRIES - held_left) || free_cells.size() != CELLS) &&
           cycle - start < limit) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check(exp_read.size() == 0, $sformatf("%s: %0d READ responses missing", what, exp_read.size()));
    check(exp_atomic.size() == 0, $sformatf(
          "%s: %0d atomic responses missing", what, exp_atomic.size()));
    check(exp_op.size() == 0, $sformatf("%s: %0d events missing", what, exp_op.size()));
    check(free_count == RDAT_COUNT_W'(RDAT_ENTRIES - held_left), $sformatf(
          "%s: %0d entries free", what, free_count));
    check(free_cells.size() == CELLS, $sformatf("%s: %0d cells returned", what, free_cells.size()));
    check(txbuf_reserved == '0, $sformatf("%s: no cells reserved", what));
    $display("tb_read_atomic: %s done at cycle %0d, %0d responses so far", what, cycle,
             seen_responses);
  endtask

  // Scenarios
  task automatic directed_reads();
    $display("tb_read_atomic: directed READs");
    submit(make_read(1, 24'd10, READ_BASE + 64'h0000_0003, 1, 0, MTU_1K));
    submit(make_read(1, 24'd11, READ_BASE + 64'h0001_0fc5, 3000, 0, MTU_1K));
    submit(make_read(2, 24'hFFFFFF, READ_BASE + 64'h0002_0000, 4096, 0, MTU_4K));
    submit(make_read(2, 24'd0, READ_BASE + 64'h0003_0a11, 9000, 2048, MTU_2K));
    submit(make_read(3, 24'd5, READ_BASE + 64'h0004_0ff8, 64, 0, MTU_4K));
    submit(make_read(3, 24'd6, READ_BASE + 64'h0005_0040, 128, 0, MTU_1K));
    drain("directed READs", 50000);
  endtask

  task automatic directed_atomics();
    logic [ADDR_W-1:0] a;
    $display("tb_read_atomic: directed atomics");
    guard_watch = 1;
    guard_covered = 0;
    a = ATOMIC_BASE + 64'h100;
    submit(make_atomic(4, 24'd1, a, 1'b1, 64'd5, 64'd0));
    submit(make_atomic(5, 24'd1, a, 1'b1, 64'h1_0000_0000, 64'd0));
    submit(make_atomic(4, 24'd2, a + 64'd8, 1'b0, 64'hAAAA, 64'd0));
    begin
      logic [63:0] now;
      for (int i = 0; i < 8; i++) now[8*i+:8] = ref_get(translate(a + 64'd16) + 64'(i));
      submit(make_atomic(6, 24'd7, a + 64'd16, 1'b0, 64'h1234, now));
    end
    submit(make_atomic(4, 24'd3, a, 1'b1, 64'hFFFF_FFFF_FFFF_FFFF, 64'd0));
    submit(make_atomic(6, 24'd8, a + 64'd56, 1'b1, 64'd9, 64'd0));
    drain("directed atomics", 50000);
    guard_watch = 0;
    check(watched.size() == 0 && guard_covered > 0, $sformatf(
          "guard watched every atomic to its write response (%0d left, %0d cycles covered)",
          watched.size(), guard_covered));
    $display("tb_read_atomic: guard covered the atomics for %0d slot-cycles", guard_covered);
  endtask

  // Held requests whose ePSN stops moving put their QP in error once; a QP
  // whose releases keep coming keeps its held requests
  task automatic hold_expiry();
    gdr_rdat_req_t r;
    gdr_rdat_req_t kept[$];
    gdr_pa_op_t e;
    int start;
    $display("tb_read_atomic: held requests of a QP whose ePSN stops");
    for (int i = 0; i < 3; i++) begin
      r = make_read(12, 24'(60 + i), READ_BASE + 64'h0030_0000 + 64'(i * 4096), 512, 0, MTU_1K);
      r.held = 1'b1;
      submit(r);
    end
    r = make_read(13, 24'd50, READ_BASE + 64'h0031_0000, 512, 0, MTU_1K);
    r.held = 1'b1;
    submit(r);
    kept.push_back(r);
    e = '0;
    e.kind = PA_ERROR;
    e.qpn = QPN_W'(12);
    e.aux = AUX_W'(CQS_RETRY_EXCEEDED);
    exp_op.push_back(e);
    start = cycle;
    while (cycle - start < 4 * (1 << HOLD_PERIOD_W)) begin
      repeat ((1 << HOLD_PERIOD_W) / 2) @(posedge clk);
      if (cycle - start < 2 * (1 << HOLD_PERIOD_W) - 16)
        check(exp_op.size() == 1, $sformatf("held requests expired after %0d cycles", cycle - start
              ));
      release_qp(13, 24'd40, '{});
    end
    check(exp_op.size() == 0, "QP whose ePSN stopped put in error");
    drain("expired QP flushed", 50000, 1);
    release_qp(13, 24'd51, kept);
    drain("live QP released", 50000);
  endtask

  // Answers from replay records leave as atomic responses without touching
  // memory, beside atomics of the engine; a flushed QP's answers do not
  task automatic replays();
    gdr_tx_desc_t d;
    logic [ADDR_W-1:0] a;
    $display("tb_read_atomic: answers from replay records");
    a = ATOMIC_BASE + 64'h300;
    for (int i = 0; i < 6; i++) begin
      d = '0;
      d.tx_class = TXC_RESP;
      d.qpn = QPN_W'(9 + i % 2);
      d.opcode = OP_ATOMIC_RESP;
      d.psn = 24'(100 + i);
      d.ext.atomic_resp.tag = 32'(i);
      d.ext.atomic_resp.orig = {$urandom, $urandom};
      exp_atomic[key_of(int'(d.qpn), d.psn, 0)] = d.ext.atomic_resp.orig;
      replay_q.push_back(d);
      if (i == 2) submit(make_atomic(9, 24'd90, a, 1'b1, 64'd3, 64'd0));
    end
    drain("answers from records", 50000);

    // Answers already queued for a flushed QP are dropped
    flushed_qp[11] = 1;
    after_flush[11] = 0;
    for (int i = 0; i < 3; i++) begin
      d = '0;
      d.tx_class = TXC_RESP;
      d.qpn = QPN_W'(11);
      d.opcode = OP_ATOMIC_RESP;
      d.psn = 24'(200 + i);
      replay_q.push_back(d);
    end
    flush_q.push_back(QPN_W'(11));
    drain("answers of a flushed QP", 50000);
    check(after_flush[11] <= 2, $sformatf("%0d answers of a flushed QP", after_flush[11]));
  endtask

  // An atomic held ahead of a READ of the same word runs first
  task automatic held_in_order();
    gdr_rdat_req_t atomic;
    gdr_rdat_req_t read;
    gdr_rdat_req_t later;
    gdr_rdat_req_t held[$];
    $display("tb_read_atomic: held requests released in PSN order");
    read = make_read(7, 24'd21, ATOMIC_BASE + 64'h200, 8, 0, MTU_1K);
    read.held = 1'b1;
    later = make_read(7, 24'd40, READ_BASE + 64'h0006_0000, 100, 0, MTU_1K);
    later.held = 1'b1;
    atomic = make_atomic(7, 24'd20, ATOMIC_BASE + 64'h200, 1'b1, 64'd77, 64'd0);
    atomic.held = 1'b1;
    submit(read);
    submit(later);
    submit(atomic);
    repeat (50) @(posedge clk);
    held.push_back(atomic);
    held.push_back(read);
    release_qp(7, 24'd22, held);
    drain("held release", 50000, 1);
    held.delete();
    held.push_back(later);
    release_qp(7, 24'd41, held);
    drain("second release", 50000);
  endtask

  // A flushed QP frees its held entries at once and stops its READs
  task automatic flush_mid_read();
    gdr_rdat_req_t r;
    string keys[$];
    $display("tb_read_atomic: QP flushed with READs in flight");
    r = make_read(8, 24'd30, READ_BASE + 64'h0010_0000, 262144, 0, MTU_4K);
    submit(r);
    for (int i = 0; i < 4; i++) begin
      r = make_read(8, 24'(40 + i), READ_BASE + 64'h0020_0000 + 64'(i * 8192), 4096, 0, MTU_1K);
      r.held = 1'b1;
      submit(r);
    end
    submit(make_read(9, 24'd50, READ_BASE + 64'h0030_0000, 20000, 0, MTU_2K));
    repeat (1500) @(posedge clk);
    flushed_qp[8]  = 1;
    after_flush[8] = 0;
    flush_q.push_back(QPN_W'(8));
    foreach (exp_read[k]) begin
      if (k.substr(0, 1) == "8/") keys.push_back(k);
    end
    foreach (keys[i]) exp_read.delete(keys[i]);
    drain("flush", 100000);
    $display("tb_read_atomic: %0d responses of QP 8 after its flush", after_flush[8]);
    check(after_flush[8] <= 2, $sformatf("%0d responses of a flushed QP", after_flush[8]));
  endtask

  task automatic bad_key();
    gdr_rdat_req_t r;
    $display("tb_read_atomic: translation failures");
    r = make_read(10, 24'd3, READ_BASE + 64'h0040_0000, 5000, 0, MTU_1K);
    r.rkey = BAD_KEY;
    submit(r);
    r = make_atomic(11, 24'd4, ATOMIC_BASE + 64'h300, 1'b1, 64'd1, 64'd0);
    r.rkey = BAD_KEY;
    submit(r);
    submit(make_read(12, 24'd9, READ_BASE + 64'h0041_0000, 700, 0, MTU_1K));
    drain("translation failures", 50000);
  endtask

  // Pipeline A stops taking events, as it does while placement waits for an
  // atomic and its own output waits for placement. Every atomic must still
  // reach its write response and leave the guard, also behind READs that
  // fail and atomics whose results wait for pipeline A.
  task automatic pipeline_a_stopped();
    logic [ADDR_W-1:0] a;
    int start;
    int writes;
    $display("tb_read_atomic: atomics and failed READs while pipeline A takes no event");
    op_stopped = 1;
    guard_watch = 1;
    a = ATOMIC_BASE + 64'h600;
    writes = atomic_writes;
    for (int i = 0; i < 6; i++) begin
      gdr_rdat_req_t r;
      r = make_read(50 + i, 24'd2, READ_BASE + 64'h0050_0000, 300, 0, MTU_1K);
      r.rkey = BAD_KEY;
      submit(r);
    end
    for (int i = 0; i < 12; i++) begin
      submit(make_atomic(60 + (i % 3), 24'(10 + i), a + 64'(8 * i), 1'b1, 64'(i + 1), 64'd0));
    end
    start = cycle;
    while ((watched.size() != 0 || atomic_writes - writes < 12) && cycle - start < 20000) begin
      @(posedge clk);
    end
    check(atomic_writes - writes == 12 && watched.size() == 0, $sformatf(
          "%0d of 12 atomics written and %0d left in the guard while pipeline A takes no event",
          atomic_writes - writes, watched.size()));
    check(!op_ready, "pipeline A stayed stopped");
    guard_watch = 0;
    op_stopped = 0;
    drain("atomics and failed READs while pipeline A stops", 50000);
  endtask

  task automatic random_mix(int count);
    $display("tb_read_atomic: %0d random READs and atomics", count);
    for (int i = 0; i < count; i++) begin
      int qpn;
      qpn = 20 + $urandom_range(0, 15);
      if ($urandom_range(0, 3) == 0) begin
        submit(make_atomic(
               qpn,
               24'(1000 + i),
               ATOMIC_BASE + 64'h1000 + 64'(8 * $urandom_range(
                   0, 7
               )),
               1'($urandom_range(
                   0, 1
               )),
               {
                 $urandom, $urandom
               },
               64'd0
               ));
      end else begin
        submit(make_read(
               qpn,
               24'(1000 + i),
               READ_BASE + 64'h0100_0000 + 64'(i) * 64'h0004_0000 + 64'($urandom_range(
                   0, 4095
               )),
               $urandom_range(
                   1, 12000
               ),
               0,
               8'($urandom_range(
                   0, 2))
               ));
      end
    end
    drain("random mix", 400000);
  endtask

  // Reset in mid-traffic: the models drop what the engine had in flight, and
  // a READ is presented in the first cycle after the reset ends
  task automatic reset_mid_traffic();
    gdr_rdat_req_t first;
    $display("tb_read_atomic: reset with READs and atomics in flight");
    for (int i = 0; i < 24; i++) begin
      if (i % 3 == 0) begin
        submit(make_atomic(
               50 + i % 4,
               24'(3000 + i),
               ATOMIC_BASE + 64'h2000 + 64'(8 * (i % 5)),
               1'b1,
               64'(i + 1),
               64'd0
               ));
      end else begin
        submit(make_read(
               50 + i % 4,
               24'(3000 + i),
               READ_BASE + 64'h0400_0000 + 64'(i) * 64'h8000 + 64'(i * 37),
               5000 + i * 300,
               0,
               MTU_2K
               ));
      end
    end
    repeat (300) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    xlate_q.delete();
    rdrsp_beats.delete();
    atomic_beats.delete();
    write_addr_q.delete();
    write_done_due.delete();
    req_q.delete();
    release_q.delete();
    flush_q.delete();
    exp_read.delete();
    exp_atomic.delete();
    exp_op.delete();
    word_ticket.delete();
    page_ticket.delete();
    ticket_issued = '0;
    foreach (ref_mem[a]) ref_mem[a] = dut_get(a);
    repeat (3) @(posedge clk);

    first = make_read(54, 24'd1, READ_BASE + 64'h0500_0011, 3000, 0, MTU_1K);
    first.ticket = '0;
    @(negedge clk);
    req_q.push_back(first);
    rst_n <= 1'b1;
    note_tickets(first, first.ticket);
    expect_run(first);
    @(posedge clk);
    @(negedge clk);
    check(req_valid && req_ready, "request taken in the first cycle after reset");
    drain("first request after reset", 50000);
    random_mix(60);
  endtask

  // Line rate: 16 KB READs at 4 KB MTU against a 400-cycle memory
  task automatic line_rate();
    int start;
    int bytes_before;
    int beats;
    $display("tb_read_atomic: line rate against a 400-cycle memory");
    read_latency = 400;
    percent_ready = 100;
    bytes_before = seen_bytes;
    start = cycle;
    for (int i = 0; i < 64; i++) begin
      submit(make_read(
             40 + i % 8,
             24'(2000 + i),
             READ_BASE + 64'h0800_0000 + 64'(i) * 64'h10000,
             16384,
             0,
             MTU_4K
             ));
    end
    drain("line rate", 200000);
    beats = (seen_bytes - bytes_before) / 64;
    $display("tb_read_atomic: %0d payload beats in %0d cycles, %0d%% of the datapath", beats,
             cycle - start - 20, 100 * beats / (cycle - start - 20));
    check(100 * beats >= LINE_RATE_PERCENT * (cycle - start - 20 - 400 - 200),
          "READ responses keep up with 200 Gb/s");
    read_latency  = 60;
    percent_ready = 70;
  endtask

  initial begin
    flush_valid = 1'b0;
    flush_qpn = '0;
    ticket_issued = '0;
    percent_ready = 70;
    read_latency = 60;
    prefer_atomic = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    directed_reads();
    directed_atomics();
    held_in_order();
    replays();
    hold_expiry();
    bad_key();
    pipeline_a_stopped();
    flush_mid_read();
    random_mix(200);
    reset_mid_traffic();
    line_rate();

    // Memory under the atomics matches the reference
    foreach (ref_mem[a]) check(dut_get(a) == ref_mem[a], $sformatf("memory at %h", a));
    $display("tb_read_atomic: %0d responses, %0d atomics, %0d errors, %0d payload bytes",
             seen_responses, seen_atomics, seen_errors, seen_bytes);
    check(seen_atomics > 0 && seen_errors >= 2, "every case reached");
    $display("tb_read_atomic: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_read_atomic: failures");
    $finish;
  end

endmodule
