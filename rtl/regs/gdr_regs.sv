// Register file

module gdr_regs
  import gdr_pkg::*;
  import gdr_regs_pkg::*;
#(
    parameter int INIT_SOURCES = 1
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                  reg_axil_awvalid,
    output logic                  reg_axil_awready,
    input  logic [REG_ADDR_W-1:0] reg_axil_awaddr,
    input  logic                  reg_axil_wvalid,
    output logic                  reg_axil_wready,
    input  logic [REG_DATA_W-1:0] reg_axil_wdata,
    input  logic [           3:0] reg_axil_wstrb,
    output logic                  reg_axil_bvalid,
    input  logic                  reg_axil_bready,
    output logic [           1:0] reg_axil_bresp,
    input  logic                  reg_axil_arvalid,
    output logic                  reg_axil_arready,
    input  logic [REG_ADDR_W-1:0] reg_axil_araddr,
    output logic                  reg_axil_rvalid,
    input  logic                  reg_axil_rready,
    output logic [REG_DATA_W-1:0] reg_axil_rdata,
    output logic [           1:0] reg_axil_rresp,

    // Initialization and global errors
    input  logic [INIT_SOURCES-1:0] unit_regs_init_done,
    output logic                    regs_init_done,
    input  logic                    ctx_regs_dma_err,
    input  logic                    cpl_regs_dma_err,

    // Failed context fills and their vector raise
    input  logic             ctx_regs_fill_err_valid,
    input  logic [QPN_W-1:0] ctx_regs_fill_err_qpn,
    output logic             regs_cpl_err_valid,
    input  logic             regs_cpl_err_ready,
    output logic [VEC_W-1:0] regs_cpl_err_vector,

    // Configuration
    output logic              regs_enable,
    output logic [      47:0] regs_local_mac,
    output logic [      31:0] regs_local_ipv4,
    output logic [     127:0] regs_local_ipv6,
    output logic [      15:0] regs_udp_port,
    output logic [ADDR_W-1:0] regs_ctx_qpc_base,
    output logic [       7:0] regs_ack_count,
    output logic [TICK_W-1:0] regs_ack_time,
    output logic [TICK_W-1:0] regs_cnp_interval,
    output logic [       7:0] regs_rl_cut,
    output logic [      31:0] regs_rl_step,
    output logic [       4:0] regs_rl_period,
    output logic [      31:0] regs_rl_max_rate,
    output logic [      31:0] regs_rl_burst,
    output logic [TICK_W-1:0] regs_tick_count,

    // QP commands
    output logic                    regs_ctx_cmd_valid,
    input  logic                    regs_ctx_cmd_ready,
    output gdr_qp_cmd_e             regs_ctx_cmd,
    output logic        [QPN_W-1:0] regs_ctx_cmd_qpn,
    input  logic                    ctx_regs_cmd_done,
    input  logic                    ctx_regs_cmd_err,

    // Region table
    output logic                   regs_mpt_region_wr_valid,
    output logic        [MR_W-1:0] regs_mpt_region_wr_index,
    output gdr_region_t            regs_mpt_region_wr_data,
    output logic                   regs_mpt_region_rd_valid,
    output logic        [MR_W-1:0] regs_mpt_region_rd_index,
    input  logic                   mpt_regs_region_rd_data_valid,
    input  gdr_region_t            mpt_regs_region_rd_data,

    // CQ table
    output logic                       regs_cpl_cq_wr_valid,
    input  logic                       regs_cpl_cq_wr_ready,
    output logic           [CQN_W-1:0] regs_cpl_cq_wr_index,
    output gdr_tbl_words_t             regs_cpl_cq_wr_data,
    output logic                       regs_cpl_cq_rd_valid,
    input  logic                       regs_cpl_cq_rd_ready,
    output logic           [CQN_W-1:0] regs_cpl_cq_rd_index,
    input  logic                       cpl_regs_cq_rd_data_valid,
    input  gdr_tbl_words_t             cpl_regs_cq_rd_data,

    // MSI vector table
    output logic                       regs_cpl_msi_wr_valid,
    input  logic                       regs_cpl_msi_wr_ready,
    output logic           [VEC_W-1:0] regs_cpl_msi_wr_index,
    output gdr_tbl_words_t             regs_cpl_msi_wr_data,
    output logic                       regs_cpl_msi_rd_valid,
    input  logic                       regs_cpl_msi_rd_ready,
    output logic           [VEC_W-1:0] regs_cpl_msi_rd_index,
    input  logic                       cpl_regs_msi_rd_data_valid,
    input  gdr_tbl_words_t             cpl_regs_msi_rd_data,

    // Counter events
    input logic [N_DROP_REASONS-1:0]                   parser_regs_drop,
    input logic                                        parser_regs_rx_frame_valid,
    input logic [ FRAME_BYTES_W-1:0]                   parser_regs_rx_frame_bytes,
    input logic                                        framer_regs_tx_frame_valid,
    input logic [ FRAME_BYTES_W-1:0]                   framer_regs_tx_frame_bytes,
    input logic [   STAT_EVENTS-1:0][STAT_SOURCES-1:0] unit_regs_stat,

    // Pool levels
    input gdr_pool_free_t unit_regs_pool_free
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned COUNTERS = N_DROP_REASONS + 2 + STAT_EVENTS;
  localparam int unsigned COUNTER_W = $clog2(COUNTERS);
  localparam int unsigned RX_PACKETS_COUNTER = N_DROP_REASONS;
  localparam int unsigned TX_PACKETS_COUNTER = N_DROP_REASONS + 1;
  localparam int unsigned STAT_COUNTER0 = N_DROP_REASONS + 2;
  localparam int unsigned INCR_W = 2;
  localparam int unsigned WORD_W = REG_ADDR_W - 2;

  // Word address. Bits 1:0 of an access address are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_W-1:0] word_of(logic [REG_ADDR_W-1:0] addr);
    return addr[REG_ADDR_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------
  // Initialization: no access is taken before every unit has swept
  // ---------------------------------------------------------------------

  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= &unit_regs_init_done;
  end

  assign regs_init_done = init_done_q;

  // ---------------------------------------------------------------------
  // Write channel: AW and W held until both are in, then one write
  // ---------------------------------------------------------------------

  logic                  aw_held_q;
  logic [    WORD_W-1:0] aw_word_q;
  logic                  w_held_q;
  logic [REG_DATA_W-1:0] w_data_q;
  logic                  w_full_q;
  logic                  b_valid_q;
  logic                  write_do;
  logic                  write_en;
  logic [    WORD_W-1:0] write_word;
  logic [REG_DATA_W-1:0] write_data;

  assign reg_axil_awready = init_done_q && !aw_held_q && !b_valid_q;
  assign reg_axil_wready = init_done_q && !w_held_q && !b_valid_q;
  assign reg_axil_bvalid = b_valid_q;
  assign reg_axil_bresp = RESP_OKAY;

  assign write_do = aw_held_q && w_held_q;

  // A write with partial strobes is answered but changes nothing
  assign write_en = write_do && w_full_q;
  assign write_word = aw_word_q;
  assign write_data = w_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (reg_axil_awvalid && reg_axil_awready) aw_held_q <= 1'b1;
      else if (write_do) aw_held_q <= 1'b0;
      if (reg_axil_wvalid && reg_axil_wready) w_held_q <= 1'b1;
      else if (write_do) w_held_q <= 1'b0;
      if (write_do) b_valid_q <= 1'b1;
      else if (reg_axil_bready) b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_axil_awvalid && reg_axil_awready) aw_word_q <= word_of(reg_axil_awaddr);
    if (reg_axil_wvalid && reg_axil_wready) begin
      w_data_q <= reg_axil_wdata;
      w_full_q <= (reg_axil_wstrb == 4'hF);
    end
  end

  function automatic logic write_to(logic [REG_ADDR_W-1:0] addr);
    return write_en && (write_word == word_of(addr));
  endfunction

  // ---------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------

  logic         enable_q;
  logic [ 47:0] mac_q;
  logic [ 31:0] ipv4_q;
  logic [127:0] ipv6_q;
  logic [ 15:0] udp_port_q;
  logic [ 63:8] qpc_base_q;
  logic [  7:0] ack_count_q;
  logic [ 15:0] ack_time_q;
  logic [ 15:0] cnp_interval_q;
  logic [ 15:0] timer_tick_q;
  logic [  7:0] rl_cut_q;
  logic [ 31:0] rl_step_q;
  logic [  4:0] rl_period_q;
  logic [ 31:0] rl_max_rate_q;
  logic [ 31:0] rl_burst_q;
  logic         dma_error_q;
  logic         clear_counters;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      mac_q <= '0;
      ipv4_q <= '0;
      ipv6_q <= '0;
      udp_port_q <= UDP_PORT_DEFAULT;
      qpc_base_q <= '0;
      ack_count_q <= ACK_COUNT_RESET;
      ack_time_q <= ACK_TIME_RESET;
      cnp_interval_q <= CNP_INTERVAL_RESET;
      timer_tick_q <= TIMER_TICK_RESET;
      rl_cut_q <= RL_CUT_RESET;
      rl_step_q <= RL_STEP_RESET;
      rl_period_q <= RL_PERIOD_RESET;
      rl_max_rate_q <= RL_MAX_RATE_RESET;
      rl_burst_q <= RL_BURST_RESET;
    end else begin
      if (write_to(REG_CONTROL)) enable_q <= write_data[0];
      if (write_to(REG_MAC_LO)) mac_q[31:0] <= write_data;
      if (write_to(REG_MAC_HI)) mac_q[47:32] <= write_data[15:0];
      if (write_to(REG_IPV4)) ipv4_q <= write_data;
      if (write_to(REG_IPV6_0)) ipv6_q[31:0] <= write_data;
      if (write_to(REG_IPV6_1)) ipv6_q[63:32] <= write_data;
      if (write_to(REG_IPV6_2)) ipv6_q[95:64] <= write_data;
      if (write_to(REG_IPV6_3)) ipv6_q[127:96] <= write_data;
      if (write_to(REG_UDP_PORT)) udp_port_q <= write_data[15:0];
      if (write_to(REG_QPC_BASE_LO)) qpc_base_q[31:8] <= write_data[31:8];
      if (write_to(REG_QPC_BASE_HI)) qpc_base_q[63:32] <= write_data;
      if (write_to(REG_ACK_COUNT)) ack_count_q <= write_data[7:0];
      if (write_to(REG_ACK_TIME)) ack_time_q <= write_data[15:0];
      if (write_to(REG_CNP_INTERVAL)) cnp_interval_q <= write_data[15:0];
      if (write_to(REG_TIMER_TICK)) timer_tick_q <= write_data[15:0];
      if (write_to(REG_RL_CUT)) rl_cut_q <= write_data[7:0];
      if (write_to(REG_RL_STEP)) rl_step_q <= write_data;
      if (write_to(REG_RL_PERIOD)) rl_period_q <= write_data[4:0];
      if (write_to(REG_RL_MAX_RATE)) rl_max_rate_q <= write_data;
      if (write_to(REG_RL_BURST)) rl_burst_q <= write_data;
    end
  end

  assign clear_counters = write_to(REG_CONTROL) && write_data[1];

  // An error in the cycle of its clear stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_error_q <= 1'b0;
    end else if (ctx_regs_dma_err || cpl_regs_dma_err) begin
      dma_error_q <= 1'b1;
    end else if (write_to(REG_STATUS) && write_data[1]) begin
      dma_error_q <= 1'b0;
    end
  end

  // Failed context fills
  logic [QPN_W-1:0] ctx_err_qpn;
  logic             ctx_err_valid;
  logic             ctx_err_more;
  logic [VEC_W-1:0] ctx_err_vector;
  logic             ctx_err_vector_enable;

  gdr_regs_ctx_err u_ctx_err (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctx_regs_fill_err_valid(ctx_regs_fill_err_valid),
      .ctx_regs_fill_err_qpn  (ctx_regs_fill_err_qpn),
      .status_clear           (write_to(REG_CTX_ERR_STATUS) && write_data[0]),
      .vector_write           (write_to(REG_CTX_ERR_VECTOR)),
      .vector_write_index     (write_data[VEC_W-1:0]),
      .vector_write_enable    (write_data[8]),
      .err_qpn                (ctx_err_qpn),
      .err_valid              (ctx_err_valid),
      .err_more               (ctx_err_more),
      .err_vector             (ctx_err_vector),
      .err_vector_enable      (ctx_err_vector_enable),
      .regs_cpl_err_valid     (regs_cpl_err_valid),
      .regs_cpl_err_ready     (regs_cpl_err_ready),
      .regs_cpl_err_vector    (regs_cpl_err_vector)
  );

  assign regs_enable = enable_q;
  assign regs_local_mac = mac_q;
  assign regs_local_ipv4 = ipv4_q;
  assign regs_local_ipv6 = ipv6_q;
  assign regs_udp_port = udp_port_q;
  assign regs_ctx_qpc_base = {qpc_base_q, 8'h00};
  assign regs_ack_count = (ack_count_q == '0) ? 8'd1 : ack_count_q;
  assign regs_ack_time = (ack_time_q == '0) ? TICK_W'(1) : TICK_W'(ack_time_q);
  assign regs_cnp_interval = TICK_W'(cnp_interval_q);
  assign regs_rl_cut = rl_cut_q;
  assign regs_rl_step = rl_step_q;
  assign regs_rl_period = rl_period_q;
  assign regs_rl_max_rate = rl_max_rate_q;
  assign regs_rl_burst = rl_burst_q;

  // ---------------------------------------------------------------------
  // Tick count
  // ---------------------------------------------------------------------

  logic [15:0] tick_cycles_q;
  logic [15:0] tick_limit;
  logic        tick;

  // A smaller TIMER_TICK written mid-tick ends the tick at once
  assign tick_limit = (timer_tick_q == '0) ? 16'd1 : timer_tick_q;
  assign tick = (17'(tick_cycles_q) + 17'd1 >= 17'(tick_limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_cycles_q   <= '0;
      regs_tick_count <= '0;
    end else if (tick) begin
      tick_cycles_q   <= '0;
      regs_tick_count <= regs_tick_count + 1'b1;
    end else begin
      tick_cycles_q <= tick_cycles_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // QP commands
  // ---------------------------------------------------------------------

  logic cmd_valid_q;
  logic cmd_wait_q;
  logic cmd_err_q;
  logic cmd_start;

  assign cmd_start = write_to(
      REG_QP_CMD
  ) && !cmd_valid_q && !cmd_wait_q && (write_data[17:16] != 2'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_wait_q <= 1'b0;
      cmd_err_q <= 1'b0;
      regs_ctx_cmd <= QPC_LOAD;
      regs_ctx_cmd_qpn <= '0;
    end else if (cmd_start) begin
      cmd_valid_q <= 1'b1;
      cmd_err_q <= 1'b0;
      regs_ctx_cmd <= gdr_qp_cmd_e'(write_data[17:16]);
      regs_ctx_cmd_qpn <= write_data[QPN_W-1:0];
    end else begin
      if (regs_ctx_cmd_valid && regs_ctx_cmd_ready) begin
        cmd_valid_q <= 1'b0;
        cmd_wait_q  <= !ctx_regs_cmd_done;
      end else if (ctx_regs_cmd_done) begin
        cmd_wait_q <= 1'b0;
      end
      if (ctx_regs_cmd_done) cmd_err_q <= ctx_regs_cmd_err;
    end
  end

  assign regs_ctx_cmd_valid = cmd_valid_q;

  // ---------------------------------------------------------------------
  // Indirect tables
  // ---------------------------------------------------------------------

  logic           [  TBL_WORDS-1:0] tbl_data_wr;
  logic           [            1:0] tbl_select;
  logic           [TBL_INDEX_W-1:0] tbl_index;
  logic                             tbl_busy;
  logic                             tbl_error;
  gdr_tbl_words_t                   tbl_data;

  always_comb begin
    for (int w = 0; w < TBL_WORDS; w++) begin
      tbl_data_wr[w] = write_to(REG_TBL_DATA0 + REG_ADDR_W'(4 * w));
    end
  end

  gdr_regs_tables u_tables (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .select_wr                    (write_to(REG_TBL_SELECT)),
      .index_wr                     (write_to(REG_TBL_INDEX)),
      .cmd_wr                       (write_to(REG_TBL_CMD)),
      .data_wr                      (tbl_data_wr),
      .write_data                   (write_data),
      .tbl_select                   (tbl_select),
      .tbl_index                    (tbl_index),
      .tbl_busy                     (tbl_busy),
      .tbl_error                    (tbl_error),
      .tbl_data                     (tbl_data),
      .regs_mpt_region_wr_valid     (regs_mpt_region_wr_valid),
      .regs_mpt_region_wr_index     (regs_mpt_region_wr_index),
      .regs_mpt_region_wr_data      (regs_mpt_region_wr_data),
      .regs_mpt_region_rd_valid     (regs_mpt_region_rd_valid),
      .regs_mpt_region_rd_index     (regs_mpt_region_rd_index),
      .mpt_regs_region_rd_data_valid(mpt_regs_region_rd_data_valid),
      .mpt_regs_region_rd_data      (mpt_regs_region_rd_data),
      .regs_cpl_cq_wr_valid         (regs_cpl_cq_wr_valid),
      .regs_cpl_cq_wr_ready         (regs_cpl_cq_wr_ready),
      .regs_cpl_cq_wr_index         (regs_cpl_cq_wr_index),
      .regs_cpl_cq_wr_data          (regs_cpl_cq_wr_data),
      .regs_cpl_cq_rd_valid         (regs_cpl_cq_rd_valid),
      .regs_cpl_cq_rd_ready         (regs_cpl_cq_rd_ready),
      .regs_cpl_cq_rd_index         (regs_cpl_cq_rd_index),
      .cpl_regs_cq_rd_data_valid    (cpl_regs_cq_rd_data_valid),
      .cpl_regs_cq_rd_data          (cpl_regs_cq_rd_data),
      .regs_cpl_msi_wr_valid        (regs_cpl_msi_wr_valid),
      .regs_cpl_msi_wr_ready        (regs_cpl_msi_wr_ready),
      .regs_cpl_msi_wr_index        (regs_cpl_msi_wr_index),
      .regs_cpl_msi_wr_data         (regs_cpl_msi_wr_data),
      .regs_cpl_msi_rd_valid        (regs_cpl_msi_rd_valid),
      .regs_cpl_msi_rd_ready        (regs_cpl_msi_rd_ready),
      .regs_cpl_msi_rd_index        (regs_cpl_msi_rd_index),
      .cpl_regs_msi_rd_data_valid   (cpl_regs_msi_rd_data_valid),
      .cpl_regs_msi_rd_data         (cpl_regs_msi_rd_data)
  );

  // ---------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------

  logic [  COUNTERS-1:0][INCR_W-1:0] count_incr;
  logic [  COUNTERS-1:0][INCR_W-1:0] count_incr_q;
  logic                              count_read;
  logic [ COUNTER_W-1:0]             count_read_index;
  logic                              unused_count_read_valid;
  logic [REG_DATA_W-1:0]             count_read_data;

  always_comb begin
    for (int i = 0; i < N_DROP_REASONS; i++) begin
      count_incr[i] = INCR_W'(parser_regs_drop[i]);
    end
    count_incr[RX_PACKETS_COUNTER] = INCR_W'(parser_regs_rx_frame_valid);
    count_incr[TX_PACKETS_COUNTER] = INCR_W'(framer_regs_tx_frame_valid);
    for (int i = 0; i < STAT_EVENTS; i++) begin
      count_incr[STAT_COUNTER0+i] = INCR_W'(unit_regs_stat[i][0]) + INCR_W'(unit_regs_stat[i][1]);
    end
  end

  // Register the events, because they come from deep in the units that
  // raise them and the counter array is placed far from most of them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_incr_q <= '0;
    else count_incr_q <= count_incr;
  end

  gdr_regs_counters #(
      .COUNTERS(COUNTERS),
      .INCR_W  (INCR_W),
      .COUNT_W (REG_DATA_W)
  ) u_counters (
      .clk            (clk),
      .rst_n          (rst_n),
      .count_incr     (count_incr_q),
      .count_clear    (clear_counters),
      .read_valid     (count_read),
      .read_index     (count_read_index),
      .read_data_valid(unused_count_read_valid),
      .read_data      (count_read_data)
  );

  // Byte counters add the low word, and carry into the high word a cycle
  // later to keep one 32-bit add per stage
  logic [31:0] rx_bytes_lo_q;
  logic [31:0] rx_bytes_hi_q;
  logic        rx_carry_q;
  logic [31:0] tx_bytes_lo_q;
  logic [31:0] tx_bytes_hi_q;
  logic        tx_carry_q;
  logic [32:0] rx_bytes_sum;
  logic [32:0] tx_bytes_sum;

  assign rx_bytes_sum = {1'b0, rx_bytes_lo_q} + 33'(parser_regs_rx_frame_bytes);
  assign tx_bytes_sum = {1'b0, tx_bytes_lo_q} + 33'(framer_regs_tx_frame_bytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_bytes_lo_q <= '0;
      rx_bytes_hi_q <= '0;
      rx_carry_q <= 1'b0;
      tx_bytes_lo_q <= '0;
      tx_bytes_hi_q <= '0;
      tx_carry_q <= 1'b0;
    end else if (clear_counters) begin
      rx_bytes_lo_q <= '0;
      rx_bytes_hi_q <= '0;
      rx_carry_q <= 1'b0;
      tx_bytes_lo_q <= '0;
      tx_bytes_hi_q <= '0;
      tx_carry_q <= 1'b0;
    end else begin
      if (parser_regs_rx_frame_valid) rx_bytes_lo_q <= rx_bytes_sum[31:0];
      rx_carry_q <= parser_regs_rx_frame_valid && rx_bytes_sum[32];
      if (rx_carry_q) rx_bytes_hi_q <= rx_bytes_hi_q + 1'b1;
      if (framer_regs_tx_frame_valid) tx_bytes_lo_q <= tx_bytes_sum[31:0];
      tx_carry_q <= framer_regs_tx_frame_valid && tx_bytes_sum[32];
      if (tx_carry_q) tx_bytes_hi_q <= tx_bytes_hi_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Read channel: address, decode, data
  // ---------------------------------------------------------------------

  logic                  ar_busy_q;
  logic                  read_s1_q;
  logic [    WORD_W-1:0] read_word_s1;
  logic                  read_s2_q;
  logic [    WORD_W-1:0] read_word_s2;
  logic                  read_counter_s2;
  logic                  read_s3_q;
  logic [    WORD_W-1:0] read_word_s3;
  logic                  read_counter_s3;
  logic                  r_valid_q;
  logic [REG_DATA_W-1:0] r_data_q;
  logic [REG_DATA_W-1:0] read_value;
  logic [REG_DATA_W-1:0] rx_hi_snap_q;
  logic [REG_DATA_W-1:0] tx_hi_snap_q;
  logic                  counter_hit;
  logic [ COUNTER_W-1:0] counter_index;

  assign reg_axil_arready = init_done_q && !ar_busy_q;
  assign reg_axil_rvalid  = r_valid_q;
  assign reg_axil_rdata   = r_data_q;
  assign reg_axil_rresp   = RESP_OKAY;

  // Counter of a word address, drop counters first, then the packet
  // counters and the event counters
  localparam logic [WORD_W-1:0] WORD_RX_DROP0 = WORD_W'(REG_RX_DROP0 >> 2);
  localparam logic [WORD_W-1:0] WORD_RX_PACKETS = WORD_W'(REG_RX_PACKETS >> 2);
  localparam logic [WORD_W-1:0] WORD_TX_PACKETS = WORD_W'(REG_TX_PACKETS >> 2);
  localparam logic [WORD_W-1:0] WORD_STAT0 = WORD_W'(REG_STAT0 >> 2);
  localparam logic [WORD_W-1:0] WORD_TBL_DATA0 = WORD_W'(REG_TBL_DATA0 >> 2);

  logic [WORD_W-1:0] drop_offset;
  logic [WORD_W-1:0] stat_offset;

  assign drop_offset = read_word_s1 - WORD_RX_DROP0;
  assign stat_offset = read_word_s1 - WORD_STAT0;

  always_comb begin
    counter_hit   = 1'b1;
    counter_index = COUNTER_W'(drop_offset);
    if (32'(drop_offset) < N_DROP_REASONS) begin
      counter_index = COUNTER_W'(drop_offset);
    end else if (read_word_s1 == WORD_RX_PACKETS) begin
      counter_index = COUNTER_W'(RX_PACKETS_COUNTER);
    end else if (read_word_s1 == WORD_TX_PACKETS) begin
      counter_index = COUNTER_W'(TX_PACKETS_COUNTER);
    end else if (32'(stat_offset) < STAT_EVENTS) begin
      counter_index = COUNTER_W'(STAT_COUNTER0) + COUNTER_W'(stat_offset);
    end else begin
      counter_hit = 1'b0;
    end
  end

  assign count_read = read_s1_q && counter_hit;
  assign count_read_index = counter_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_busy_q <= 1'b0;
      read_s1_q <= 1'b0;
      read_s2_q <= 1'b0;
      read_s3_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (reg_axil_arvalid && reg_axil_arready) ar_busy_q <= 1'b1;
      else if (r_valid_q && reg_axil_rready) ar_busy_q <= 1'b0;
      read_s1_q <= reg_axil_arvalid && reg_axil_arready;
      read_s2_q <= read_s1_q;
      read_s3_q <= read_s2_q;
      if (read_s3_q) r_valid_q <= 1'b1;
      else if (reg_axil_rready) r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_axil_arvalid && reg_axil_arready) read_word_s1 <= word_of(reg_axil_araddr);
    if (read_s1_q) begin
      read_word_s2 <= read_word_s1;
      read_counter_s2 <= counter_hit;
    end
    if (read_s2_q) begin
      read_word_s3 <= read_word_s2;
      read_counter_s3 <= read_counter_s2;
    end
  end

  // A read of a byte counter's low word captures its high word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_hi_snap_q <= '0;
      tx_hi_snap_q <= '0;
    end else if (read_s3_q) begin
      if (read_word_s3 == word_of(REG_RX_BYTES_LO)) begin
        rx_hi_snap_q <= rx_bytes_hi_q + 32'(rx_carry_q);
      end
      if (read_word_s3 == word_of(REG_TX_BYTES_LO)) begin
        tx_hi_snap_q <= tx_bytes_hi_q + 32'(tx_carry_q);
      end
    end
  end

  // Register the pool levels, which come from across the engine
  gdr_pool_free_t pool_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_q <= '0;
    end else begin
      pool_free_q <= unit_regs_pool_free;
    end
  end

  // Read data
  logic [WORD_W-1:0] tbl_offset;

  assign tbl_offset = read_word_s3 - WORD_TBL_DATA0;

  always_comb begin
    read_value = '0;
    if (read_counter_s3) begin
      read_value = count_read_data;
    end else begin
      unique case (read_word_s3)
        word_of(REG_ID): read_value = ID_VALUE;
        word_of(REG_VERSION): read_value = {VERSION_MAJOR, VERSION_MINOR, 4'h0, TRANSPORT_VERSION};
        word_of(REG_CONTROL): read_value = {31'd0, enable_q};
        word_of(REG_STATUS): read_value = {30'd0, dma_error_q, init_done_q};
        word_of(REG_MAC_LO): read_value = mac_q[31:0];
        word_of(REG_MAC_HI): read_value = {16'd0, mac_q[47:32]};
        word_of(REG_IPV4): read_value = ipv4_q;
        word_of(REG_IPV6_0): read_value = ipv6_q[31:0];
        word_of(REG_IPV6_1): read_value = ipv6_q[63:32];
        word_of(REG_IPV6_2): read_value = ipv6_q[95:64];
        word_of(REG_IPV6_3): read_value = ipv6_q[127:96];
        word_of(REG_UDP_PORT): read_value = {16'd0, udp_port_q};
        word_of(REG_QPC_BASE_LO): read_value = {qpc_base_q[31:8], 8'h00};
        word_of(REG_QPC_BASE_HI): read_value = qpc_base_q[63:32];
        word_of(REG_QP_CMD_STATUS): read_value = {30'd0, cmd_err_q, cmd_valid_q || cmd_wait_q};
        word_of(REG_ACK_COUNT): read_value = {24'd0, ack_count_q};
        word_of(REG_ACK_TIME): read_value = {16'd0, ack_time_q};
        word_of(REG_CNP_INTERVAL): read_value = {16'd0, cnp_interval_q};
        word_of(REG_TIMER_TICK): read_value = {16'd0, timer_tick_q};
        word_of(REG_RL_CUT): read_value = {24'd0, rl_cut_q};
        word_of(REG_RL_STEP): read_value = rl_step_q;
        word_of(REG_RL_PERIOD): read_value = {27'd0, rl_period_q};
        word_of(REG_RL_MAX_RATE): read_value = rl_max_rate_q;
        word_of(REG_RL_BURST): read_value = rl_burst_q;
        word_of(REG_CTX_ERR_QPN): read_value = 32'(ctx_err_qpn);
        word_of(REG_CTX_ERR_STATUS): read_value = {30'd0, ctx_err_more, ctx_err_valid};
        word_of(REG_CTX_ERR_VECTOR): read_value = {23'd0, ctx_err_vector_enable, ctx_err_vector};
        word_of(REG_TBL_SELECT): read_value = {30'd0, tbl_select};
        word_of(REG_TBL_INDEX): read_value = {22'd0, tbl_index};
        word_of(REG_TBL_STATUS): read_value = {30'd0, tbl_error, tbl_busy};
        word_of(REG_RX_BYTES_LO): read_value = rx_bytes_lo_q;
        word_of(REG_RX_BYTES_HI): read_value = rx_hi_snap_q;
        word_of(REG_TX_BYTES_LO): read_value = tx_bytes_lo_q;
        word_of(REG_TX_BYTES_HI): read_value = tx_hi_snap_q;
        word_of(REG_FREE_RSP_BITMAPS): read_value = 32'(pool_free_q.rsp_bitmaps);
        word_of(REG_FREE_REQ_BITMAPS): read_value = 32'(pool_free_q.req_bitmaps);
        word_of(REG_FREE_MSG_ENDS): read_value = 32'(pool_free_q.msg_ends);
        word_of(REG_FREE_RECV_WQES): read_value = 32'(pool_free_q.recv_wqes);
        word_of(REG_FREE_READ_RSPS): read_value = 32'(pool_free_q.read_rsps);
        default: begin
          if (32'(tbl_offset) < TBL_WORDS) read_value = tbl_data[tbl_offset[2:0]];
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (read_s3_q) r_data_q <= read_value;
  end

endmodule
