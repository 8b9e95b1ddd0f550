// Completion writer testbench

module tb_completion;
  import gdr_pkg::*;
  import gdr_cpl_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int SETTLE_LIMIT = 60_000;
  localparam int QUIET_CYCLES = 200;
  localparam int FIXED_LATENCY = 12;
  localparam int RING_SHIFT = 21;
  localparam logic [ADDR_W-1:0] RING_BASE = 64'h0000_0040_0000_0000;
  localparam logic [ADDR_W-1:0] RING_END = RING_BASE + (64'(CQS) << RING_SHIFT);
  localparam logic [ADDR_W-1:0] MSI_BASE = 64'h0000_0000_fee0_0000;

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME           ("tb_completion"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // DUT ports
  logic                            init_done;
  logic                            rspseq_valid;
  logic                            rspseq_ready;
  gdr_cpl_req_t                    rspseq_req;
  logic                            retx_valid;
  logic                            retx_ready;
  gdr_cpl_req_t                    retx_req;
  logic           [  TICKET_W-1:0] done_ticket;
  logic                            db_valid;
  logic                            db_ready;
  gdr_cq_db_t                      db;
  logic                            cq_wr_valid;
  logic                            cq_wr_ready;
  logic           [     CQN_W-1:0] cq_wr_index;
  cpl_words_t                      cq_wr_data;
  logic                            cq_rd_valid;
  logic                            cq_rd_ready;
  logic           [     CQN_W-1:0] cq_rd_index;
  logic                            cq_rd_data_valid;
  cpl_words_t                      cq_rd_data;
  logic                            msi_wr_valid;
  logic                            msi_wr_ready;
  logic           [     VEC_W-1:0] msi_wr_index;
  cpl_words_t                      msi_wr_data;
  logic                            msi_rd_valid;
  logic                            msi_rd_ready;
  logic           [     VEC_W-1:0] msi_rd_index;
  logic                            msi_rd_data_valid;
  cpl_words_t                      msi_rd_data;
  logic                            err_valid;
  logic                            err_ready;
  logic           [     VEC_W-1:0] err_vector;
  logic                            aw_valid;
  logic                            aw_ready;
  gdr_dma_req_t                    aw;
  logic                            w_valid;
  logic                            w_ready;
  gdr_dma_wdata_t                  w;
  logic                            wr_done_valid;
  logic                            wr_done_err;
  logic                            dma_err;
  logic                            cq_overflow;

  gdr_completion u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cpl_init_done             (init_done),
      .rspseq_cpl_req_valid      (rspseq_valid),
      .rspseq_cpl_req_ready      (rspseq_ready),
      .rspseq_cpl_req            (rspseq_req),
      .retx_cpl_req_valid        (retx_valid),
      .retx_cpl_req_ready        (retx_ready),
      .retx_cpl_req              (retx_req),
      .place_done_ticket         (done_ticket),
      .db_cpl_cq_valid           (db_valid),
      .db_cpl_cq_ready           (db_ready),
      .db_cpl_cq                 (db),
      .regs_cpl_cq_wr_valid      (cq_wr_valid),
      .regs_cpl_cq_wr_ready      (cq_wr_ready),
      .regs_cpl_cq_wr_index      (cq_wr_index),
      .regs_cpl_cq_wr_data       (cq_wr_data),
      .regs_cpl_cq_rd_valid      (cq_rd_valid),
      .regs_cpl_cq_rd_ready      (cq_rd_ready),
      .regs_cpl_cq_rd_index      (cq_rd_index),
      .cpl_regs_cq_rd_data_valid (cq_rd_data_valid),
      .cpl_regs_cq_rd_data       (cq_rd_data),
      .regs_cpl_msi_wr_valid     (msi_wr_valid),
      .regs_cpl_msi_wr_ready     (msi_wr_ready),
      .regs_cpl_msi_wr_index     (msi_wr_index),
      .regs_cpl_msi_wr_data      (msi_wr_data),
      .regs_cpl_msi_rd_valid     (msi_rd_valid),
      .regs_cpl_msi_rd_ready     (msi_rd_ready),
      .regs_cpl_msi_rd_index     (msi_rd_index),
      .cpl_regs_msi_rd_data_valid(msi_rd_data_valid),
      .cpl_regs_msi_rd_data      (msi_rd_data),
      .regs_cpl_err_valid        (err_valid),
      .regs_cpl_err_ready        (err_ready),
      .regs_cpl_err_vector       (err_vector),
      .cpl_dma_wr_req_valid      (aw_valid),
      .cpl_dma_wr_req_ready      (aw_ready),
      .cpl_dma_wr_req            (aw),
      .cpl_dma_wr_data_valid     (w_valid),
      .cpl_dma_wr_data_ready     (w_ready),
      .cpl_dma_wr_data           (w),
      .dma_cpl_wr_done_valid     (wr_done_valid),
      .dma_cpl_wr_done_err       (wr_done_err),
      .cpl_regs_dma_err          (dma_err),
      .cpl_regs_cq_overflow      (cq_overflow)
  );

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_completion: FAIL at cycle %0d: %s", cycle, what);
      if (failed > 40) $fatal(1, "tb_completion: too many failures");
    end
  endfunction

  // ---------------------------------------------------------------------
  // Reference model of the CQ table and the MSI vectors
  // ---------------------------------------------------------------------

  typedef struct {
    bit                valid;
    int                log_size;
    int                vector;
    logic [ADDR_W-1:0] base;
    logic [15:0]       written;
    logic [15:0]       consumer;
    bit                armed;
    bit                overflow;
  } cq_model_t;

  cq_model_t         cq_model       [CQS];
  int                entries_seen   [CQS];
  gdr_cpl_req_t      expect_queue   [int][$];  // key cqn * 2 + source
  int                msi_expected   [VECTORS];
  int                msi_seen       [VECTORS];
  logic [ADDR_W-1:0] msi_address    [VECTORS];
  logic [31:0]       msi_value      [VECTORS];
  int                overflow_expected = 0;
  int                overflow_seen = 0;
  int                dma_err_seen = 0;
  int                entries_total = 0;
  int                msi_total = 0;
  longint            db_take_cycle = -1;

  // What each raise must wait for, oldest first per vector
  typedef struct {
    int issued;
    int cqn;
    int cq_entries;
  } raise_t;

  raise_t            raise_queue    [int][$];
  int                entries_issued = 0;
  int                entries_issued_q = 0;
  int                entry_dones = 0;
  int                cq_dones       [CQS];
  longint            cpl_take_cycle = -1;

  function automatic logic [ADDR_W-1:0] ring_base(int cqn);
    return RING_BASE + (64'(cqn) << RING_SHIFT);
  endfunction

  function automatic logic [ADDR_W-1:0] vector_address(int vector);
    return MSI_BASE + 64'(vector) * 64 + 64'(vector % 16) * 4;
  endfunction

  function automatic bit index_after(logic [15:0] new_value, logic [15:0] held);
    logic [15:0] distance;
    distance = new_value - held;
    return distance != 0 && !distance[15];
  endfunction

  function automatic bit ticket_passed(logic [TICKET_W-1:0] done, logic [TICKET_W-1:0] ticket);
    logic [TICKET_W-1:0] distance;
    distance = done - ticket;
    return !distance[TICKET_W-1];
  endfunction

  function automatic int pending_entries();
    int total;
    total = 0;
    foreach (expect_queue[key]) total += expect_queue[key].size();
    return total;
  endfunction

  function automatic void model_clear();
    foreach (cq_model[c]) begin
      cq_model[c] = '{default: 0};
      entries_seen[c] = 0;
    end
    expect_queue.delete();
    raise_queue.delete();
    foreach (cq_dones[c]) cq_dones[c] = 0;
    foreach (msi_expected[v]) begin
      msi_expected[v] = 0;
      msi_seen[v] = 0;
      msi_address[v] = '0;
      msi_value[v] = '0;
    end
    overflow_expected = 0;
    overflow_seen = 0;
  endfunction

  // Expect a raise after every entry already issued and every entry of its CQ. The
  // raise of a failed context fill waits for no entry.
  function automatic void expect_raise(int vector, int cqn);
    raise_t r;
    r.issued = cqn < 0 ? 0 : entries_issued_q;
    r.cqn = cqn;
    r.cq_entries = cqn < 0 ? 0 : int'(cq_model[cqn].written);
    msi_expected[vector]++;
    raise_queue[vector].push_back(r);
  endfunction

  function automatic void model_table_write(int cqn, cpl_words_t words);
    cq_model[cqn].valid = words[0][0];
    cq_model[cqn].log_size = int'(words[0][11:8]);
    cq_model[cqn].vector = int'(words[0][23:16]);
    cq_model[cqn].base = {words[2], words[1][31:6], 6'd0};
    cq_model[cqn].written = '0;
    cq_model[cqn].consumer = '0;
    cq_model[cqn].armed = 0;
    cq_model[cqn].overflow = 0;
    entries_seen[cqn] = 0;
    cq_dones[cqn] = 0;
  endfunction

  function automatic void model_doorbell(gdr_cq_db_t d);
    int c;
    c = int'(d.cqn);
    if (!cq_model[c].valid) return;
    if (index_after(d.consumer, cq_model[c].consumer)) cq_model[c].consumer = d.consumer;
    if (d.arm) begin
      if (cq_model[c].written != cq_model[c].consumer) begin
        expect_raise(cq_model[c].vector, c);
        cq_model[c].armed = 0;
      end else begin
        cq_model[c].armed = 1;
      end
    end
  endfunction

  function automatic void model_completion(int source, gdr_cpl_req_t r);
    int c;
    logic [15:0] used;
    c = int'(r.cqn);
    if (!cq_model[c].valid) begin
      overflow_expected++;
      return;
    end
    used = cq_model[c].written - cq_model[c].consumer;
    if (32'(used) == (32'd1 << cq_model[c].log_size)) begin
      overflow_expected++;
      if (!cq_model[c].overflow) begin
        cq_model[c].overflow = 1;
        expect_raise(cq_model[c].vector, c);
      end
      return;
    end
    cq_model[c].written++;
    expect_queue[c*2+source].push_back(r);
    if (cq_model[c].armed) begin
      cq_model[c].armed = 0;
      expect_raise(cq_model[c].vector, c);
    end
  endfunction

  // Accepted inputs, each waiting for the unit to take it from its hold
  typedef struct {
    int         index;
    cpl_words_t words;
  } table_write_t;

  table_write_t cq_wr_accepted [$];
  table_write_t msi_wr_accepted[$];
  gdr_cq_db_t   db_accepted    [$];
  gdr_cpl_req_t rspseq_accepted[$];
  gdr_cpl_req_t retx_accepted  [$];
  int           err_accepted   [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cq_wr_accepted.delete();
      msi_wr_accepted.delete();
      db_accepted.delete();
      rspseq_accepted.delete();
      retx_accepted.delete();
      err_accepted.delete();
    end else begin
      if (cq_wr_valid && cq_wr_ready) cq_wr_accepted.push_back('{int'(cq_wr_index), cq_wr_data});
      if (msi_wr_valid && msi_wr_ready) begin
        msi_wr_accepted.push_back('{int'(msi_wr_index), msi_wr_data});
      end
      if (db_valid && db_ready) db_accepted.push_back(db);
      if (rspseq_valid && rspseq_ready) rspseq_accepted.push_back(rspseq_req);
      if (retx_valid && retx_ready) retx_accepted.push_back(retx_req);
      if (err_valid && err_ready) err_accepted.push_back(int'(err_vector));
    end
  end

  // Apply every input in the cycle the unit takes it, the doorbell ahead of a completion
  always @(posedge clk) begin
    if (!rst_n) begin
      model_clear();
    end else begin
      if (u_dut.table_wr_valid && u_dut.table_wr_take) begin
        table_write_t t;
        t = cq_wr_accepted.pop_front();
        model_table_write(t.index, t.words);
      end
      if (u_dut.u_msi.table_wr_valid && u_dut.u_msi.table_wr_take) begin
        table_write_t t;
        t = msi_wr_accepted.pop_front();
        msi_address[t.index] = {t.words[1], t.words[0][31:2], 2'd0};
        msi_value[t.index] = t.words[2];
      end
      if (u_dut.db_valid && u_dut.db_take) begin
        model_doorbell(db_accepted.pop_front());
        db_take_cycle = cycle;
      end
      if (u_dut.rsp_valid && u_dut.rsp_take) begin
        model_completion(0, rspseq_accepted.pop_front());
        cpl_take_cycle = cycle;
      end
      if (u_dut.retx_valid && u_dut.retx_take) begin
        model_completion(1, retx_accepted.pop_front());
        cpl_take_cycle = cycle;
      end
      if (u_dut.err_valid && u_dut.err_take) expect_raise(err_accepted.pop_front(), -1);
      if (cq_overflow) overflow_seen++;
      if (dma_err) dma_err_seen++;
    end
  end

  // ---------------------------------------------------------------------
  // DMA write model: data behind its request, responses in order
  // ---------------------------------------------------------------------

  typedef struct {
    logic [ADDR_W-1:0]   addr;
    int                  len;
    logic [TICKET_W-1:0] ticket_done;
    bit                  is_entry;
    int                  cqn;
  } write_t;

  write_t aw_queue       [$];
  longint due_cycle      [$];
  int     due_cqn        [$];
  bit     due_err        [$];
  int     done_cqn;
  longint last_due = 0;
  int     aw_ready_percent = 100;
  int     w_ready_percent = 100;
  bit     random_latency = 0;
  int     latency_max = 80;
  bit     error_next = 0;

  // An MSI leaves after the responses of the entries it must follow
  function automatic void check_raise_order(logic [ADDR_W-1:0] addr);
    raise_t r;
    int vector;
    vector = -1;
    foreach (msi_address[v]) if (vector < 0 && msi_address[v] == addr) vector = v;
    if (vector < 0 || !raise_queue.exists(vector) || raise_queue[vector].size() == 0) return;
    r = raise_queue[vector].pop_front();
    check(entry_dones >= r.issued, $sformatf(
          "MSI of vector %0d issued after %0d entry responses of the %0d ahead of its event",
          vector, entry_dones, r.issued));
    if (r.cqn >= 0)
      check(cq_dones[r.cqn] >= r.cq_entries, $sformatf(
            "MSI of vector %0d issued after %0d responses of CQ %0d, which had taken %0d entries",
            vector, cq_dones[r.cqn], r.cqn, r.cq_entries));
  endfunction

  function automatic void check_entry(write_t a, gdr_dma_wdata_t beat);
    int c;
    int p;
    int size;
    bit phase;
    bit matched;
    gdr_cqe_t seen;
    c = int'((a.addr - RING_BASE) >> RING_SHIFT);
    check(a.len == 64 && a.addr[5:0] == 6'd0, $sformatf(
          "entry write at %h of %0d bytes is one aligned beat", a.addr, a.len));
    check(beat.last && beat.strb == '1, "entry beat is a full last beat");
    check(cq_model[c].valid, $sformatf("entry written to CQ %0d, which is not valid", c));
    if (!cq_model[c].valid) return;
    p = entries_seen[c];
    size = 1 << cq_model[c].log_size;
    phase = ((p >> cq_model[c].log_size) & 1) == 0;
    check(a.addr == cq_model[c].base + 64'(p % size) * 64, $sformatf(
          "CQ %0d entry %0d written at %h, expected slot %0d", c, p, a.addr, p % size));
    seen = gdr_cqe_t'(beat.data);
    check(seen.phase == phase, $sformatf("CQ %0d entry %0d phase %0d, expected %0d", c, p,
                                         seen.phase, phase));
    seen.phase = 1'b0;
    matched = 0;
    for (int source = 0; source < 2 && !matched; source++) begin
      int key;
      gdr_cpl_req_t r;
      key = c * 2 + source;
      if (expect_queue.exists(key) && expect_queue[key].size() != 0) begin
        r = expect_queue[key][0];
        r.cqe.phase = 1'b0;
        if (r.cqe == seen) begin
          matched = 1;
          void'(expect_queue[key].pop_front());
          if (r.fenced) begin
            check(ticket_passed(a.ticket_done, r.ticket), $sformatf(
                  "CQ %0d entry %0d issued at ticket %0d before its ticket %0d", c, p,
                  a.ticket_done, r.ticket));
          end
        end
      end
    end
    check(matched, $sformatf(
          "CQ %0d entry %0d (opcode %h qpn %0d wqe %0d) is the next request of neither source",
          c, p, seen.opcode, seen.qpn, seen.wqe_index));
    entries_seen[c]++;
    entries_total++;
  endfunction

  function automatic void check_msi(write_t a, gdr_dma_wdata_t beat);
    int vector;
    int lane;
    vector = -1;
    foreach (msi_address[v]) if (vector < 0 && msi_address[v] == a.addr) vector = v;
    check(vector >= 0, $sformatf("write at %h is neither an entry nor an MSI", a.addr));
    if (vector < 0) return;
    lane = int'(a.addr[5:0]);
    check(a.len == MSI_BYTES && beat.last, $sformatf("MSI of vector %0d is one 4-byte beat",
                                                     vector));
    check(beat.strb == (KEEP_W'(4'hf) << lane), $sformatf(
          "MSI of vector %0d strobes %h", vector, beat.strb));
    check(beat.data[lane*8+:32] == msi_value[vector], $sformatf(
          "MSI of vector %0d writes %h, expected %h", vector, beat.data[lane*8+:32],
          msi_value[vector]));
    msi_seen[vector]++;
    msi_total++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      due_cycle.delete();
      due_cqn.delete();
      due_err.delete();
      entries_issued = 0;
      entries_issued_q <= 0;
      entry_dones = 0;
      wr_done_valid <= 1'b0;
      wr_done_err <= 1'b0;
      check(!aw_valid && !w_valid, "no write request or data in reset");
    end else begin
      // Response the unit takes at this edge
      if (wr_done_valid && done_cqn >= 0) begin
        entry_dones++;
        cq_dones[done_cqn]++;
      end
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;

      if (aw_valid && aw_ready) begin
        write_t a;
        check(init_done, "no write request before the initialization ends");
        a.addr = aw.addr;
        a.len = int'(aw.len);
        a.ticket_done = done_ticket;
        a.is_entry = aw.addr >= RING_BASE && aw.addr < RING_END;
        a.cqn = a.is_entry ? int'((aw.addr - RING_BASE) >> RING_SHIFT) : -1;
        if (a.is_entry) entries_issued++;
        else check_raise_order(aw.addr);
        aw_queue.push_back(a);
      end

      if (w_valid && w_ready) begin
        check(aw_queue.size() != 0, "write data before its request");
        if (aw_queue.size() != 0) begin
          write_t a;
          longint due;
          a = aw_queue.pop_front();
          if (a.is_entry) check_entry(a, w);
          else check_msi(a, w);
          due = cycle + longint'(FIXED_LATENCY);
          if (random_latency) due = cycle + longint'($urandom_range(2, latency_max));
          if (due <= last_due) due = last_due + 1;
          last_due = due;
          due_cycle.push_back(due);
          due_cqn.push_back(a.cqn);
          due_err.push_back(error_next);
          error_next = 0;
        end
      end

      if (due_cycle.size() != 0 && due_cycle[0] <= cycle) begin
        void'(due_cycle.pop_front());
        wr_done_valid <= 1'b1;
        wr_done_err <= due_err.pop_front();
        done_cqn <= due_cqn.pop_front();
      end
      entries_issued_q <= entries_issued;
    end
  end

  // Backpressure on the write channels
  always @(negedge clk) begin
    aw_ready <= ($urandom % 100) < aw_ready_percent;
    w_ready  <= (($urandom % 100) < w_ready_percent) && (aw_queue.size() != 0);
  end

  // ---------------------------------------------------------------------
  // Placement tickets
  // ---------------------------------------------------------------------

  logic [TICKET_W-1:0] ticket_issued;
  int                  ticket_slowness = 3;
  bit                  ticket_hold = 0;

  always @(posedge clk) begin
    if (!rst_n) done_ticket <= '0;
    else if (!ticket_hold && done_ticket != ticket_issued &&
             $urandom_range(0, ticket_slowness) == 0)
      done_ticket <= done_ticket + 1'b1;
  end

  // ---------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------

  bit         stop = 0;
  int         cq_reads = 0;
  cpl_words_t cq_read_words;

  always @(posedge clk) begin
    if (rst_n && cq_rd_data_valid) begin
      cq_read_words <= cq_rd_data;
      cq_reads <= cq_reads + 1;
    end
  end

  function automatic gdr_cpl_req_t make_req(int cqn, int source, bit fenced);
    gdr_cpl_req_t r;
    r = '0;
    r.cqn = CQN_W'(cqn);
    r.cqe.opcode = 8'($urandom);
    r.cqe.status = 8'($urandom_range(0, 7));
    r.cqe.imm_valid = 1'($urandom);
    r.cqe.recv = (source == 0);
    r.cqe.qpn = 32'($urandom_range(0, 65535));
    r.cqe.wqe_index = 16'($urandom);
    r.cqe.byte_len = $urandom;
    r.cqe.imm = $urandom;
    if (fenced) begin
      ticket_issued = ticket_issued + TICKET_W'($urandom_range(0, 3));
      r.ticket = ticket_issued;
      r.fenced = 1'b1;
    end else begin
      r.ticket = TICKET_W'($urandom);
    end
    return r;
  endfunction

  task automatic set_cpl(int source, logic valid, gdr_cpl_req_t r);
    if (source == 0) begin
      rspseq_valid = valid;
      rspseq_req   = r;
    end else begin
      retx_valid = valid;
      retx_req   = r;
    end
  endtask

  typedef enum int {
    PORT_RSPSEQ,
    PORT_RETX,
    PORT_DOORBELL,
    PORT_RAISE,
    PORT_CQ_WRITE,
    PORT_CQ_READ,
    PORT_MSI_WRITE
  } port_e;

  function automatic logic port_ready(port_e port);
    case (port)
      PORT_RSPSEQ:   return rspseq_ready;
      PORT_RETX:     return retx_ready;
      PORT_DOORBELL: return db_ready;
      PORT_RAISE:    return err_ready;
      PORT_CQ_WRITE: return cq_wr_ready;
      PORT_CQ_READ:  return cq_rd_ready;
      default:       return msi_wr_ready;
    endcase
  endfunction

  // Wait for the handshake of a request offered at this negedge. A stopped
  // driver leaves its valid up for the reset to clear.
  task automatic await_ready(port_e port, output bit taken);
    taken = 0;
    #1;
    while (!port_ready(port)) begin
      if (stop) return;
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    taken = 1;
  endtask

  // Offer requests from one source, back to back unless idle_max is set
  task automatic drive_cpl(int source, gdr_cpl_req_t reqs[$], int idle_max = 0);
    bit taken;
    @(negedge clk);
    foreach (reqs[i]) begin
      if (stop) break;
      set_cpl(source, 1'b1, reqs[i]);
      await_ready(source == 0 ? PORT_RSPSEQ : PORT_RETX, taken);
      if (!taken) return;
      set_cpl(source, 1'b0, '0);
      if (idle_max > 0) repeat ($urandom_range(0, idle_max)) @(negedge clk);
    end
  endtask

  task automatic send_cpl(int cqn, int source, bit fenced = 0);
    gdr_cpl_req_t reqs[$];
    reqs.push_back(make_req(cqn, source, fenced));
    drive_cpl(source, reqs);
  endtask

  task automatic send_doorbell(int cqn, logic [15:0] consumer, bit arm);
    bit taken;
    @(negedge clk);
    db_valid = 1'b1;
    db.cqn = CQN_W'(cqn);
    db.consumer = consumer;
    db.arm = arm;
    await_ready(PORT_DOORBELL, taken);
    if (!taken) return;
    db_valid = 1'b0;
  endtask

  task automatic send_raise(int vector);
    bit taken;
    @(negedge clk);
    err_valid  = 1'b1;
    err_vector = VEC_W'(vector);
    await_ready(PORT_RAISE, taken);
    if (!taken) return;
    err_valid = 1'b0;
  endtask

  task automatic write_cq(int cqn, cpl_words_t words);
    bit taken;
    @(negedge clk);
    cq_wr_valid = 1'b1;
    cq_wr_index = CQN_W'(cqn);
    cq_wr_data  = words;
    await_ready(PORT_CQ_WRITE, taken);
    if (!taken) return;
    cq_wr_valid = 1'b0;
  endtask

  task automatic write_vector(int vector, logic [ADDR_W-1:0] addr, logic [31:0] value);
    bit taken;
    @(negedge clk);
    msi_wr_valid = 1'b1;
    msi_wr_index = VEC_W'(vector);
    msi_wr_data = '0;
    msi_wr_data[0] = addr[31:0];
    msi_wr_data[1] = addr[63:32];
    msi_wr_data[2] = value;
    await_ready(PORT_MSI_WRITE, taken);
    if (!taken) return;
    msi_wr_valid = 1'b0;
  endtask

  task automatic read_cq(int cqn, output cpl_words_t words);
    bit taken;
    int count_before;
    count_before = cq_reads;
    @(negedge clk);
    cq_rd_valid = 1'b1;
    cq_rd_index = CQN_W'(cqn);
    await_ready(PORT_CQ_READ, taken);
    if (!taken) return;
    cq_rd_valid = 1'b0;
    while (cq_reads == count_before) @(negedge clk);
    words = cq_read_words;
  endtask

  function automatic cpl_words_t cq_words(int cqn, bit valid, int log_size, int vector);
    cpl_words_t words;
    logic [ADDR_W-1:0] base;
    base = ring_base(cqn);
    words = '0;
    words[0] = {8'd0, 8'(vector), 4'd0, 4'(log_size), 7'd0, valid};
    words[1] = base[31:0];
    words[2] = base[63:32];
    return words;
  endfunction

  task automatic setup_cq(int cqn, int log_size, int vector);
    write_cq(cqn, cq_words(cqn, 1'b1, log_size, vector));
  endtask

  task automatic setup_vectors();
    for (int v = 0; v < int'(VECTORS); v++) write_vector(v, vector_address(v), 32'hd000_0000 | v);
  endtask

  // Compare the CQ table entry with the model
  task automatic check_cq(int cqn, string what);
    cpl_words_t words;
    cq_model_t m;
    read_cq(cqn, words);
    m = cq_model[cqn];
    check(words[0][0] == m.valid && int'(words[0][11:8]) == m.log_size &&
              int'(words[0][23:16]) == m.vector, $sformatf(
          "%s: CQ %0d configuration reads %h", what, cqn, words[0]));
    check({words[2], words[1]} == m.base, $sformatf("%s: CQ %0d base reads %h", what, cqn, {
          words[2], words[1]}));
    check(words[3][15:0] == m.written, $sformatf(
          "%s: CQ %0d entries written %0d, expected %0d", what, cqn, words[3][15:0], m.written));
    check(words[3][16] == m.armed, $sformatf("%s: CQ %0d armed %0d, expected %0d", what, cqn,
                                             words[3][16], m.armed));
    check(words[3][17] == m.overflow, $sformatf(
          "%s: CQ %0d overflow %0d, expected %0d", what, cqn, words[3][17], m.overflow));
    check(words[4][15:0] == m.consumer, $sformatf(
          "%s: CQ %0d consumer %0d, expected %0d", what, cqn, words[4][15:0], m.consumer));
  endtask

  // Wait for the writes to drain, then compare entries, MSIs and drops
  task automatic settle(string what);
    int     quiet;
    longint start;
    quiet = 0;
    start = cycle;
    while (quiet < QUIET_CYCLES && cycle - start < longint'(SETTLE_LIMIT)) begin
      @(posedge clk);
      if (pending_entries() == 0 && aw_queue.size() == 0 && due_cycle.size() == 0 && !aw_valid &&
          !w_valid)
        quiet++;
      else quiet = 0;
    end
    check(pending_entries() == 0, $sformatf("%s: %0d entries never written", what,
                                            pending_entries()));
    // Report a count once, then follow the unit
    foreach (msi_expected[v]) begin
      check(msi_seen[v] == msi_expected[v], $sformatf(
            "%s: vector %0d raised %0d times, expected %0d", what, v, msi_seen[v],
            msi_expected[v]));
      if (msi_seen[v] != msi_expected[v]) begin
        msi_expected[v] = msi_seen[v];
        raise_queue.delete(v);
      end
    end
    check(overflow_seen == overflow_expected, $sformatf(
          "%s: %0d overflow pulses, expected %0d", what, overflow_seen, overflow_expected));
    overflow_expected = overflow_seen;
    $display("tb_completion: %s done, %0d entries and %0d MSIs so far", what, entries_total,
             msi_total);
  endtask

  // Hold the unit in reset, then present a table write in the first cycle out of it
  task automatic reset_unit(bit first_cycle_access);
    bit taken;
    @(negedge clk);
    rst_n = 1'b0;
    rspseq_valid = 1'b0;
    retx_valid = 1'b0;
    db_valid = 1'b0;
    err_valid = 1'b0;
    cq_wr_valid = 1'b0;
    cq_rd_valid = 1'b0;
    msi_wr_valid = 1'b0;
    msi_rd_valid = 1'b0;
    ticket_issued = '0;
    stop = 0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    if (first_cycle_access) begin
      cq_wr_valid = 1'b1;
      cq_wr_index = CQN_W'(5);
      cq_wr_data  = cq_words(5, 1'b1, 3, 5);
      await_ready(PORT_CQ_WRITE, taken);
      cq_wr_valid = 1'b0;
    end
    while (!init_done) @(negedge clk);
    $display("tb_completion: out of reset at cycle %0d", cycle);
  endtask

  // ---------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------

  task automatic single_entries();
    $display("tb_completion: single entries");
    for (int c = 0; c < 8; c++) setup_cq(c, c + 1, c);
    for (int c = 0; c < 8; c++) begin
      send_cpl(c, 0, 1'(c % 2));
      repeat (20) @(negedge clk);
      send_cpl(c, 1, 0);
      repeat (20) @(negedge clk);
    end
    settle("single entries");
    for (int c = 0; c < 8; c++) check_cq(c, "single entries");
  endtask

  // Both sources back to back, with doorbells and vector raises at once
  task automatic every_source(string what, int count, int idle_max);
    gdr_cpl_req_t reqs[2][$];
    for (int source = 0; source < 2; source++) begin
      for (int i = 0; i < count; i++)
        reqs[source].push_back(make_req(16 + $urandom_range(0, 15), source, source == 0));
    end
    $display("tb_completion: %s", what);
    fork
      drive_cpl(0, reqs[0], idle_max);
      drive_cpl(1, reqs[1], idle_max);
      begin
        for (int i = 0; i < count / 4 && !stop; i++) begin
          int c;
          c = 16 + $urandom_range(0, 15);
          send_doorbell(c, cq_model[c].written, 1'($urandom));
          repeat ($urandom_range(0, 6)) @(negedge clk);
        end
      end
      begin
        for (int i = 0; i < count / 16 && !stop; i++) begin
          send_raise(240 + $urandom_range(0, 15));
          repeat ($urandom_range(0, 20)) @(negedge clk);
        end
      end
    join
  endtask

  task automatic ring_wrap();
    $display("tb_completion: ring wrap");
    setup_cq(40, 2, 40);
    for (int pass = 0; pass < 5; pass++) begin
      for (int i = 0; i < 4; i++) send_cpl(40, pass % 2, 0);
      settle($sformatf("ring wrap pass %0d", pass));
      send_doorbell(40, 16'((pass + 1) * 4), 1'b0);
    end
    check_cq(40, "ring wrap");
  endtask

  task automatic ring_full();
    $display("tb_completion: full ring");
    setup_cq(48, 2, 48);
    for (int i = 0; i < 7; i++) send_cpl(48, 0, 0);
    settle("full ring");
    check_cq(48, "full ring");
    send_doorbell(48, 16'd2, 1'b0);
    for (int i = 0; i < 3; i++) send_cpl(48, 1, 0);
    settle("full ring after two consumed");
    check_cq(48, "full ring after two consumed");
  endtask

  task automatic arm_cases();
    $display("tb_completion: arm then completion");
    setup_cq(56, 4, 56);
    send_doorbell(56, 16'd0, 1'b1);
    settle("arm on an empty ring");
    check_cq(56, "arm on an empty ring");
    send_cpl(56, 0, 1);
    send_cpl(56, 1, 0);
    settle("arm then completion");
    check_cq(56, "arm then completion");

    $display("tb_completion: arm with entries written");
    setup_cq(57, 4, 57);
    for (int i = 0; i < 3; i++) send_cpl(57, i % 2, 0);
    settle("three entries");
    send_doorbell(57, 16'd1, 1'b1);
    settle("arm with two unconsumed");
    send_cpl(57, 0, 0);
    settle("completion after the arm fired");
    send_doorbell(57, 16'd4, 1'b1);
    settle("arm with all consumed");
    check_cq(57, "arm with all consumed");
    send_cpl(57, 1, 0);
    settle("completion after the second arm");
    check_cq(57, "completion after the second arm");
  endtask

  task automatic same_cycle();
    $display("tb_completion: doorbell and completion in one cycle");
    setup_cq(58, 3, 58);
    fork
      send_doorbell(58, 16'd0, 1'b1);
      send_cpl(58, 0, 0);
    join
    settle("arm and completion in one cycle");
    check(db_take_cycle <= cpl_take_cycle, "arm taken no later than its completion");
    check_cq(58, "arm and completion in one cycle");

    setup_cq(59, 2, 59);
    for (int i = 0; i < 4; i++) send_cpl(59, 1, 0);
    settle("ring filled");
    fork
      send_doorbell(59, 16'd1, 1'b0);
      send_cpl(59, 0, 0);
    join
    settle("doorbell frees a slot in the completion's cycle");
    check(db_take_cycle <= cpl_take_cycle, "doorbell taken no later than its completion");
    check_cq(59, "doorbell frees a slot in the completion's cycle");
  endtask

  task automatic older_consumer();
    $display("tb_completion: older consumer index");
    setup_cq(62, 4, 62);
    for (int i = 0; i < 3; i++) send_cpl(62, 0, 0);
    send_doorbell(62, 16'd2, 1'b0);
    send_doorbell(62, 16'd1, 1'b0);
    send_doorbell(62, 16'hffff, 1'b0);
    settle("older consumer index");
    check_cq(62, "older consumer index");
  endtask

  task automatic arm_behind_ticket();
    $display("tb_completion: arm while an entry waits for its ticket");
    setup_cq(63, 4, 63);
    ticket_hold = 1;
    fork
      begin
        send_cpl(63, 0, 1);
        ticket_issued = ticket_issued + 1'b1;
        send_cpl(63, 1, 0);
      end
      begin
        repeat (10) @(negedge clk);
        send_doorbell(63, 16'd0, 1'b1);
      end
      begin
        repeat (200) @(negedge clk);
        ticket_hold = 0;
      end
    join
    settle("arm while an entry waits for its ticket");
    check_cq(63, "arm while an entry waits for its ticket");
  endtask

  task automatic invalid_cq();
    $display("tb_completion: invalid CQ");
    write_cq(60, cq_words(60, 1'b0, 3, 60));
    send_doorbell(60, 16'd5, 1'b1);
    send_cpl(60, 0, 0);
    settle("doorbell and completion for an invalid CQ");
    check_cq(60, "invalid CQ");
  endtask

  task automatic dma_error();
    int count_before;
    $display("tb_completion: write error response");
    setup_cq(61, 3, 61);
    count_before = dma_err_seen;
    error_next = 1;
    send_cpl(61, 0, 0);
    settle("entry write with an error response");
    check(dma_err_seen == count_before + 1, $sformatf("%0d DMA error pulses, expected 1",
                                                dma_err_seen - count_before));
  endtask

  task automatic mid_traffic_reset();
    cpl_words_t words;
    gdr_cpl_req_t reqs[$];
    $display("tb_completion: reset in mid-traffic");
    for (int i = 0; i < 200; i++) reqs.push_back(make_req(16 + $urandom_range(0, 15), 0, 1));
    random_latency = 1;
    fork
      drive_cpl(0, reqs);
      begin
        repeat (150) @(negedge clk);
        stop = 1;
      end
    join
    reset_unit(1);
    check(cq_model[5].valid, "table write in the first cycle after reset accepted");
    read_cq(16, words);
    check(words == '0, $sformatf("CQ 16 reads %h after reset", words));
    setup_vectors();
    send_doorbell(5, 16'd0, 1'b1);
    send_cpl(5, 1, 0);
    send_cpl(5, 0, 1);
    settle("access in the first cycle after reset");
    check_cq(5, "access in the first cycle after reset");
  endtask

  initial begin
    rst_n = 1'b0;
    rspseq_valid = 1'b0;
    rspseq_req = '0;
    retx_valid = 1'b0;
    retx_req = '0;
    db_valid = 1'b0;
    db = '0;
    err_valid = 1'b0;
    err_vector = '0;
    cq_wr_valid = 1'b0;
    cq_wr_index = '0;
    cq_wr_data = '0;
    cq_rd_valid = 1'b0;
    cq_rd_index = '0;
    msi_wr_valid = 1'b0;
    msi_wr_index = '0;
    msi_wr_data = '0;
    msi_rd_valid = 1'b0;
    msi_rd_index = '0;
    done_cqn = -1;
    ticket_issued = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    $display("tb_completion: reset released, initialization done at cycle %0d", cycle);
    setup_vectors();

    single_entries();
    for (int c = 16; c < 32; c++) setup_cq(c, 10, c);
    every_source("every source at once, fixed latency", 300, 0);
    settle("every source at once, fixed latency");
    random_latency = 1;
    every_source("every source at once, random latency", 300, 0);
    settle("every source at once, random latency");
    random_latency = 0;
    ring_wrap();
    ring_full();
    arm_cases();
    same_cycle();
    older_consumer();
    arm_behind_ticket();
    invalid_cq();

    $display("tb_completion: write channel backpressure");
    aw_ready_percent = 25;
    w_ready_percent = 30;
    random_latency = 1;
    latency_max = 150;
    for (int c = 16; c < 32; c++) setup_cq(c, 10, c);
    every_source("backpressure", 200, 3);
    settle("backpressure");
    for (int c = 16; c < 32; c++) check_cq(c, "backpressure");
    aw_ready_percent = 100;
    w_ready_percent = 100;
    random_latency = 0;

    dma_error();
    mid_traffic_reset();

    $display("tb_completion: %0d entries, %0d MSIs written", entries_total, msi_total);
    $display("tb_completion: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_completion: %0d checks failed", failed);
    $finish;
  end

endmodule
