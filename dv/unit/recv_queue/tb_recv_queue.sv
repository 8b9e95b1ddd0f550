// Receive queue testbench

module tb_recv_queue;
  import gdr_pkg::*;
  import gdr_recv_pkg::*;

  localparam int FETCHES = 3000;
  localparam int MEM_LATENCY = 400;
  localparam int QPS = 8;
  localparam int CYCLES = 1_000_000;
  localparam int FLUSH_PLACES = 4;
  localparam int FLUSH_GAP = 8;
  localparam int FLUSH_HOLD = 200;

  logic                                                clk;
  logic                                                rst_n;
  longint                                              cycle;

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
  logic                                                flush_valid;
  logic           [        QPN_W-1:0]                  flush_qpn;
  logic                                                flush_room;
  logic                                                rwqe_valid;
  logic                                                rwqe_ready;
  gdr_pa_op_t                                          rwqe;

  int                                                  passed;
  int                                                  failed;

  tb_clock #(
      .NAME           ("tb_recv_queue"),
      .WATCHDOG_CYCLES(CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  gdr_recv_queue u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_rq_fetch_valid  (fetch_valid),
      .seq_rq_fetch        (fetch),
      .rq_seq_fetch_room   (fetch_room),
      .ctx_rq_flush_valid  (flush_valid),
      .ctx_rq_flush_qpn    (flush_qpn),
      .rq_ctx_flush_room   (flush_room),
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

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("tb_recv_queue: FAIL %s at cycle %0d", what, cycle);
    end
  endtask

  // Host memory model: every 64-byte WQE slot holds fields derived from its address
  function automatic gdr_recv_wqe_t wqe_at(logic [ADDR_W-1:0] addr);
    gdr_recv_wqe_t wqe;
    wqe = '0;
    wqe.addr = {addr[31:0], ~addr[31:0]};
    wqe.len = addr[37:6] ^ 32'h5a5a_0000;
    wqe.lkey = addr[31:0] + 32'h0001_0001;
    wqe.index = addr[21:6];
    return wqe;
  endfunction

  // Reference: the WQE reads each fetch must give, in order
  typedef struct {
    logic [QPN_W-1:0]     qpn;
    logic [WQE_IDX_W-1:0] index;
    logic [ADDR_W-1:0]    addr;
  } expect_t;

  expect_t expected[$];
  logic [QPN_W-1:0] flush_expected[$];
  int flushes_sent;
  bit full_seen;

  always @(posedge clk) if (rst_n && u_dut.free_q == '0) full_seen = 1'b1;

  int flushes_returned;
  logic [ADDR_W-1:0] qp_base[QPS];
  int qp_log_size[QPS];
  logic [WQE_IDX_W-1:0] qp_next[QPS];
  int requested;

  // Memory: reads answered in order after a fixed latency, some with an error
  typedef struct {
    longint            due;
    logic [ADDR_W-1:0] addr;
    logic              err;
  } read_t;

  read_t reads[$];
  int error_percent;
  int errors_given;

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      read_t read;
      check(rd_req.len == DMA_LEN_W'(RWQE_BYTES), "read length 64");
      check(rd_req.addr[5:0] == '0, "read aligned to 64 bytes");
      read.due = cycle + MEM_LATENCY + $urandom_range(0, 3);
      if (reads.size() != 0 && read.due < reads[$].due) read.due = reads[$].due;
      read.addr = rd_req.addr;
      read.err  = ($urandom_range(0, 99) < error_percent);
      reads.push_back(read);
    end
  end

  always @(negedge clk) begin
    rd_data_valid <= 1'b0;
    rd_data <= '0;
    rd_req_ready <= ($urandom_range(0, 9) != 0);
    if (reads.size() != 0 && reads[0].due <= cycle) begin
      read_t read;
      read = reads.pop_front();
      rd_data_valid <= 1'b1;
      rd_data.data  <= DATA_W'(wqe_at(read.addr));
      rd_data.last  <= 1'b1;
      rd_data.err   <= read.err;
      if (read.err) errors_given++;
    end
  end

  // Returned WQEs: order, handle ownership and buffer contents
  bit held[RQ_ENTRIES];
  int held_count;
  int max_held;
  int returned;
  int free_queue[$];
  longint free_due[$];
  int read_queue[$];
  expect_t read_expect[$];

  // Idle phase: returns stay unread, and a reclaim gives entries back as the execute stage does
  bit hold_returns;
  logic [QPN_W-1:0] waiting_qpn;
  int idle_handles[int][$];
  int reclaims;
  int reclaims_granted;

  task automatic give_back(int handle);
    free_queue.push_back(handle);
    free_due.push_back(cycle + 2);
  endtask

  always @(posedge clk) begin
    if (rst_n && rwqe_valid && rwqe_ready) begin
      expect_t want;
      logic [RQ_HANDLE_W-1:0] handle;
      logic err;
      handle = rwqe.aux[RWQE_AUX_HANDLE_LSB+:RQ_HANDLE_W];
      err = rwqe.aux[RWQE_AUX_ERR];
      check(rwqe.kind == PA_RWQE, "return kind PA_RWQE");
      if (rwqe.aux[RWQE_AUX_RECLAIM]) begin
        check(!rwqe.aux[RWQE_AUX_FLUSH] && !err && handle == '0, "reclaim carries no WQE");
        reclaims++;
        if (hold_returns) begin
          int qp;
          qp = int'(rwqe.qpn);
          check(rwqe.qpn != waiting_qpn, "reclaim never asks the waiting QP");
          check(idle_handles.exists(qp) && idle_handles[qp].size() != 0, $sformatf(
                "reclaim asks a QP that holds entries (QP 0x%04h)", rwqe.qpn));
          if (idle_handles.exists(qp)) begin
            // Entries past the consumer go first, the consumer's own when it is the last
            while (idle_handles[qp].size() > 1) give_back(idle_handles[qp].pop_back());
            if (idle_handles[qp].size() == 1 && reclaims_granted > 0) begin
              give_back(idle_handles[qp].pop_back());
            end
            reclaims_granted++;
          end
        end
      end else if (rwqe.aux[RWQE_AUX_FLUSH]) begin
        check(flush_expected.size() != 0, "flush was asked for");
        if (flush_expected.size() != 0) begin
          check(rwqe.qpn == flush_expected.pop_front() && !err, "flushes in order");
        end
        flushes_returned++;
      end else begin
        check(expected.size() != 0, "return has a fetch");
        if (expected.size() != 0) begin
          want = expected.pop_front();
          check(rwqe.qpn == want.qpn, "return QPN in fetch order");
          check(rwqe.aux[RWQE_AUX_INDEX_LSB+:WQE_IDX_W] == want.index, "return index in order");
          if (!err) begin
            check(!held[handle], "handle not held twice");
            held[handle] = 1'b1;
            held_count++;
            if (held_count > max_held) max_held = held_count;
            if (hold_returns) begin
              idle_handles[int'(rwqe.qpn)].push_back(int'(handle));
            end else begin
              read_queue.push_back(int'(handle));
              read_expect.push_back(want);
            end
          end
        end
        returned++;
      end
    end
  end

  // Keep the execute stage's copy of the lengths, as it is written from the length port
  logic [MLEN_W-1:0] len_copy[RQ_ENTRIES];

  always @(posedge clk) if (rst_n && len_valid) len_copy[len_handle] <= len;

  // Read each returned WQE back through both ports, then free it later
  int pending_read;
  bit pending_read_valid;
  expect_t pending_expect;

  always @(negedge clk) begin
    if (rst_n && pending_read_valid) begin
      gdr_recv_wqe_t want;
      want = wqe_at(pending_expect.addr);
      check(read_wqe.addr == want.addr, "buffered addr");
      check(read_wqe.lkey == want.lkey, "buffered lkey");
      check(read_wqe.len == want.len, "buffered len");
      check(len_copy[pending_read] == want.len, "length port");
      free_queue.push_back(pending_read);
      free_due.push_back(cycle + $urandom_range(1, 300));
    end
    read_valid <= 1'b0;
    pending_read_valid <= 1'b0;
    free_valid <= '0;
    if (rst_n && read_queue.size() != 0) begin
      int handle;
      expect_t want;
      handle = read_queue.pop_front();
      want   = read_expect.pop_front();
      read_valid  <= 1'b1;
      read_handle <= RQ_HANDLE_W'(handle);
      pending_read <= handle;
      pending_read_valid <= 1'b1;
      pending_expect <= want;
    end
    // Give back up to four handles a cycle, as a flush does
    for (int k = 0; k < RQ_FREE_LANES; k++) begin
      if (free_queue.size() != 0 && free_due[0] <= cycle) begin
        int handle;
        handle = free_queue.pop_front();
        void'(free_due.pop_front());
        free_valid[k]  <= 1'b1;
        free_handle[k] <= RQ_HANDLE_W'(handle);
        held[handle] = 1'b0;
        held_count--;
      end
    end
  end

  // Take a QP out of READY now and then, one command at a time as the cache does. A command
  // waits only for a place in the flush queue, so under flush_burst the next flush follows as
  // soon as the unit shows room, without waiting for pipeline A to take the last one.
  bit flush_burst;
  int flush_gap;

  always @(negedge clk) begin
    flush_valid <= 1'b0;
    flush_gap   <= flush_gap + 1;
    if (rst_n && flush_burst && flush_room && flush_gap >= FLUSH_GAP && !flush_valid) begin
      logic [QPN_W-1:0] qpn;
      qpn = QPN_W'($urandom);
      flush_valid <= 1'b1;
      flush_qpn   <= qpn;
      flush_gap   <= 0;
      flush_expected.push_back(qpn);
      flushes_sent++;
    end else if (rst_n && !flush_burst && flush_expected.size() == 0 && $urandom_range(
            0, 49
        ) == 0 && flushes_sent < 300) begin
      logic [QPN_W-1:0] qpn;
      qpn = QPN_W'($urandom);
      flush_valid <= 1'b1;
      flush_qpn   <= qpn;
      flush_expected.push_back(qpn);
      flushes_sent++;
    end
  end

  // Drive fetches while the unit has room, as the execute stage does
  task automatic run_fetches(int count, int idle_percent);
    for (int n = 0; n < count; n++) begin
      int qp = $urandom_range(0, QPS - 1);
      int wqes = $urandom_range(1, RQ_PER_QP);
      @(negedge clk);
      while (!fetch_room || $urandom_range(
          0, 99
      ) < idle_percent) begin
        fetch_valid <= 1'b0;
        @(negedge clk);
      end
      fetch_valid <= 1'b1;
      fetch.qpn <= QPN_W'(qp);
      fetch.base <= qp_base[qp];
      fetch.log_size <= RQ_LOG_W'(qp_log_size[qp]);
      fetch.first <= qp_next[qp];
      fetch.count <= RQ_COUNT_W'(wqes);
      for (int w = 0; w < wqes; w++) begin
        expect_t e;
        logic [WQE_IDX_W-1:0] index;
        index   = qp_next[qp] + WQE_IDX_W'(w);
        e.qpn   = QPN_W'(qp);
        e.index = index;
        e.addr  = qp_base[qp] + ADDR_W'((index & ((1 << qp_log_size[qp]) - 1)) * 64);
        expected.push_back(e);
      end
      qp_next[qp] += WQE_IDX_W'(wqes);
      requested += wqes;
    end
    @(negedge clk);
    fetch_valid <= 1'b0;
  endtask

  // Queue one fetch of consecutive WQEs of a QP outside the random set
  task automatic fetch_of(logic [QPN_W-1:0] qpn, int wqes);
    logic [ADDR_W-1:0] base = 64'h0000_0020_0000_0000 + 64'(qpn) * 64'h1000;
    @(negedge clk);
    while (!fetch_room) @(negedge clk);
    fetch_valid <= 1'b1;
    fetch.qpn <= qpn;
    fetch.base <= base;
    fetch.log_size <= RQ_LOG_W'(6);
    fetch.first <= '0;
    fetch.count <= RQ_COUNT_W'(wqes);
    for (int w = 0; w < wqes; w++) begin
      expect_t e;
      e.qpn   = qpn;
      e.index = WQE_IDX_W'(w);
      e.addr  = base + ADDR_W'(w * 64);
      expected.push_back(e);
    end
    requested += wqes;
    @(negedge clk);
    fetch_valid <= 1'b0;
  endtask

  // Sixteen QPs fill the buffer and never receive; a seventeenth must still get its WQE
  task automatic idle_owners();
    localparam int IDLE = RQ_ENTRIES / RQ_PER_QP;
    localparam int BOUND = 4 * MEM_LATENCY;
    int returned_before;
    int waited;
    hold_returns = 1'b1;
    waiting_qpn  = QPN_W'(16'h0050);
    for (int i = 0; i < IDLE; i++) fetch_of(QPN_W'(16'h0040 + i), RQ_PER_QP);
    waited = 0;
    while (returned != requested && waited < 100_000) begin
      @(negedge clk);
      waited++;
    end
    check(u_dut.free_q == '0, "idle QPs hold every entry");
    returned_before = returned;
    fetch_of(waiting_qpn, 1);
    waited = 0;
    while (returned == returned_before && waited < BOUND) begin
      @(negedge clk);
      waited++;
    end
    check(returned == returned_before + 1, $sformatf(
          "WQE of the waiting QP returned within %0d cycles beside idle QPs (%0d reclaims)",
          BOUND,
          reclaims
          ));
    $display("tb_recv_queue: waiting QP served after %0d cycles, %0d reclaims", waited, reclaims);
    hold_returns = 1'b0;
    foreach (idle_handles[qp]) begin
      while (idle_handles[qp].size() != 0) give_back(idle_handles[qp].pop_front());
    end
  endtask

  // Hold pipeline A, let commands push flushes on room, then let pipeline A take them all
  task automatic flush_burst_phase();
    int sent_before;
    int returned_before;
    sent_before = flushes_sent;
    returned_before = flushes_returned;
    wait (flush_expected.size() == 0);
    @(negedge clk);
    rwqe_ready  <= 1'b0;
    flush_burst <= 1'b1;
    repeat (FLUSH_HOLD) @(negedge clk);
    check(!flush_room, "the flush queue shows no room once it is full");
    check(flushes_sent - sent_before == FLUSH_PLACES, $sformatf(
          "%0d flushes pushed while pipeline A was held, %0d places", flushes_sent - sent_before,
          FLUSH_PLACES));
    rwqe_ready <= 1'b1;
    repeat (FLUSH_HOLD) @(negedge clk);
    flush_burst <= 1'b0;
    wait (flush_expected.size() == 0);
    check(flushes_sent == flushes_returned && flushes_returned - returned_before >= FLUSH_PLACES,
          $sformatf("every flush handed to pipeline A (%0d sent, %0d returned)", flushes_sent,
                    flushes_returned));
    $display("tb_recv_queue: flush burst done at cycle %0d, %0d flushes", cycle,
             flushes_returned - returned_before);
  endtask

  task automatic drain(string phase);
    int waited = 0;
    while ((returned != requested || free_queue.size() != 0 || read_queue.size() != 0) &&
           waited < 100_000) begin
      @(negedge clk);
      waited++;
    end
    check(returned == requested, $sformatf(
          "%s: every fetched WQE returned (%0d of %0d)", phase, returned, requested));
    repeat (4) @(negedge clk);
    check(u_dut.free_q == '1, $sformatf("%s: every handle free again", phase));
    $display("tb_recv_queue: %s done at cycle %0d, %0d WQEs, at most %0d handles held", phase,
             cycle, requested, max_held);
  endtask

  initial begin
    rst_n = 1'b0;
    fetch_valid = 1'b0;
    fetch = '0;
    rwqe_ready = 1'b1;
    flush_burst = 1'b0;
    flush_gap = 0;
    error_percent = 0;
    for (int q = 0; q < QPS; q++) begin
      qp_base[q] = 64'h0000_0010_0000_0000 + 64'(q) * 64'h10_0000;
      qp_log_size[q] = (q % 4 == 0) ? 2 : (q % 4 == 1) ? 0 : (q % 4 == 2) ? 5 : 15;
      qp_next[q] = WQE_IDX_W'(16'hFFF0 + q);
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    $display("tb_recv_queue: back-to-back fetches, ring wrap on every QP");
    run_fetches(FETCHES, 0);
    drain("back-to-back");
    check(full_seen, "the buffer fills to 64 entries");

    $display("tb_recv_queue: sparse fetches with a slow pipeline A");
    fork
      run_fetches(FETCHES / 4, 70);
      begin
        repeat (FETCHES) begin
          @(negedge clk);
          rwqe_ready <= ($urandom_range(0, 3) == 0);
        end
        rwqe_ready <= 1'b1;
      end
    join
    drain("sparse");

    $display("tb_recv_queue: read errors free their handles");
    error_percent = 10;
    run_fetches(FETCHES / 4, 20);
    drain("errors");
    check(errors_given != 0, "some reads failed");
    check(flushes_sent == flushes_returned && flushes_sent != 0,
          "every flush handed to pipeline A");

    $display("tb_recv_queue: commands flush QPs while pipeline A takes nothing");
    flush_burst_phase();

    $display("tb_recv_queue: idle QPs hold the whole buffer while another QP fetches");
    error_percent = 0;
    idle_owners();
    drain("idle owners");

    $display("tb_recv_queue: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
