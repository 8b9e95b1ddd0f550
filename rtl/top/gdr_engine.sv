// Geldrop-RDMA transport engine

module gdr_engine
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
  import gdr_regs_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_recv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Receive stream
    input  logic              rx_axis_tvalid,
    output logic              rx_axis_tready,
    input  logic [DATA_W-1:0] rx_axis_tdata,
    input  logic [KEEP_W-1:0] rx_axis_tkeep,
    input  logic              rx_axis_tlast,
    input  logic              rx_axis_tuser,

    // Transmit stream
    output logic              tx_axis_tvalid,
    input  logic              tx_axis_tready,
    output logic [DATA_W-1:0] tx_axis_tdata,
    output logic [KEEP_W-1:0] tx_axis_tkeep,
    output logic              tx_axis_tlast,
    output logic              tx_axis_tuser,

    // DMA master
    output logic                dma_axi_awvalid,
    input  logic                dma_axi_awready,
    output logic [DMA_ID_W-1:0] dma_axi_awid,
    output logic [  ADDR_W-1:0] dma_axi_awaddr,
    output logic [         7:0] dma_axi_awlen,
    output logic [         2:0] dma_axi_awsize,
    output logic [         1:0] dma_axi_awburst,
    output logic                dma_axi_wvalid,
    input  logic                dma_axi_wready,
    output logic [  DATA_W-1:0] dma_axi_wdata,
    output logic [  KEEP_W-1:0] dma_axi_wstrb,
    output logic                dma_axi_wlast,
    input  logic                dma_axi_bvalid,
    output logic                dma_axi_bready,
    input  logic [DMA_ID_W-1:0] dma_axi_bid,
    input  logic [         1:0] dma_axi_bresp,
    output logic                dma_axi_arvalid,
    input  logic                dma_axi_arready,
    output logic [DMA_ID_W-1:0] dma_axi_arid,
    output logic [  ADDR_W-1:0] dma_axi_araddr,
    output logic [         7:0] dma_axi_arlen,
    output logic [         2:0] dma_axi_arsize,
    output logic [         1:0] dma_axi_arburst,
    input  logic                dma_axi_rvalid,
    output logic                dma_axi_rready,
    input  logic [DMA_ID_W-1:0] dma_axi_rid,
    input  logic [  DATA_W-1:0] dma_axi_rdata,
    input  logic [         1:0] dma_axi_rresp,
    input  logic                dma_axi_rlast,

    // Doorbell slave
    input  logic              db_axi_awvalid,
    output logic              db_axi_awready,
    input  logic [       3:0] db_axi_awid,
    input  logic [      23:0] db_axi_awaddr,
    input  logic [       7:0] db_axi_awlen,
    input  logic [       2:0] db_axi_awsize,
    input  logic [       1:0] db_axi_awburst,
    input  logic              db_axi_wvalid,
    output logic              db_axi_wready,
    input  logic [DATA_W-1:0] db_axi_wdata,
    input  logic [KEEP_W-1:0] db_axi_wstrb,
    input  logic              db_axi_wlast,
    output logic              db_axi_bvalid,
    input  logic              db_axi_bready,
    output logic [       3:0] db_axi_bid,
    output logic [       1:0] db_axi_bresp,
    input  logic              db_axi_arvalid,
    output logic              db_axi_arready,
    input  logic [       3:0] db_axi_arid,
    input  logic [      23:0] db_axi_araddr,
    input  logic [       7:0] db_axi_arlen,
    input  logic [       2:0] db_axi_arsize,
    input  logic [       1:0] db_axi_arburst,
    output logic              db_axi_rvalid,
    input  logic              db_axi_rready,
    output logic [       3:0] db_axi_rid,
    output logic [DATA_W-1:0] db_axi_rdata,
    output logic [       1:0] db_axi_rresp,
    output logic              db_axi_rlast,

    // Register slave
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
    output logic [           1:0] reg_axil_rresp
);

  localparam int unsigned XLATE_CLIENTS = 3;
  localparam int unsigned XLATE_PLACE = 0;
  localparam int unsigned XLATE_TXPAY = 1;
  localparam int unsigned XLATE_RDAT = 2;
  localparam int unsigned INIT_SOURCES = 7;
  localparam int unsigned CELL_COUNT_W = $clog2(CELLS + 1);
  // The cache issues at most this many operations ahead of its execute stage
  localparam int unsigned SCHED_EXEC_SLACK = 8;

  // Reset release
  logic engine_rst_n;

  gdr_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(engine_rst_n)
  );

  // Configuration and time
  logic regs_init_done;
  logic regs_enable;
  logic [47:0] regs_local_mac;
  logic [31:0] regs_local_ipv4;
  logic [127:0] regs_local_ipv6;
  logic [15:0] regs_udp_port;
  logic [ADDR_W-1:0] regs_ctx_qpc_base;
  logic [7:0] regs_ack_count;
  logic [TICK_W-1:0] regs_ack_time;
  logic [TICK_W-1:0] regs_cnp_interval;
  logic [TICK_W-1:0] regs_tick_count;
  logic [7:0] regs_rl_cut;
  logic [31:0] regs_rl_step;
  logic [4:0] regs_rl_period;
  logic [31:0] regs_rl_max_rate;
  logic [31:0] regs_rl_burst;
  logic [INIT_SOURCES-1:0] unit_regs_init_done;
  logic [STAT_EVENTS-1:0][STAT_SOURCES-1:0] unit_regs_stat;
  gdr_pool_free_t unit_regs_pool_free;
  logic [BMP_W:0] rspseq_regs_free_bitmaps;
  logic [gdr_rsp_pkg::END_COUNT_W-1:0] rspseq_regs_free_msg_ends;
  logic [BMP_W:0] retx_regs_free_bitmaps;
  logic [$clog2(RQ_ENTRIES + 1)-1:0] rq_regs_free_count;

  // Receive path
  logic rx_gate;
  logic parser_rx_tready;
  logic rxbuf_init_done;
  logic [CELL_COUNT_W-1:0] rxbuf_free_count;
  logic rxbuf_parser_alloc_valid;
  logic [CELL_W-1:0] rxbuf_parser_alloc_cell;
  logic parser_rxbuf_alloc_ready;
  logic parser_rxbuf_wr_valid;
  logic [CELL_W-1:0] parser_rxbuf_wr_cell;
  logic [DATA_W-1:0] parser_rxbuf_wr_data;
  logic parser_rxbuf_link_valid;
  logic [CELL_W-1:0] parser_rxbuf_link_cell;
  logic [CELL_W-1:0] parser_rxbuf_link_next;
  logic parser_mpt_event_valid;
  logic parser_mpt_event_ready;
  gdr_rx_event_t parser_mpt_event;
  gdr_rx_progress_t parser_place_progress;
  logic [N_DROP_REASONS-1:0] parser_regs_drop;
  logic parser_regs_packet;
  logic [FRAME_BYTES_W-1:0] parser_regs_rx_frame_bytes;
  logic framer_regs_tx_frame_valid;
  logic [FRAME_BYTES_W-1:0] framer_regs_tx_frame_bytes;
  logic rx_ctx_event_valid;
  logic rx_ctx_event_ready;
  gdr_rx_checked_t rx_ctx_event;

  // Pipeline A
  logic ctx_rspseq_exec_valid;
  gdr_pa_exec_t ctx_rspseq_exec;
  gdr_rec_t ctx_rspseq_exec_rec;
  gdr_rec_t rspseq_ctx_rec_next;
  gdr_rsp_t rspseq_ctx_rsp_next;
  logic rspseq_ctx_exec_ready;
  logic rspseq_ctx_place_ready;
  logic rspseq_ctx_spare_ready;
  logic ctx_rspseq_cmd_flush_valid;
  logic rq_ctx_flush_room;
  logic [QPN_W-1:0] ctx_rspseq_cmd_flush_qpn;
  logic pa_client_valid[PA_CLIENTS];
  logic pa_client_ready[PA_CLIENTS];
  gdr_pa_op_t pa_client_op[PA_CLIENTS];

  // Pipeline B
  logic ctx_exec_b_valid;
  gdr_pb_exec_t ctx_exec_b;
  logic ctx_exec_b_failed;
  gdr_req_t sched_ctx_req_next;
  logic sched_ctx_exec_ready;
  gdr_req_t retx_ctx_req_next;
  logic retx_ctx_exec_ready;
  logic retx_ctx_client_ready;
  logic retx_ctx_run_ready;
  logic pb_client_valid[PB_CLIENTS];
  logic pb_client_ready[PB_CLIENTS];
  gdr_pb_op_t pb_client_op[PB_CLIENTS];
  logic ctx_sched_wb_valid;
  logic [SLOT_W-1:0] ctx_sched_wb_slot;
  logic [QPN_W-1:0] ctx_sched_wb_qpn;
  gdr_req_t ctx_sched_wb_req;
  logic sched_rate_grant_rd_en;
  logic [SLOT_W-1:0] sched_rate_grant_rd_slot;
  gdr_rate_pkg::gdr_rate_grant_t rate_sched_grant;
  logic rate_sched_release_valid;
  logic [SLOT_W-1:0] rate_sched_release_slot;
  logic sched_ctx_pin_valid;
  logic [SLOT_W-1:0] sched_ctx_pin_slot;
  logic sched_ctx_pin_set;
  logic ctx_sched_evict_req_valid;
  logic ctx_sched_evict_req_ready;
  logic [SLOT_W-1:0] ctx_sched_evict_req_slot;
  logic ctx_sched_slot_valid;
  logic [SLOT_W-1:0] ctx_sched_slot;
  logic ctx_sched_slot_owned;
  logic [QPN_W-1:0] ctx_sched_slot_qpn;

  // Context cache side ports
  logic ctx_init_done;
  logic regs_ctx_cmd_valid;
  logic regs_ctx_cmd_ready;
  gdr_qp_cmd_e regs_ctx_cmd;
  logic [QPN_W-1:0] regs_ctx_cmd_qpn;
  logic ctx_regs_cmd_done;
  logic ctx_regs_cmd_err;
  logic ctx_place_drop_valid;
  logic ctx_place_drop_ready;
  gdr_place_req_t ctx_place_drop;
  logic retx_place_drop_valid;
  logic retx_place_drop_ready;
  gdr_place_req_t retx_place_drop;
  logic [1:0] ctx_regs_hit;
  logic [1:0] ctx_regs_miss;
  logic ctx_regs_evict;
  logic ctx_regs_writeback;
  logic ctx_regs_drop_pool;
  logic ctx_regs_drop_miss;
  logic ctx_regs_drop_fill;
  logic ctx_regs_dma_err;
  logic ctx_regs_fill_err_valid;
  logic [QPN_W-1:0] ctx_regs_fill_err_qpn;
  logic regs_cpl_err_valid;
  logic regs_cpl_err_ready;
  logic [VEC_W-1:0] regs_cpl_err_vector;

  // Responder side
  logic rspseq_place_req_valid;
  logic rspseq_place_req_ready;
  gdr_place_req_t rspseq_place_req;
  logic rspseq_ackgen_req_valid;
  logic rspseq_ackgen_req_ready;
  gdr_ack_req_t rspseq_ackgen_req;
  logic ackgen_rspseq_arm_credit;
  logic rspseq_cpl_req_valid;
  logic rspseq_cpl_req_ready;
  gdr_cpl_req_t rspseq_cpl_req;
  logic rspseq_regs_drop_window;
  logic rspseq_regs_duplicate;
  logic rspseq_regs_drop_qp_state;
  logic rspseq_regs_drop_no_bitmap;
  logic rspseq_regs_drop_resource;
  logic rspseq_regs_drop_rnr;
  logic rspseq_regs_access_err;
  logic rspseq_regs_qp_error;
  logic rspseq_regs_fail_access_err;
  logic place_rxbuf_rd_valid;
  logic [CELL_W-1:0] place_rxbuf_rd_cell;
  logic rxbuf_place_rd_data_valid;
  logic [DATA_W-1:0] rxbuf_place_rd_data;
  logic [CELL_W-1:0] rxbuf_place_rd_next;
  logic place_rxbuf_free_valid;
  logic [CELL_W-1:0] place_rxbuf_free_cell;
  logic [TICKET_W-1:0] place_done_ticket;
  logic [TICKET_W-1:0] place_known_ticket;
  logic [gdr_rsp_pkg::FAIL_ENTRIES-1:0] rspseq_place_block_valid;
  logic [gdr_rsp_pkg::FAIL_ENTRIES-1:0][QPN_W-1:0] rspseq_place_block_qpn;
  logic place_xlate_fail_valid;
  logic [TICKET_W-1:0] place_xlate_fail_ticket;
  logic [QPN_W-1:0] place_xlate_fail_qpn;
  logic [7:0] place_xlate_fail_status;
  gdr_place_pkg::gdr_place_guard_t rdat_place_guard;
  logic ackgen_framer_desc_valid;
  logic ackgen_framer_desc_ready;
  gdr_tx_desc_t ackgen_framer_desc;
  logic ackgen_regs_ack_sent;
  logic ackgen_regs_nak_sent;
  logic ackgen_regs_cnp_sent;

  // Transmit side
  logic db_sched_sq_valid;
  logic db_sched_sq_ready;
  gdr_sq_db_t db_sched_sq;
  logic db_cpl_cq_valid;
  logic db_cpl_cq_ready;
  gdr_cq_db_t db_cpl_cq;
  logic retx_sched_job_valid;
  logic retx_sched_job_ready;
  gdr_tx_job_t retx_sched_job;
  logic retx_sched_push_valid;
  logic [QPN_W-1:0] retx_sched_push_qpn;
  logic retx_sched_push_hold;
  logic [ORDER_SEQ_W-1:0] sched_retx_push_seq;
  logic rdreq_sched_hold_done_valid;
  logic [ORDER_SEQ_W-1:0] rdreq_sched_hold_done_seq;
  logic retx_sched_confirm_valid;
  logic [CONFIRM_TAG_W-1:0] retx_sched_confirm_tag;
  logic retx_sched_confirm_keep;
  logic retx_sched_acked_valid;
  logic [QPN_W-1:0] retx_sched_acked_qpn;
  logic [PSN_W-1:0] retx_sched_acked_psn;
  logic [SACK_RANGES-1:0] retx_sched_marks_valid;
  gdr_sack_range_t [SACK_RANGES-1:0] retx_sched_marks;
  logic sched_retx_err_valid;
  logic sched_retx_err_ready;
  gdr_err_event_t sched_retx_err;
  logic txbuf_init_done;
  logic [CELL_COUNT_W-1:0] txbuf_free_count;
  logic txbuf_sched_alloc_valid;
  logic [CELL_W-1:0] txbuf_sched_alloc_cell;
  logic sched_txbuf_alloc_ready;
  logic sched_txbuf_wr_valid;
  logic [CELL_W-1:0] sched_txbuf_wr_cell;
  logic [DATA_W-1:0] sched_txbuf_wr_data;
  logic sched_txbuf_link_valid;
  logic [CELL_W-1:0] sched_txbuf_link_cell;
  logic [CELL_W-1:0] sched_txbuf_link_next;
  logic sched_txbuf_free_valid;
  logic sched_txbuf_free_ready;
  logic [CELL_W-1:0] sched_txbuf_free_cell;
  logic sched_framer_new_valid;
  logic sched_framer_new_ready;
  gdr_tx_desc_t sched_framer_new;
  logic sched_framer_retx_valid;
  logic sched_framer_retx_ready;
  gdr_tx_desc_t sched_framer_retx;
  logic framer_txbuf_rd_valid;
  logic [CELL_W-1:0] framer_txbuf_rd_cell;
  logic txbuf_framer_rd_data_valid;
  logic [DATA_W-1:0] txbuf_framer_rd_data;
  logic [CELL_W-1:0] txbuf_framer_rd_next;
  logic framer_txbuf_free_valid;
  logic [CELL_W-1:0] framer_txbuf_free_cell;
  logic txbuf_free_valid;
  logic [CELL_W-1:0] txbuf_free_cell;
  logic [CELL_COUNT_W-1:0] share_sched_free_count;

  // READ and atomic responder
  logic resp_framer_desc_valid;
  logic resp_framer_desc_ready;
  gdr_tx_desc_t resp_framer_desc;
  logic [CELL_COUNT_W-1:0] share_rdat_budget;
  logic share_rdat_wr_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CELL_COUNT_W-1:0] rdat_txbuf_reserved;  // the responder checks its own budget
  /* verilator lint_on UNUSEDSIGNAL */
  logic rdat_txbuf_wr_valid;
  logic [CELL_W-1:0] rdat_txbuf_wr_cell;
  logic [DATA_W-1:0] rdat_txbuf_wr_data;
  logic rdat_txbuf_link_valid;
  logic [CELL_W-1:0] rdat_txbuf_link_cell;
  logic [CELL_W-1:0] rdat_txbuf_link_next;
  logic rdat_txbuf_free_valid;
  logic rdat_txbuf_free_ready;
  logic [CELL_W-1:0] rdat_txbuf_free_cell;
  logic rdat_rspseq_req_ready;
  logic [gdr_rdat_pkg::RDAT_COUNT_W-1:0] rdat_rspseq_free_count;
  logic rdat_rspseq_release_ready;
  logic rspseq_rdat_req_valid;
  gdr_rdat_pkg::gdr_rdat_req_t rspseq_rdat_req;
  logic rspseq_rdat_release_valid;
  gdr_rdat_pkg::gdr_rdat_release_t rspseq_rdat_release;
  logic rspseq_rdat_flush_valid;
  logic [QPN_W-1:0] rspseq_rdat_flush_qpn;
  logic rspseq_rdat_replay_valid;
  logic rdat_rspseq_replay_ready;
  gdr_tx_desc_t rspseq_rdat_replay;
  logic [gdr_rdat_pkg::RDAT_ENTRIES-1:0] rspseq_rdat_handover_valid;
  logic [gdr_rdat_pkg::RDAT_ENTRIES-1:0][QPN_W-1:0] rspseq_rdat_handover_qpn;

  // Retransmission and completions
  logic retx_cpl_req_valid;
  logic retx_cpl_req_ready;
  gdr_cpl_req_t retx_cpl_req;
  logic retx_timer_insert_valid;
  logic retx_timer_insert_ready;
  logic [TMR_W-1:0] retx_timer_insert_handle;
  logic [QPN_W-1:0] retx_timer_insert_qpn;
  logic [TICK_W-1:0] retx_timer_insert_deadline;
  logic retx_timer_free_valid;
  logic retx_timer_free_ready;
  logic [TMR_W-1:0] retx_timer_free_handle;
  logic timer_init_done;
  logic timer_sched_alloc_valid;
  logic [TMR_W-1:0] timer_sched_alloc_handle;
  logic sched_timer_alloc_valid;
  logic [QPN_W-1:0] sched_timer_alloc_qpn;
  logic [TICK_W-1:0] sched_timer_alloc_deadline;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TMR_W:0] timer_pool_count;  // read by the timer wheel's checker only
  /* verilator lint_on UNUSEDSIGNAL */
  logic cpl_regs_dma_err;
  logic cpl_regs_cq_overflow;
  logic cpl_init_done;
  logic retx_regs_ack_rx;
  logic retx_regs_nak_rx;
  logic retx_regs_cnp_rx;
  logic retx_regs_stale;
  logic retx_regs_drop_qp_state;
  logic retx_regs_fallback;
  logic framer_regs_retx;
  logic retx_regs_timeout;
  /* verilator lint_off UNUSEDSIGNAL */
  logic retx_regs_retry_err;  // counted with every other QP error
  /* verilator lint_on UNUSEDSIGNAL */
  logic retx_regs_qp_error;

  // Outstanding READ and atomic requests
  logic retx_rdreq_event_valid;
  logic retx_rdreq_event_ready;
  gdr_read_req_pkg::ort_event_t retx_rdreq_event;
  logic retx_rdreq_kill_valid;
  logic retx_rdreq_kill_keep;
  logic [QPN_W-1:0] retx_rdreq_kill_qpn;
  logic retx_rdreq_cpl_valid;
  gdr_read_req_pkg::ort_cpl_t retx_rdreq_cpl;
  logic rdreq_retx_cpl_hit;
  logic [7:0] rdreq_retx_cpl_opcode;
  logic rdreq_place_req_valid;
  logic rdreq_place_req_ready;
  gdr_read_req_pkg::ort_place_t rdreq_place_req;
  logic rdreq_place_req_cancel;
  logic place_rdreq_done_valid;
  logic [ORT_W-1:0] place_rdreq_done_entry;
  logic [7:0] place_rdreq_done_status;
  logic rdreq_regs_stale;
  logic rdreq_init_done;
  gdr_read_req_pkg::ort_probe_t retx_rdreq_probe;
  gdr_read_req_pkg::ort_probe_hit_t rdreq_retx_probe;
  gdr_read_req_pkg::ort_lookup_t retx_rdreq_job_probe;
  logic rdreq_retx_job_open;
  logic rdreq_retx_job_busy;
  logic retx_rdreq_lookup_valid;
  logic retx_rdreq_lookup_ready;
  gdr_read_req_pkg::ort_lookup_t retx_rdreq_lookup;
  logic retx_rdreq_range_done_valid;
  logic [ORT_W-1:0] retx_rdreq_range_done_entry;
  logic rdreq_retx_report_valid;
  logic rdreq_retx_report_ready;
  gdr_read_req_pkg::ort_report_t rdreq_retx_report;
  logic rdreq_sched_alloc_valid;
  logic [RTAG_W-1:0] rdreq_sched_alloc_tag;
  logic rdreq_sched_range_valid;
  gdr_read_req_pkg::ort_range_t rdreq_sched_range;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ORT_W:0] rdreq_free_count;  // the scheduler waits on rdreq_sched_alloc_valid instead
  /* verilator lint_on UNUSEDSIGNAL */

  // Requests taken by the scheduler
  logic sched_rdreq_alloc_valid;
  gdr_read_req_pkg::ort_alloc_t sched_rdreq_alloc;
  logic sched_rdreq_target_valid;
  gdr_read_req_pkg::ort_target_t sched_rdreq_target;
  logic rdreq_sched_range_ready;
  logic [RTAG_W-1:0] sched_rdreq_open_tag;
  logic rdreq_sched_open;
  logic [RTAG_W-1:0] framer_rdreq_open_tag;
  logic rdreq_framer_open;
  logic framer_regs_withdraw;
  logic sched_rdreq_check_valid;
  logic [RTAG_W-1:0] sched_rdreq_check_tag;
  logic [31:0] sched_rdreq_check_offset;
  logic rdreq_sched_check_have;

  // Memory protection
  logic mpt_regs_init_done;
  logic regs_mpt_region_wr_valid;
  logic [MR_W-1:0] regs_mpt_region_wr_index;
  gdr_region_t regs_mpt_region_wr_data;
  logic regs_mpt_region_rd_valid;
  logic [MR_W-1:0] regs_mpt_region_rd_index;
  logic mpt_regs_region_rd_data_valid;
  gdr_region_t mpt_regs_region_rd_data;
  logic [XLATE_CLIENTS-1:0] client_mpt_xlate_req_valid;
  logic [XLATE_CLIENTS-1:0] client_mpt_xlate_req_ready;
  gdr_xlate_req_t client_mpt_xlate_req[XLATE_CLIENTS];
  logic [XLATE_CLIENTS-1:0] mpt_client_xlate_rsp_valid;
  gdr_xlate_rsp_t mpt_client_xlate_rsp[XLATE_CLIENTS];

  // Register tables of the completion writer
  logic regs_cpl_cq_wr_valid;
  logic regs_cpl_cq_wr_ready;
  logic [CQN_W-1:0] regs_cpl_cq_wr_index;
  gdr_tbl_words_t regs_cpl_cq_wr_data;
  logic regs_cpl_cq_rd_valid;
  logic regs_cpl_cq_rd_ready;
  logic [CQN_W-1:0] regs_cpl_cq_rd_index;
  logic cpl_regs_cq_rd_data_valid;
  gdr_tbl_words_t cpl_regs_cq_rd_data;
  logic regs_cpl_msi_wr_valid;
  logic regs_cpl_msi_wr_ready;
  logic [VEC_W-1:0] regs_cpl_msi_wr_index;
  gdr_tbl_words_t regs_cpl_msi_wr_data;
  logic regs_cpl_msi_rd_valid;
  logic regs_cpl_msi_rd_ready;
  logic [VEC_W-1:0] regs_cpl_msi_rd_index;
  logic cpl_regs_msi_rd_data_valid;
  gdr_tbl_words_t cpl_regs_msi_rd_data;

  // DMA clients
  logic [DMA_CLIENTS-1:0] client_dma_rd_req_valid;
  logic [DMA_CLIENTS-1:0] client_dma_rd_req_ready;
  gdr_dma_req_t client_dma_rd_req[DMA_CLIENTS];
  logic [DMA_CLIENTS-1:0] dma_client_rd_data_valid;
  gdr_dma_rdata_t dma_client_rd_data[DMA_CLIENTS];
  logic [DMA_CLIENTS-1:0] client_dma_wr_req_valid;
  logic [DMA_CLIENTS-1:0] client_dma_wr_req_ready;
  gdr_dma_req_t client_dma_wr_req[DMA_CLIENTS];
  logic [DMA_CLIENTS-1:0] client_dma_wr_data_valid;
  logic [DMA_CLIENTS-1:0] client_dma_wr_data_ready;
  gdr_dma_wdata_t client_dma_wr_data[DMA_CLIENTS];
  logic [DMA_CLIENTS-1:0] dma_client_wr_done_valid;
  logic [DMA_CLIENTS-1:0] dma_client_wr_done_err;

  // Hold the receive stream while the engine starts. The parser stops it at a frame boundary
  // while CONTROL.ENABLE is 0.
  assign rx_gate = regs_init_done;
  assign rx_axis_tready = parser_rx_tready && rx_gate;

  assign unit_regs_init_done = {
    rdreq_init_done,
    cpl_init_done,
    timer_init_done,
    mpt_regs_init_done,
    ctx_init_done,
    txbuf_init_done,
    rxbuf_init_done
  };

  // Receive parser and cells
  gdr_rx_parser u_rx_parser (
      .clk                       (clk),
      .rst_n                     (engine_rst_n),
      .rx_axis_tvalid            (rx_axis_tvalid && rx_gate),
      .rx_axis_tready            (parser_rx_tready),
      .rx_axis_tdata             (rx_axis_tdata),
      .rx_axis_tkeep             (rx_axis_tkeep),
      .rx_axis_tlast             (rx_axis_tlast),
      .rx_axis_tuser             (rx_axis_tuser),
      .regs_parser_local_mac     (regs_local_mac),
      .regs_parser_local_ipv4    (regs_local_ipv4),
      .regs_parser_local_ipv6    (regs_local_ipv6),
      .regs_parser_udp_port      (regs_udp_port),
      .regs_parser_enable        (regs_enable),
      .rxbuf_parser_init_done    (rxbuf_init_done),
      .rxbuf_parser_free_count   (rxbuf_free_count),
      .rxbuf_parser_alloc_valid  (rxbuf_parser_alloc_valid),
      .rxbuf_parser_alloc_cell   (rxbuf_parser_alloc_cell),
      .parser_rxbuf_alloc_ready  (parser_rxbuf_alloc_ready),
      .parser_rxbuf_wr_valid     (parser_rxbuf_wr_valid),
      .parser_rxbuf_wr_cell      (parser_rxbuf_wr_cell),
      .parser_rxbuf_wr_data      (parser_rxbuf_wr_data),
      .parser_rxbuf_link_valid   (parser_rxbuf_link_valid),
      .parser_rxbuf_link_cell    (parser_rxbuf_link_cell),
      .parser_rxbuf_link_next    (parser_rxbuf_link_next),
      .parser_mpt_event_valid    (parser_mpt_event_valid),
      .parser_mpt_event_ready    (parser_mpt_event_ready),
      .parser_mpt_event          (parser_mpt_event),
      .parser_place_progress     (parser_place_progress),
      .parser_regs_drop          (parser_regs_drop),
      .parser_regs_packet        (parser_regs_packet),
      .parser_regs_rx_frame_bytes(parser_regs_rx_frame_bytes)
  );

  gdr_pkt_buffer u_rx_buffer (
      .clk          (clk),
      .rst_n        (engine_rst_n),
      .init_done    (rxbuf_init_done),
      .free_count   (rxbuf_free_count),
      .alloc_valid  (rxbuf_parser_alloc_valid),
      .alloc_cell   (rxbuf_parser_alloc_cell),
      .alloc_ready  (parser_rxbuf_alloc_ready),
      .wr_valid     (parser_rxbuf_wr_valid),
      .wr_cell      (parser_rxbuf_wr_cell),
      .wr_data      (parser_rxbuf_wr_data),
      .link_valid   (parser_rxbuf_link_valid),
      .link_cell    (parser_rxbuf_link_cell),
      .link_next    (parser_rxbuf_link_next),
      .rd_valid     (place_rxbuf_rd_valid),
      .rd_cell      (place_rxbuf_rd_cell),
      .rd_data_valid(rxbuf_place_rd_data_valid),
      .rd_data      (rxbuf_place_rd_data),
      .rd_next      (rxbuf_place_rd_next),
      .free_valid   (place_rxbuf_free_valid),
      .free_cell    (place_rxbuf_free_cell)
  );

  // Region checks and translation
  gdr_mem_protect #(
      .XLATE_CLIENTS(XLATE_CLIENTS)
  ) u_mem_protect (
      .clk                          (clk),
      .rst_n                        (engine_rst_n),
      .regs_mpt_region_wr_valid     (regs_mpt_region_wr_valid),
      .regs_mpt_region_wr_index     (regs_mpt_region_wr_index),
      .regs_mpt_region_wr_data      (regs_mpt_region_wr_data),
      .regs_mpt_region_rd_valid     (regs_mpt_region_rd_valid),
      .regs_mpt_region_rd_index     (regs_mpt_region_rd_index),
      .mpt_regs_region_rd_data_valid(mpt_regs_region_rd_data_valid),
      .mpt_regs_region_rd_data      (mpt_regs_region_rd_data),
      .mpt_regs_init_done           (mpt_regs_init_done),
      .parser_mpt_event_valid       (parser_mpt_event_valid),
      .parser_mpt_event_ready       (parser_mpt_event_ready),
      .parser_mpt_event             (parser_mpt_event),
      .rx_ctx_event_valid           (rx_ctx_event_valid),
      .rx_ctx_event_ready           (rx_ctx_event_ready),
      .rx_ctx_event                 (rx_ctx_event),
      .client_mpt_xlate_req_valid   (client_mpt_xlate_req_valid),
      .client_mpt_xlate_req_ready   (client_mpt_xlate_req_ready),
      .client_mpt_xlate_req         (client_mpt_xlate_req),
      .mpt_client_xlate_rsp_valid   (mpt_client_xlate_rsp_valid),
      .mpt_client_xlate_rsp         (mpt_client_xlate_rsp),
      .mpt_dma_rd_req_valid         (client_dma_rd_req_valid[DMA_PTE]),
      .mpt_dma_rd_req_ready         (client_dma_rd_req_ready[DMA_PTE]),
      .mpt_dma_rd_req               (client_dma_rd_req[DMA_PTE]),
      .dma_mpt_rd_data_valid        (dma_client_rd_data_valid[DMA_PTE]),
      .dma_mpt_rd_data              (dma_client_rd_data[DMA_PTE])
  );

  // Context cache and its two pipelines
  gdr_ctx_cache u_ctx_cache (
      .clk                       (clk),
      .rst_n                     (engine_rst_n),
      .ctx_init_done             (ctx_init_done),
      .regs_ctx_qpc_base         (regs_ctx_qpc_base),
      .rx_ctx_event_valid        (rx_ctx_event_valid),
      .rx_ctx_event_ready        (rx_ctx_event_ready),
      .rx_ctx_event              (rx_ctx_event),
      .pa_client_valid           (pa_client_valid),
      .pa_client_ready           (pa_client_ready),
      .pa_client_op              (pa_client_op),
      .pb_client_valid           (pb_client_valid),
      .pb_client_ready           (pb_client_ready),
      .pb_client_op              (pb_client_op),
      .ctx_rspseq_exec_valid     (ctx_rspseq_exec_valid),
      .ctx_rspseq_exec           (ctx_rspseq_exec),
      .rspseq_ctx_rsp_next       (rspseq_ctx_rsp_next),
      .ctx_rspseq_exec_rec       (ctx_rspseq_exec_rec),
      .rspseq_ctx_rec_next       (rspseq_ctx_rec_next),
      .rspseq_ctx_exec_ready     (rspseq_ctx_exec_ready),
      .rspseq_ctx_place_ready    (rspseq_ctx_place_ready),
      .rspseq_ctx_spare_ready    (rspseq_ctx_spare_ready),
      .ctx_rspseq_cmd_flush_valid(ctx_rspseq_cmd_flush_valid),
      .ctx_rspseq_cmd_flush_qpn  (ctx_rspseq_cmd_flush_qpn),
      .rq_ctx_flush_room         (rq_ctx_flush_room),
      .ctx_exec_b_valid          (ctx_exec_b_valid),
      .ctx_exec_b                (ctx_exec_b),
      .ctx_exec_b_failed         (ctx_exec_b_failed),
      .sched_ctx_req_next        (sched_ctx_req_next),
      .sched_ctx_exec_ready      (sched_ctx_exec_ready),
      .retx_ctx_req_next         (retx_ctx_req_next),
      .retx_ctx_exec_ready       (retx_ctx_exec_ready),
      .retx_ctx_client_ready     (retx_ctx_client_ready),
      .retx_ctx_run_ready        (retx_ctx_run_ready),
      .ctx_sched_wb_valid        (ctx_sched_wb_valid),
      .ctx_sched_wb_slot         (ctx_sched_wb_slot),
      .ctx_sched_wb_qpn          (ctx_sched_wb_qpn),
      .ctx_sched_wb_req          (ctx_sched_wb_req),
      .sched_ctx_pin_valid       (sched_ctx_pin_valid),
      .sched_ctx_pin_slot        (sched_ctx_pin_slot),
      .sched_ctx_pin_set         (sched_ctx_pin_set),
      .ctx_sched_evict_req_valid (ctx_sched_evict_req_valid),
      .ctx_sched_evict_req_ready (ctx_sched_evict_req_ready),
      .ctx_sched_evict_req_slot  (ctx_sched_evict_req_slot),
      .ctx_sched_slot_valid      (ctx_sched_slot_valid),
      .ctx_sched_slot            (ctx_sched_slot),
      .ctx_sched_slot_owned      (ctx_sched_slot_owned),
      .ctx_sched_slot_qpn        (ctx_sched_slot_qpn),
      .regs_ctx_cmd_valid        (regs_ctx_cmd_valid),
      .regs_ctx_cmd_ready        (regs_ctx_cmd_ready),
      .regs_ctx_cmd              (regs_ctx_cmd),
      .regs_ctx_cmd_qpn          (regs_ctx_cmd_qpn),
      .ctx_regs_cmd_done         (ctx_regs_cmd_done),
      .ctx_regs_cmd_err          (ctx_regs_cmd_err),
      .ctx_place_drop_valid      (ctx_place_drop_valid),
      .ctx_place_drop_ready      (ctx_place_drop_ready),
      .ctx_place_drop            (ctx_place_drop),
      .ctx_regs_hit              (ctx_regs_hit),
      .ctx_regs_miss             (ctx_regs_miss),
      .ctx_regs_evict            (ctx_regs_evict),
      .ctx_regs_writeback        (ctx_regs_writeback),
      .ctx_regs_drop_pool        (ctx_regs_drop_pool),
      .ctx_regs_drop_miss        (ctx_regs_drop_miss),
      .ctx_regs_drop_fill        (ctx_regs_drop_fill),
      .ctx_regs_dma_err          (ctx_regs_dma_err),
      .ctx_regs_fill_err_valid   (ctx_regs_fill_err_valid),
      .ctx_regs_fill_err_qpn     (ctx_regs_fill_err_qpn),
      .ctx_dma_rd_req_valid      (client_dma_rd_req_valid[DMA_CTX]),
      .ctx_dma_rd_req_ready      (client_dma_rd_req_ready[DMA_CTX]),
      .ctx_dma_rd_req            (client_dma_rd_req[DMA_CTX]),
      .dma_ctx_rd_data_valid     (dma_client_rd_data_valid[DMA_CTX]),
      .dma_ctx_rd_data           (dma_client_rd_data[DMA_CTX]),
      .ctx_dma_wr_req_valid      (client_dma_wr_req_valid[DMA_CTX]),
      .ctx_dma_wr_req_ready      (client_dma_wr_req_ready[DMA_CTX]),
      .ctx_dma_wr_req            (client_dma_wr_req[DMA_CTX]),
      .ctx_dma_wr_data_valid     (client_dma_wr_data_valid[DMA_CTX]),
      .ctx_dma_wr_data_ready     (client_dma_wr_data_ready[DMA_CTX]),
      .ctx_dma_wr_data           (client_dma_wr_data[DMA_CTX]),
      .dma_ctx_wr_done_valid     (dma_client_wr_done_valid[DMA_CTX]),
      .dma_ctx_wr_done_err       (dma_client_wr_done_err[DMA_CTX])
  );

  // Receive WQE buffer requests
  logic                                           recv_rq_fetch_valid;
  rq_fetch_t                                      recv_rq_fetch;
  logic                                           rq_recv_fetch_room;
  logic                                           rq_recv_len_valid;
  logic      [  RQ_HANDLE_W-1:0]                  rq_recv_len_handle;
  logic      [       MLEN_W-1:0]                  rq_recv_len;
  logic                                           recv_rq_read_valid;
  logic      [  RQ_HANDLE_W-1:0]                  recv_rq_read_handle;
  rq_wqe_t                                        rq_recv_read_wqe;
  logic      [RQ_FREE_LANES-1:0]                  recv_rq_free_valid;
  logic      [RQ_FREE_LANES-1:0][RQ_HANDLE_W-1:0] recv_rq_free_handle;

  // Responder sequence tracking, pipeline A execute stage
  gdr_rsp_seq u_rsp_seq (
      .clk                        (clk),
      .rst_n                      (engine_rst_n),
      .ctx_rspseq_exec_valid      (ctx_rspseq_exec_valid),
      .ctx_rspseq_exec            (ctx_rspseq_exec),
      .rspseq_ctx_rsp_next        (rspseq_ctx_rsp_next),
      .rspseq_ctx_exec_ready      (rspseq_ctx_exec_ready),
      .rspseq_ctx_place_ready     (rspseq_ctx_place_ready),
      .rspseq_ctx_spare_ready     (rspseq_ctx_spare_ready),
      .regs_ack_count             (regs_ack_count),
      .regs_cnp_interval          (regs_cnp_interval),
      .regs_tick_count            (regs_tick_count),
      .rspseq_place_req_valid     (rspseq_place_req_valid),
      .rspseq_place_req_ready     (rspseq_place_req_ready),
      .rspseq_place_req           (rspseq_place_req),
      .place_rspseq_known_ticket  (place_known_ticket),
      .rspseq_place_block_valid   (rspseq_place_block_valid),
      .rspseq_place_block_qpn     (rspseq_place_block_qpn),
      .place_rspseq_fail_valid    (place_xlate_fail_valid),
      .place_rspseq_fail_ticket   (place_xlate_fail_ticket),
      .place_rspseq_fail_qpn      (place_xlate_fail_qpn),
      .place_rspseq_fail_status   (place_xlate_fail_status),
      .rspseq_ackgen_req_valid    (rspseq_ackgen_req_valid),
      .rspseq_ackgen_req_ready    (rspseq_ackgen_req_ready),
      .rspseq_ackgen_req          (rspseq_ackgen_req),
      .ackgen_rspseq_arm_credit   (ackgen_rspseq_arm_credit),
      .rspseq_cpl_req_valid       (rspseq_cpl_req_valid),
      .rspseq_cpl_req_ready       (rspseq_cpl_req_ready),
      .rspseq_cpl_req             (rspseq_cpl_req),
      .rspseq_ctx_advance_valid   (pa_client_valid[PA_CL_RSPSEQ]),
      .rspseq_ctx_advance_ready   (pa_client_ready[PA_CL_RSPSEQ]),
      .rspseq_ctx_advance         (pa_client_op[PA_CL_RSPSEQ]),
      .rspseq_ctx_err_valid       (pb_client_valid[PB_CL_RSPSEQ]),
      .rspseq_ctx_err_ready       (pb_client_ready[PB_CL_RSPSEQ]),
      .rspseq_ctx_err             (pb_client_op[PB_CL_RSPSEQ]),
      .rspseq_regs_drop_window    (rspseq_regs_drop_window),
      .rspseq_regs_duplicate      (rspseq_regs_duplicate),
      .rspseq_regs_drop_qp_state  (rspseq_regs_drop_qp_state),
      .rspseq_regs_drop_no_bitmap (rspseq_regs_drop_no_bitmap),
      .rspseq_regs_drop_resource  (rspseq_regs_drop_resource),
      .rspseq_regs_drop_rnr       (rspseq_regs_drop_rnr),
      .rspseq_regs_access_err     (rspseq_regs_access_err),
      .rspseq_regs_qp_error       (rspseq_regs_qp_error),
      .rspseq_regs_fail_access_err(rspseq_regs_fail_access_err),
      .rspseq_regs_free_bitmaps   (rspseq_regs_free_bitmaps),
      .rspseq_regs_free_msg_ends  (rspseq_regs_free_msg_ends),
      .recv_rq_fetch_valid        (recv_rq_fetch_valid),
      .recv_rq_fetch              (recv_rq_fetch),
      .rq_recv_fetch_room         (rq_recv_fetch_room),
      .rq_recv_len_valid          (rq_recv_len_valid),
      .rq_recv_len_handle         (rq_recv_len_handle),
      .rq_recv_len                (rq_recv_len),
      .recv_rq_read_valid         (recv_rq_read_valid),
      .recv_rq_read_handle        (recv_rq_read_handle),
      .rq_recv_read_wqe           (rq_recv_read_wqe),
      .recv_rq_free_valid         (recv_rq_free_valid),
      .recv_rq_free_handle        (recv_rq_free_handle),
      .ctx_rspseq_exec_rec        (ctx_rspseq_exec_rec),
      .ctx_rspseq_cmd_flush_valid (ctx_rspseq_cmd_flush_valid),
      .ctx_rspseq_cmd_flush_qpn   (ctx_rspseq_cmd_flush_qpn),
      .rspseq_ctx_rec_next        (rspseq_ctx_rec_next),
      .rspseq_rdat_req_valid      (rspseq_rdat_req_valid),
      .rdat_rspseq_req_ready      (rdat_rspseq_req_ready),
      .rspseq_rdat_req            (rspseq_rdat_req),
      .rdat_rspseq_free_count     (rdat_rspseq_free_count),
      .rspseq_rdat_release_valid  (rspseq_rdat_release_valid),
      .rdat_rspseq_release_ready  (rdat_rspseq_release_ready),
      .rspseq_rdat_release        (rspseq_rdat_release),
      .rspseq_rdat_flush_valid    (rspseq_rdat_flush_valid),
      .rspseq_rdat_flush_qpn      (rspseq_rdat_flush_qpn),
      .rspseq_rdat_replay_valid   (rspseq_rdat_replay_valid),
      .rdat_rspseq_replay_ready   (rdat_rspseq_replay_ready),
      .rspseq_rdat_replay         (rspseq_rdat_replay),
      .rspseq_rdat_handover_valid (rspseq_rdat_handover_valid),
      .rspseq_rdat_handover_qpn   (rspseq_rdat_handover_qpn)
  );

  // Receive WQE prefetch buffer
  gdr_recv_queue u_recv_queue (
      .clk                 (clk),
      .rst_n               (engine_rst_n),
      .seq_rq_fetch_valid  (recv_rq_fetch_valid),
      .seq_rq_fetch        (recv_rq_fetch),
      .rq_seq_fetch_room   (rq_recv_fetch_room),
      .ctx_rq_flush_valid  (ctx_rspseq_cmd_flush_valid),
      .ctx_rq_flush_qpn    (ctx_rspseq_cmd_flush_qpn),
      .rq_ctx_flush_room   (rq_ctx_flush_room),
      .rq_seq_len_valid    (rq_recv_len_valid),
      .rq_seq_len_handle   (rq_recv_len_handle),
      .rq_seq_len          (rq_recv_len),
      .seq_rq_read_valid   (recv_rq_read_valid),
      .seq_rq_read_handle  (recv_rq_read_handle),
      .rq_seq_read_wqe     (rq_recv_read_wqe),
      .seq_rq_free_valid   (recv_rq_free_valid),
      .seq_rq_free_handle  (recv_rq_free_handle),
      .rq_dma_rd_req_valid (client_dma_rd_req_valid[DMA_RWQE]),
      .rq_dma_rd_req_ready (client_dma_rd_req_ready[DMA_RWQE]),
      .rq_dma_rd_req       (client_dma_rd_req[DMA_RWQE]),
      .dma_rq_rd_data_valid(dma_client_rd_data_valid[DMA_RWQE]),
      .dma_rq_rd_data      (dma_client_rd_data[DMA_RWQE]),
      .rq_ctx_rwqe_valid   (pa_client_valid[PA_CL_RWQE]),
      .rq_ctx_rwqe_ready   (pa_client_ready[PA_CL_RWQE]),
      .rq_ctx_rwqe         (pa_client_op[PA_CL_RWQE]),
      .rq_regs_free_count  (rq_regs_free_count)
  );

  // Placement into host memory
  gdr_placement #(
      .BLOCK_ENTRIES(gdr_rsp_pkg::FAIL_ENTRIES)
  ) u_placement (
      .clk                      (clk),
      .rst_n                    (engine_rst_n),
      .rspseq_place_req_valid   (rspseq_place_req_valid),
      .rspseq_place_req_ready   (rspseq_place_req_ready),
      .rspseq_place_req         (rspseq_place_req),
      .ctx_place_drop_valid     (ctx_place_drop_valid),
      .ctx_place_drop_ready     (ctx_place_drop_ready),
      .ctx_place_drop           (ctx_place_drop),
      .retx_place_drop_valid    (retx_place_drop_valid),
      .retx_place_drop_ready    (retx_place_drop_ready),
      .retx_place_drop          (retx_place_drop),
      .rdreq_place_req_valid    (rdreq_place_req_valid),
      .rdreq_place_req_ready    (rdreq_place_req_ready),
      .rdreq_place_req          (rdreq_place_req),
      .rdreq_place_req_cancel   (rdreq_place_req_cancel),
      .place_rdreq_done_valid   (place_rdreq_done_valid),
      .place_rdreq_done_entry   (place_rdreq_done_entry),
      .place_rdreq_done_status  (place_rdreq_done_status),
      .parser_place_progress    (parser_place_progress),
      .place_rxbuf_rd_valid     (place_rxbuf_rd_valid),
      .place_rxbuf_rd_cell      (place_rxbuf_rd_cell),
      .rxbuf_place_rd_data_valid(rxbuf_place_rd_data_valid),
      .rxbuf_place_rd_data      (rxbuf_place_rd_data),
      .rxbuf_place_rd_next      (rxbuf_place_rd_next),
      .place_rxbuf_free_valid   (place_rxbuf_free_valid),
      .place_rxbuf_free_cell    (place_rxbuf_free_cell),
      .place_mpt_xlate_req_valid(client_mpt_xlate_req_valid[XLATE_PLACE]),
      .place_mpt_xlate_req_ready(client_mpt_xlate_req_ready[XLATE_PLACE]),
      .place_mpt_xlate_req      (client_mpt_xlate_req[XLATE_PLACE]),
      .mpt_place_xlate_rsp_valid(mpt_client_xlate_rsp_valid[XLATE_PLACE]),
      .mpt_place_xlate_rsp      (mpt_client_xlate_rsp[XLATE_PLACE]),
      .place_dma_wr_req_valid   (client_dma_wr_req_valid[DMA_PLACE]),
      .place_dma_wr_req_ready   (client_dma_wr_req_ready[DMA_PLACE]),
      .place_dma_wr_req         (client_dma_wr_req[DMA_PLACE]),
      .place_dma_wr_data_valid  (client_dma_wr_data_valid[DMA_PLACE]),
      .place_dma_wr_data_ready  (client_dma_wr_data_ready[DMA_PLACE]),
      .place_dma_wr_data        (client_dma_wr_data[DMA_PLACE]),
      .dma_place_wr_done_valid  (dma_client_wr_done_valid[DMA_PLACE]),
      .dma_place_wr_done_err    (dma_client_wr_done_err[DMA_PLACE]),
      .rdat_place_guard         (rdat_place_guard),
      .place_known_ticket       (place_known_ticket),
      .rspseq_place_block_valid (rspseq_place_block_valid),
      .rspseq_place_block_qpn   (rspseq_place_block_qpn),
      .place_xlate_fail_valid   (place_xlate_fail_valid),
      .place_xlate_fail_ticket  (place_xlate_fail_ticket),
      .place_xlate_fail_qpn     (place_xlate_fail_qpn),
      .place_xlate_fail_status  (place_xlate_fail_status),
      .place_done_ticket        (place_done_ticket),
      .place_ctx_err_valid      (pa_client_valid[PA_CL_PLACE]),
      .place_ctx_err_ready      (pa_client_ready[PA_CL_PLACE]),
      .place_ctx_err            (pa_client_op[PA_CL_PLACE])
  );

  // Acknowledgments
  gdr_ack_gen u_ack_gen (
      .clk                     (clk),
      .rst_n                   (engine_rst_n),
      .rspseq_ackgen_req_valid (rspseq_ackgen_req_valid),
      .rspseq_ackgen_req_ready (rspseq_ackgen_req_ready),
      .rspseq_ackgen_req       (rspseq_ackgen_req),
      .ackgen_rspseq_arm_credit(ackgen_rspseq_arm_credit),
      .ackgen_framer_desc_valid(ackgen_framer_desc_valid),
      .ackgen_framer_desc_ready(ackgen_framer_desc_ready),
      .ackgen_framer_desc      (ackgen_framer_desc),
      .ackgen_ctx_flush_valid  (pa_client_valid[PA_CL_ACKGEN]),
      .ackgen_ctx_flush_ready  (pa_client_ready[PA_CL_ACKGEN]),
      .ackgen_ctx_flush        (pa_client_op[PA_CL_ACKGEN]),
      .regs_ack_time           (regs_ack_time),
      .regs_tick_count         (regs_tick_count),
      .ackgen_regs_ack_sent    (ackgen_regs_ack_sent),
      .ackgen_regs_nak_sent    (ackgen_regs_nak_sent),
      .ackgen_regs_cnp_sent    (ackgen_regs_cnp_sent)
  );

  // Doorbells
  gdr_doorbell u_doorbell (
      .clk              (clk),
      .rst_n            (engine_rst_n),
      .init_done        (regs_init_done),
      .db_axi_awvalid   (db_axi_awvalid),
      .db_axi_awready   (db_axi_awready),
      .db_axi_awid      (db_axi_awid),
      .db_axi_awaddr    (db_axi_awaddr),
      .db_axi_awlen     (db_axi_awlen),
      .db_axi_awsize    (db_axi_awsize),
      .db_axi_awburst   (db_axi_awburst),
      .db_axi_wvalid    (db_axi_wvalid),
      .db_axi_wready    (db_axi_wready),
      .db_axi_wdata     (db_axi_wdata),
      .db_axi_wstrb     (db_axi_wstrb),
      .db_axi_wlast     (db_axi_wlast),
      .db_axi_bvalid    (db_axi_bvalid),
      .db_axi_bready    (db_axi_bready),
      .db_axi_bid       (db_axi_bid),
      .db_axi_bresp     (db_axi_bresp),
      .db_axi_arvalid   (db_axi_arvalid),
      .db_axi_arready   (db_axi_arready),
      .db_axi_arid      (db_axi_arid),
      .db_axi_araddr    (db_axi_araddr),
      .db_axi_arlen     (db_axi_arlen),
      .db_axi_arsize    (db_axi_arsize),
      .db_axi_arburst   (db_axi_arburst),
      .db_axi_rvalid    (db_axi_rvalid),
      .db_axi_rready    (db_axi_rready),
      .db_axi_rid       (db_axi_rid),
      .db_axi_rdata     (db_axi_rdata),
      .db_axi_rresp     (db_axi_rresp),
      .db_axi_rlast     (db_axi_rlast),
      .db_sched_sq_valid(db_sched_sq_valid),
      .db_sched_sq_ready(db_sched_sq_ready),
      .db_sched_sq      (db_sched_sq),
      .db_cpl_cq_valid  (db_cpl_cq_valid),
      .db_cpl_cq_ready  (db_cpl_cq_ready),
      .db_cpl_cq        (db_cpl_cq),
      .db_ctx_rq_valid  (pa_client_valid[PA_CL_DB]),
      .db_ctx_rq_ready  (pa_client_ready[PA_CL_DB]),
      .db_ctx_rq        (pa_client_op[PA_CL_DB])
  );

  // Rate limiter
  gdr_rate_limiter u_rate_limiter (
      .clk                     (clk),
      .rst_n                   (engine_rst_n),
      .regs_tick_count         (regs_tick_count),
      .regs_rl_cut             (regs_rl_cut),
      .regs_rl_step            (regs_rl_step),
      .regs_rl_period          (regs_rl_period),
      .regs_rl_max_rate        (regs_rl_max_rate),
      .regs_rl_burst           (regs_rl_burst),
      .ctx_rate_wb_valid       (ctx_sched_wb_valid),
      .ctx_rate_wb_slot        (ctx_sched_wb_slot),
      .ctx_rate_wb_qpn         (ctx_sched_wb_qpn),
      .ctx_rate_wb_req         (ctx_sched_wb_req),
      .sched_rate_grant_rd_en  (sched_rate_grant_rd_en),
      .sched_rate_grant_rd_slot(sched_rate_grant_rd_slot),
      .rate_sched_grant        (rate_sched_grant),
      .rate_sched_release_valid(rate_sched_release_valid),
      .rate_sched_release_slot (rate_sched_release_slot)
  );

  // Send scheduler
  gdr_send_sched #(
      .ISSUE_TO_EXEC(SCHED_EXEC_SLACK)
  ) u_send_sched (
      .clk                          (clk),
      .rst_n                        (engine_rst_n),
      .init_done                    (regs_init_done),
      .regs_tick_count              (regs_tick_count),
      .regs_sched_enable            (regs_enable),
      .timer_sched_alloc_valid      (timer_sched_alloc_valid),
      .timer_sched_alloc_handle     (timer_sched_alloc_handle),
      .sched_timer_alloc_valid      (sched_timer_alloc_valid),
      .sched_timer_alloc_qpn        (sched_timer_alloc_qpn),
      .sched_timer_alloc_deadline   (sched_timer_alloc_deadline),
      .rdreq_sched_alloc_valid      (rdreq_sched_alloc_valid),
      .rdreq_sched_alloc_tag        (rdreq_sched_alloc_tag),
      .sched_rdreq_alloc_valid      (sched_rdreq_alloc_valid),
      .sched_rdreq_alloc            (sched_rdreq_alloc),
      .sched_rdreq_target_valid     (sched_rdreq_target_valid),
      .sched_rdreq_target           (sched_rdreq_target),
      .rdreq_sched_range_valid      (rdreq_sched_range_valid),
      .rdreq_sched_range_ready      (rdreq_sched_range_ready),
      .rdreq_sched_range            (rdreq_sched_range),
      .rdreq_sched_hold_done_valid  (rdreq_sched_hold_done_valid),
      .rdreq_sched_hold_done_seq    (rdreq_sched_hold_done_seq),
      .sched_rdreq_open_tag         (sched_rdreq_open_tag),
      .rdreq_sched_open             (rdreq_sched_open),
      .sched_rdreq_check_valid      (sched_rdreq_check_valid),
      .sched_rdreq_check_tag        (sched_rdreq_check_tag),
      .sched_rdreq_check_offset     (sched_rdreq_check_offset),
      .rdreq_sched_check_have       (rdreq_sched_check_have),
      .sched_rate_grant_rd_en       (sched_rate_grant_rd_en),
      .sched_rate_grant_rd_slot     (sched_rate_grant_rd_slot),
      .rate_sched_grant             (rate_sched_grant),
      .rate_sched_release_valid     (rate_sched_release_valid),
      .rate_sched_release_slot      (rate_sched_release_slot),
      .db_sched_sq_valid            (db_sched_sq_valid),
      .db_sched_sq_ready            (db_sched_sq_ready),
      .db_sched_sq                  (db_sched_sq),
      .sched_ctx_op_valid           (pb_client_valid[PB_CL_SCHED]),
      .sched_ctx_op_ready           (pb_client_ready[PB_CL_SCHED]),
      .sched_ctx_op                 (pb_client_op[PB_CL_SCHED]),
      .sched_ctx_db_valid           (pb_client_valid[PB_CL_SCHED_DB]),
      .sched_ctx_db_ready           (pb_client_ready[PB_CL_SCHED_DB]),
      .sched_ctx_db                 (pb_client_op[PB_CL_SCHED_DB]),
      .ctx_exec_b_valid             (ctx_exec_b_valid),
      .ctx_exec_b                   (ctx_exec_b),
      .sched_ctx_req_next           (sched_ctx_req_next),
      .sched_ctx_exec_ready         (sched_ctx_exec_ready),
      .ctx_sched_wb_valid           (ctx_sched_wb_valid),
      .ctx_sched_wb_slot            (ctx_sched_wb_slot),
      .ctx_sched_wb_qpn             (ctx_sched_wb_qpn),
      .ctx_sched_wb_req             (ctx_sched_wb_req),
      .sched_ctx_pin_valid          (sched_ctx_pin_valid),
      .sched_ctx_pin_slot           (sched_ctx_pin_slot),
      .sched_ctx_pin_set            (sched_ctx_pin_set),
      .ctx_sched_evict_req_valid    (ctx_sched_evict_req_valid),
      .ctx_sched_evict_req_ready    (ctx_sched_evict_req_ready),
      .ctx_sched_evict_req_slot     (ctx_sched_evict_req_slot),
      .ctx_sched_slot_valid         (ctx_sched_slot_valid),
      .ctx_sched_slot               (ctx_sched_slot),
      .ctx_sched_slot_owned         (ctx_sched_slot_owned),
      .ctx_sched_slot_qpn           (ctx_sched_slot_qpn),
      .retx_sched_job_valid         (retx_sched_job_valid),
      .retx_sched_job_ready         (retx_sched_job_ready),
      .retx_sched_job               (retx_sched_job),
      .retx_sched_push_valid        (retx_sched_push_valid),
      .retx_sched_push_hold         (retx_sched_push_hold),
      .retx_sched_push_qpn          (retx_sched_push_qpn),
      .sched_retx_push_seq          (sched_retx_push_seq),
      .retx_sched_confirm_valid     (retx_sched_confirm_valid),
      .retx_sched_confirm_tag       (retx_sched_confirm_tag),
      .retx_sched_confirm_keep      (retx_sched_confirm_keep),
      .retx_sched_acked_valid       (retx_sched_acked_valid),
      .retx_sched_acked_qpn         (retx_sched_acked_qpn),
      .retx_sched_acked_psn         (retx_sched_acked_psn),
      .retx_sched_marks_valid       (retx_sched_marks_valid),
      .retx_sched_marks             (retx_sched_marks),
      .sched_retx_err_valid         (sched_retx_err_valid),
      .sched_retx_err_ready         (sched_retx_err_ready),
      .sched_retx_err               (sched_retx_err),
      .sched_dma_wqe_rd_req_valid   (client_dma_rd_req_valid[DMA_WQE]),
      .sched_dma_wqe_rd_req_ready   (client_dma_rd_req_ready[DMA_WQE]),
      .sched_dma_wqe_rd_req         (client_dma_rd_req[DMA_WQE]),
      .dma_sched_wqe_rd_data_valid  (dma_client_rd_data_valid[DMA_WQE]),
      .dma_sched_wqe_rd_data        (dma_client_rd_data[DMA_WQE]),
      .sched_dma_txpay_rd_req_valid (client_dma_rd_req_valid[DMA_TXPAY]),
      .sched_dma_txpay_rd_req_ready (client_dma_rd_req_ready[DMA_TXPAY]),
      .sched_dma_txpay_rd_req       (client_dma_rd_req[DMA_TXPAY]),
      .dma_sched_txpay_rd_data_valid(dma_client_rd_data_valid[DMA_TXPAY]),
      .dma_sched_txpay_rd_data      (dma_client_rd_data[DMA_TXPAY]),
      .sched_mpt_xlate_req_valid    (client_mpt_xlate_req_valid[XLATE_TXPAY]),
      .sched_mpt_xlate_req_ready    (client_mpt_xlate_req_ready[XLATE_TXPAY]),
      .sched_mpt_xlate_req          (client_mpt_xlate_req[XLATE_TXPAY]),
      .mpt_sched_xlate_rsp_valid    (mpt_client_xlate_rsp_valid[XLATE_TXPAY]),
      .mpt_sched_xlate_rsp          (mpt_client_xlate_rsp[XLATE_TXPAY]),
      .txbuf_sched_alloc_valid      (txbuf_sched_alloc_valid),
      .txbuf_sched_alloc_cell       (txbuf_sched_alloc_cell),
      .sched_txbuf_alloc_ready      (sched_txbuf_alloc_ready),
      .sched_txbuf_wr_valid         (sched_txbuf_wr_valid),
      .sched_txbuf_wr_cell          (sched_txbuf_wr_cell),
      .sched_txbuf_wr_data          (sched_txbuf_wr_data),
      .sched_txbuf_link_valid       (sched_txbuf_link_valid),
      .sched_txbuf_link_cell        (sched_txbuf_link_cell),
      .sched_txbuf_link_next        (sched_txbuf_link_next),
      .txbuf_sched_free_count       (share_sched_free_count),
      .sched_txbuf_free_valid       (sched_txbuf_free_valid),
      .sched_txbuf_free_ready       (sched_txbuf_free_ready),
      .sched_txbuf_free_cell        (sched_txbuf_free_cell),
      .sched_framer_new_valid       (sched_framer_new_valid),
      .sched_framer_new_ready       (sched_framer_new_ready),
      .sched_framer_new             (sched_framer_new),
      .sched_framer_retx_valid      (sched_framer_retx_valid),
      .sched_framer_retx_ready      (sched_framer_retx_ready),
      .sched_framer_retx            (sched_framer_retx)
  );

  // Transmit cells: the framer frees as it reads, the scheduler and the
  // responder free discarded chains when the framer leaves the port idle
  assign txbuf_free_valid = framer_txbuf_free_valid || sched_txbuf_free_valid ||
      rdat_txbuf_free_valid;
  always_comb begin
    if (framer_txbuf_free_valid) txbuf_free_cell = framer_txbuf_free_cell;
    else if (sched_txbuf_free_valid) txbuf_free_cell = sched_txbuf_free_cell;
    else txbuf_free_cell = rdat_txbuf_free_cell;
  end
  assign sched_txbuf_free_ready = !framer_txbuf_free_valid;
  assign rdat_txbuf_free_ready  = !framer_txbuf_free_valid && !sched_txbuf_free_valid;

  // Split the cells and the write port between the scheduler and the responder
  gdr_rdat_txbuf_share u_txbuf_share (
      .clk                   (clk),
      .rst_n                 (engine_rst_n),
      .txbuf_free_count      (txbuf_free_count),
      .sched_txbuf_wr_valid  (sched_txbuf_wr_valid),
      .rdat_txbuf_wr_valid   (rdat_txbuf_wr_valid),
      .rdat_txbuf_wr_cell    (rdat_txbuf_wr_cell),
      .txbuf_free_valid      (txbuf_free_valid),
      .txbuf_free_cell       (txbuf_free_cell),
      .share_sched_free_count(share_sched_free_count),
      .share_rdat_budget     (share_rdat_budget),
      .share_rdat_wr_grant   (share_rdat_wr_grant)
  );

  gdr_pkt_buffer u_tx_buffer (
      .clk          (clk),
      .rst_n        (engine_rst_n),
      .init_done    (txbuf_init_done),
      .free_count   (txbuf_free_count),
      .alloc_valid  (txbuf_sched_alloc_valid),
      .alloc_cell   (txbuf_sched_alloc_cell),
      .alloc_ready  (sched_txbuf_alloc_ready || rdat_txbuf_wr_valid),
      .wr_valid     (sched_txbuf_wr_valid || rdat_txbuf_wr_valid),
      .wr_cell      (sched_txbuf_wr_valid ? sched_txbuf_wr_cell : rdat_txbuf_wr_cell),
      .wr_data      (sched_txbuf_wr_valid ? sched_txbuf_wr_data : rdat_txbuf_wr_data),
      .link_valid   (sched_txbuf_link_valid || rdat_txbuf_link_valid),
      .link_cell    (sched_txbuf_link_valid ? sched_txbuf_link_cell : rdat_txbuf_link_cell),
      .link_next    (sched_txbuf_link_valid ? sched_txbuf_link_next : rdat_txbuf_link_next),
      .rd_valid     (framer_txbuf_rd_valid),
      .rd_cell      (framer_txbuf_rd_cell),
      .rd_data_valid(txbuf_framer_rd_data_valid),
      .rd_data      (txbuf_framer_rd_data),
      .rd_next      (txbuf_framer_rd_next),
      .free_valid   (txbuf_free_valid),
      .free_cell    (txbuf_free_cell)
  );

  // Transmit framer
  gdr_tx_framer u_tx_framer (
      .clk                       (clk),
      .rst_n                     (engine_rst_n),
      .ackgen_framer_desc_valid  (ackgen_framer_desc_valid),
      .ackgen_framer_desc_ready  (ackgen_framer_desc_ready),
      .ackgen_framer_desc        (ackgen_framer_desc),
      .resp_framer_desc_valid    (resp_framer_desc_valid),
      .resp_framer_desc_ready    (resp_framer_desc_ready),
      .resp_framer_desc          (resp_framer_desc),
      .sched_framer_retx_valid   (sched_framer_retx_valid),
      .sched_framer_retx_ready   (sched_framer_retx_ready),
      .sched_framer_retx         (sched_framer_retx),
      .sched_framer_new_valid    (sched_framer_new_valid),
      .sched_framer_new_ready    (sched_framer_new_ready),
      .sched_framer_new          (sched_framer_new),
      .framer_rdreq_open_tag     (framer_rdreq_open_tag),
      .rdreq_framer_open         (rdreq_framer_open),
      .framer_regs_withdraw      (framer_regs_withdraw),
      .regs_framer_local_mac     (regs_local_mac),
      .regs_framer_local_ipv4    (regs_local_ipv4),
      .regs_framer_local_ipv6    (regs_local_ipv6),
      .regs_framer_udp_port      (regs_udp_port),
      .regs_framer_enable        (regs_enable),
      .framer_txbuf_rd_valid     (framer_txbuf_rd_valid),
      .framer_txbuf_rd_cell      (framer_txbuf_rd_cell),
      .txbuf_framer_rd_data_valid(txbuf_framer_rd_data_valid),
      .txbuf_framer_rd_data      (txbuf_framer_rd_data),
      .txbuf_framer_rd_next      (txbuf_framer_rd_next),
      .framer_txbuf_free_valid   (framer_txbuf_free_valid),
      .framer_txbuf_free_cell    (framer_txbuf_free_cell),
      .tx_axis_tvalid            (tx_axis_tvalid),
      .tx_axis_tready            (tx_axis_tready),
      .tx_axis_tdata             (tx_axis_tdata),
      .tx_axis_tkeep             (tx_axis_tkeep),
      .tx_axis_tlast             (tx_axis_tlast),
      .tx_axis_tuser             (tx_axis_tuser),
      .framer_regs_tx_frame_valid(framer_regs_tx_frame_valid),
      .framer_regs_tx_frame_bytes(framer_regs_tx_frame_bytes)
  );

  // Hold the response channels until the engine has started, as every
  // other ready port is held
  logic dma_unit_rready;
  logic dma_unit_bready;

  assign dma_axi_rready = dma_unit_rready && regs_init_done;
  assign dma_axi_bready = dma_unit_bready && regs_init_done;

  // DMA master
  gdr_dma u_dma (
      .clk                     (clk),
      .rst_n                   (engine_rst_n),
      .client_dma_rd_req_valid (client_dma_rd_req_valid),
      .client_dma_rd_req_ready (client_dma_rd_req_ready),
      .client_dma_rd_req       (client_dma_rd_req),
      .dma_client_rd_data_valid(dma_client_rd_data_valid),
      .dma_client_rd_data      (dma_client_rd_data),
      .client_dma_wr_req_valid (client_dma_wr_req_valid),
      .client_dma_wr_req_ready (client_dma_wr_req_ready),
      .client_dma_wr_req       (client_dma_wr_req),
      .client_dma_wr_data_valid(client_dma_wr_data_valid),
      .client_dma_wr_data_ready(client_dma_wr_data_ready),
      .client_dma_wr_data      (client_dma_wr_data),
      .dma_client_wr_done_valid(dma_client_wr_done_valid),
      .dma_client_wr_done_err  (dma_client_wr_done_err),
      .dma_axi_awvalid         (dma_axi_awvalid),
      .dma_axi_awready         (dma_axi_awready),
      .dma_axi_awid            (dma_axi_awid),
      .dma_axi_awaddr          (dma_axi_awaddr),
      .dma_axi_awlen           (dma_axi_awlen),
      .dma_axi_awsize          (dma_axi_awsize),
      .dma_axi_awburst         (dma_axi_awburst),
      .dma_axi_wvalid          (dma_axi_wvalid),
      .dma_axi_wready          (dma_axi_wready),
      .dma_axi_wdata           (dma_axi_wdata),
      .dma_axi_wstrb           (dma_axi_wstrb),
      .dma_axi_wlast           (dma_axi_wlast),
      .dma_axi_bvalid          (dma_axi_bvalid && regs_init_done),
      .dma_axi_bready          (dma_unit_bready),
      .dma_axi_bid             (dma_axi_bid),
      .dma_axi_bresp           (dma_axi_bresp),
      .dma_axi_arvalid         (dma_axi_arvalid),
      .dma_axi_arready         (dma_axi_arready),
      .dma_axi_arid            (dma_axi_arid),
      .dma_axi_araddr          (dma_axi_araddr),
      .dma_axi_arlen           (dma_axi_arlen),
      .dma_axi_arsize          (dma_axi_arsize),
      .dma_axi_arburst         (dma_axi_arburst),
      .dma_axi_rvalid          (dma_axi_rvalid && regs_init_done),
      .dma_axi_rready          (dma_unit_rready),
      .dma_axi_rid             (dma_axi_rid),
      .dma_axi_rdata           (dma_axi_rdata),
      .dma_axi_rresp           (dma_axi_rresp),
      .dma_axi_rlast           (dma_axi_rlast)
  );

  // Tie off the direction a client does not use, and sink its returns
  for (genvar client = 0; client < DMA_CLIENTS; client++) begin : g_dma_unused
    if (client == DMA_WQE || client == DMA_TXPAY || client == DMA_PTE ||
        client == DMA_RWQE || client == DMA_RDRSP) begin : g_no_write
      logic unused_write_returns;
      assign client_dma_wr_req_valid[client] = 1'b0;
      assign client_dma_wr_req[client] = '0;
      assign client_dma_wr_data_valid[client] = 1'b0;
      assign client_dma_wr_data[client] = '0;
      assign unused_write_returns = ^{
        client_dma_wr_req_ready[client],
        client_dma_wr_data_ready[client],
        dma_client_wr_done_valid[client],
        dma_client_wr_done_err[client]
      };
    end
    if (client == DMA_PLACE || client == DMA_CPL) begin : g_no_read
      logic unused_read_returns;
      assign client_dma_rd_req_valid[client] = 1'b0;
      assign client_dma_rd_req[client] = '0;
      assign unused_read_returns = ^{
        client_dma_rd_req_ready[client],
        dma_client_rd_data_valid[client],
        dma_client_rd_data[client]
      };
    end
  end

  // READ and atomic responder
  gdr_read_atomic u_read_atomic (
      .clk                       (clk),
      .rst_n                     (engine_rst_n),
      .rspseq_rdat_req_valid     (rspseq_rdat_req_valid),
      .rdat_rspseq_req_ready     (rdat_rspseq_req_ready),
      .rspseq_rdat_req           (rspseq_rdat_req),
      .rdat_rspseq_free_count    (rdat_rspseq_free_count),
      .rspseq_rdat_release_valid (rspseq_rdat_release_valid),
      .rdat_rspseq_release_ready (rdat_rspseq_release_ready),
      .rspseq_rdat_release       (rspseq_rdat_release),
      .rspseq_rdat_flush_valid   (rspseq_rdat_flush_valid),
      .rspseq_rdat_flush_qpn     (rspseq_rdat_flush_qpn),
      .rspseq_rdat_handover_valid(rspseq_rdat_handover_valid),
      .rspseq_rdat_handover_qpn  (rspseq_rdat_handover_qpn),
      .place_done_ticket         (place_done_ticket),
      .rdat_place_guard          (rdat_place_guard),
      .rspseq_rdat_replay_valid  (rspseq_rdat_replay_valid),
      .rdat_rspseq_replay_ready  (rdat_rspseq_replay_ready),
      .rspseq_rdat_replay        (rspseq_rdat_replay),
      .rdat_ctx_op_valid         (pa_client_valid[PA_CL_RDAT]),
      .rdat_ctx_op_ready         (pa_client_ready[PA_CL_RDAT]),
      .rdat_ctx_op               (pa_client_op[PA_CL_RDAT]),
      .rdat_mpt_xlate_req_valid  (client_mpt_xlate_req_valid[XLATE_RDAT]),
      .rdat_mpt_xlate_req_ready  (client_mpt_xlate_req_ready[XLATE_RDAT]),
      .rdat_mpt_xlate_req        (client_mpt_xlate_req[XLATE_RDAT]),
      .mpt_rdat_xlate_rsp_valid  (mpt_client_xlate_rsp_valid[XLATE_RDAT]),
      .mpt_rdat_xlate_rsp        (mpt_client_xlate_rsp[XLATE_RDAT]),
      .rdrsp_dma_rd_req_valid    (client_dma_rd_req_valid[DMA_RDRSP]),
      .rdrsp_dma_rd_req_ready    (client_dma_rd_req_ready[DMA_RDRSP]),
      .rdrsp_dma_rd_req          (client_dma_rd_req[DMA_RDRSP]),
      .dma_rdrsp_rd_data_valid   (dma_client_rd_data_valid[DMA_RDRSP]),
      .dma_rdrsp_rd_data         (dma_client_rd_data[DMA_RDRSP]),
      .atomic_dma_rd_req_valid   (client_dma_rd_req_valid[DMA_ATOMIC]),
      .atomic_dma_rd_req_ready   (client_dma_rd_req_ready[DMA_ATOMIC]),
      .atomic_dma_rd_req         (client_dma_rd_req[DMA_ATOMIC]),
      .dma_atomic_rd_data_valid  (dma_client_rd_data_valid[DMA_ATOMIC]),
      .dma_atomic_rd_data        (dma_client_rd_data[DMA_ATOMIC]),
      .atomic_dma_wr_req_valid   (client_dma_wr_req_valid[DMA_ATOMIC]),
      .atomic_dma_wr_req_ready   (client_dma_wr_req_ready[DMA_ATOMIC]),
      .atomic_dma_wr_req         (client_dma_wr_req[DMA_ATOMIC]),
      .atomic_dma_wr_data_valid  (client_dma_wr_data_valid[DMA_ATOMIC]),
      .atomic_dma_wr_data_ready  (client_dma_wr_data_ready[DMA_ATOMIC]),
      .atomic_dma_wr_data        (client_dma_wr_data[DMA_ATOMIC]),
      .dma_atomic_wr_done_valid  (dma_client_wr_done_valid[DMA_ATOMIC]),
      .dma_atomic_wr_done_err    (dma_client_wr_done_err[DMA_ATOMIC]),
      .txbuf_rdat_free_count     (share_rdat_budget),
      .rdat_txbuf_reserved       (rdat_txbuf_reserved),
      .txbuf_rdat_alloc_cell     (txbuf_sched_alloc_cell),
      .txbuf_rdat_wr_grant       (share_rdat_wr_grant),
      .rdat_txbuf_wr_valid       (rdat_txbuf_wr_valid),
      .rdat_txbuf_wr_cell        (rdat_txbuf_wr_cell),
      .rdat_txbuf_wr_data        (rdat_txbuf_wr_data),
      .rdat_txbuf_link_valid     (rdat_txbuf_link_valid),
      .rdat_txbuf_link_cell      (rdat_txbuf_link_cell),
      .rdat_txbuf_link_next      (rdat_txbuf_link_next),
      .rdat_txbuf_free_valid     (rdat_txbuf_free_valid),
      .txbuf_rdat_free_ready     (rdat_txbuf_free_ready),
      .rdat_txbuf_free_cell      (rdat_txbuf_free_cell),
      .resp_framer_desc_valid    (resp_framer_desc_valid),
      .resp_framer_desc_ready    (resp_framer_desc_ready),
      .resp_framer_desc          (resp_framer_desc)
  );

  // Register file
  gdr_regs #(
      .INIT_SOURCES(INIT_SOURCES)
  ) u_regs (
      .clk                          (clk),
      .rst_n                        (engine_rst_n),
      .reg_axil_awvalid             (reg_axil_awvalid),
      .reg_axil_awready             (reg_axil_awready),
      .reg_axil_awaddr              (reg_axil_awaddr),
      .reg_axil_wvalid              (reg_axil_wvalid),
      .reg_axil_wready              (reg_axil_wready),
      .reg_axil_wdata               (reg_axil_wdata),
      .reg_axil_wstrb               (reg_axil_wstrb),
      .reg_axil_bvalid              (reg_axil_bvalid),
      .reg_axil_bready              (reg_axil_bready),
      .reg_axil_bresp               (reg_axil_bresp),
      .reg_axil_arvalid             (reg_axil_arvalid),
      .reg_axil_arready             (reg_axil_arready),
      .reg_axil_araddr              (reg_axil_araddr),
      .reg_axil_rvalid              (reg_axil_rvalid),
      .reg_axil_rready              (reg_axil_rready),
      .reg_axil_rdata               (reg_axil_rdata),
      .reg_axil_rresp               (reg_axil_rresp),
      .unit_regs_init_done          (unit_regs_init_done),
      .regs_init_done               (regs_init_done),
      .ctx_regs_dma_err             (ctx_regs_dma_err),
      .cpl_regs_dma_err             (cpl_regs_dma_err),
      .ctx_regs_fill_err_valid      (ctx_regs_fill_err_valid),
      .ctx_regs_fill_err_qpn        (ctx_regs_fill_err_qpn),
      .regs_cpl_err_valid           (regs_cpl_err_valid),
      .regs_cpl_err_ready           (regs_cpl_err_ready),
      .regs_cpl_err_vector          (regs_cpl_err_vector),
      .regs_enable                  (regs_enable),
      .regs_local_mac               (regs_local_mac),
      .regs_local_ipv4              (regs_local_ipv4),
      .regs_local_ipv6              (regs_local_ipv6),
      .regs_udp_port                (regs_udp_port),
      .regs_ctx_qpc_base            (regs_ctx_qpc_base),
      .regs_ack_count               (regs_ack_count),
      .regs_ack_time                (regs_ack_time),
      .regs_cnp_interval            (regs_cnp_interval),
      .regs_rl_cut                  (regs_rl_cut),
      .regs_rl_step                 (regs_rl_step),
      .regs_rl_period               (regs_rl_period),
      .regs_rl_max_rate             (regs_rl_max_rate),
      .regs_rl_burst                (regs_rl_burst),
      .regs_tick_count              (regs_tick_count),
      .regs_ctx_cmd_valid           (regs_ctx_cmd_valid),
      .regs_ctx_cmd_ready           (regs_ctx_cmd_ready),
      .regs_ctx_cmd                 (regs_ctx_cmd),
      .regs_ctx_cmd_qpn             (regs_ctx_cmd_qpn),
      .ctx_regs_cmd_done            (ctx_regs_cmd_done),
      .ctx_regs_cmd_err             (ctx_regs_cmd_err),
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
      .cpl_regs_msi_rd_data         (cpl_regs_msi_rd_data),
      .parser_regs_drop             (parser_regs_drop),
      .parser_regs_rx_frame_valid   (parser_regs_packet),
      .parser_regs_rx_frame_bytes   (parser_regs_rx_frame_bytes),
      .framer_regs_tx_frame_valid   (framer_regs_tx_frame_valid),
      .framer_regs_tx_frame_bytes   (framer_regs_tx_frame_bytes),
      .unit_regs_stat               (unit_regs_stat),
      .unit_regs_pool_free          (unit_regs_pool_free)
  );

  // Count a retransmitted request frame when the framer takes it, from either channel, and
  // not one the framer withdraws
  assign framer_regs_retx = ((sched_framer_retx_valid && sched_framer_retx_ready &&
      (sched_framer_retx.tx_class == TXC_RETX)) || (sched_framer_new_valid &&
      sched_framer_new_ready && (sched_framer_new.tx_class == TXC_RETX))) &&
      !framer_regs_withdraw;

  // Counter events, two sources each
  always_comb begin
    unit_regs_stat = '0;
    unit_regs_stat[STAT_ACK_TX][0] = ackgen_regs_ack_sent;
    unit_regs_stat[STAT_NAK_TX][0] = ackgen_regs_nak_sent;
    unit_regs_stat[STAT_CNP_TX][0] = ackgen_regs_cnp_sent;
    unit_regs_stat[STAT_CACHE_HITS] = ctx_regs_hit;
    unit_regs_stat[STAT_CACHE_MISSES] = ctx_regs_miss;
    unit_regs_stat[STAT_CACHE_EVICTIONS][0] = ctx_regs_evict;
    unit_regs_stat[STAT_CACHE_WRITEBACKS][0] = ctx_regs_writeback;
    unit_regs_stat[STAT_CACHE_DROP_POOL][0] = ctx_regs_drop_pool;
    unit_regs_stat[STAT_CACHE_DROP_MISS][0] = ctx_regs_drop_miss;
    unit_regs_stat[STAT_CACHE_DROP_MISS][1] = ctx_regs_drop_fill;
    unit_regs_stat[STAT_RX_DROP_WINDOW][0] = rspseq_regs_drop_window;
    unit_regs_stat[STAT_RX_DUPLICATES][0] = rspseq_regs_duplicate;
    unit_regs_stat[STAT_RX_DROP_QP_STATE][0] = rspseq_regs_drop_qp_state;
    unit_regs_stat[STAT_RX_DROP_NO_BITMAP][0] = rspseq_regs_drop_no_bitmap;
    unit_regs_stat[STAT_RX_DROP_RESOURCE][0] = rspseq_regs_drop_resource;
    unit_regs_stat[STAT_RX_DROP_RNR][0] = rspseq_regs_drop_rnr;
    unit_regs_stat[STAT_RX_ACCESS_ERRORS][0] = rspseq_regs_access_err;
    unit_regs_stat[STAT_RX_ACCESS_ERRORS][1] = rspseq_regs_fail_access_err;
    unit_regs_stat[STAT_QP_ERRORS][0] = rspseq_regs_qp_error;
    unit_regs_stat[STAT_QP_ERRORS][1] = retx_regs_qp_error;
    unit_regs_stat[STAT_RX_DROP_QP_STATE][1] = retx_regs_drop_qp_state;
    unit_regs_stat[STAT_ACK_RX][0] = retx_regs_ack_rx;
    unit_regs_stat[STAT_NAK_RX][0] = retx_regs_nak_rx;
    unit_regs_stat[STAT_CNP_RX][0] = retx_regs_cnp_rx;
    unit_regs_stat[STAT_RX_STALE][0] = retx_regs_stale;
    unit_regs_stat[STAT_RX_STALE][1] = rdreq_regs_stale;
    unit_regs_stat[STAT_RETX_PACKETS][0] = framer_regs_retx;
    unit_regs_stat[STAT_TIMEOUTS][0] = retx_regs_timeout;
    unit_regs_stat[STAT_RETX_FALLBACKS][0] = retx_regs_fallback;
    unit_regs_stat[STAT_CQ_OVERFLOWS][0] = cpl_regs_cq_overflow;
  end

  // Pool levels
  always_comb begin
    unit_regs_pool_free             = '0;
    unit_regs_pool_free.rsp_bitmaps = POOL_COUNT_W'(rspseq_regs_free_bitmaps);
    unit_regs_pool_free.req_bitmaps = POOL_COUNT_W'(retx_regs_free_bitmaps);
    unit_regs_pool_free.msg_ends    = POOL_COUNT_W'(rspseq_regs_free_msg_ends);
    unit_regs_pool_free.recv_wqes   = POOL_COUNT_W'(rq_regs_free_count);
    unit_regs_pool_free.read_rsps   = POOL_COUNT_W'(rdat_rspseq_free_count);
  end

  // Retransmission, pipeline B execute stage
  gdr_retx u_retx (
      .clk                       (clk),
      .rst_n                     (engine_rst_n),
      .ctx_exec_b_valid          (ctx_exec_b_valid),
      .ctx_exec_b                (ctx_exec_b),
      .ctx_exec_b_failed         (ctx_exec_b_failed),
      .retx_ctx_req_next         (retx_ctx_req_next),
      .retx_ctx_exec_ready       (retx_ctx_exec_ready),
      .retx_ctx_client_ready     (retx_ctx_client_ready),
      .retx_ctx_run_ready        (retx_ctx_run_ready),
      .regs_tick_count           (regs_tick_count),
      .retx_sched_job_valid      (retx_sched_job_valid),
      .retx_sched_job_ready      (retx_sched_job_ready),
      .retx_sched_job            (retx_sched_job),
      .retx_sched_push_valid     (retx_sched_push_valid),
      .retx_sched_push_qpn       (retx_sched_push_qpn),
      .retx_sched_push_hold      (retx_sched_push_hold),
      .sched_retx_push_seq       (sched_retx_push_seq),
      .retx_sched_confirm_valid  (retx_sched_confirm_valid),
      .retx_sched_confirm_tag    (retx_sched_confirm_tag),
      .retx_sched_confirm_keep   (retx_sched_confirm_keep),
      .retx_sched_acked_valid    (retx_sched_acked_valid),
      .retx_sched_acked_qpn      (retx_sched_acked_qpn),
      .retx_sched_acked_psn      (retx_sched_acked_psn),
      .retx_sched_marks_valid    (retx_sched_marks_valid),
      .retx_sched_marks          (retx_sched_marks),
      .sched_retx_err_valid      (sched_retx_err_valid),
      .sched_retx_err_ready      (sched_retx_err_ready),
      .sched_retx_err            (sched_retx_err),
      .retx_ctx_err_valid        (pa_client_valid[PA_CL_RETX]),
      .retx_ctx_err_ready        (pa_client_ready[PA_CL_RETX]),
      .retx_ctx_err              (pa_client_op[PA_CL_RETX]),
      .retx_rdreq_event_valid    (retx_rdreq_event_valid),
      .retx_rdreq_event_ready    (retx_rdreq_event_ready),
      .retx_rdreq_event          (retx_rdreq_event),
      .retx_rdreq_kill_valid     (retx_rdreq_kill_valid),
      .retx_rdreq_kill_keep      (retx_rdreq_kill_keep),
      .retx_rdreq_kill_qpn       (retx_rdreq_kill_qpn),
      .retx_rdreq_probe          (retx_rdreq_probe),
      .rdreq_retx_probe          (rdreq_retx_probe),
      .retx_rdreq_job_probe      (retx_rdreq_job_probe),
      .rdreq_retx_job_open       (rdreq_retx_job_open),
      .rdreq_retx_job_busy       (rdreq_retx_job_busy),
      .retx_rdreq_lookup_valid   (retx_rdreq_lookup_valid),
      .retx_rdreq_lookup_ready   (retx_rdreq_lookup_ready),
      .retx_rdreq_lookup         (retx_rdreq_lookup),
      .retx_rdreq_range_done_valid(retx_rdreq_range_done_valid),
      .retx_rdreq_range_done_entry(retx_rdreq_range_done_entry),
      .rdreq_retx_report_valid   (rdreq_retx_report_valid),
      .rdreq_retx_report_ready   (rdreq_retx_report_ready),
      .rdreq_retx_report         (rdreq_retx_report),
      .retx_ctx_op_valid         (pb_client_valid[PB_CL_RDREQ]),
      .retx_ctx_op_ready         (pb_client_ready[PB_CL_RDREQ]),
      .retx_ctx_op               (pb_client_op[PB_CL_RDREQ]),
      .retx_place_drop_valid     (retx_place_drop_valid),
      .retx_place_drop_ready     (retx_place_drop_ready),
      .retx_place_drop           (retx_place_drop),
      .retx_cpl_req_valid        (retx_cpl_req_valid),
      .retx_cpl_req_ready        (retx_cpl_req_ready),
      .retx_cpl_req              (retx_cpl_req),
      .retx_rdreq_cpl_valid      (retx_rdreq_cpl_valid),
      .retx_rdreq_cpl            (retx_rdreq_cpl),
      .rdreq_retx_cpl_hit        (rdreq_retx_cpl_hit),
      .rdreq_retx_cpl_opcode     (rdreq_retx_cpl_opcode),
      .retx_timer_insert_valid   (retx_timer_insert_valid),
      .retx_timer_insert_ready   (retx_timer_insert_ready),
      .retx_timer_insert_handle  (retx_timer_insert_handle),
      .retx_timer_insert_qpn     (retx_timer_insert_qpn),
      .retx_timer_insert_deadline(retx_timer_insert_deadline),
      .retx_timer_free_valid     (retx_timer_free_valid),
      .retx_timer_free_ready     (retx_timer_free_ready),
      .retx_timer_free_handle    (retx_timer_free_handle),
      .retx_regs_ack_rx          (retx_regs_ack_rx),
      .retx_regs_nak_rx          (retx_regs_nak_rx),
      .retx_regs_cnp_rx          (retx_regs_cnp_rx),
      .retx_regs_stale           (retx_regs_stale),
      .retx_regs_drop_qp_state   (retx_regs_drop_qp_state),
      .retx_regs_fallback        (retx_regs_fallback),
      .retx_regs_timeout         (retx_regs_timeout),
      .retx_regs_retry_err       (retx_regs_retry_err),
      .retx_regs_qp_error        (retx_regs_qp_error),
      .retx_regs_free_bitmaps    (retx_regs_free_bitmaps)
  );

  // Outstanding READ and atomic requests
  gdr_read_req u_read_req (
      .clk                     (clk),
      .rst_n                   (engine_rst_n),
      .rdreq_sched_alloc_valid (rdreq_sched_alloc_valid),
      .rdreq_sched_alloc_tag   (rdreq_sched_alloc_tag),
      .sched_rdreq_alloc_valid (sched_rdreq_alloc_valid),
      .sched_rdreq_alloc       (sched_rdreq_alloc),
      .sched_rdreq_target_valid(sched_rdreq_target_valid),
      .sched_rdreq_target      (sched_rdreq_target),
      .retx_rdreq_event_valid  (retx_rdreq_event_valid),
      .retx_rdreq_event_ready  (retx_rdreq_event_ready),
      .retx_rdreq_event        (retx_rdreq_event),
      .retx_rdreq_lookup_valid (retx_rdreq_lookup_valid),
      .retx_rdreq_lookup_ready (retx_rdreq_lookup_ready),
      .retx_rdreq_lookup       (retx_rdreq_lookup),
      .retx_rdreq_probe        (retx_rdreq_probe),
      .rdreq_retx_probe        (rdreq_retx_probe),
      .retx_rdreq_job_probe    (retx_rdreq_job_probe),
      .rdreq_retx_job_open     (rdreq_retx_job_open),
      .rdreq_retx_job_busy     (rdreq_retx_job_busy),
      .retx_rdreq_range_done_valid(retx_rdreq_range_done_valid),
      .retx_rdreq_range_done_entry(retx_rdreq_range_done_entry),
      .rdreq_sched_hold_done_valid(rdreq_sched_hold_done_valid),
      .rdreq_sched_hold_done_seq  (rdreq_sched_hold_done_seq),
      .retx_rdreq_kill_valid   (retx_rdreq_kill_valid),
      .retx_rdreq_kill_keep    (retx_rdreq_kill_keep),
      .retx_rdreq_kill_qpn     (retx_rdreq_kill_qpn),
      .retx_rdreq_cpl_valid    (retx_rdreq_cpl_valid),
      .retx_rdreq_cpl          (retx_rdreq_cpl),
      .rdreq_retx_cpl_hit      (rdreq_retx_cpl_hit),
      .rdreq_retx_cpl_opcode   (rdreq_retx_cpl_opcode),
      .rdreq_place_req_valid   (rdreq_place_req_valid),
      .rdreq_place_req_ready   (rdreq_place_req_ready),
      .rdreq_place_req         (rdreq_place_req),
      .rdreq_place_req_cancel  (rdreq_place_req_cancel),
      .place_rdreq_done_valid  (place_rdreq_done_valid),
      .place_rdreq_done_entry  (place_rdreq_done_entry),
      .place_rdreq_done_status (place_rdreq_done_status),
      .rdreq_retx_report_valid (rdreq_retx_report_valid),
      .rdreq_retx_report_ready (rdreq_retx_report_ready),
      .rdreq_retx_report       (rdreq_retx_report),
      .rdreq_sched_range_valid (rdreq_sched_range_valid),
      .rdreq_sched_range_ready (rdreq_sched_range_ready),
      .rdreq_sched_range       (rdreq_sched_range),
      .sched_rdreq_open_tag    (sched_rdreq_open_tag),
      .rdreq_sched_open        (rdreq_sched_open),
      .framer_rdreq_open_tag   (framer_rdreq_open_tag),
      .rdreq_framer_open       (rdreq_framer_open),
      .sched_rdreq_check_valid (sched_rdreq_check_valid),
      .sched_rdreq_check_tag   (sched_rdreq_check_tag),
      .sched_rdreq_check_offset(sched_rdreq_check_offset),
      .rdreq_sched_check_have  (rdreq_sched_check_have),
      .rdreq_regs_stale        (rdreq_regs_stale),
      .rdreq_free_count        (rdreq_free_count),
      .rdreq_init_done         (rdreq_init_done)
  );

  // Timer wheel
  gdr_timer_wheel u_timer_wheel (
      .clk                       (clk),
      .rst_n                     (engine_rst_n),
      .regs_tick_count           (regs_tick_count),
      .timer_sched_alloc_valid   (timer_sched_alloc_valid),
      .timer_sched_alloc_handle  (timer_sched_alloc_handle),
      .sched_timer_alloc_valid   (sched_timer_alloc_valid),
      .sched_timer_alloc_qpn     (sched_timer_alloc_qpn),
      .sched_timer_alloc_deadline(sched_timer_alloc_deadline),
      .retx_timer_insert_valid   (retx_timer_insert_valid),
      .retx_timer_insert_ready   (retx_timer_insert_ready),
      .retx_timer_insert_handle  (retx_timer_insert_handle),
      .retx_timer_insert_qpn     (retx_timer_insert_qpn),
      .retx_timer_insert_deadline(retx_timer_insert_deadline),
      .retx_timer_free_valid     (retx_timer_free_valid),
      .retx_timer_free_ready     (retx_timer_free_ready),
      .retx_timer_free_handle    (retx_timer_free_handle),
      .timer_ctx_op_valid        (pb_client_valid[PB_CL_TIMER]),
      .timer_ctx_op_ready        (pb_client_ready[PB_CL_TIMER]),
      .timer_ctx_op              (pb_client_op[PB_CL_TIMER]),
      .timer_pool_count          (timer_pool_count),
      .timer_init_done           (timer_init_done)
  );

  // Completion writer
  gdr_completion u_completion (
      .clk                       (clk),
      .rst_n                     (engine_rst_n),
      .cpl_init_done             (cpl_init_done),
      .rspseq_cpl_req_valid      (rspseq_cpl_req_valid),
      .rspseq_cpl_req_ready      (rspseq_cpl_req_ready),
      .rspseq_cpl_req            (rspseq_cpl_req),
      .retx_cpl_req_valid        (retx_cpl_req_valid),
      .retx_cpl_req_ready        (retx_cpl_req_ready),
      .retx_cpl_req              (retx_cpl_req),
      .db_cpl_cq_valid           (db_cpl_cq_valid),
      .db_cpl_cq_ready           (db_cpl_cq_ready),
      .db_cpl_cq                 (db_cpl_cq),
      .place_done_ticket         (place_done_ticket),
      .cpl_dma_wr_req_valid      (client_dma_wr_req_valid[DMA_CPL]),
      .cpl_dma_wr_req_ready      (client_dma_wr_req_ready[DMA_CPL]),
      .cpl_dma_wr_req            (client_dma_wr_req[DMA_CPL]),
      .cpl_dma_wr_data_valid     (client_dma_wr_data_valid[DMA_CPL]),
      .cpl_dma_wr_data_ready     (client_dma_wr_data_ready[DMA_CPL]),
      .cpl_dma_wr_data           (client_dma_wr_data[DMA_CPL]),
      .dma_cpl_wr_done_valid     (dma_client_wr_done_valid[DMA_CPL]),
      .dma_cpl_wr_done_err       (dma_client_wr_done_err[DMA_CPL]),
      .regs_cpl_cq_wr_valid      (regs_cpl_cq_wr_valid),
      .regs_cpl_cq_wr_ready      (regs_cpl_cq_wr_ready),
      .regs_cpl_cq_wr_index      (regs_cpl_cq_wr_index),
      .regs_cpl_cq_wr_data       (regs_cpl_cq_wr_data),
      .regs_cpl_cq_rd_valid      (regs_cpl_cq_rd_valid),
      .regs_cpl_cq_rd_ready      (regs_cpl_cq_rd_ready),
      .regs_cpl_cq_rd_index      (regs_cpl_cq_rd_index),
      .cpl_regs_cq_rd_data_valid (cpl_regs_cq_rd_data_valid),
      .cpl_regs_cq_rd_data       (cpl_regs_cq_rd_data),
      .regs_cpl_msi_wr_valid     (regs_cpl_msi_wr_valid),
      .regs_cpl_msi_wr_ready     (regs_cpl_msi_wr_ready),
      .regs_cpl_msi_wr_index     (regs_cpl_msi_wr_index),
      .regs_cpl_msi_wr_data      (regs_cpl_msi_wr_data),
      .regs_cpl_msi_rd_valid     (regs_cpl_msi_rd_valid),
      .regs_cpl_msi_rd_ready     (regs_cpl_msi_rd_ready),
      .regs_cpl_msi_rd_index     (regs_cpl_msi_rd_index),
      .cpl_regs_msi_rd_data_valid(cpl_regs_msi_rd_data_valid),
      .cpl_regs_msi_rd_data      (cpl_regs_msi_rd_data),
      .regs_cpl_err_valid        (regs_cpl_err_valid),
      .regs_cpl_err_ready        (regs_cpl_err_ready),
      .regs_cpl_err_vector       (regs_cpl_err_vector),
      .cpl_regs_dma_err          (cpl_regs_dma_err),
      .cpl_regs_cq_overflow      (cpl_regs_cq_overflow)
  );

endmodule
