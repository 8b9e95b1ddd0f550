// Register file testbench

module tb_regs;
  import gdr_pkg::*;
  import gdr_regs_pkg::*;

  localparam int WATCHDOG_CYCLES = 10_000_000;
  localparam int INIT_DELAY = 40;
  localparam int MAX_FRAME = 4202;
  localparam int CARRY_OFFSETS = 6;

  logic   clk;
  longint cycle;
  logic   rst_n;

  tb_clock #(
      .NAME           ("tb_regs"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // DUT ports
  logic                                                  awvalid;
  logic                                                  awready;
  logic           [    REG_ADDR_W-1:0]                   awaddr;
  logic                                                  wvalid;
  logic                                                  wready;
  logic           [    REG_DATA_W-1:0]                   wdata;
  logic           [               3:0]                   wstrb;
  logic                                                  bvalid;
  logic                                                  bready;
  logic           [               1:0]                   bresp;
  logic                                                  arvalid;
  logic                                                  arready;
  logic           [    REG_ADDR_W-1:0]                   araddr;
  logic                                                  rvalid;
  logic                                                  rready;
  logic           [    REG_DATA_W-1:0]                   rdata;
  logic           [               1:0]                   rresp;
  logic                                                  unit_init_done;
  logic                                                  init_done;
  logic                                                  ctx_dma_err;
  logic                                                  cpl_dma_err;
  logic                                                  fill_err;
  logic           [         QPN_W-1:0]                   fill_err_qpn;
  logic                                                  err_raise_valid;
  logic                                                  err_raise_ready;
  logic           [         VEC_W-1:0]                   err_raise_vector;
  logic                                                  enable;
  logic           [              47:0]                   local_mac;
  logic           [              31:0]                   local_ipv4;
  logic           [             127:0]                   local_ipv6;
  logic           [              15:0]                   udp_port;
  logic           [        ADDR_W-1:0]                   qpc_base;
  logic           [               7:0]                   ack_count;
  logic           [        TICK_W-1:0]                   ack_time;
  logic           [        TICK_W-1:0]                   cnp_interval;
  logic           [               7:0]                   rl_cut;
  logic           [              31:0]                   rl_step;
  logic           [               4:0]                   rl_period;
  logic           [              31:0]                   rl_max_rate;
  logic           [              31:0]                   rl_burst;
  logic           [        TICK_W-1:0]                   tick_count;
  logic                                                  cmd_valid;
  logic                                                  cmd_ready;
  gdr_qp_cmd_e                                           cmd;
  logic           [         QPN_W-1:0]                   cmd_qpn;
  logic                                                  cmd_done;
  logic                                                  cmd_err;
  logic                                                  region_wr_valid;
  logic           [          MR_W-1:0]                   region_wr_index;
  gdr_region_t                                           region_wr_data;
  logic                                                  region_rd_valid;
  logic           [          MR_W-1:0]                   region_rd_index;
  logic                                                  region_rd_data_valid;
  gdr_region_t                                           region_rd_data;
  logic                                                  cq_wr_valid;
  logic                                                  cq_wr_ready;
  logic           [         CQN_W-1:0]                   cq_wr_index;
  gdr_tbl_words_t                                        cq_wr_data;
  logic                                                  cq_rd_valid;
  logic                                                  cq_rd_ready;
  logic           [         CQN_W-1:0]                   cq_rd_index;
  logic                                                  cq_rd_data_valid;
  gdr_tbl_words_t                                        cq_rd_data;
  logic                                                  msi_wr_valid;
  logic                                                  msi_wr_ready;
  logic           [         VEC_W-1:0]                   msi_wr_index;
  gdr_tbl_words_t                                        msi_wr_data;
  logic                                                  msi_rd_valid;
  logic                                                  msi_rd_ready;
  logic           [         VEC_W-1:0]                   msi_rd_index;
  logic                                                  msi_rd_data_valid;
  gdr_tbl_words_t                                        msi_rd_data;
  logic           [N_DROP_REASONS-1:0]                   drop;
  logic                                                  rx_frame_valid;
  logic           [ FRAME_BYTES_W-1:0]                   rx_frame_bytes;
  logic                                                  tx_frame_valid;
  logic           [ FRAME_BYTES_W-1:0]                   tx_frame_bytes;
  logic           [   STAT_EVENTS-1:0][STAT_SOURCES-1:0] stat;
  gdr_pool_free_t                                        pool_free;

  gdr_regs u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .reg_axil_awvalid             (awvalid),
      .reg_axil_awready             (awready),
      .reg_axil_awaddr              (awaddr),
      .reg_axil_wvalid              (wvalid),
      .reg_axil_wready              (wready),
      .reg_axil_wdata               (wdata),
      .reg_axil_wstrb               (wstrb),
      .reg_axil_bvalid              (bvalid),
      .reg_axil_bready              (bready),
      .reg_axil_bresp               (bresp),
      .reg_axil_arvalid             (arvalid),
      .reg_axil_arready             (arready),
      .reg_axil_araddr              (araddr),
      .reg_axil_rvalid              (rvalid),
      .reg_axil_rready              (rready),
      .reg_axil_rdata               (rdata),
      .reg_axil_rresp               (rresp),
      .unit_regs_init_done          (unit_init_done),
      .regs_init_done               (init_done),
      .ctx_regs_dma_err             (ctx_dma_err),
      .cpl_regs_dma_err             (cpl_dma_err),
      .ctx_regs_fill_err_valid      (fill_err),
      .ctx_regs_fill_err_qpn        (fill_err_qpn),
      .regs_cpl_err_valid           (err_raise_valid),
      .regs_cpl_err_ready           (err_raise_ready),
      .regs_cpl_err_vector          (err_raise_vector),
      .regs_enable                  (enable),
      .regs_local_mac               (local_mac),
      .regs_local_ipv4              (local_ipv4),
      .regs_local_ipv6              (local_ipv6),
      .regs_udp_port                (udp_port),
      .regs_ctx_qpc_base            (qpc_base),
      .regs_ack_count               (ack_count),
      .regs_ack_time                (ack_time),
      .regs_cnp_interval            (cnp_interval),
      .regs_rl_cut                  (rl_cut),
      .regs_rl_step                 (rl_step),
      .regs_rl_period               (rl_period),
      .regs_rl_max_rate             (rl_max_rate),
      .regs_rl_burst                (rl_burst),
      .regs_tick_count              (tick_count),
      .regs_ctx_cmd_valid           (cmd_valid),
      .regs_ctx_cmd_ready           (cmd_ready),
      .regs_ctx_cmd                 (cmd),
      .regs_ctx_cmd_qpn             (cmd_qpn),
      .ctx_regs_cmd_done            (cmd_done),
      .ctx_regs_cmd_err             (cmd_err),
      .regs_mpt_region_wr_valid     (region_wr_valid),
      .regs_mpt_region_wr_index     (region_wr_index),
      .regs_mpt_region_wr_data      (region_wr_data),
      .regs_mpt_region_rd_valid     (region_rd_valid),
      .regs_mpt_region_rd_index     (region_rd_index),
      .mpt_regs_region_rd_data_valid(region_rd_data_valid),
      .mpt_regs_region_rd_data      (region_rd_data),
      .regs_cpl_cq_wr_valid         (cq_wr_valid),
      .regs_cpl_cq_wr_ready         (cq_wr_ready),
      .regs_cpl_cq_wr_index         (cq_wr_index),
      .regs_cpl_cq_wr_data          (cq_wr_data),
      .regs_cpl_cq_rd_valid         (cq_rd_valid),
      .regs_cpl_cq_rd_ready         (cq_rd_ready),
      .regs_cpl_cq_rd_index         (cq_rd_index),
      .cpl_regs_cq_rd_data_valid    (cq_rd_data_valid),
      .cpl_regs_cq_rd_data          (cq_rd_data),
      .regs_cpl_msi_wr_valid        (msi_wr_valid),
      .regs_cpl_msi_wr_ready        (msi_wr_ready),
      .regs_cpl_msi_wr_index        (msi_wr_index),
      .regs_cpl_msi_wr_data         (msi_wr_data),
      .regs_cpl_msi_rd_valid        (msi_rd_valid),
      .regs_cpl_msi_rd_ready        (msi_rd_ready),
      .regs_cpl_msi_rd_index        (msi_rd_index),
      .cpl_regs_msi_rd_data_valid   (msi_rd_data_valid),
      .cpl_regs_msi_rd_data         (msi_rd_data),
      .parser_regs_drop             (drop),
      .parser_regs_rx_frame_valid   (rx_frame_valid),
      .parser_regs_rx_frame_bytes   (rx_frame_bytes),
      .framer_regs_tx_frame_valid   (tx_frame_valid),
      .framer_regs_tx_frame_bytes   (tx_frame_bytes),
      .unit_regs_stat               (stat),
      .unit_regs_pool_free          (pool_free)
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
      if (failed > 20) $fatal(1, "tb_regs: too many failures");
    end
  endfunction

  // ---------------------------------------------------------------------
  // Handshakes seen at each rising edge; the bench drives on falling edges
  // ---------------------------------------------------------------------

  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic                  ar_fire;
  logic                  r_fire;
  logic [REG_DATA_W-1:0] r_fire_data;

  always @(posedge clk) begin
    aw_fire <= rst_n && awvalid && awready;
    w_fire <= rst_n && wvalid && wready;
    b_fire <= rst_n && bvalid && bready;
    ar_fire <= rst_n && arvalid && arready;
    r_fire <= rst_n && rvalid && rready;
    r_fire_data <= rdata;
  end

  int response_delay_max;

  // Write with AW and W in a chosen order: 0 together, 1 AW first, 2 W first
  task automatic axi_write(logic [REG_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    int order;
    int gap;
    order = $urandom % 3;
    gap   = $urandom % 4;
    fork
      begin
        if (order == 2) repeat (gap) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        do @(negedge clk); while (!aw_fire);
        awvalid = 1'b0;
        awaddr  = REG_ADDR_W'($urandom);
      end
      begin
        if (order == 1) repeat (gap) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        do @(negedge clk); while (!w_fire);
        wvalid = 1'b0;
        wdata  = $urandom;
      end
    join
    repeat ($urandom % (response_delay_max + 1)) @(negedge clk);
    bready = 1'b1;
    do @(negedge clk); while (!b_fire);
    bready = 1'b0;
  endtask

  task automatic axi_read(logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    arvalid = 1'b1;
    araddr  = addr;
    do @(negedge clk); while (!ar_fire);
    arvalid = 1'b0;
    araddr  = REG_ADDR_W'($urandom);
    repeat ($urandom % (response_delay_max + 1)) @(negedge clk);
    rready = 1'b1;
    do @(negedge clk); while (!r_fire);
    rready = 1'b0;
    data   = r_fire_data;
  endtask

  task automatic expect_read(logic [REG_ADDR_W-1:0] addr, logic [31:0] want, string what);
    logic [31:0] got;
    axi_read(addr, got);
    check(got == want, $sformatf("%s at 0x%04h: read 0x%08h, expected 0x%08h", what, addr, got, want
          ));
  endtask

  // Every response must be OKAY
  always @(posedge clk) begin
    if (rst_n && bvalid && bready) check(bresp == 2'b00, "B response OKAY");
    if (rst_n && rvalid && rready) check(rresp == 2'b00, "R response OKAY");
  end

  // ---------------------------------------------------------------------
  // Register map model
  // ---------------------------------------------------------------------

  typedef struct {
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0]           reset;
    logic [31:0]           mask;
  } reg_t;

  reg_t rw_regs[$];

  function automatic void add_rw(logic [REG_ADDR_W-1:0] addr, logic [31:0] reset,
                                 logic [31:0] mask);
    rw_regs.push_back('{addr, reset, mask});
  endfunction

  function automatic void build_map();
    add_rw(16'h0010, 32'h0, 32'hFFFF_FFFF);
    add_rw(16'h0014, 32'h0, 32'h0000_FFFF);
    add_rw(16'h0018, 32'h0, 32'hFFFF_FFFF);
    for (int n = 0; n < 4; n++) add_rw(16'h0020 + 16'(4 * n), 32'h0, 32'hFFFF_FFFF);
    add_rw(16'h0030, 32'h4744, 32'h0000_FFFF);
    add_rw(16'h0040, 32'h0, 32'hFFFF_FF00);
    add_rw(16'h0044, 32'h0, 32'hFFFF_FFFF);
    add_rw(16'h0050, 32'd8, 32'h0000_00FF);
    add_rw(16'h0054, 32'd2, 32'h0000_FFFF);
    add_rw(16'h0058, 32'd50, 32'h0000_FFFF);
    add_rw(16'h005C, 32'd533, 32'h0000_FFFF);
    add_rw(16'h0060, 32'd128, 32'h0000_00FF);
    add_rw(16'h0064, 32'd512, 32'hFFFF_FFFF);
    add_rw(16'h0068, 32'd6, 32'h0000_001F);
    add_rw(16'h006C, 32'd25000, 32'hFFFF_FFFF);
    add_rw(16'h0070, 32'd16384, 32'hFFFF_FFFF);
    add_rw(16'h007C, 32'h0, 32'h0000_01FF);
    add_rw(16'h0080, 32'h0, 32'h0000_0003);
    add_rw(16'h0084, 32'h0, 32'h0000_03FF);
    for (int n = 0; n < TBL_WORDS; n++) add_rw(16'h0090 + 16'(4 * n), 32'h0, 32'hFFFF_FFFF);
  endfunction

  // ---------------------------------------------------------------------
  // Neighbour models: context cache commands and the three tables
  // ---------------------------------------------------------------------

  int cmd_accept_delay;
  int cmd_done_delay;
  bit cmd_next_err;
  int cmd_count;
  gdr_qp_cmd_e cmd_seen;
  logic [QPN_W-1:0] cmd_qpn_seen;

  initial begin
    cmd_ready = 1'b0;
    cmd_done  = 1'b0;
    cmd_err   = 1'b0;
    forever begin
      @(negedge clk);
      cmd_done = 1'b0;
      cmd_err  = 1'b0;
      if (rst_n && cmd_valid) begin
        repeat (cmd_accept_delay) @(negedge clk);
        cmd_ready = 1'b1;
        @(negedge clk);
        cmd_ready = 1'b0;
        cmd_seen = cmd;
        cmd_qpn_seen = cmd_qpn;
        cmd_count++;
        repeat (cmd_done_delay) @(negedge clk);
        cmd_done = 1'b1;
        cmd_err  = cmd_next_err;
      end
    end
  end

  gdr_region_t    region_table   [ 2**MR_W];
  gdr_tbl_words_t cq_table       [2**CQN_W];
  gdr_tbl_words_t msi_table      [2**VEC_W];
  int             table_requests;

  // Region table: writes and reads taken at once, read data a cycle later
  always @(posedge clk) begin
    region_rd_data_valid <= rst_n && region_rd_valid;
    if (rst_n && region_rd_valid) region_rd_data <= region_table[region_rd_index];
    if (rst_n && region_wr_valid) region_table[region_wr_index] <= region_wr_data;
    if (rst_n && (region_wr_valid || region_rd_valid)) table_requests++;
  end

  // CQ and MSI tables: requests wait a few cycles, read data comes later
  task automatic serve_table(bit is_msi);
    forever begin
      @(negedge clk);
      if (is_msi) begin
        msi_wr_ready = 1'b0;
        msi_rd_ready = 1'b0;
        msi_rd_data_valid = 1'b0;
      end else begin
        cq_wr_ready = 1'b0;
        cq_rd_ready = 1'b0;
        cq_rd_data_valid = 1'b0;
      end
      if (rst_n && (is_msi ? (msi_wr_valid || msi_rd_valid) : (cq_wr_valid || cq_rd_valid))) begin
        logic is_write;
        int index;
        gdr_tbl_words_t words;
        repeat ($urandom % 4) @(negedge clk);
        is_write = is_msi ? msi_wr_valid : cq_wr_valid;
        index = is_msi ? int'(is_write ? msi_wr_index : msi_rd_index) :
                         int'(is_write ? cq_wr_index : cq_rd_index);
        words = is_msi ? msi_wr_data : cq_wr_data;
        if (is_msi) begin
          msi_wr_ready = is_write;
          msi_rd_ready = !is_write;
        end else begin
          cq_wr_ready = is_write;
          cq_rd_ready = !is_write;
        end
        @(negedge clk);
        table_requests++;
        if (is_msi) begin
          msi_wr_ready = 1'b0;
          msi_rd_ready = 1'b0;
        end else begin
          cq_wr_ready = 1'b0;
          cq_rd_ready = 1'b0;
        end
        if (is_write) begin
          if (is_msi) msi_table[index] = words;
          else cq_table[index] = words;
        end else begin
          repeat (1 + $urandom % 5) @(negedge clk);
          if (is_msi) begin
            msi_rd_data = msi_table[index];
            msi_rd_data_valid = 1'b1;
          end else begin
            cq_rd_data = cq_table[index];
            cq_rd_data_valid = 1'b1;
          end
        end
      end
    end
  endtask

  initial begin
    cq_wr_ready = 1'b0;
    cq_rd_ready = 1'b0;
    cq_rd_data_valid = 1'b0;
    serve_table(1'b0);
  end

  initial begin
    msi_wr_ready = 1'b0;
    msi_rd_ready = 1'b0;
    msi_rd_data_valid = 1'b0;
    serve_table(1'b1);
  end

  // ---------------------------------------------------------------------
  // Counter events and their model
  // ---------------------------------------------------------------------

  bit     events_on;
  int     event_percent;
  longint drop_model       [N_DROP_REASONS];
  longint stat_model       [   STAT_EVENTS];
  longint rx_packets_model;
  longint tx_packets_model;
  longint rx_bytes_model;
  longint tx_bytes_model;
  bit     big_frames;
  bit     tx_direct;

  // Count what the DUT is shown at each rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < N_DROP_REASONS; i++) drop_model[i] += longint'(drop[i]);
      for (int i = 0; i < STAT_EVENTS; i++) begin
        stat_model[i] += longint'(stat[i][0]) + longint'(stat[i][1]);
      end
      if (rx_frame_valid) begin
        rx_packets_model++;
        rx_bytes_model += longint'(rx_frame_bytes);
      end
      if (tx_frame_valid) begin
        tx_packets_model++;
        tx_bytes_model += longint'(tx_frame_bytes);
      end
    end
  end

  function automatic bit pulse();
    return events_on && (($urandom % 100) < event_percent);
  endfunction

  always @(negedge clk) begin
    for (int i = 0; i < N_DROP_REASONS; i++) drop[i] = pulse();
    for (int i = 0; i < STAT_EVENTS; i++) stat[i] = {pulse(), pulse()};
    rx_frame_valid = big_frames || pulse();
    rx_frame_bytes = big_frames ? FRAME_BYTES_W'(MAX_FRAME) : FRAME_BYTES_W'(62 + $urandom % 4141);
    if (!tx_direct) begin
      tx_frame_valid = pulse();
      tx_frame_bytes = FRAME_BYTES_W'(62 + $urandom % 4141);
    end
  end

  function automatic void clear_model();
    for (int i = 0; i < N_DROP_REASONS; i++) drop_model[i] = 0;
    for (int i = 0; i < STAT_EVENTS; i++) stat_model[i] = 0;
    rx_packets_model = 0;
    tx_packets_model = 0;
    rx_bytes_model   = 0;
    tx_bytes_model   = 0;
  endfunction

  function automatic logic [REG_ADDR_W-1:0] stat_addr(int i);
    return REG_STAT0 + REG_ADDR_W'(4 * i);
  endfunction

  function automatic logic [REG_ADDR_W-1:0] drop_addr(int i);
    return REG_RX_DROP0 + REG_ADDR_W'(4 * i);
  endfunction

  // Every counter against the model, with no event in flight
  task automatic check_counters_quiet(string what);
    logic [31:0] lo;
    logic [31:0] hi;
    for (int i = 0; i < N_DROP_REASONS; i++) begin
      expect_read(drop_addr(i), 32'(drop_model[i]), {what, " drop counter"});
    end
    for (int i = 0; i < STAT_EVENTS; i++) begin
      expect_read(stat_addr(i), 32'(stat_model[i]), {what, " event counter"});
    end
    expect_read(REG_RX_PACKETS, 32'(rx_packets_model), {what, " RX_PACKETS"});
    expect_read(REG_TX_PACKETS, 32'(tx_packets_model), {what, " TX_PACKETS"});
    axi_read(REG_RX_BYTES_LO, lo);
    axi_read(REG_RX_BYTES_HI, hi);
    check({hi, lo} == 64'(rx_bytes_model), $sformatf(
          "%s RX_BYTES %0d, expected %0d", what, {hi, lo}, rx_bytes_model));
    axi_read(REG_TX_BYTES_LO, lo);
    axi_read(REG_TX_BYTES_HI, hi);
    check({hi, lo} == 64'(tx_bytes_model), $sformatf(
          "%s TX_BYTES %0d, expected %0d", what, {hi, lo}, tx_bytes_model));
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  // Reset, with an access waiting from the first cycle after it
  task automatic reset_engine();
    logic [31:0] status;
    longint released;
    rst_n = 1'b0;
    unit_init_done = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    repeat (4) @(negedge clk);
    clear_model();
    rst_n = 1'b1;
    released = cycle;
    fork
      begin
        repeat (INIT_DELAY) @(negedge clk);
        unit_init_done = 1'b1;
      end
      begin
        axi_read(REG_STATUS, status);
      end
      begin
        while (!unit_init_done) begin
          check(!awready && !wready && !arready, "no access taken before the sweep ends");
          @(negedge clk);
        end
      end
    join
    check(status[0], "first read after reset returns INIT_DONE");
    check(cycle - released > INIT_DELAY, "first read waits for the sweep");
  endtask

  task automatic reset_values();
    $display("tb_regs: reset values");
    expect_read(REG_ID, 32'h4744_5241, "ID");
    expect_read(REG_VERSION, 32'h0001_0001, "VERSION");
    expect_read(REG_CONTROL, 32'h0, "CONTROL");
    expect_read(REG_STATUS, 32'h1, "STATUS");
    expect_read(REG_QP_CMD, 32'h0, "QP_CMD");
    expect_read(REG_QP_CMD_STATUS, 32'h0, "QP_CMD_STATUS");
    expect_read(REG_TBL_CMD, 32'h0, "TBL_CMD");
    expect_read(REG_TBL_STATUS, 32'h0, "TBL_STATUS");
    expect_read(REG_CTX_ERR_QPN, 32'h0, "CTX_ERR_QPN");
    expect_read(REG_CTX_ERR_STATUS, 32'h0, "CTX_ERR_STATUS");
    foreach (rw_regs[i]) expect_read(rw_regs[i].addr, rw_regs[i].reset, "reset value");
    check(udp_port == 16'h4744 && ack_count == 8 && ack_time == 2 && cnp_interval == 50,
          "configuration outputs at reset");
    check(
        rl_cut == 128 && rl_step == 512 && rl_period == 6 && rl_max_rate == 25000 &&
          rl_burst == 16384 && !enable && qpc_base == '0,
        "rate and control outputs at reset");
  endtask

  task automatic read_write();
    logic [31:0] value;
    logic [REG_ADDR_W-1:0] unused_addrs[$];
    $display("tb_regs: read and write every register");
    for (int round = 0; round < 3; round++) begin
      foreach (rw_regs[i]) begin
        value = $urandom;
        axi_write(rw_regs[i].addr | REG_ADDR_W'($urandom % 4), value);
        expect_read(rw_regs[i].addr, value & rw_regs[i].mask, "written value");
      end
    end

    // Partial strobes change nothing
    axi_write(REG_IPV4, 32'h0102_0304);
    axi_write(REG_IPV4, 32'hFFFF_FFFF, 4'h7);
    expect_read(REG_IPV4, 32'h0102_0304, "partial strobe ignored");

    // Unused addresses read 0 and ignore writes
    unused_addrs = '{
        16'h001C,
        16'h0034,
        16'h0038,
        16'h00B0,
        16'h00FC,
        16'h0144,
        16'h017C,
        16'h01F8,
        16'h0214,
        16'h8000,
        16'hFFFC
    };
    foreach (unused_addrs[i]) begin
      axi_write(unused_addrs[i], $urandom);
      expect_read(unused_addrs[i], 32'h0, "unused address");
    end

    // Outputs follow the registers
    axi_write(REG_MAC_LO, 32'h3344_5566);
    axi_write(REG_MAC_HI, 32'h0000_1122);
    axi_write(REG_IPV6_3, 32'hFE80_0000);
    axi_write(REG_QPC_BASE_LO, 32'h1234_5678);
    axi_write(REG_QPC_BASE_HI, 32'h0000_00AB);
    axi_write(REG_ACK_COUNT, 32'h0);
    axi_write(REG_ACK_TIME, 32'h0);
    axi_write(REG_CONTROL, 32'h1);
    check(local_mac == 48'h1122_3344_5566, "local MAC output");
    check(local_ipv6[127:96] == 32'hFE80_0000, "local IPv6 output");
    check(qpc_base == 64'h0000_00AB_1234_5600, "context base output");
    check(ack_count == 8'd1 && ack_time == TICK_W'(1), "zero coalescing acts as one");
    check(enable, "enable output");
    expect_read(REG_CONTROL, 32'h1, "CONTROL.ENABLE");
    axi_write(REG_ACK_COUNT, 32'd8);
    axi_write(REG_ACK_TIME, 32'd2);
  endtask

  task automatic status_errors();
    $display("tb_regs: DMA error flag");
    @(negedge clk);
    ctx_dma_err = 1'b1;
    @(negedge clk);
    ctx_dma_err = 1'b0;
    expect_read(REG_STATUS, 32'h3, "DMA_ERROR set by a context error");
    axi_write(REG_STATUS, 32'h1);
    expect_read(REG_STATUS, 32'h3, "writing 0 to DMA_ERROR keeps it");
    axi_write(REG_STATUS, 32'h2);
    expect_read(REG_STATUS, 32'h1, "DMA_ERROR cleared by writing 1");
    @(negedge clk);
    cpl_dma_err = 1'b1;
    @(negedge clk);
    cpl_dma_err = 1'b0;
    expect_read(REG_STATUS, 32'h3, "DMA_ERROR set by a completion error");
    axi_write(REG_STATUS, 32'h2);
  endtask

  // MSI table model: ready now and then, every raise taken is recorded
  int err_raises;
  logic [VEC_W-1:0] err_raise_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_raise_ready <= 1'b0;
    end else begin
      err_raise_ready <= ($urandom_range(3) == 0);
      if (err_raise_valid && err_raise_ready) begin
        err_raises++;
        err_raise_last <= err_raise_vector;
      end
    end
  end

  task automatic fill_error_pulse(int qpn);
    @(negedge clk);
    fill_err = 1'b1;
    fill_err_qpn = QPN_W'(qpn);
    @(negedge clk);
    fill_err = 1'b0;
  endtask

  task automatic ctx_fill_errors();
    int raises_before;
    $display("tb_regs: failed context fill registers");
    raises_before = err_raises;
    axi_write(REG_CTX_ERR_VECTOR, 32'h0000_012A);
    expect_read(REG_CTX_ERR_STATUS, 32'h0, "CTX_ERR_STATUS clear");

    // The first failure is kept and raises the vector once
    fill_error_pulse(16'h1234);
    expect_read(REG_CTX_ERR_QPN, 32'h1234, "CTX_ERR_QPN of the first failure");
    expect_read(REG_CTX_ERR_STATUS, 32'h1, "CTX_ERR_STATUS.VALID set");
    repeat (40) @(negedge clk);
    check(err_raises == raises_before + 1 && err_raise_last == 8'h2A, $sformatf(
          "one raise of vector 0x2A, seen %0d", err_raises - raises_before));
    check(!err_raise_valid, "raise taken");

    // A second failure sets MORE and keeps the first QP, without a raise
    fill_error_pulse(16'h0555);
    expect_read(REG_CTX_ERR_QPN, 32'h1234, "CTX_ERR_QPN keeps the first QP");
    expect_read(REG_CTX_ERR_STATUS, 32'h3, "CTX_ERR_STATUS.MORE set");
    axi_write(REG_CTX_ERR_STATUS, 32'h2);
    expect_read(REG_CTX_ERR_STATUS, 32'h3, "writing MORE alone clears nothing");
    axi_write(REG_CTX_ERR_STATUS, 32'h1);
    expect_read(REG_CTX_ERR_STATUS, 32'h0, "VALID and MORE cleared by writing 1 to VALID");
    check(err_raises == raises_before + 1, "no raise for a failure while VALID was set");

    // With ENABLE clear the failure is recorded but raises nothing
    axi_write(REG_CTX_ERR_VECTOR, 32'h0000_002A);
    fill_error_pulse(16'h0777);
    expect_read(REG_CTX_ERR_QPN, 32'h0777, "CTX_ERR_QPN of a new failure");
    expect_read(REG_CTX_ERR_STATUS, 32'h1, "CTX_ERR_STATUS.VALID set again");
    repeat (40) @(negedge clk);
    check(err_raises == raises_before + 1, "no raise with ENABLE clear");
    axi_write(REG_CTX_ERR_STATUS, 32'h1);
    axi_write(REG_CTX_ERR_VECTOR, 32'h0);
  endtask

  task automatic tick_rate();
    longint first;
    logic [TICK_W-1:0] start;
    int periods[4];
    $display("tb_regs: tick count");
    periods = '{7, 1, 0, 40};
    foreach (periods[n]) begin
      int cycles;
      int expected;
      cycles   = periods[n];
      expected = (cycles == 0) ? 1 : cycles;
      axi_write(REG_TIMER_TICK, 32'(cycles));
      // Skip the tick that was running when the period changed
      start = tick_count;
      while (tick_count == start) @(negedge clk);
      start = tick_count;
      first = cycle;
      while (tick_count != start + 10) @(negedge clk);
      check(cycle - first == 10 * expected, $sformatf(
            "TIMER_TICK %0d: 10 ticks in %0d cycles", cycles, cycle - first));
    end
    axi_write(REG_TIMER_TICK, 32'd533);
  endtask

  task automatic qp_commands();
    logic [31:0] status;
    $display("tb_regs: QP commands");
    cmd_count = 0;
    for (int n = 0; n < 12; n++) begin
      logic [15:0] qpn;
      logic [ 1:0] code;
      qpn = 16'($urandom);
      code = 2'($urandom % 3);
      cmd_accept_delay = $urandom % 5;
      cmd_done_delay = 15 + $urandom % 30;
      cmd_next_err = ($urandom % 3) == 0;
      axi_write(REG_QP_CMD, {14'd0, code, qpn});
      // A second command while busy is ignored
      axi_write(REG_QP_CMD, {14'd0, 2'd1, ~qpn});
      do axi_read(REG_QP_CMD_STATUS, status); while (status[0]);
      check(cmd_seen == gdr_qp_cmd_e'(code) && cmd_qpn_seen == qpn, $sformatf(
            "command %0d reached the cache with its QPN", code));
      check(status[1] == cmd_next_err, "QP_CMD_STATUS.ERROR from the command's result");
    end
    check(cmd_count == 12, $sformatf("one command per accepted write (%0d)", cmd_count));
    axi_write(REG_QP_CMD, {14'd0, 2'd3, 16'd5});
    repeat (10) @(negedge clk);
    check(cmd_count == 12, "command code 3 ignored");
    expect_read(REG_QP_CMD_STATUS, {30'd0, cmd_next_err, 1'b0}, "not busy after code 3");
  endtask

  function automatic gdr_tbl_words_t region_to_words(gdr_region_t region);
    gdr_tbl_words_t words;
    words = '0;
    words[0] = {
      region.pd,
      10'd0,
      region.page_2m,
      region.remote_atomic,
      region.remote_read,
      region.remote_write,
      region.local_write,
      region.valid
    };
    words[1] = {region.key_tag, 10'd0};
    words[2] = region.base[31:0];
    words[3] = region.base[63:32];
    words[4] = region.length[31:0];
    words[5] = region.length[63:32];
    words[6] = region.pt_base[31:0];
    words[7] = region.pt_base[63:32];
    return words;
  endfunction

  task automatic table_command(logic [1:0] select, int index, logic [1:0] code);
    logic [31:0] status;
    axi_write(REG_TBL_SELECT, 32'(select));
    axi_write(REG_TBL_INDEX, 32'(index));
    axi_write(REG_TBL_CMD, 32'(code));
    do axi_read(REG_TBL_STATUS, status); while (status[0]);
  endtask

  task automatic tables();
    gdr_tbl_words_t words;
    gdr_region_t region;
    int requests;
    $display("tb_regs: indirect tables");
    for (int n = 0; n < 20; n++) begin
      logic [1:0] select;
      int index;
      select = 2'($urandom % 3);
      index  = (select == TBL_REGION) ? int'($urandom % 1024) : int'($urandom % 256);
      for (int w = 0; w < TBL_WORDS; w++) words[w] = $urandom;
      for (int w = 0; w < TBL_WORDS; w++) axi_write(REG_TBL_DATA0 + 16'(4 * w), words[w]);
      table_command(select, index, TBL_CMD_WRITE);
      expect_read(REG_TBL_STATUS, 32'h0, "table write done without error");
      region = gdr_region_t'(0);
      if (select == TBL_REGION) begin
        region = region_table[index];
        check(region_to_words(region) == (words & region_to_words('1)), $sformatf(
              "region %0d written from the data words", index));
        words = region_to_words(region);
      end else if (select == TBL_CQ) begin
        check(cq_table[index] == words, $sformatf("CQ %0d written", index));
      end else begin
        check(msi_table[index] == words, $sformatf("MSI vector %0d written", index));
      end
      // Scribble over the data words, then read the entry back
      for (int w = 0; w < TBL_WORDS; w++) axi_write(REG_TBL_DATA0 + 16'(4 * w), $urandom);
      table_command(select, index, TBL_CMD_READ);
      for (int w = 0; w < TBL_WORDS; w++) begin
        expect_read(REG_TBL_DATA0 + 16'(4 * w), words[w], "table entry read back");
      end
    end

    // Missing table, index beyond the table, unknown codes
    requests = table_requests;
    table_command(2'd3, 0, TBL_CMD_WRITE);
    expect_read(REG_TBL_STATUS, 32'h2, "missing table sets ERROR");
    table_command(TBL_CQ, 300, TBL_CMD_READ);
    expect_read(REG_TBL_STATUS, 32'h2, "CQ index beyond the table sets ERROR");
    table_command(TBL_MSI, 256, TBL_CMD_WRITE);
    expect_read(REG_TBL_STATUS, 32'h2, "MSI index beyond the table sets ERROR");
    table_command(TBL_REGION, 5, 2'd0);
    table_command(TBL_REGION, 5, 2'd3);
    expect_read(REG_TBL_STATUS, 32'h2, "codes 0 and 3 ignored");
    check(table_requests == requests, "failed commands reach no table");
    table_command(TBL_MSI, 255, TBL_CMD_READ);
    expect_read(REG_TBL_STATUS, 32'h0, "a good command clears ERROR");
  endtask

  task automatic counters();
    logic [31:0] value;
    $display("tb_regs: counters under traffic");
    clear_model();
    axi_write(REG_CONTROL, 32'h3);
    events_on = 1'b1;
    event_percent = 50;
    response_delay_max = 3;

    // Reads in traffic land between the counts at their address and data
    for (int n = 0; n < 200; n++) begin
      int i;
      longint count_low;
      longint count_high;
      i = $urandom % STAT_EVENTS;
      count_low = stat_model[i];
      axi_read(stat_addr(i), value);
      count_high = stat_model[i];
      check(longint'(value) >= count_low && longint'(value) <= count_high, $sformatf(
            "event counter %0d read %0d within %0d..%0d", i, value, count_low, count_high));
    end
    events_on = 1'b0;
    repeat (4) @(negedge clk);
    check_counters_quiet("after traffic");

    // A clear in traffic, then counting from zero
    events_on = 1'b1;
    repeat (100) @(negedge clk);
    events_on = 1'b0;
    repeat (2) @(negedge clk);
    axi_write(REG_CONTROL, 32'h3);
    clear_model();
    check_counters_quiet("after clear");
    events_on = 1'b1;
    event_percent = 100;
    repeat (3000) @(negedge clk);
    events_on = 1'b0;
    repeat (4) @(negedge clk);
    check_counters_quiet("after saturating traffic");

    // Byte counters across the 32-bit carry
    $display("tb_regs: byte counter carry");
    big_frames = 1'b1;
    while (rx_bytes_model < 64'h1_0000_2000) @(negedge clk);
    big_frames = 1'b0;
    repeat (4) @(negedge clk);
    check_counters_quiet("after the carry");
    expect_read(REG_RX_BYTES_HI, 32'(rx_bytes_model >> 32), "HI read again keeps its capture");
  endtask

  // A low-word read meeting the pending carry must capture the incremented high word
  task automatic carry_read();
    $display("tb_regs: byte counter read while its carry is pending");
    tx_direct = 1'b1;
    for (int offset = 0; offset < CARRY_OFFSETS; offset++) begin
      logic [31:0] lo;
      logic [31:0] hi;
      longint start_bytes;

      // Fill to less than one frame below the next carry
      tx_frame_valid = 1'b1;
      tx_frame_bytes = FRAME_BYTES_W'(MAX_FRAME);
      while (longint'(33'h1_0000_0000 - 33'(tx_bytes_model[31:0])) > longint'(MAX_FRAME)) begin
        @(negedge clk);
      end
      tx_frame_valid = 1'b0;
      repeat (4) @(negedge clk);
      start_bytes = tx_bytes_model;

      // Cross the carry a set number of cycles after the read starts
      fork
        axi_read(REG_TX_BYTES_LO, lo);
        begin
          repeat (offset) @(negedge clk);
          tx_frame_valid = 1'b1;
          @(negedge clk);
          tx_frame_valid = 1'b0;
        end
      join
      axi_read(REG_TX_BYTES_HI, hi);
      check({hi, lo} == 64'(start_bytes) || {hi, lo} == 64'(start_bytes + MAX_FRAME), $sformatf(
            "TX_BYTES %0h read across the carry at offset %0d, expected %0h or %0h",
            {
              hi, lo
            },
            offset,
            start_bytes,
            start_bytes + MAX_FRAME
            ));
    end
    tx_direct = 1'b0;
  endtask

  // Pool levels follow their inputs and ignore writes
  task automatic pool_levels();
    logic [REG_ADDR_W-1:0] addrs[5] = '{
        REG_FREE_RSP_BITMAPS,
        REG_FREE_REQ_BITMAPS,
        REG_FREE_MSG_ENDS,
        REG_FREE_RECV_WQES,
        REG_FREE_READ_RSPS
    };
    int full[5] = '{256, 256, 256, 64, 32};
    logic [POOL_COUNT_W-1:0] levels[5];
    $display("tb_regs: pool free counts");
    for (int round = 0; round < 6; round++) begin
      foreach (levels[i]) begin
        levels[i] = (round == 0) ? POOL_COUNT_W'(full[i]) :
            (round == 1) ? '0 : POOL_COUNT_W'($urandom_range(0, full[i]));
      end
      pool_free = {levels[0], levels[1], levels[2], levels[3], levels[4]};
      repeat (2) @(negedge clk);
      foreach (addrs[i]) begin
        axi_write(addrs[i], $urandom);
        expect_read(addrs[i], 32'(levels[i]), $sformatf("free count at 0x%0h", addrs[i]));
      end
    end
    pool_free = '0;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    pool_free = '0;
    unit_init_done = 1'b0;
    ctx_dma_err = 1'b0;
    cpl_dma_err = 1'b0;
    fill_err = 1'b0;
    fill_err_qpn = '0;
    err_raises = 0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    events_on = 1'b0;
    event_percent = 0;
    big_frames = 1'b0;
    tx_direct = 1'b0;
    response_delay_max = 2;
    cmd_accept_delay = 0;
    cmd_done_delay = 0;
    cmd_next_err = 1'b0;
    cmd_count = 0;
    table_requests = 0;
    build_map();

    $display("tb_regs: reset and initialization");
    reset_engine();
    reset_values();
    read_write();
    status_errors();
    ctx_fill_errors();
    tick_rate();
    qp_commands();
    tables();
    counters();
    carry_read();
    pool_levels();

    // Reset in mid-traffic, then everything back at its reset value
    $display("tb_regs: reset in mid-traffic");
    events_on = 1'b1;
    event_percent = 30;
    repeat (50) @(negedge clk);
    reset_engine();
    events_on = 1'b0;
    repeat (4) @(negedge clk);
    reset_values();
    check_counters_quiet("after reset");

    $display("tb_regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_regs: failures");
    $finish;
  end

endmodule
