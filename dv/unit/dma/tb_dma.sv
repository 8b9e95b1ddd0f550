// DMA master testbench

module tb_dma;
  import gdr_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int REQUESTS = 48;
  localparam int PAGE_BYTES = 4096;
  localparam int MAX_READS = 64;
  localparam int MAX_WRITES = 32;
  localparam int RESPONSE_SLOTS = 4;
  localparam longint READ_BASE = 64'h0000_0001_0000_0000;
  localparam longint WRITE_BASE = 64'h0000_0002_0000_0000;
  localparam longint CLIENT_STRIDE = 64'h0000_0000_0100_0000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    longint addr;
    int     len;
  } request_t;

  typedef struct {
    logic [DMA_ID_W-1:0] id;
    longint              addr;
    int                  len;
  } burst_t;

  typedef struct {
    logic [DMA_ID_W-1:0] id;
    logic                err;
    int                  delay;
  } write_response_t;

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME           ("tb_dma"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // DUT ports
  logic           [DMA_CLIENTS-1:0] rd_req_valid;
  logic           [DMA_CLIENTS-1:0] rd_req_ready;
  gdr_dma_req_t                     rd_req        [DMA_CLIENTS];
  logic           [DMA_CLIENTS-1:0] rd_data_valid;
  gdr_dma_rdata_t                   rd_data       [DMA_CLIENTS];
  logic           [DMA_CLIENTS-1:0] wr_req_valid;
  logic           [DMA_CLIENTS-1:0] wr_req_ready;
  gdr_dma_req_t                     wr_req        [DMA_CLIENTS];
  logic           [DMA_CLIENTS-1:0] wr_data_valid;
  logic           [DMA_CLIENTS-1:0] wr_data_ready;
  gdr_dma_wdata_t                   wr_data       [DMA_CLIENTS];
  logic           [DMA_CLIENTS-1:0] wr_done_valid;
  logic           [DMA_CLIENTS-1:0] wr_done_err;
  logic                             awvalid;
  logic                             awready;
  logic           [   DMA_ID_W-1:0] awid;
  logic           [     ADDR_W-1:0] awaddr;
  logic           [            7:0] awlen;
  logic           [            2:0] awsize;
  logic           [            1:0] awburst;
  logic                             wvalid;
  logic                             wready;
  logic           [     DATA_W-1:0] wdata;
  logic           [     KEEP_W-1:0] wstrb;
  logic                             wlast;
  logic                             bvalid;
  logic                             bready;
  logic           [   DMA_ID_W-1:0] bid;
  logic           [            1:0] bresp;
  logic                             arvalid;
  logic                             arready;
  logic           [   DMA_ID_W-1:0] arid;
  logic           [     ADDR_W-1:0] araddr;
  logic           [            7:0] arlen;
  logic           [            2:0] arsize;
  logic           [            1:0] arburst;
  logic                             rvalid;
  logic                             rready;
  logic           [   DMA_ID_W-1:0] rid;
  logic           [     DATA_W-1:0] rdata;
  logic           [            1:0] rresp;
  logic                             rlast;

  gdr_dma u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .client_dma_rd_req_valid (rd_req_valid),
      .client_dma_rd_req_ready (rd_req_ready),
      .client_dma_rd_req       (rd_req),
      .dma_client_rd_data_valid(rd_data_valid),
      .dma_client_rd_data      (rd_data),
      .client_dma_wr_req_valid (wr_req_valid),
      .client_dma_wr_req_ready (wr_req_ready),
      .client_dma_wr_req       (wr_req),
      .client_dma_wr_data_valid(wr_data_valid),
      .client_dma_wr_data_ready(wr_data_ready),
      .client_dma_wr_data      (wr_data),
      .dma_client_wr_done_valid(wr_done_valid),
      .dma_client_wr_done_err  (wr_done_err),
      .dma_axi_awvalid         (awvalid),
      .dma_axi_awready         (awready),
      .dma_axi_awid            (awid),
      .dma_axi_awaddr          (awaddr),
      .dma_axi_awlen           (awlen),
      .dma_axi_awsize          (awsize),
      .dma_axi_awburst         (awburst),
      .dma_axi_wvalid          (wvalid),
      .dma_axi_wready          (wready),
      .dma_axi_wdata           (wdata),
      .dma_axi_wstrb           (wstrb),
      .dma_axi_wlast           (wlast),
      .dma_axi_bvalid          (bvalid),
      .dma_axi_bready          (bready),
      .dma_axi_bid             (bid),
      .dma_axi_bresp           (bresp),
      .dma_axi_arvalid         (arvalid),
      .dma_axi_arready         (arready),
      .dma_axi_arid            (arid),
      .dma_axi_araddr          (araddr),
      .dma_axi_arlen           (arlen),
      .dma_axi_arsize          (arsize),
      .dma_axi_arburst         (arburst),
      .dma_axi_rvalid          (rvalid),
      .dma_axi_rready          (rready),
      .dma_axi_rid             (rid),
      .dma_axi_rdata           (rdata),
      .dma_axi_rresp           (rresp),
      .dma_axi_rlast           (rlast)
  );

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_dma: FAIL at cycle %0d: %s", cycle, what);
      if (failed > 20) $fatal(1, "tb_dma: too many failures");
    end
  endfunction

  // Host bytes that reads return
  function automatic logic [7:0] pattern(longint at);
    return 8'(at) ^ 8'(at >> 8) ^ 8'(at >> 17) ^ 8'h5A;
  endfunction

  function automatic logic [DATA_W-1:0] pattern_beat(longint aligned);
    logic [DATA_W-1:0] beat;
    for (int k = 0; k < BEAT_BYTES; k++) beat[k*8+:8] = pattern(aligned + k);
    return beat;
  endfunction

  // The slave answers every seventh page with SLVERR
  function automatic bit error_page(longint addr);
    return (addr >> 12) % 7 == 3;
  endfunction

  function automatic int burst_beats(longint addr, int len);
    return int'(((addr % BEAT_BYTES) + len + BEAT_BYTES - 1) / BEAT_BYTES);
  endfunction

  // Pace of the slave and of the clients, changed every few thousand cycles
  int stall_percent = 0;
  int response_percent = 0;
  int client_percent = 0;
  int paces[4][3] = '{'{0, 0, 0}, '{60, 60, 10}, '{10, 10, 70}, '{0, 97, 0}};

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // ---------------------------------------------------------------------
  // Clients
  // ---------------------------------------------------------------------

  request_t read_plan[DMA_CLIENTS][$];
  request_t write_plan[DMA_CLIENTS][$];
  gdr_dma_rdata_t read_expect[DMA_CLIENTS][$];
  gdr_dma_wdata_t write_beats[DMA_CLIENTS][$];
  logic write_done_expect[DMA_CLIENTS][$];
  logic [7:0] host_expect[longint];
  int reads_done = 0;
  int writes_done = 0;
  int beats_read = 0;

  // Plan every request, each inside one page of its own
  task automatic plan_requests();
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      for (int i = 0; i < REQUESTS; i++) begin
        request_t r;
        int offset;
        offset = (i % 4 == 0) ? 0 : $urandom_range(0, PAGE_BYTES - 1);
        r.addr = READ_BASE + CLIENT_STRIDE * c + longint'(i) * PAGE_BYTES + offset;
        r.len  = (i % 8 == 1) ? PAGE_BYTES - offset : $urandom_range(1, PAGE_BYTES - offset);
        if (i % 5 == 2 && r.len > 130) r.len = $urandom_range(1, 130);
        read_plan[c].push_back(r);

        offset = (i % 4 == 0) ? 0 : $urandom_range(0, PAGE_BYTES - 1);
        r.addr = WRITE_BASE + CLIENT_STRIDE * c + longint'(i) * PAGE_BYTES + offset;
        r.len  = (i % 8 == 1) ? PAGE_BYTES - offset : $urandom_range(1, PAGE_BYTES - offset);
        if (i % 5 == 2 && r.len > 130) r.len = $urandom_range(1, 130);
        write_plan[c].push_back(r);
      end
    end
  endtask

  // Expect a read's beats, an error sticking from the flagged beat to the last
  function automatic void expect_read(int c, request_t r);
    int beats;
    longint aligned;
    aligned = r.addr - (r.addr % BEAT_BYTES);
    beats   = burst_beats(r.addr, r.len);
    for (int b = 0; b < beats; b++) begin
      gdr_dma_rdata_t beat;
      beat.data = pattern_beat(aligned + longint'(b) * BEAT_BYTES);
      beat.last = (b == beats - 1);
      beat.err  = error_page(r.addr) && (b >= beats / 2);
      read_expect[c].push_back(beat);
    end
  endfunction

  // Queue a write's beats with byte strobes and record its bytes
  function automatic void queue_write(int c, request_t r);
    int beats;
    longint aligned;
    aligned = r.addr - (r.addr % BEAT_BYTES);
    beats   = burst_beats(r.addr, r.len);
    for (int b = 0; b < beats; b++) begin
      gdr_dma_wdata_t beat;
      beat.data = {16{$urandom}};
      beat.strb = '0;
      for (int k = 0; k < BEAT_BYTES; k++) begin
        longint at;
        at = aligned + longint'(b) * BEAT_BYTES + k;
        if (at >= r.addr && at < r.addr + r.len) begin
          beat.strb[k] = 1'b1;
          host_expect[at] = beat.data[k*8+:8];
        end
      end
      beat.last = (b == beats - 1);
      write_beats[c].push_back(beat);
    end
    write_done_expect[c].push_back(error_page(r.addr));
  endfunction

  // Drive requests and write data, holding each valid until it is taken
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < DMA_CLIENTS; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          expect_read(c, read_plan[c].pop_front());
          rd_req_valid[c] <= 1'b0;
        end
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          void'(write_plan[c].pop_front());
          wr_req_valid[c] <= 1'b0;
        end
        if (wr_data_valid[c] && wr_data_ready[c]) begin
          void'(write_beats[c].pop_front());
          wr_data_valid[c] <= 1'b0;
        end
      end

      for (int c = 0; c < DMA_CLIENTS; c++) begin
        if ((!rd_req_valid[c] || rd_req_ready[c]) && read_plan[c].size() != 0 && !chance(
                client_percent
            )) begin
          rd_req_valid[c] <= 1'b1;
          rd_req[c].addr  <= ADDR_W'(read_plan[c][0].addr);
          rd_req[c].len   <= DMA_LEN_W'(read_plan[c][0].len);
        end
        if ((!wr_req_valid[c] || wr_req_ready[c]) && write_plan[c].size() != 0 && !chance(
                client_percent
            )) begin
          wr_req_valid[c] <= 1'b1;
          wr_req[c].addr  <= ADDR_W'(write_plan[c][0].addr);
          wr_req[c].len   <= DMA_LEN_W'(write_plan[c][0].len);
          queue_write(c, write_plan[c][0]);
        end
        if ((!wr_data_valid[c] || wr_data_ready[c]) && write_beats[c].size() != 0 && !chance(
                client_percent
            )) begin
          wr_data_valid[c] <= 1'b1;
          wr_data[c] <= write_beats[c][0];
        end
      end
    end
  end

  // Check read data and write completions in each client's request order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < DMA_CLIENTS; c++) begin
        if (rd_data_valid[c]) begin
          if (read_expect[c].size() == 0) begin
            check(0, $sformatf("client %0d: read beat with none expected", c));
          end else begin
            gdr_dma_rdata_t want;
            want = read_expect[c].pop_front();
            check(rd_data[c].data == want.data, $sformatf("client %0d: read data", c));
            check(rd_data[c].last == want.last, $sformatf(
                  "client %0d: read last %0b, expected %0b", c, rd_data[c].last, want.last));
            check(rd_data[c].err == want.err, $sformatf(
                  "client %0d: read err %0b, expected %0b", c, rd_data[c].err, want.err));
            beats_read++;
            if (want.last) reads_done++;
          end
        end
        if (wr_done_valid[c]) begin
          if (write_done_expect[c].size() == 0) begin
            check(0, $sformatf("client %0d: write done with none expected", c));
          end else begin
            logic want_err;
            want_err = write_done_expect[c].pop_front();
            check(wr_done_err[c] == want_err, $sformatf(
                  "client %0d: write done err %0b, expected %0b", c, wr_done_err[c], want_err));
            writes_done++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // AXI slave
  // ---------------------------------------------------------------------

  burst_t write_bursts[$];
  burst_t read_bursts[$];
  write_response_t write_responses[$];
  int read_beat[$];
  logic [7:0] host[longint];
  int write_beat = 0;
  int reads_open = 0;
  int writes_open = 0;
  int reads_open_max = 0;
  int writes_open_max = 0;
  int read_slot = -1;

  // Check an address beat against the bus rules
  function automatic void check_address(string channel, logic [DMA_ID_W-1:0] id,
                                        logic [ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                        logic [1:0] burst);
    check(int'(id) < DMA_CLIENTS, $sformatf("%s ID %0d", channel, id));
    check(addr % BEAT_BYTES == 0, $sformatf("%s address 0x%0h not bus aligned", channel, addr));
    check(size == 3'd6, $sformatf("%s size %0d", channel, size));
    check(burst == 2'b01, $sformatf("%s burst type %0d", channel, burst));
    check((addr % PAGE_BYTES) + (longint'(len) + 1) * BEAT_BYTES <= PAGE_BYTES, $sformatf(
          "%s burst at 0x%0h of %0d beats crosses a page", channel, addr, len + 1));
  endfunction

  // Pick a read burst to answer: any of the oldest few, never ahead of an older one of its ID
  function automatic int pick_read();
    int pick;
    pick = $urandom_range(
        0, (read_bursts.size() < RESPONSE_SLOTS ? read_bursts.size() : RESPONSE_SLOTS) - 1);
    for (int j = 0; j < pick; j++) begin
      if (read_bursts[j].id == read_bursts[pick].id) return j;
    end
    return pick;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Write address
      if (awvalid && awready) begin
        burst_t a;
        check_address("AW", awid, awaddr, awlen, awsize, awburst);
        a.id   = awid;
        a.addr = longint'(awaddr);
        a.len  = int'(awlen);
        write_bursts.push_back(a);
        writes_open++;
        if (writes_open > writes_open_max) writes_open_max = writes_open;
      end

      // Write data in address order
      if (wvalid && wready) begin
        if (write_bursts.size() == 0) begin
          check(0, "W beat ahead of its address");
        end else begin
          burst_t a;
          a = write_bursts[0];
          for (int k = 0; k < BEAT_BYTES; k++) begin
            if (wstrb[k]) host[a.addr+longint'(write_beat)*BEAT_BYTES+k] = wdata[k*8+:8];
          end
          check(wlast == (write_beat == a.len), $sformatf(
                "WLAST %0b on beat %0d of a %0d-beat burst", wlast, write_beat, a.len + 1));
          if (write_beat == a.len) begin
            write_response_t b;
            b.id = a.id;
            b.err = error_page(a.addr);
            b.delay = chance(20) ? $urandom_range(1, 40) : 0;
            write_responses.push_back(b);
            void'(write_bursts.pop_front());
            write_beat = 0;
          end else begin
            write_beat++;
          end
        end
      end

      // Write responses
      if (bvalid && bready) begin
        void'(write_responses.pop_front());
        writes_open--;
      end
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (write_responses.size() != 0 && write_responses[0].delay == 0 && !chance(
                response_percent
            )) begin
          bvalid <= 1'b1;
          bid <= write_responses[0].id;
          bresp <= write_responses[0].err ? RESP_SLVERR : RESP_OKAY;
        end
      end
      if (write_responses.size() != 0 && write_responses[0].delay > 0) write_responses[0].delay--;

      // Read address
      if (arvalid && arready) begin
        burst_t a;
        check_address("AR", arid, araddr, arlen, arsize, arburst);
        a.id   = arid;
        a.addr = longint'(araddr);
        a.len  = int'(arlen);
        read_bursts.push_back(a);
        read_beat.push_back(0);
        reads_open++;
        if (reads_open > reads_open_max) reads_open_max = reads_open;
      end

      // Read data, bursts of different IDs interleaved
      if (rvalid && rready) begin
        if (read_beat[read_slot] == read_bursts[read_slot].len) begin
          read_bursts.delete(read_slot);
          read_beat.delete(read_slot);
          reads_open--;
        end else begin
          read_beat[read_slot]++;
        end
      end
      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        if (read_bursts.size() != 0 && !chance(response_percent)) begin
          burst_t a;
          int beat;
          read_slot = pick_read();
          a = read_bursts[read_slot];
          beat = read_beat[read_slot];
          rvalid <= 1'b1;
          rid <= a.id;
          rdata <= pattern_beat(a.addr + longint'(beat) * BEAT_BYTES);
          rlast <= (beat == a.len);
          rresp <= (error_page(a.addr) && beat == (a.len + 1) / 2) ? RESP_SLVERR : RESP_OKAY;
        end
      end

      awready <= !chance(stall_percent);
      wready  <= !chance(stall_percent);
      arready <= !chance(stall_percent);
    end
  end

  // Outstanding limits
  always @(posedge clk) begin
    if (rst_n) begin
      check(reads_open <= MAX_READS, $sformatf("%0d reads outstanding", reads_open));
      check(writes_open <= MAX_WRITES, $sformatf("%0d writes outstanding", writes_open));
    end
  end

  initial begin
    rst_n = 1'b0;
    rd_req_valid = '0;
    wr_req_valid = '0;
    wr_data_valid = '0;
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      rd_req[c]  = '0;
      wr_req[c]  = '0;
      wr_data[c] = '0;
    end
    awready = 1'b0;
    wready = 1'b0;
    arready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    plan_requests();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_dma: reset released, %0d reads and %0d writes per client", REQUESTS, REQUESTS);

    // Change the pace: full speed, slave stalls, slow clients, then a slave that holds responses
    fork
      for (int phase = 0;; phase++) begin
        stall_percent = paces[phase%4][0];
        response_percent = paces[phase%4][1];
        client_percent = paces[phase%4][2];
        repeat (3000) @(posedge clk);
      end
    join_none

    while ((reads_done + writes_done) < 2 * REQUESTS * DMA_CLIENTS &&
           cycle < WATCHDOG_CYCLES - 1000) begin
      repeat (1000) @(posedge clk);
      $display("tb_dma: cycle %0d, %0d reads and %0d writes done", cycle, reads_done, writes_done);
    end
    repeat (50) @(posedge clk);

    // Every request answered once
    for (int c = 0; c < DMA_CLIENTS; c++) begin
      check(read_plan[c].size() == 0 && write_plan[c].size() == 0, $sformatf(
            "client %0d: %0d reads and %0d writes never accepted",
            c,
            read_plan[c].size(),
            write_plan[c].size()
            ));
      check(read_expect[c].size() == 0, $sformatf(
            "client %0d: %0d read beats missing", c, read_expect[c].size()));
      check(write_beats[c].size() == 0, $sformatf(
            "client %0d: %0d write beats never taken", c, write_beats[c].size()));
      check(write_done_expect[c].size() == 0, $sformatf(
            "client %0d: %0d write dones missing", c, write_done_expect[c].size()));
    end

    // Compare host memory with every written byte
    begin
      int wrong;
      wrong = 0;
      foreach (host_expect[at]) begin
        if (!host.exists(at) || host[at] != host_expect[at]) wrong++;
      end
      check(wrong == 0, $sformatf("%0d of %0d written bytes wrong", wrong, host_expect.num()));
      check(host.num() == host_expect.num(), $sformatf(
            "%0d bytes written where %0d expected", host.num(), host_expect.num()));
    end
    check(reads_open_max > MAX_READS / 2, $sformatf(
          "reads outstanding reached only %0d", reads_open_max));
    check(writes_open_max > MAX_WRITES / 2, $sformatf(
          "writes outstanding reached only %0d", writes_open_max));
    $display("tb_dma: %0d reads (%0d beats), %0d writes, at most %0d reads and %0d writes open",
             reads_done, beats_read, writes_done, reads_open_max, writes_open_max);
    $display("tb_dma: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dma: %0d checks failed", failed);
    $finish;
  end

endmodule
