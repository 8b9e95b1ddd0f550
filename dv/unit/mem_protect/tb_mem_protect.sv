// Memory protection testbench

module tb_mem_protect;
  import gdr_pkg::*;

  localparam int CLIENTS = 3;
  localparam int SLOTS_USED = 24;
  localparam int RANDOM_REQUESTS = 9000;
  localparam int STREAM_REQUESTS = 240;
  localparam int REWRITE_PERIOD = 1500;
  localparam int MEMORY_LATENCY = 400;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int SEED = 32'h6d70_7431;
  localparam int RX_LATENCY = 3;
  localparam int HIT_LATENCY = 5;
  localparam int STREAM_CYCLES_PER_PAGE = 60;
  localparam int PTE_READS_IN_FLIGHT = 8;
  localparam int PTE_BEAT_BYTES = 64;
  localparam int PACED_PAGES = 64;
  localparam int PACED_CYCLES = 100;
  // Pages of the first beat that miss before it is back each read it again, and answers keep
  // request order, so the pages asked within two round trips may wait
  localparam int PACED_COLD_PAGES = 2 * MEMORY_LATENCY / PACED_CYCLES + 1;
  localparam longint unsigned PT_AREA = 64'h0000_0040_0000_0000;

  logic clk;
  longint cycle;
  logic rst_n;

  // DUT ports
  logic regs_wr_valid;
  logic [MR_W-1:0] regs_wr_index;
  gdr_region_t regs_wr_data;
  logic regs_rd_valid;
  logic [MR_W-1:0] regs_rd_index;
  logic regs_rd_data_valid;
  gdr_region_t regs_rd_data;
  logic init_done;
  logic parser_valid;
  logic parser_ready;
  gdr_rx_event_t parser_event;
  logic rx_valid;
  logic rx_ready;
  gdr_rx_checked_t rx_event;
  logic [CLIENTS-1:0] req_valid;
  logic [CLIENTS-1:0] req_ready;
  gdr_xlate_req_t req[CLIENTS];
  logic [CLIENTS-1:0] rsp_valid;
  gdr_xlate_rsp_t rsp[CLIENTS];
  logic pte_req_valid;
  logic pte_req_ready;
  gdr_dma_req_t pte_req;
  logic pte_data_valid;
  gdr_dma_rdata_t pte_data;

  gdr_mem_protect #(
      .XLATE_CLIENTS(CLIENTS)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_mpt_region_wr_valid     (regs_wr_valid),
      .regs_mpt_region_wr_index     (regs_wr_index),
      .regs_mpt_region_wr_data      (regs_wr_data),
      .regs_mpt_region_rd_valid     (regs_rd_valid),
      .regs_mpt_region_rd_index     (regs_rd_index),
      .mpt_regs_region_rd_data_valid(regs_rd_data_valid),
      .mpt_regs_region_rd_data      (regs_rd_data),
      .mpt_regs_init_done           (init_done),
      .parser_mpt_event_valid       (parser_valid),
      .parser_mpt_event_ready       (parser_ready),
      .parser_mpt_event             (parser_event),
      .rx_ctx_event_valid           (rx_valid),
      .rx_ctx_event_ready           (rx_ready),
      .rx_ctx_event                 (rx_event),
      .client_mpt_xlate_req_valid   (req_valid),
      .client_mpt_xlate_req_ready   (req_ready),
      .client_mpt_xlate_req         (req),
      .mpt_client_xlate_rsp_valid   (rsp_valid),
      .mpt_client_xlate_rsp         (rsp),
      .mpt_dma_rd_req_valid         (pte_req_valid),
      .mpt_dma_rd_req_ready         (pte_req_ready),
      .mpt_dma_rd_req               (pte_req),
      .dma_mpt_rd_data_valid        (pte_data_valid),
      .dma_mpt_rd_data              (pte_data)
  );

  tb_clock #(
      .NAME           ("tb_mem_protect"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  int passed;
  int failed;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("tb_mem_protect: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // -------------------------------------------------------------------
  // Host memory: page tables, entries that fail to read
  // -------------------------------------------------------------------

  longint unsigned pte_memory[longint unsigned];
  bit pte_poison[longint unsigned];
  longint unsigned pt_next = PT_AREA;

  typedef struct {
    longint unsigned addr;
    longint due;
    longint issued;
  } pte_read_t;

  pte_read_t pte_reads[$];
  int pte_reads_max;
  int pte_reads_total;

  // -------------------------------------------------------------------
  // Region table model
  // -------------------------------------------------------------------

  gdr_region_t table_model[2**MR_W];
  int slot_index[SLOTS_USED];
  logic [MR_W-1:0] pending_wr_index;
  gdr_region_t pending_wr_data;
  bit pending_wr;

  // Give a region a fresh page table: mostly valid entries, some invalid, a few that fail to
  // read
  function automatic void fill_page_table(ref gdr_region_t r);
    longint unsigned shift;
    longint unsigned pages;
    shift = r.page_2m ? 21 : 12;
    r.pt_base = pt_next;
    pages = ((r.base + r.length - 1) >> shift) - (r.base >> shift) + 1;
    pt_next += (pages * 8 + 64'h1000) & ~64'hFFF;
    for (longint unsigned p = 0; p < pages; p++) begin
      longint unsigned entry;
      longint unsigned frame;
      frame = {$urandom, $urandom} & 64'h000F_FFFF_FFFF_FFFF;
      if (r.page_2m) frame &= ~64'h1FF;
      entry = (frame << 12) | 64'($urandom_range(0, 19) != 0);
      pte_memory[r.pt_base+p*8] = entry;
      if ($urandom_range(0, 39) == 0) pte_poison[r.pt_base+p*8] = 1'b1;
    end
  endfunction

  // Same region on new physical pages
  function automatic gdr_region_t remap_region(gdr_region_t old);
    gdr_region_t r;
    r = old;
    fill_page_table(r);
    return r;
  endfunction

  function automatic gdr_region_t make_region(bit page_2m);
    gdr_region_t r;
    r = '0;
    r.valid = ($urandom_range(0, 15) != 0);
    r.page_2m = page_2m;
    r.key_tag = 22'($urandom);
    r.pd = 16'($urandom_range(0, 3));
    r.local_write = ($urandom_range(0, 4) != 0);
    r.remote_read = ($urandom_range(0, 4) != 0);
    r.remote_atomic = ($urandom_range(0, 4) != 0);
    r.remote_write = 1'($urandom);
    unique case ($urandom_range(
        0, 3
    ))
      // Ends exactly at the top of the address space
      0: r.base = 64'hFFFF_FFFF_FFF0_0000 - (page_2m ? 64'h0100_0000 : 64'h0);
      // Straddles a 4 GB boundary
      1: r.base = {32'($urandom_range(1, 255)), 32'hFFFF_0000} + 64'($urandom_range(0, 4095));
      default: r.base = {16'h0, 16'($urandom), 32'($urandom)};
    endcase
    if (page_2m) begin
      r.length = 64'($urandom_range(1, 6)) << 21;
      r.length -= 64'($urandom_range(0, 4095));
    end else begin
      r.length = 64'($urandom_range(1, 700)) << 12;
      r.length -= 64'($urandom_range(0, 4095));
    end
    if (r.base == 64'hFFFF_FFFF_FFF0_0000) r.length = 64'h0010_0000;
    if (r.base == 64'hFFFF_FFFF_FEF0_0000) r.length = 64'h0110_0000;
    fill_page_table(r);
    return r;
  endfunction

  // A read error covers the whole beat that holds a poisoned entry
  function automatic bit beat_poisoned(longint unsigned addr);
    for (int k = 0; k < PTE_BEAT_BYTES / 8; k++) begin
      if (pte_poison.exists((addr & ~64'h3F) + longint'(k * 8))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected translation from the model
  function automatic gdr_xlate_rsp_t model_translate(gdr_xlate_req_t q);
    gdr_region_t r;
    gdr_xlate_rsp_t result;
    logic [64:0] request_end;
    logic [64:0] region_end;
    bit rights;
    int shift;
    longint unsigned index;
    longint unsigned pte_addr;
    longint unsigned entry;
    r = table_model[q.key[MR_W-1:0]];
    result.paddr = '0;
    request_end = {1'b0, q.vaddr} + 65'(q.len);
    region_end = {1'b0, r.base} + {1'b0, r.length};
    unique case (q.access)
      ACC_LOCAL_READ:  rights = 1'b1;
      ACC_LOCAL_WRITE: rights = r.local_write;
      ACC_REMOTE_READ: rights = r.remote_read;
      default:         rights = r.remote_atomic;
    endcase
    if (!r.valid || r.key_tag != q.key[KEY_W-1:MR_W]) begin
      result.status = XS_KEY;
    end else if (q.vaddr < r.base || request_end > region_end) begin
      result.status = XS_BOUNDS;
    end else if (!rights) begin
      result.status = XS_RIGHTS;
    end else if (q.pd != r.pd) begin
      result.status = XS_PD;
    end else begin
      shift = r.page_2m ? 21 : 12;
      index = (q.vaddr >> shift) - (r.base >> shift);
      pte_addr = r.pt_base + index * 8;
      entry = pte_memory.exists(pte_addr) ? pte_memory[pte_addr] : 64'h0;
      if (beat_poisoned(pte_addr)) begin
        result.status = XS_DMA;
      end else if (entry[0] == 1'b0) begin
        result.status = XS_PTE;
      end else begin
        result.status = XS_OK;
        if (r.page_2m) result.paddr = {entry[63:21], q.vaddr[20:0]};
        else result.paddr = {entry[63:12], q.vaddr[11:0]};
      end
    end
    return result;
  endfunction

  // Expected receive check from the model
  function automatic gdr_prot_t model_check(gdr_rx_event_t ev);
    gdr_prot_t prot;
    gdr_region_t r;
    logic [64:0] request_end;
    logic [64:0] region_end;
    longint unsigned len;
    bit aligned;
    prot = '0;
    if (ev.kind == RXE_TAIL) return prot;
    aligned = 1'b1;
    if (gdr_op_is_write(ev.opcode)) begin
      len = ev.pay_len;
    end else if (ev.opcode == OP_READ_REQ) begin
      len = ev.ext.read_req.len;
    end else if (ev.opcode == OP_CMP_SWAP || ev.opcode == OP_FETCH_ADD) begin
      len = 8;
      aligned = (ev.ext.atomic.raddr[2:0] == 3'd0);
    end else begin
      return prot;
    end
    r = table_model[ev.ext.write.rkey[MR_W-1:0]];
    request_end = {1'b0, ev.ext.write.raddr} + 65'(len);
    region_end = {1'b0, r.base} + {1'b0, r.length};
    prot.checked = 1'b1;
    prot.key_ok = r.valid && (r.key_tag == ev.ext.write.rkey[KEY_W-1:MR_W]);
    prot.bounds_ok = aligned && (ev.ext.write.raddr >= r.base) && (request_end <= region_end);
    if (gdr_op_is_write(ev.opcode)) prot.rights_ok = r.remote_write;
    else if (ev.opcode == OP_READ_REQ) prot.rights_ok = r.remote_read;
    else prot.rights_ok = r.remote_atomic;
    prot.pd = r.pd;
    return prot;
  endfunction

  // -------------------------------------------------------------------
  // Request generation
  // -------------------------------------------------------------------

  longint unsigned hot_page[CLIENTS][8];

  function automatic gdr_xlate_req_t random_request(int c);
    gdr_xlate_req_t q;
    gdr_region_t r;
    int slot;
    longint unsigned page;
    longint unsigned first_page;
    longint unsigned last_page;
    longint unsigned addr;
    int shift;
    slot = $urandom_range(0, SLOTS_USED - 1);
    r = table_model[slot_index[slot]];
    q.key = {r.key_tag, MR_W'(slot_index[slot])};
    q.pd = r.pd;
    q.access = gdr_access_e'($urandom_range(0, 3));
    if ($urandom_range(0, 1) == 0) q.access = ACC_LOCAL_READ;
    shift = 12;
    first_page = r.base >> shift;
    last_page = (r.base + r.length - 1) >> shift;

    // Revisit a recent page half of the time, so the cache hits
    if ($urandom_range(0, 1) == 0 && hot_page[c][0] != 0) begin
      page = hot_page[c][$urandom_range(0, 7)];
      q.key = {table_model[page[MR_W-1:0]].key_tag, page[MR_W-1:0]};
      r = table_model[page[MR_W-1:0]];
      q.pd = r.pd;
      page = page >> MR_W;
    end else begin
      page = first_page + {$urandom, $urandom} % (last_page - first_page + 1);
      for (int i = 7; i > 0; i--) hot_page[c][i] = hot_page[c][i-1];
      hot_page[c][0] = (page << MR_W) | longint'(q.key[MR_W-1:0]);
    end
    addr = (page << shift) + 64'($urandom_range(0, 4095));
    if (addr < r.base) addr = r.base;
    q.vaddr = addr;
    q.len   = 13'($urandom_range(1, 4096 - int'(addr[11:0])));
    if ($urandom_range(0, 2) == 0) q.len = 13'($urandom_range(1, 64));
    if (32'(addr[11:0]) + 32'(q.len) > 4096) q.len = 13'(4096 - int'(addr[11:0]));

    // Inject failures now and then
    unique case ($urandom_range(
        0, 39
    ))
      0: q.key[KEY_W-1:MR_W] ^= 22'(1 << $urandom_range(0, 21));
      1: q.key[MR_W-1:0] = MR_W'($urandom);
      2: q.pd ^= 16'h1;
      3: q.vaddr = r.base - 64'($urandom_range(1, 64));
      4: begin
        q.vaddr = r.base + r.length - 64'($urandom_range(0, 32));
        q.len   = 13'(64);
      end
      default: ;
    endcase
    if (32'(q.vaddr[11:0]) + 32'(q.len) > 4096) q.len = 13'(4096 - int'(q.vaddr[11:0]));
    if (q.len == 0) q.len = 13'(1);
    return q;
  endfunction

  // A few pages of one region, read over and over while the region is remapped
  localparam int STORM_SLOT = 2;
  localparam int STORM_PAGES = 12;
  localparam int STORM_REMAPS = 400;
  localparam int STORM_LATENCY = 24;
  localparam int CONFLICT_PAGES = 8;
  localparam int CONFLICT_CYCLES = 20_000;

  // Page stride of the storm: 1 for neighbours, the set count for pages that share a set
  int storm_stride;
  int storm_pages;

  function automatic gdr_xlate_req_t storm_request();
    gdr_xlate_req_t q;
    gdr_region_t r;
    longint unsigned page;
    r = table_model[slot_index[STORM_SLOT]];
    q.key = {r.key_tag, MR_W'(slot_index[STORM_SLOT])};
    q.pd = r.pd;
    q.access = ACC_LOCAL_READ;
    page = (r.base >> 12) + 64'($urandom_range(0, storm_pages - 1)) * 64'(storm_stride);
    q.vaddr = (page << 12) + 64'($urandom_range(0, 4095));
    if (q.vaddr < r.base) q.vaddr = r.base;
    q.len = 13'(1);
    return q;
  endfunction

  // -------------------------------------------------------------------
  // Cycle loop: drive after each falling edge, sample just before the rising edge
  // -------------------------------------------------------------------

  gdr_xlate_rsp_t expect_rsp[CLIENTS][$];
  longint expect_cycle[CLIENTS][$];
  gdr_rx_checked_t expect_rx[$];
  longint expect_rx_cycle[$];
  gdr_region_t expect_read[$];

  int memory_latency;
  bit remap_with_data;
  int remaps_with_data;
  bit pte_data_fresh;
  longint last_write_cycle;
  bit traffic_on;
  bit stream_mode;
  bit storm_mode;
  int requests_left[CLIENTS];
  int requests_issued;
  int responses_seen;
  int status_seen[8];
  int rewrites_done;
  bit rewrites_on;
  longint next_rewrite;
  int rx_latency_seen;
  int hit_latency_min;
  longint stream_first_cycle;
  longint stream_last_cycle;
  longint unsigned stream_page;
  longint stream_next_cycle;
  int stream_pace;
  int stream_seen;
  int stream_wait_max;
  int stream_slot;
  gdr_rx_event_t rx_queue[$];
  bit rx_stall_random;
  gdr_xlate_req_t lone_queue[CLIENTS][$];

  // Drive the inputs for the coming edge
  task automatic drive();
    // Translation requests
    for (int c = 0; c < CLIENTS; c++) begin
      if (!req_valid[c] && lone_queue[c].size() > 0) begin
        req[c] = lone_queue[c].pop_front();
        req_valid[c] = 1'b1;
      end
      if (!req_valid[c] && traffic_on && requests_left[c] > 0 && $urandom_range(
              0, 3
          ) != 0 && (!stream_mode || cycle >= stream_next_cycle)) begin
        if (storm_mode) begin
          req[c] = storm_request();
        end else if (stream_mode) begin
          gdr_xlate_req_t q;
          gdr_region_t r;
          r = table_model[slot_index[stream_slot]];
          q.key = {r.key_tag, MR_W'(slot_index[stream_slot])};
          q.pd = r.pd;
          q.access = ACC_LOCAL_READ;
          q.vaddr = stream_page << 12;
          q.len = 13'(4096);
          stream_page++;
          stream_next_cycle = cycle + stream_pace;
          req[c] = q;
        end else begin
          req[c] = random_request(c);
        end
        req_valid[c] = 1'b1;
      end
    end

    // Region rewrites during traffic
    regs_wr_valid = 1'b0;
    if (pending_wr) begin
      regs_wr_valid = 1'b1;
      regs_wr_index = pending_wr_index;
      regs_wr_data  = pending_wr_data;
    end

    // Receive events
    if (!parser_valid && rx_queue.size() > 0) begin
      parser_event = rx_queue.pop_front();
      parser_valid = 1'b1;
    end
    rx_ready = !rx_stall_random || ($urandom_range(0, 2) != 0);

    // Page-table memory
    pte_req_ready = ($urandom_range(0, 7) != 0);
    pte_data_valid = 1'b0;
    pte_data_fresh = 1'b0;
    if (pte_reads.size() > 0 && pte_reads[0].due <= cycle) begin
      pte_read_t read;
      read = pte_reads.pop_front();
      pte_data_fresh = (read.issued > last_write_cycle);
      pte_data.last = 1'b1;
      pte_data.err = 1'b0;
      for (int k = 0; k < 8; k++) begin
        longint unsigned word_addr;
        word_addr = (read.addr & ~64'h3F) + longint'(k * 8);
        pte_data.data[k*64+:64] = pte_memory.exists(word_addr) ?
            pte_memory[word_addr] : {$urandom, $urandom};
      end
      if (beat_poisoned(read.addr)) pte_data.err = 1'b1;
      pte_data_valid = 1'b1;
    end

    // Remap the storm region on the very edge that returns a page-table entry read since the
    // last region write
    if (remap_with_data && pte_data_fresh && !pending_wr) begin
      pending_wr_index = MR_W'(slot_index[STORM_SLOT]);
      pending_wr_data = remap_region(table_model[slot_index[STORM_SLOT]]);
      pending_wr = 1'b1;
      remaps_with_data++;
      regs_wr_valid = 1'b1;
      regs_wr_index = pending_wr_index;
      regs_wr_data  = pending_wr_data;
    end
  endtask

  bit [CLIENTS-1:0] req_taken;
  bit parser_taken;

  // Sample every handshake of the coming edge
  task automatic sample ();
    req_taken = req_valid & req_ready;
    parser_taken = parser_valid && parser_ready;
    // Requests accepted at this edge see region writes of earlier edges only
    for (int c = 0; c < CLIENTS; c++) begin
      if (req_valid[c] && req_ready[c]) begin
        expect_rsp[c].push_back(model_translate(req[c]));
        expect_cycle[c].push_back(cycle);
        requests_left[c]--;
        requests_issued++;
        if (stream_mode && stream_first_cycle == 0) stream_first_cycle = cycle;
      end
    end
    if (parser_valid && parser_ready) begin
      gdr_rx_checked_t expected;
      expected.ev   = parser_event;
      expected.prot = model_check(parser_event);
      expect_rx.push_back(expected);
      expect_rx_cycle.push_back(cycle);
    end

    // Responses in order per client
    for (int c = 0; c < CLIENTS; c++) begin
      if (rsp_valid[c]) begin
        if (expect_rsp[c].size() == 0) begin
          check(1'b0, $sformatf("client %0d response without request", c));
        end else begin
          gdr_xlate_rsp_t expected;
          longint issued;
          expected = expect_rsp[c].pop_front();
          issued   = expect_cycle[c].pop_front();
          check(
              rsp[c].status == expected.status &&
                (expected.status != XS_OK || rsp[c].paddr == expected.paddr),
              $sformatf(
              "client %0d: status %0d paddr %h, expected %0d %h",
              c,
              rsp[c].status,
              rsp[c].paddr,
              expected.status,
              expected.paddr
              ));
          if (int'(cycle - issued) < hit_latency_min) hit_latency_min = int'(cycle - issued);
          responses_seen++;
          status_seen[expected.status]++;
          if (stream_mode) begin
            stream_last_cycle = cycle;
            if (stream_seen >= PACED_COLD_PAGES && int'(cycle - issued) > stream_wait_max) begin
              stream_wait_max = int'(cycle - issued);
            end
            stream_seen++;
          end
        end
      end
    end
    if (rx_valid && rx_ready) begin
      if (expect_rx.size() == 0) begin
        check(1'b0, "receive event without input");
      end else begin
        gdr_rx_checked_t expected;
        longint issued;
        expected = expect_rx.pop_front();
        issued   = expect_rx_cycle.pop_front();
        check(rx_event == expected, $sformatf(
              "receive check opcode %0h: prot %p, expected %p",
              rx_event.ev.opcode,
              rx_event.prot,
              expected.prot
              ));
        if (!rx_stall_random) rx_latency_seen = int'(cycle - issued);
      end
    end

    // Region writes take effect at this edge
    if (regs_wr_valid) begin
      table_model[regs_wr_index] = regs_wr_data;
      last_write_cycle = cycle;
      pending_wr = 1'b0;
    end
    if (regs_rd_data_valid) begin
      gdr_region_t expected;
      expected = expect_read.pop_front();
      check(regs_rd_data == expected, "region read back");
    end

    // Page-table reads
    if (pte_req_valid && pte_req_ready) begin
      pte_read_t read;
      read.addr = pte_req.addr;
      read.due = cycle + memory_latency;
      read.issued = cycle;
      pte_reads.push_back(read);
      pte_reads_total++;
      if (pte_reads.size() > pte_reads_max) pte_reads_max = pte_reads.size();
      check(pte_req.len == 13'(PTE_BEAT_BYTES) && pte_req.addr[5:0] == 6'd0,
            "page-table read of one aligned beat");
    end
  endtask

  // Retire handshakes after the edge
  task automatic retire();
    for (int c = 0; c < CLIENTS; c++) begin
      if (req_taken[c]) req_valid[c] = 1'b0;
    end
    if (parser_taken) parser_valid = 1'b0;
    req_taken = '0;
    parser_taken = 1'b0;
    regs_rd_valid = 1'b0;
  endtask

  bit loop_on;
  int seed;

  initial begin
    loop_on = 1'b0;
    forever begin
      @(negedge clk);
      if (loop_on) begin
        drive();
        #4;
        sample ();
        @(posedge clk);
        #1;
        retire();
      end
    end
  end

  // -------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic write_region(int index, gdr_region_t r);
    wait (!pending_wr);
    @(negedge clk);
    pending_wr_index = MR_W'(index);
    pending_wr_data = r;
    pending_wr = 1'b1;
    wait (!pending_wr);
  endtask

  task automatic read_region(int index);
    @(negedge clk);
    #1;
    regs_rd_valid = 1'b1;
    regs_rd_index = MR_W'(index);
    expect_read.push_back(table_model[index]);
  endtask

  // Build one receive event for the directed test
  function automatic gdr_rx_event_t rx_make(gdr_rx_kind_e kind, gdr_opcode_e opcode, int slot,
                                            longint unsigned raddr, int len, bit bad_key);
    gdr_rx_event_t ev;
    gdr_region_t   r;
    r = table_model[slot_index[slot]];
    ev = '0;
    ev.kind = kind;
    ev.opcode = opcode;
    ev.qpn = 16'($urandom);
    ev.psn = 24'($urandom);
    ev.head_cell = 10'($urandom);
    ev.ext.raw = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    ev.ext.write.raddr = raddr;
    ev.ext.write.rkey = {r.key_tag ^ 22'(bad_key), MR_W'(slot_index[slot])};
    if (opcode == OP_READ_REQ) ev.ext.read_req.len = 32'(len);
    else ev.pay_len = 13'(len);
    return ev;
  endfunction

  task automatic run_rx_directed();
    gdr_region_t r;
    int count;
    $display("tb_mem_protect: receive check, directed");
    r = table_model[slot_index[0]];

    // One event alone, to see the latency
    rx_stall_random = 1'b0;
    rx_queue.push_back(rx_make(RXE_HEAD, OP_WRITE_FIRST, 0, r.base, 1024, 0));
    wait_cycles(10);
    check(rx_latency_seen == RX_LATENCY, $sformatf(
          "receive check latency %0d, expected %0d", rx_latency_seen, RX_LATENCY));

    // Every opcode class, inside, outside and across the bounds, wrong keys, back to back
    for (int slot = 0; slot < SLOTS_USED; slot++) begin
      r = table_model[slot_index[slot]];
      rx_queue.push_back(rx_make(RXE_HEAD, OP_WRITE_ONLY, slot, r.base + r.length - 100, 100, 0));
      rx_queue.push_back(rx_make(RXE_FULL, OP_WRITE_LAST, slot, r.base + r.length - 100, 101, 0));
      rx_queue.push_back(rx_make(RXE_HEAD, OP_WRITE_MIDDLE, slot, r.base - 1, 64, 0));
      rx_queue.push_back(rx_make(RXE_TAIL, OP_WRITE_LAST, slot, r.base, 64, 0));
      rx_queue.push_back(rx_make(RXE_FULL, OP_SEND_ONLY, slot, r.base, 64, 0));
      rx_queue.push_back(rx_make(RXE_FULL, OP_READ_REQ, slot, r.base + 8, int'(r.length) - 8, 0));
      rx_queue.push_back(rx_make(RXE_FULL, OP_READ_REQ, slot, r.base + 8, int'(r.length) - 7, 0));
      rx_queue.push_back(rx_make(RXE_FULL, OP_READ_REQ, slot, r.base, 4096, 1));
      rx_queue.push_back(rx_make(RXE_FULL, OP_CMP_SWAP, slot, r.base + r.length - 8, 0, 0));
      rx_queue.push_back(rx_make(RXE_FULL, OP_FETCH_ADD, slot, r.base + 4, 0, 0));
      rx_queue.push_back(rx_make(RXE_FULL, OP_ACK, slot, r.base, 0, 0));
      rx_queue.push_back(rx_make(RXE_HEAD, OP_WRITE_FIRST, slot, {$urandom, $urandom}, 4096, 0));
    end
    rx_stall_random = 1'b1;
    count = 0;
    while ((rx_queue.size() != 0 || expect_rx.size() != 0 || parser_valid) && count < 5000) begin
      wait_cycles(1);
      count++;
    end
    check(expect_rx.size() == 0, "every receive event came out");
  endtask

  task automatic wait_idle(int limit);
    int count;
    count = 0;
    while (count < limit) begin
      bit busy;
      busy = (req_valid != '0) || pending_wr;
      for (int c = 0; c < CLIENTS; c++) begin
        if (requests_left[c] > 0 || expect_rsp[c].size() != 0) busy = 1'b1;
      end
      if (!busy) break;
      wait_cycles(1);
      count++;
    end
  endtask

  // Each client alone: a page read into the cache, then the same page again with nothing
  // older waiting, which answers at the hit latency
  task automatic run_lone_hits();
    gdr_region_t r;
    gdr_xlate_req_t q;
    $display("tb_mem_protect: one lookup at a time on each client");
    r = table_model[slot_index[0]];
    q.key = {r.key_tag, MR_W'(slot_index[0])};
    q.pd = r.pd;
    q.access = ACC_LOCAL_READ;
    q.vaddr = r.base;
    q.len = 13'(1);
    for (int c = 0; c < CLIENTS; c++) begin
      for (int pass = 0; pass < 2; pass++) begin
        int count;
        lone_queue[c].push_back(q);
        count = 0;
        do begin
          wait_cycles(1);
          count++;
        end while ((lone_queue[c].size() != 0 || req_valid[c] || expect_rsp[c].size() != 0) &&
                   count < 2 * MEMORY_LATENCY);
      end
    end
    check(hit_latency_min == HIT_LATENCY, $sformatf(
          "lone hit latency %0d, expected %0d", hit_latency_min, HIT_LATENCY));
    requests_issued = 0;
    responses_seen  = 0;
  endtask

  task automatic run_random();
    $display("tb_mem_protect: random translation from %0d clients, %0d requests", CLIENTS,
             RANDOM_REQUESTS);
    stream_mode = 1'b0;
    for (int c = 0; c < CLIENTS; c++) requests_left[c] = RANDOM_REQUESTS / CLIENTS;
    traffic_on  = 1'b1;
    rewrites_on = 1'b1;
    fork
      begin
        // Rewrite a region in use, with a new page table, while traffic runs
        while (rewrites_on) begin
          int slot;
          wait_cycles(REWRITE_PERIOD + $urandom_range(0, 200));
          if (!rewrites_on) break;
          slot = $urandom_range(0, SLOTS_USED - 1);
          if ($urandom_range(0, 1) == 0) begin
            write_region(slot_index[slot], remap_region(table_model[slot_index[slot]]));
          end else begin
            write_region(slot_index[slot], make_region(1'($urandom_range(0, 2) == 0)));
          end
          read_region(slot_index[slot]);
          rewrites_done++;
        end
      end
      begin
        wait_idle(400_000);
        rewrites_on = 1'b0;
      end
    join
    check(requests_issued == RANDOM_REQUESTS && responses_seen == RANDOM_REQUESTS, $sformatf(
          "random traffic: %0d requests, %0d responses", requests_issued, responses_seen));
  endtask

  task automatic run_remap_storm();
    gdr_region_t r;
    $display("tb_mem_protect: %0d remaps of a region under traffic, memory latency %0d",
             STORM_REMAPS, STORM_LATENCY);

    // Shorten the memory so that many lookups meet each remap
    memory_latency = STORM_LATENCY;
    r = make_region(1'b0);
    r.valid = 1'b1;
    r.length = 64'(STORM_PAGES + 1) << 12;
    fill_page_table(r);
    write_region(slot_index[STORM_SLOT], r);
    storm_stride = 1;
    storm_pages = STORM_PAGES;
    storm_mode = 1'b1;
    requests_issued = 0;
    responses_seen = 0;
    for (int c = 0; c < CLIENTS; c++) requests_left[c] = 1_000_000;
    traffic_on = 1'b1;
    for (int i = 0; i < STORM_REMAPS; i++) begin
      wait_cycles($urandom_range(1, 40));
      write_region(slot_index[STORM_SLOT], remap_region(table_model[slot_index[STORM_SLOT]]));
    end
    remap_with_data = 1'b0;
    for (int c = 0; c < CLIENTS; c++) requests_left[c] = 0;
    wait_idle(20_000);
    storm_mode = 1'b0;
    memory_latency = MEMORY_LATENCY;
    $display("tb_mem_protect: %0d requests during the remaps", responses_seen);
  endtask

  // Pages that share one cache set, so fills evict each other while lookups of the same pages
  // are in flight
  task automatic run_conflict_storm();
    gdr_region_t r;
    $display("tb_mem_protect: %0d pages in one cache set for %0d cycles", CONFLICT_PAGES,
             CONFLICT_CYCLES);
    memory_latency = STORM_LATENCY;
    r = make_region(1'b0);
    r.valid = 1'b1;
    r.base = {16'h0, 16'h5a5a, 20'($urandom), 12'h0};
    r.length = 64'(CONFLICT_PAGES * 128) << 12;
    fill_page_table(r);
    write_region(slot_index[STORM_SLOT], r);
    storm_stride = 128;
    storm_pages = CONFLICT_PAGES;
    storm_mode = 1'b1;
    responses_seen = 0;
    for (int c = 0; c < CLIENTS; c++) requests_left[c] = 1_000_000;
    traffic_on = 1'b1;
    wait_cycles(CONFLICT_CYCLES);

    // Remap only on edges that return fresh page-table entries. Start with one plain remap,
    // because the held page-table beats can answer every page of the set without a read.
    write_region(slot_index[STORM_SLOT], remap_region(table_model[slot_index[STORM_SLOT]]));
    remaps_with_data = 0;
    remap_with_data  = 1'b1;
    for (int i = 0; i < 50_000 && remaps_with_data < STORM_REMAPS; i++) wait_cycles(1);
    remap_with_data = 1'b0;
    check(remaps_with_data == STORM_REMAPS, $sformatf(
          "%0d remaps on the edge of a page-table return", remaps_with_data));
    for (int c = 0; c < CLIENTS; c++) requests_left[c] = 0;
    wait_idle(20_000);
    storm_mode = 1'b0;
    memory_latency = MEMORY_LATENCY;
    $display("tb_mem_protect: %0d requests on the shared set", responses_seen);
  endtask

  task automatic run_stream();
    longint unsigned first_page;
    gdr_region_t r;
    int cycles_per_page;
    $display("tb_mem_protect: stream of %0d new 4 KB pages on one client", STREAM_REQUESTS);

    // A large 4 KB region with a fresh page table, every entry valid
    r = make_region(1'b0);
    r.valid = 1'b1;
    r.local_write = 1'b1;
    r.base = 64'h0000_7000_0000_0000;
    r.length = 64'(STREAM_REQUESTS + 4) << 12;
    r.pt_base = pt_next;
    pt_next += 64'h10_0000;
    for (int p = 0; p < STREAM_REQUESTS + 4; p++) begin
      pte_memory[r.pt_base+64'(p)*8] = ({$urandom, $urandom} << 12) | 64'h1;
      pte_poison.delete(r.pt_base + 64'(p) * 8);
    end
    stream_slot = 0;
    write_region(slot_index[stream_slot], r);
    wait_cycles(2);
    first_page = r.base >> 12;
    stream_page = first_page;
    stream_first_cycle = 0;
    stream_mode = 1'b1;
    requests_issued = 0;
    responses_seen = 0;
    requests_left[1] = STREAM_REQUESTS;
    wait_idle(200_000);
    cycles_per_page = int'(stream_last_cycle - stream_first_cycle) / STREAM_REQUESTS;
    $display("tb_mem_protect: stream took %0d cycles a page", cycles_per_page);
    check(cycles_per_page <= STREAM_CYCLES_PER_PAGE, $sformatf(
          "stream rate %0d cycles a page, at most %0d", cycles_per_page, STREAM_CYCLES_PER_PAGE));
    stream_mode = 1'b0;
  endtask

  // A page every PACED_CYCLES, as a stream of 4 KB SENDs into consecutive receive buffers
  // makes them. After the first beat of entries the page table is read ahead, so no later page
  // waits for memory.
  task automatic run_paced_stream();
    gdr_region_t r;
    $display("tb_mem_protect: %0d new 4 KB pages, one every %0d cycles", PACED_PAGES, PACED_CYCLES);
    r = make_region(1'b0);
    r.valid = 1'b1;
    r.local_write = 1'b1;
    r.base = 64'h0000_7100_0000_0000;
    r.length = 64'(PACED_PAGES + 16) << 12;
    r.pt_base = pt_next;
    pt_next += 64'h10_0000;
    for (int p = 0; p < PACED_PAGES + 16; p++) begin
      pte_memory[r.pt_base+64'(p)*8] = ({$urandom, $urandom} << 12) | 64'h1;
      pte_poison.delete(r.pt_base + 64'(p) * 8);
    end
    stream_slot = 1;
    write_region(slot_index[stream_slot], r);
    wait_cycles(2);
    stream_page = r.base >> 12;
    stream_pace = PACED_CYCLES;
    stream_next_cycle = cycle;
    stream_seen = 0;
    stream_wait_max = 0;
    stream_mode = 1'b1;
    requests_left[1] = PACED_PAGES;
    wait_idle(PACED_PAGES * PACED_CYCLES + 20_000);
    $display("tb_mem_protect: after the first %0d pages the longest wait was %0d cycles",
             PACED_COLD_PAGES, stream_wait_max);
    check(stream_seen == PACED_PAGES && stream_wait_max == HIT_LATENCY, $sformatf(
          "%0d paced pages answered, longest wait %0d cycles after the first %0d, expected %0d",
          stream_seen,
          stream_wait_max,
          PACED_COLD_PAGES,
          HIT_LATENCY
          ));
    stream_mode = 1'b0;
    stream_pace = 0;
  endtask

  task automatic run_reset_in_traffic();
    gdr_xlate_req_t q;
    $display("tb_mem_protect: reset in mid-traffic");
    for (int c = 0; c < CLIENTS; c++) requests_left[c] = 200;
    traffic_on = 1'b1;
    wait_cycles(300);
    @(negedge clk);
    rst_n = 1'b0;
    loop_on = 1'b0;
    traffic_on = 1'b0;
    wait_cycles(3);

    // Forget everything in flight and the table, which the sweep clears
    for (int c = 0; c < CLIENTS; c++) begin
      expect_rsp[c].delete();
      expect_cycle[c].delete();
      requests_left[c] = 0;
    end
    req_valid = '0;
    pte_reads.delete();
    pte_data_valid = 1'b0;
    for (int i = 0; i < 2 ** MR_W; i++) table_model[i] = '0;
    @(negedge clk);
    rst_n = 1'b1;
    loop_on = 1'b1;

    // A request and a receive event waiting from the first cycle are taken only after the
    // sweep, and find the table cleared
    q = '0;
    q.key = {22'h0, MR_W'(slot_index[1])};
    q.len = 13'(64);
    req[0] = q;
    req_valid[0] = 1'b1;
    requests_left[0] = 1;
    parser_event = rx_make(RXE_FULL, OP_WRITE_ONLY, 1, 64'h1000, 64, 0);
    parser_valid = 1'b1;
    rx_stall_random = 1'b0;
    wait (init_done);
    check(expect_rsp[0].size() == 0 && expect_rx.size() == 0,
          "nothing taken before the sweep ends");
    wait_idle(2000);
    wait_cycles(8);
    check(!parser_valid && expect_rx.size() == 0, "receive event taken after the sweep");
    read_region(slot_index[1]);
    wait_cycles(4);
  endtask

  initial begin
    // Fixed seed, which +tb_seed=N overrides
    seed = SEED;
    void'($value$plusargs("tb_seed=%d", seed));
    void'($urandom(seed));
    $display("tb_mem_protect: seed %0d", seed);
    passed = 0;
    failed = 0;
    requests_issued = 0;
    responses_seen = 0;
    rewrites_done = 0;
    pte_reads_max = 0;
    pte_reads_total = 0;
    rx_latency_seen = 0;
    stream_first_cycle = 0;
    stream_last_cycle = 0;
    stream_next_cycle = 0;
    stream_pace = 0;
    req_taken = '0;
    parser_taken = 1'b0;
    for (int status = 0; status < 8; status++) status_seen[status] = 0;
    rst_n = 1'b0;
    req_valid = '0;
    for (int c = 0; c < CLIENTS; c++) req[c] = '0;
    parser_valid = 1'b0;
    parser_event = '0;
    regs_wr_valid = 1'b0;
    regs_wr_index = '0;
    regs_wr_data = '0;
    regs_rd_valid = 1'b0;
    regs_rd_index = '0;
    rx_ready = 1'b1;
    pte_req_ready = 1'b0;
    pte_data_valid = 1'b0;
    pte_data = '0;
    pending_wr = 1'b0;
    traffic_on = 1'b0;
    stream_mode = 1'b0;
    storm_mode = 1'b0;
    memory_latency = MEMORY_LATENCY;
    remap_with_data = 1'b0;
    pte_data_fresh = 1'b0;
    last_write_cycle = 0;
    storm_stride = 1;
    storm_pages = STORM_PAGES;
    rx_stall_random = 1'b0;
    hit_latency_min = 1_000_000;
    for (int i = 0; i < 2 ** MR_W; i++) table_model[i] = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      requests_left[c] = 0;
      for (int i = 0; i < 8; i++) hot_page[c][i] = 0;
    end

    wait_cycles(5);
    @(negedge clk);
    rst_n   = 1'b1;
    loop_on = 1'b1;

    // Requests wait through the initialization sweep
    $display("tb_mem_protect: initialization sweep");
    wait (init_done);
    $display("tb_mem_protect: sweep done at cycle %0d", cycle);

    // Regions: distinct table indices, a third of them with 2 MB pages
    for (int slot = 0; slot < SLOTS_USED; slot++) begin
      bit fresh;
      do begin
        slot_index[slot] = $urandom_range(0, 2 ** MR_W - 1);
        fresh = 1'b1;
        for (int i = 0; i < slot; i++) if (slot_index[i] == slot_index[slot]) fresh = 1'b0;
      end while (!fresh);
      write_region(slot_index[slot], make_region(1'($urandom_range(0, 2) == 0)));
    end
    for (int slot = 0; slot < SLOTS_USED; slot++) read_region(slot_index[slot]);
    wait_cycles(4);

    run_rx_directed();
    run_lone_hits();
    run_random();
    $display("tb_mem_protect: %0d page-table reads, at most %0d in flight, hit latency %0d",
             pte_reads_total, pte_reads_max, hit_latency_min);
    $display("tb_mem_protect: %0d region rewrites; results ok %0d key %0d bounds %0d rights %0d",
             rewrites_done, status_seen[XS_OK], status_seen[XS_KEY], status_seen[XS_BOUNDS],
             status_seen[XS_RIGHTS]);
    $display("tb_mem_protect: results pd %0d invalid entry %0d read error %0d", status_seen[XS_PD],
             status_seen[XS_PTE], status_seen[XS_DMA]);
    for (int status = XS_OK; status <= XS_DMA; status++) begin
      check(status_seen[status] != 0, $sformatf("result %0d seen", status));
    end
    check(pte_reads_max == PTE_READS_IN_FLIGHT, $sformatf(
          "page-table reads in flight reached %0d, expected %0d", pte_reads_max, PTE_READS_IN_FLIGHT
          ));
    check(hit_latency_min == HIT_LATENCY, $sformatf(
          "hit latency %0d, expected %0d", hit_latency_min, HIT_LATENCY));
    run_remap_storm();
    run_conflict_storm();
    run_stream();
    run_paced_stream();
    run_reset_in_traffic();

    $display("tb_mem_protect: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_protect: %0d checks failed", failed);
    $finish;
  end

endmodule
