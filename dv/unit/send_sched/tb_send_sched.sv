// Send scheduler testbench

module tb_send_sched;

  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_read_req_pkg::*;

  localparam int QPS = 256;
  localparam int RANDOM_QPS = 40;
  localparam int MISS_ENTRIES = 16;
  localparam int FILL_LATENCY = 450;
  localparam int ISSUE_TO_EXEC = 4;
  localparam int WATCHDOG_CYCLES = 600_000;
  localparam int XLATE_LATENCY = 3;
  localparam int CONFIRM_LATENCY = 3;
  localparam int RING_LOG = 5;
  localparam int RING = 1 << RING_LOG;
  localparam int RANDOM_WQES = 600;
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [7:0] FAULT_XLATE = 8'hee;
  localparam logic [7:0] FAULT_DMA = 8'hed;

  // Expected packet
  typedef struct {
    int           qp;
    logic [7:0]   opcode;
    logic         ack_req;
    logic         solicited;
    logic [23:0]  psn;
    int           pay_len;
    logic         is_inline;
    logic [255:0] inline_payload;
    logic [63:0]  vaddr;
    logic [63:0]  raddr;
    logic [31:0]  rkey;
    logic [31:0]  msg_len;
    logic [31:0]  imm;
    logic [15:0]  wqe_index;
    logic [31:0]  msg_offset;
    logic [7:0]   wqe_op;
    bit           rd;
    bit           rereq;
    logic [31:0]  rd_len;
    logic [31:0]  rd_offset;
    logic [31:0]  rd_start;
    logic [31:0]  tag;
    logic [23:0]  oldest;
    logic [31:0]  lkey;
    logic [63:0]  swap_add;
    logic [63:0]  compare;
    bit           confirmed;
    bit           keep;
    bit           acked;
    int           fault;
  } packet_t;

  typedef struct {
    logic [63:0] addr;
    int          len;
    longint      due;
  } read_t;

  typedef struct {
    gdr_pb_op_t op;
    longint     due;
  } pipe_op_t;

  typedef struct {
    logic [63:0] paddr;
    longint      due;
  } xlate_t;

  typedef struct {
    logic [7:0] tag;
    logic       keep;
    longint     due;
  } confirm_t;

  logic   clk;
  longint cycle;
  logic   rst_n;
  logic   init_done;

  // Doorbell AXI
  logic db_axi_awvalid, db_axi_awready;
  logic [ 3:0] db_axi_awid;
  logic [23:0] db_axi_awaddr;
  logic [ 7:0] db_axi_awlen;
  logic [ 2:0] db_axi_awsize;
  logic [ 1:0] db_axi_awburst;
  logic db_axi_wvalid, db_axi_wready;
  logic [DATA_W-1:0] db_axi_wdata;
  logic [KEEP_W-1:0] db_axi_wstrb;
  logic db_axi_wlast;
  logic db_axi_bvalid, db_axi_bready;
  logic [3:0] db_axi_bid;
  logic [1:0] db_axi_bresp;
  logic db_axi_arvalid, db_axi_arready;
  logic [ 3:0] db_axi_arid;
  logic [23:0] db_axi_araddr;
  logic [ 7:0] db_axi_arlen;
  logic [ 2:0] db_axi_arsize;
  logic [ 1:0] db_axi_arburst;
  logic db_axi_rvalid, db_axi_rready;
  logic [3:0] db_axi_rid;
  logic [DATA_W-1:0] db_axi_rdata;
  logic [1:0] db_axi_rresp;
  logic db_axi_rlast;
  logic db_sched_sq_valid, db_sched_sq_ready;
  gdr_sq_db_t db_sched_sq;
  logic db_cpl_cq_valid, db_cpl_cq_ready;
  gdr_cq_db_t db_cpl_cq;
  logic db_ctx_rq_valid, db_ctx_rq_ready;
  gdr_pa_op_t db_ctx_rq;

  // Scheduler
  logic [TICK_W-1:0] regs_tick_count;
  logic sched_enable;
  logic rdreq_sched_alloc_valid;
  logic [RTAG_W-1:0] rdreq_sched_alloc_tag;
  logic sched_rdreq_alloc_valid;
  ort_alloc_t sched_rdreq_alloc;
  logic sched_rdreq_target_valid;
  ort_target_t sched_rdreq_target;
  logic rdreq_sched_range_valid, rdreq_sched_range_ready;
  ort_range_t rdreq_sched_range;
  logic [RTAG_W-1:0] sched_rdreq_open_tag;
  logic rdreq_sched_open;
  logic sched_rdreq_check_valid;
  logic [RTAG_W-1:0] sched_rdreq_check_tag;
  logic [31:0] sched_rdreq_check_offset;
  logic [RTAG_W-1:0] closed_tag;
  logic closed_valid;
  logic timer_sched_alloc_valid;
  logic [TMR_W-1:0] timer_sched_alloc_handle;
  logic sched_timer_alloc_valid;
  logic [QPN_W-1:0] sched_timer_alloc_qpn;
  logic [TICK_W-1:0] sched_timer_alloc_deadline;
  logic sched_ctx_op_valid, sched_ctx_op_ready;
  gdr_pb_op_t sched_ctx_op;
  logic sched_ctx_db_valid, sched_ctx_db_ready;
  gdr_pb_op_t sched_ctx_db;
  logic ctx_exec_b_valid;
  gdr_pb_exec_t ctx_exec_b;
  gdr_req_t sched_ctx_req_next;
  logic sched_ctx_exec_ready;
  logic ctx_sched_wb_valid;
  logic [SLOT_W-1:0] ctx_sched_wb_slot;
  logic [QPN_W-1:0] ctx_sched_wb_qpn;
  gdr_req_t ctx_sched_wb_req;
  logic sched_ctx_pin_valid;
  logic [SLOT_W-1:0] sched_ctx_pin_slot;
  logic sched_ctx_pin_set;
  logic ctx_sched_evict_req_valid, ctx_sched_evict_req_ready;
  logic [SLOT_W-1:0] ctx_sched_evict_req_slot;
  logic ctx_sched_slot_valid;
  logic [SLOT_W-1:0] ctx_sched_slot;
  logic ctx_sched_slot_owned;
  logic [QPN_W-1:0] ctx_sched_slot_qpn;
  logic retx_sched_job_valid, retx_sched_job_ready;
  logic retx_sched_push_valid;
  logic retx_job_announced;
  logic hold_push_valid;
  logic [QPN_W-1:0] hold_push_qpn;
  logic [ORDER_SEQ_W-1:0] sched_retx_push_seq;
  logic rdreq_sched_hold_done_valid;
  logic [ORDER_SEQ_W-1:0] rdreq_sched_hold_done_seq;
  gdr_tx_job_t retx_sched_job;
  logic retx_sched_confirm_valid;
  logic [CONFIRM_TAG_W-1:0] retx_sched_confirm_tag;
  logic retx_sched_confirm_keep;
  logic retx_sched_acked_valid;
  logic [QPN_W-1:0] retx_sched_acked_qpn;
  logic [PSN_W-1:0] retx_sched_acked_psn;
  logic [SACK_RANGES-1:0] retx_sched_marks_valid = '0;
  gdr_sack_range_t [SACK_RANGES-1:0] retx_sched_marks = '0;

  // SACK range a directed step asks the retransmission unit to broadcast
  bit mark_request = 1'b0;
  int mark_request_qp;
  logic [23:0] mark_request_psn;
  logic sched_retx_err_valid, sched_retx_err_ready;
  gdr_err_event_t sched_retx_err;
  logic sched_dma_wqe_rd_req_valid, sched_dma_wqe_rd_req_ready;
  gdr_dma_req_t sched_dma_wqe_rd_req;
  logic dma_sched_wqe_rd_data_valid;
  gdr_dma_rdata_t dma_sched_wqe_rd_data;
  logic sched_dma_txpay_rd_req_valid, sched_dma_txpay_rd_req_ready;
  gdr_dma_req_t sched_dma_txpay_rd_req;
  logic dma_sched_txpay_rd_data_valid;
  gdr_dma_rdata_t dma_sched_txpay_rd_data;
  logic sched_mpt_xlate_req_valid, sched_mpt_xlate_req_ready;
  gdr_xlate_req_t sched_mpt_xlate_req;
  logic mpt_sched_xlate_rsp_valid;
  gdr_xlate_rsp_t mpt_sched_xlate_rsp;
  logic txbuf_sched_alloc_valid;
  logic [CELL_W-1:0] txbuf_sched_alloc_cell;
  logic sched_txbuf_alloc_ready;
  logic sched_txbuf_wr_valid;
  logic [CELL_W-1:0] sched_txbuf_wr_cell;
  logic [DATA_W-1:0] sched_txbuf_wr_data;
  logic sched_txbuf_link_valid;
  logic [CELL_W-1:0] sched_txbuf_link_cell;
  logic [CELL_W-1:0] sched_txbuf_link_next;
  logic [CELL_W:0] txbuf_sched_free_count;
  logic sched_txbuf_free_valid, sched_txbuf_free_ready;
  logic [CELL_W-1:0] sched_txbuf_free_cell;
  logic sched_framer_new_valid, sched_framer_new_ready;
  gdr_tx_desc_t sched_framer_new;
  logic sched_framer_retx_valid, sched_framer_retx_ready;
  gdr_tx_desc_t sched_framer_retx;

  // Bench state
  int passed;
  int failed;
  int ready_percent;
  int framer_gap;
  longint framer_next;
  int retx_ready_percent;
  bit confirm_keep_all;
  int dma_latency;
  bit random_phase;
  gdr_cfg_t cfg[QPS];
  gdr_req_t req[QPS];
  logic [15:0] posted[QPS];
  logic [23:0] psn_next[QPS];
  logic [23:0] acked_to[QPS];
  packet_t expect_new[QPS][$];
  int sent_count[QPS];
  packet_t sent[QPS][$];
  packet_t expect_err[QPS][$];
  int retx_turns_left[QPS];
  int retx_turns;
  int fetch_fault_qp;
  int fetch_faults;
  longint buffer_full_cycles;
  bit measuring;
  longint bytes_measured;
  longint t_first;
  longint t_last;
  int errors_seen;
  packet_t expect_retx[$];
  logic [DATA_W-1:0] wqe_mem[longint];
  logic [DATA_W-1:0] db_records[$];
  logic [23:0] db_addrs[$];
  int db_lens[$];
  int w_left;
  gdr_cq_db_t expect_cq[$];
  logic [31:0] expect_rq[$];
  int b_expected;
  read_t wqe_reads[$];
  read_t pay_reads[$];
  int wqe_beat;
  int pay_beat;
  xlate_t xlates[$];
  pipe_op_t pipe[$];
  gdr_pb_op_t client_ops[$];
  confirm_t confirms[$];
  int confirm_ops;
  logic wb_pending;
  logic [SLOT_W-1:0] wb_slot_next;
  logic [QPN_W-1:0] wb_qpn_next;
  gdr_req_t wb_req_next;
  int exec_qp;
  gdr_pb_op_t exec_op;
  logic [DATA_W-1:0] cells[CELLS];
  logic [CELL_W-1:0] links[CELLS];
  int free_list[$];
  bit cell_free[CELLS];
  int packets_new;
  int packets_retx;
  int retx_jobs;
  int retx_acked_dropped;

  // Context cache model: an operation for a QP whose line is not cached waits for a fill,
  // at most MISS_ENTRIES fills run at once, and parked operations replay in order
  bit miss_model;
  bit framer_hold;
  bit cached[QPS];
  longint fill_due[QPS];
  gdr_pb_op_t parked[QPS][$];
  gdr_pb_op_t replay[$];
  int replay_left[QPS];
  int fills;

  // Slots given to other QPs than the fixed map names, and the scheduler's pins as the cache
  // holds them
  int slot_moved[QPS];
  bit cache_pin[SLOTS];

  // Request table model: an entry offered most cycles, the targets expected by entry
  int rdreq_percent;

  // Request table: every tag is open but the one a case closes
  assign rdreq_sched_open = !(closed_valid && (sched_rdreq_open_tag == closed_tag));

  // No range finds its first response arrived
  logic unused_check;
  assign unused_check = ^{sched_rdreq_check_valid, sched_rdreq_check_tag, sched_rdreq_check_offset};
  logic [13:0] rdreq_next_tag;
  int rd_allocs;
  int rd_targets;
  int rd_refusals;
  bit target_expected[64];
  ort_target_t target_expect[64];

  // Timer wheel model
  int timer_percent;
  int timer_gap;
  logic [TMR_W-1:0] timer_next_handle;
  int timer_takes;
  int timer_refusals;
  int deadline_kept;

  // Latency probes
  longint t_db_take;
  longint t_db_op;
  longint t_exec_db;
  longint t_send_op;
  longint t_exec_send;
  longint t_desc;
  longint t_wb;
  bit probe;

  tb_clock #(
      .NAME           ("tb_send_sched"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  gdr_doorbell u_doorbell (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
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
      .db_ctx_rq_valid  (db_ctx_rq_valid),
      .db_ctx_rq_ready  (db_ctx_rq_ready),
      .db_ctx_rq        (db_ctx_rq)
  );

  gdr_send_sched #(
      .ISSUE_TO_EXEC(ISSUE_TO_EXEC)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .init_done                    (init_done),
      .regs_tick_count              (regs_tick_count),
      .regs_sched_enable            (sched_enable),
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
      .rdreq_sched_check_have       (1'b0),
      .db_sched_sq_valid            (db_sched_sq_valid),
      .db_sched_sq_ready            (db_sched_sq_ready),
      .db_sched_sq                  (db_sched_sq),
      .sched_ctx_op_valid           (sched_ctx_op_valid),
      .sched_ctx_op_ready           (sched_ctx_op_ready),
      .sched_ctx_op                 (sched_ctx_op),
      .sched_ctx_db_valid           (sched_ctx_db_valid),
      .sched_ctx_db_ready           (sched_ctx_db_ready),
      .sched_ctx_db                 (sched_ctx_db),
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
      .retx_sched_push_hold         (hold_push_valid),
      .retx_sched_push_qpn          (hold_push_valid ? hold_push_qpn : retx_sched_job.qpn),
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
      .sched_dma_wqe_rd_req_valid   (sched_dma_wqe_rd_req_valid),
      .sched_dma_wqe_rd_req_ready   (sched_dma_wqe_rd_req_ready),
      .sched_dma_wqe_rd_req         (sched_dma_wqe_rd_req),
      .dma_sched_wqe_rd_data_valid  (dma_sched_wqe_rd_data_valid),
      .dma_sched_wqe_rd_data        (dma_sched_wqe_rd_data),
      .sched_dma_txpay_rd_req_valid (sched_dma_txpay_rd_req_valid),
      .sched_dma_txpay_rd_req_ready (sched_dma_txpay_rd_req_ready),
      .sched_dma_txpay_rd_req       (sched_dma_txpay_rd_req),
      .dma_sched_txpay_rd_data_valid(dma_sched_txpay_rd_data_valid),
      .dma_sched_txpay_rd_data      (dma_sched_txpay_rd_data),
      .sched_mpt_xlate_req_valid    (sched_mpt_xlate_req_valid),
      .sched_mpt_xlate_req_ready    (sched_mpt_xlate_req_ready),
      .sched_mpt_xlate_req          (sched_mpt_xlate_req),
      .mpt_sched_xlate_rsp_valid    (mpt_sched_xlate_rsp_valid),
      .mpt_sched_xlate_rsp          (mpt_sched_xlate_rsp),
      .txbuf_sched_alloc_valid      (txbuf_sched_alloc_valid),
      .txbuf_sched_alloc_cell       (txbuf_sched_alloc_cell),
      .sched_txbuf_alloc_ready      (sched_txbuf_alloc_ready),
      .sched_txbuf_wr_valid         (sched_txbuf_wr_valid),
      .sched_txbuf_wr_cell          (sched_txbuf_wr_cell),
      .sched_txbuf_wr_data          (sched_txbuf_wr_data),
      .sched_txbuf_link_valid       (sched_txbuf_link_valid),
      .sched_txbuf_link_cell        (sched_txbuf_link_cell),
      .sched_txbuf_link_next        (sched_txbuf_link_next),
      .txbuf_sched_free_count       (txbuf_sched_free_count),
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

  // Reference functions of the bench
  function automatic logic [SLOT_W-1:0] slot_of(int qp);
    if (slot_moved[qp] >= 0) return SLOT_W'(slot_moved[qp]);
    return SLOT_W'((qp * 173 + 5) % SLOTS);
  endfunction

  function automatic logic [QPN_W-1:0] qpn_of(int qp);
    return QPN_W'(16'h0100 + qp * 7);
  endfunction

  function automatic int qp_of_qpn(logic [QPN_W-1:0] qpn);
    for (int q = 0; q < QPS; q++) if (qpn_of(q) == qpn) return q;
    return -1;
  endfunction

  function automatic logic [63:0] xlate(logic [63:0] vaddr);
    return {vaddr[63:12] ^ 52'h5a5a5, vaddr[11:0]};
  endfunction

  function automatic logic [7:0] mem_byte(logic [63:0] paddr);
    logic [63:0] h;
    h = paddr * 64'h9e37_79b9_7f4a_7c15;
    return h[47:40] ^ paddr[7:0];
  endfunction

  function automatic int mtu_of(int qp);
    return (cfg[qp].mtu == MTU_1K) ? 1024 : (cfg[qp].mtu == MTU_2K) ? 2048 : 4096;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("tb_send_sched: FAIL %s at cycle %0d", what, cycle);
    end
  endtask

  // Post WQEs of one QP and queue the doorbell record
  task automatic post(int qp, int count, bit try_inline, int inline_len = -1, int fault = 0,
                      int fixed_len = -1);
    gdr_send_wqe_t wqe;
    logic [63:0] ring_addr;
    bit inline_db;
    int mtu;
    int len;
    int packets;
    logic [23:0] addr;
    mtu = mtu_of(qp);
    inline_db = 1'b0;
    for (int w = 0; w < count; w++) begin
      wqe = '0;
      wqe.opcode = ($urandom_range(0, 1) == 0) ? WQE_WRITE : WQE_WRITE_IMM;
      wqe.index = posted[qp];
      wqe.signaled = 1'b1;
      wqe.solicited = 1'($urandom_range(0, 1));
      wqe.fence = random_phase && ($urandom_range(0, 9) == 0);
      inline_db = (w == count - 1) &&
          ((inline_len >= 0) || (try_inline && ($urandom_range(0, 1) == 1)));
      case ($urandom_range(
          0, 5
      ))
        0: len = 0;
        1: len = $urandom_range(1, 32);
        2: len = $urandom_range(33, 700);
        3: len = $urandom_range(700, 3 * mtu);
        4: len = mtu * $urandom_range(1, 3);
        default: len = $urandom_range(1, 9000);
      endcase
      if (inline_db) len = (inline_len >= 0) ? inline_len : $urandom_range(0, 32);
      if (fault != 0) begin
        inline_db = 1'b0;
        len = 100;
      end
      if (fixed_len >= 0) len = fixed_len;
      wqe.inline_data = inline_db;
      wqe.len = 32'(len);
      wqe.laddr = {
        24'h0, (fault == 1) ? FAULT_XLATE : (fault == 2) ? FAULT_DMA : 8'h01, 8'(qp), 24'($urandom)
      };
      wqe.raddr = {$urandom, $urandom};
      wqe.rkey = $urandom;
      wqe.lkey = $urandom;
      wqe.imm = $urandom;
      if (inline_db) begin
        for (int b = 0; b < INLINE_BYTES; b++) wqe[256+b*8+:8] = 8'($urandom);
      end
      ring_addr = cfg[qp].sq_base + 64'((posted[qp] & 16'(RING - 1)) * 64);
      wqe_mem[longint'(ring_addr>>6)] = DATA_W'(wqe);

      // Expected packets, from the message and the MTU
      packets = (len == 0) ? 1 : (len + mtu - 1) / mtu;
      for (int k = 0; k < packets; k++) begin
        packet_t p;
        bit first;
        bit last;
        first = (k == 0);
        last = (k == packets - 1);
        p.qp = qp;
        p.wqe_op = wqe.opcode;
        if (first && last) p.opcode = (wqe.opcode == WQE_WRITE_IMM) ? 8'h0B : 8'h0A;
        else if (first) p.opcode = 8'h06;
        else if (last) p.opcode = (wqe.opcode == WQE_WRITE_IMM) ? 8'h09 : 8'h08;
        else p.opcode = 8'h07;
        p.ack_req = last;
        p.solicited = last && wqe.solicited && (wqe.opcode == WQE_WRITE_IMM);
        p.psn = psn_next[qp];
        psn_next[qp] = psn_next[qp] + 1;
        p.pay_len = last ? len - k * mtu : mtu;
        p.is_inline = inline_db;
        p.inline_payload = wqe[511:256];
        p.vaddr = wqe.laddr + 64'(k * mtu);
        p.raddr = wqe.raddr + 64'(k * mtu);
        p.rkey = wqe.rkey;
        p.msg_len = wqe.len;
        p.imm = wqe.imm;
        p.wqe_index = posted[qp];
        p.msg_offset = 32'(k * mtu);
        p.confirmed = 0;
        p.keep = 0;
        p.fault = fault;
        expect_new[qp].push_back(p);
      end
      posted[qp] = posted[qp] + 1;
    end

    // Doorbell record: the WQE itself, or the new producer index
    addr = {inline_db ? DB_SQ_INLINE : DB_SQ, qpn_of(qp), 6'd0};
    db_lens.push_back(1);
    db_addrs.push_back(addr);
    db_records.push_back(inline_db ? DATA_W'(wqe) : DATA_W'(posted[qp]));
  endtask

  // Expected payload byte of a packet
  function automatic logic [7:0] payload_byte(packet_t p, int i);
    if (p.is_inline) return p.inline_payload[i*8+:8];
    return mem_byte(xlate(p.vaddr + 64'(i)));
  endfunction

  // Compare a descriptor and its cells with the expected packet, then free the cells
  task automatic take_packet(gdr_tx_desc_t d, packet_t p, string what);
    int cell_at;
    int ok;
    check(d.qpn == qpn_of(p.qp), {what, " qpn"});
    check(d.opcode == p.opcode, $sformatf(
          "%s opcode %02x expected %02x psn %06x", what, d.opcode, p.opcode, p.psn));
    check(d.psn == p.psn, $sformatf("%s psn %06x expected %06x", what, d.psn, p.psn));
    check(d.ack_req == p.ack_req, {what, " ack request"});
    check(d.solicited == p.solicited, {what, " solicited"});
    check(32'(d.pay_len) == 32'(p.pay_len), $sformatf(
          "%s payload length %0d expected %0d", what, d.pay_len, p.pay_len));
    if (p.opcode == OP_READ_REQ) begin
      check(d.ext.read_req.raddr == p.raddr, $sformatf(
            "%s READ address %x expected %x", what, d.ext.read_req.raddr, p.raddr));
      check(d.ext.read_req.rkey == p.rkey, {what, " READ rkey"});
      check(d.ext.read_req.len == p.rd_len, $sformatf(
            "%s READ length %0d expected %0d", what, d.ext.read_req.len, p.rd_len));
      check(d.ext.read_req.tag == p.tag, $sformatf(
            "%s READ tag %x expected %x", what, d.ext.read_req.tag, p.tag));
      check(d.ext.read_req.offset == p.rd_offset, {what, " READ offset"});
    end else if (p.rd) begin
      check(d.ext.atomic.raddr == p.raddr, {what, " atomic address"});
      check(d.ext.atomic.rkey == p.rkey, {what, " atomic rkey"});
      check(d.ext.atomic.tag == p.tag, $sformatf(
            "%s atomic tag %x expected %x", what, d.ext.atomic.tag, p.tag));
      check(d.ext.atomic.swap_add == p.swap_add, {what, " swap or add value"});
      check(d.ext.atomic.compare == p.compare, {what, " compare value"});
    end else begin
      check(d.ext.write.raddr == p.raddr, {what, " remote address"});
      check(d.ext.write.rkey == p.rkey, {what, " rkey"});
      check(d.ext.write.msg_len == p.msg_len, {what, " message length"});
      check(!gdr_op_has_imm(d.opcode) || (d.ext.write.imm == p.imm), {what, " immediate"});
    end
    check(!p.rd || (d.oldest_psn == p.oldest), $sformatf(
          "%s oldest PSN %06x expected %06x", what, d.oldest_psn, p.oldest));
    check(d.peer.dst_qpn == cfg[p.qp].remote_qpn[23:0], {what, " peer"});
    ok = 1;
    cell_at = int'(d.head_cell);
    for (int i = 0; i < p.pay_len; i++) begin
      if ((i > 0) && (i % 64 == 0)) cell_at = int'(links[cell_at]);
      if ((ok == 1) && (cells[cell_at][(i%64)*8+:8] !== payload_byte(p, i))) begin
        ok = 0;
        if (failed < 10) begin
          $display("tb_send_sched: byte %0d of psn %06x is %02x, expected %02x (vaddr %x)", i,
                   p.psn, cells[cell_at][(i%64)*8+:8], payload_byte(p, i), p.vaddr);
        end
      end
    end
    check(ok == 1, $sformatf("%s payload of psn %06x length %0d", what, p.psn, p.pay_len));
    cell_at = int'(d.head_cell);
    for (int c = 0; c < (p.pay_len + 63) / 64; c++) begin
      check(!cell_free[cell_at], {what, " cell_at in use"});
      cell_free[cell_at] = 1;
      free_list.push_back(cell_at);
      cell_at = int'(links[cell_at]);
    end
  endtask

  // Keep the scheduler's pins as the cache's victim choice sees them
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOTS; i++) cache_pin[i] <= 1'b0;
    end else if (sched_ctx_pin_valid) begin
      cache_pin[sched_ctx_pin_slot] <= sched_ctx_pin_set;
    end
  end

  // Count the cycles with no free WQE buffer entry
  always @(posedge clk) begin
    if (rst_n && (u_dut.u_buf.avail == '0)) buffer_full_cycles++;
  end

  // One clock of every model, in a fixed order
  always @(posedge clk) begin
    if (!rst_n) begin
      db_axi_awvalid <= 1'b0;
      db_axi_wvalid <= 1'b0;
      db_axi_arvalid <= 1'b0;
      ctx_exec_b_valid <= 1'b0;
      sched_ctx_op_ready <= 1'b0;
      sched_ctx_db_ready <= 1'b0;
      ctx_sched_wb_valid <= 1'b0;
      dma_sched_wqe_rd_data_valid <= 1'b0;
      dma_sched_txpay_rd_data_valid <= 1'b0;
      mpt_sched_xlate_rsp_valid <= 1'b0;
      retx_sched_confirm_valid <= 1'b0;
      retx_sched_acked_valid <= 1'b0;
      retx_sched_job_valid <= 1'b0;
      timer_sched_alloc_valid <= 1'b0;
      rdreq_sched_alloc_valid <= 1'b0;
      rdreq_sched_range_valid <= 1'b0;
      hold_push_valid <= 1'b0;
      rdreq_sched_hold_done_valid <= 1'b0;
    end else begin
      step_doorbells();
      step_pipeline();
      step_memory();
      step_buffer();
      step_framer();
      step_retx();
      step_timer();
      step_rdreq();
    end
    regs_tick_count <= 32'(cycle / 4);
  end

  // Doorbell AXI master: one record per burst, or two-record bursts to one QP
  task automatic step_doorbells();
    if (db_axi_awvalid && db_axi_awready) begin
      db_axi_awvalid <= 1'b0;
    end

    // W beats follow their AW; a burst carries one or more consecutive records
    if (db_axi_wvalid && db_axi_wready) begin
      if (probe && (t_db_take == 0)) t_db_take = cycle;
      if (w_left == 0) begin
        db_axi_wvalid <= 1'b0;
      end else begin
        db_axi_wdata <= db_records.pop_front();
        db_axi_wlast <= (w_left == 1);
        w_left--;
      end
    end
    if (!db_axi_awvalid && !db_axi_wvalid && (db_records.size() != 0) && ($urandom_range(
            0, 99
        ) < ready_percent)) begin
      int beats;
      beats = db_lens.pop_front();
      db_axi_awvalid <= 1'b1;
      db_axi_awid <= 4'($urandom);
      db_axi_awaddr <= db_addrs.pop_front();
      db_axi_awlen <= 8'(beats - 1);
      db_axi_awsize <= 3'd6;
      db_axi_awburst <= AXI_INCR;
      db_axi_wvalid <= 1'b1;
      db_axi_wdata <= db_records.pop_front();
      db_axi_wstrb <= '1;
      db_axi_wlast <= (beats == 1);
      w_left = beats - 1;
      b_expected++;
    end
    db_axi_bready <= ($urandom_range(0, 99) < ready_percent);
    if (db_axi_bvalid && db_axi_bready) begin
      check(db_axi_bresp == 2'b00, "doorbell write response");
      b_expected--;
    end

    // Completion and receive doorbells are checked in order
    db_cpl_cq_ready <= ($urandom_range(0, 99) < ready_percent);
    if (db_cpl_cq_valid && db_cpl_cq_ready) begin
      gdr_cq_db_t e;
      e = expect_cq.pop_front();
      check(db_cpl_cq == e, "completion-queue doorbell");
    end
    db_ctx_rq_ready <= ($urandom_range(0, 99) < ready_percent);
    if (db_ctx_rq_valid && db_ctx_rq_ready) begin
      check(
          (db_ctx_rq.kind == PA_RQ_DB) && ({db_ctx_rq.qpn, db_ctx_rq.aux[15:0]} == expect_rq.pop_front()),
          "receive doorbell");
    end

    // Reads return zeros
    if (db_axi_arvalid && db_axi_arready) begin
      db_axi_arvalid <= 1'b0;
    end else if (!db_axi_arvalid && ($urandom_range(0, 499) == 0)) begin
      db_axi_arvalid <= 1'b1;
      db_axi_arid <= 4'($urandom);
      db_axi_araddr <= 24'($urandom) & 24'hffffc0;
      db_axi_arlen <= 8'($urandom_range(0, 3));
      db_axi_arsize <= 3'd6;
      db_axi_arburst <= AXI_INCR;
    end
    db_axi_rready <= 1'b1;
    if (db_axi_rvalid) check((db_axi_rdata == '0) && (db_axi_rresp == 2'b00), "doorbell read");
  endtask

  // Kinds that the scheduler's execute stage writes its queues for
  function automatic bit sched_kind(gdr_pb_kind_e kind);
    return (kind == PB_SEND) || (kind == PB_SQ_DB);
  endfunction

  function automatic bit client_taken();
    return (sched_ctx_op_valid && sched_ctx_op_ready) || (sched_ctx_db_valid && sched_ctx_db_ready);
  endfunction

  // Issue a client op, or park it while its context is filled when misses are modelled
  task automatic take_client_op(gdr_pb_op_t op);
    pipe_op_t p;
    int q;
    p.op = op;
    p.due = cycle + ISSUE_TO_EXEC;
    q = qp_of_qpn(op.qpn);
    if (!miss_model || (q < 0) || (cached[q] && (replay_left[q] == 0))) begin
      pipe.push_back(p);
    end else if (cached[q]) begin
      replay.push_back(p.op);
      replay_left[q]++;
    end else begin
      parked[q].push_back(p.op);
      if (fill_due[q] == 0) begin
        fill_due[q] = cycle + FILL_LATENCY;
        fills++;
      end
    end
  endtask

  // Context pipeline B: client ops, a fixed issue-to-execute delay, write-back a cycle later
  task automatic step_pipeline();
    gdr_req_t next;
    int q;

    // Mark retransmissions covered by the broadcast the scheduler sees in this cycle
    if (retx_sched_acked_valid) mark_acked(qp_of_qpn(retx_sched_acked_qpn), retx_sched_acked_psn);
    if (retx_sched_marks_valid != '0) begin
      mark_psn(qp_of_qpn(retx_sched_acked_qpn), retx_sched_marks[SACK_RANGES-1].start);
    end

    // Broadcast a requested SACK range in a cycle without an ACK
    retx_sched_marks_valid <= '0;
    if (mark_request && !(ctx_exec_b_valid && exec_op.kind == PB_RX)) begin
      retx_sched_marks_valid <= SACK_RANGES'(1) << (SACK_RANGES - 1);
      retx_sched_marks[SACK_RANGES-1].start <= mark_request_psn;
      retx_sched_marks[SACK_RANGES-1].len_m1 <= '0;
      retx_sched_acked_qpn <= qpn_of(mark_request_qp);
      mark_request = 1'b0;
    end

    // Finish the operation shown in the last cycle
    ctx_sched_wb_valid <= 1'b0;
    retx_sched_acked_valid <= 1'b0;
    if (ctx_exec_b_valid) begin
      q = exec_qp;
      next = req[q];
      if (exec_op.kind != PB_SEND) check(!sched_timer_alloc_valid, "timer taken by a send only");
      if (exec_op.kind != PB_SEND) check(!sched_rdreq_alloc_valid, "entry taken by a send only");
      unique case (exec_op.kind)
        PB_SEND: begin
          check_rd_alloc(q, sched_ctx_req_next);
          check_send_req(q, sched_ctx_req_next);
          next = sched_ctx_req_next;
        end
        PB_SQ_DB: next = sched_ctx_req_next;
        PB_RX: begin
          if (exec_op.aux[1]) begin
            next.oldest_psn = exec_op.aux[31:8];
            next.acked_psn  = exec_op.aux[31:8];
          end else if (exec_op.aux[0]) begin
            next.retx_active   = 1'b1;
            retx_turns_left[q] = 3;
          end else begin
            next.oldest_psn  = next.next_psn;
            next.acked_psn   = next.next_psn;
            if (next.acked_psn != req[q].acked_psn) begin
              retx_sched_acked_valid <= 1'b1;
              retx_sched_acked_qpn   <= qpn_of(q);
              retx_sched_acked_psn   <= next.acked_psn;
            end
            next.outstanding = 1'b0;
            // An idle QP may lose its timer entry at the next expiry
            if ($urandom_range(0, 1) == 0) next.timer_valid = 1'b0;
          end
        end
        PB_ERROR: next.error = 1'b1;
        PB_RETX: begin
          check(next.retx_active && (exec_op.aux[SLOT_W-1:0] == slot_of(q)), "retransmission turn");
          retx_turns++;
          if (retx_turns_left[q] > 0) retx_turns_left[q]--;
          if (retx_turns_left[q] == 0) next.retx_active = 1'b0;
        end
        PB_CONFIRM: begin
          confirm_t c;
          logic keep;
          confirm_ops++;
          c.tag  = exec_op.aux[CONFIRM_TAG_LSB+:CONFIRM_TAG_W];
          c.keep = confirm_keep_all || ($urandom_range(0, 3) != 0);
          c.due  = cycle + CONFIRM_LATENCY;
          keep = c.keep;
          confirm_retx(q, exec_op.aux[23:0], keep);
          c.keep = keep;
          confirms.push_back(c);
        end
        default:  ;
      endcase
      if (exec_op.kind == PB_SEND) t_exec_send = (t_exec_send == 0) ? cycle : t_exec_send;
      if (exec_op.kind == PB_SQ_DB) t_exec_db = (t_exec_db == 0) ? cycle : t_exec_db;
      req[q] = next;
      ctx_sched_wb_valid <= 1'b1;
      ctx_sched_wb_slot  <= slot_of(q);
      ctx_sched_wb_qpn   <= qpn_of(q);
      ctx_sched_wb_req   <= next;
      if ((exec_op.kind == PB_RX) && probe) t_wb = cycle + 1;
    end

    // Client ops from the scheduler, parked while their context is filled when misses are
    // modelled
    if (sched_ctx_op_valid && sched_ctx_op_ready) take_client_op(sched_ctx_op);
    if (sched_ctx_db_valid && sched_ctx_db_ready) take_client_op(sched_ctx_db);

    // Finish fills and replay their parked operations in order, one a cycle
    if (miss_model) begin
      for (int f = 0; f < QPS; f++) begin
        if ((fill_due[f] != 0) && (fill_due[f] <= cycle)) begin
          fill_due[f] = 0;
          fills--;
          cached[f] = 1;
          while (parked[f].size() != 0) begin
            replay.push_back(parked[f].pop_front());
            replay_left[f]++;
          end
        end
      end
    end
    if (!client_taken() && (replay.size() != 0) && sched_ctx_exec_ready) begin
      pipe_op_t p;
      p.op  = replay.pop_front();
      p.due = cycle + ISSUE_TO_EXEC;
      replay_left[qp_of_qpn(p.op.qpn)]--;
      pipe.push_back(p);
    end
    if (sched_ctx_op_valid && probe) begin
      if ((sched_ctx_op.kind == PB_SEND) && (t_send_op == 0)) t_send_op = cycle;
    end
    if (sched_ctx_db_valid && probe && (t_db_op == 0)) t_db_op = cycle;
    if ((client_ops.size() != 0) && (!miss_model || ((replay.size() == 0) && !client_taken()))) begin
      pipe_op_t p;
      p.op  = client_ops.pop_front();
      p.due = cycle + ISSUE_TO_EXEC;
      pipe.push_back(p);
    end
    // One client op a cycle. An op held from this cycle waits only for the readies of its
    // kind, so a confirm never waits for the scheduler's own.
    begin
      bit open;
      bit op_go;
      bit db_go;
      open = ($urandom_range(0, 99) < ready_percent) && (client_ops.size() == 0) &&
          (replay.size() == 0) && (fills < MISS_ENTRIES - 2);
      op_go = open && (sched_ctx_exec_ready || (sched_ctx_op_valid && !sched_ctx_op_ready &&
                                                !sched_kind(sched_ctx_op.kind)));
      db_go = open && sched_ctx_exec_ready && !op_go;
      if ($urandom_range(0, 1) == 0) begin
        db_go = open && sched_ctx_exec_ready;
        op_go = op_go && !db_go;
      end
      sched_ctx_op_ready <= op_go;
      sched_ctx_db_ready <= db_go;
    end

    // Show the next operation at the execute stage
    ctx_exec_b_valid <= 1'b0;
    if ((pipe.size() != 0) && (pipe[0].due <= cycle)) begin
      pipe_op_t p;
      p = pipe.pop_front();
      q = qp_of_qpn(p.op.qpn);
      check(q >= 0, "operation for a known QP");
      exec_qp = q;
      exec_op = p.op;
      ctx_exec_b_valid <= 1'b1;
      ctx_exec_b.slot <= slot_of(q);
      ctx_exec_b.op <= p.op;
      ctx_exec_b.cfg <= cfg[q];
      ctx_exec_b.req <= req[q];
    end
  endtask

  // Check the timer, deadline and oldest-PSN fields of a PB_SEND against the REQ rules
  task automatic check_send_req(int q, gdr_req_t next);
    gdr_req_t now;
    bit sent_now;
    bit idle;
    bit take;
    logic [TICK_W-1:0] restart;
    logic [23:0] packets_before;
    now = req[q];
    sent_now = (next.next_psn != now.next_psn);
    idle = (now.oldest_psn == now.next_psn);
    take = sent_now && !now.timer_valid;
    restart = regs_tick_count + TICK_W'(cfg[q].timeout_ticks);
    packets_before = 24'(now.wqe_offset / 32'(mtu_of(q) * (head_is_rd(q) ? 256 : 1)));
    check(!sent_now || now.timer_valid || timer_sched_alloc_valid, "send only with a timer entry");
    check(sched_timer_alloc_valid == take, "timer entry taken by the first send without one");
    check(next.error == now.error, "a turn of a WRITE never sets the error flag");
    if (sent_now) begin
      check(next.outstanding, "send leaves packets outstanding");
      check(next.deadline == ((idle || take) ? restart : now.deadline), $sformatf(
            "deadline %0d expected %0d, idle %0d take %0d",
            next.deadline,
            (idle || take) ? restart : now.deadline,
            idle,
            take
            ));
      check(next.oldest_psn == now.oldest_psn, "oldest PSN kept");
      check(next.oldest_wqe == (idle ? now.sq_send : now.oldest_wqe), "oldest WQE");
      check(next.oldest_start == (idle ? now.next_psn - packets_before : now.oldest_start),
            "oldest start");
      if (!idle && !take) deadline_kept++;
    end else begin
      check(
          (next.deadline == now.deadline) && (next.oldest_wqe == now.oldest_wqe) &&
              (next.oldest_start == now.oldest_start),
          "refused turn leaves the deadline and oldest fields");
      if (!now.timer_valid && !timer_sched_alloc_valid) timer_refusals++;
    end
    if (take) begin
      check(sched_timer_alloc_qpn == qpn_of(q), "timer entry QPN");
      check(sched_timer_alloc_deadline == restart, "timer entry deadline");
      check(next.timer_valid && (next.timer == 16'(timer_sched_alloc_handle)), "timer entry held");
      timer_takes++;
    end else begin
      check((next.timer_valid == now.timer_valid) && (next.timer == now.timer), "timer entry kept");
    end
  endtask

  // Opcode of the WQE a QP sends next
  function automatic bit head_is_rd(int q);
    gdr_send_wqe_t wqe;
    logic [63:0] ring_addr;
    ring_addr = cfg[q].sq_base + 64'((req[q].sq_send & 16'(RING - 1)) * 64);
    wqe = gdr_send_wqe_t'(wqe_mem[longint'(ring_addr>>6)]);
    return (wqe.opcode >= WQE_READ) && (wqe.opcode <= WQE_FETCH_ADD);
  endfunction

  // A READ or atomic request takes the offered entry, with the fields of its expected packet
  task automatic check_rd_alloc(int q, gdr_req_t next);
    int at;
    bit sent_now;
    sent_now = (next.next_psn != req[q].next_psn);
    if (!sched_rdreq_alloc_valid) begin
      if (!sent_now && head_is_rd(q) && !rdreq_sched_alloc_valid) rd_refusals++;
      foreach (expect_new[q][i]) begin
        if (sent_now && expect_new[q][i].rd && !expect_new[q][i].rereq &&
            (expect_new[q][i].psn == req[q].next_psn)) begin
          check(0, "READ or atomic sent without an entry");
        end
      end
      return;
    end
    check(rdreq_sched_alloc_valid, "entry taken only when offered");
    check(sent_now, "entry taken with a PSN");
    at = -1;
    foreach (expect_new[q][i]) if (expect_new[q][i].psn == sched_rdreq_alloc.psn) at = i;
    check(at >= 0, $sformatf("entry for psn %06x of a known request", sched_rdreq_alloc.psn));
    if (at < 0) return;
    check(expect_new[q][at].rd, "entry taken by a READ or atomic");
    check(sched_rdreq_alloc.psn == req[q].next_psn, "entry at the next PSN");
    check(sched_rdreq_alloc.qpn == qpn_of(q), "entry QPN");
    check(sched_rdreq_alloc.wqe_index == expect_new[q][at].wqe_index, "entry WQE index");
    check(sched_rdreq_alloc.kind == ((expect_new[q][at].opcode == OP_READ_REQ) ? ORT_READ :
                                     ORT_ATOMIC), "entry kind");
    check(sched_rdreq_alloc.mtu == cfg[q].mtu, "entry MTU");
    check(32'(sched_rdreq_alloc.len) == expect_new[q][at].rd_len, $sformatf(
          "entry length %0d expected %0d", sched_rdreq_alloc.len, expect_new[q][at].rd_len));
    check(int'(sched_rdreq_alloc.last_index) == ((expect_new[q][at].rd_len == 0) ? 0 :
          (int'(expect_new[q][at].rd_len) - 1) / mtu_of(q)), "entry last response index");
    check(sched_rdreq_alloc.start == expect_new[q][at].rd_start, "entry start");
    expect_new[q][at].tag = rdreq_sched_alloc_tag;
    expect_new[q][at].oldest = req[q].oldest_psn;
    target_expected[rdreq_sched_alloc_tag[5:0]] = 1;
    target_expect[rdreq_sched_alloc_tag[5:0]].entry = rdreq_sched_alloc_tag[5:0];
    target_expect[rdreq_sched_alloc_tag[5:0]].vaddr = expect_new[q][at].vaddr;
    target_expect[rdreq_sched_alloc_tag[5:0]].lkey = expect_new[q][at].lkey;
    target_expect[rdreq_sched_alloc_tag[5:0]].pd = cfg[q].pd;
    rd_allocs++;
  endtask

  // Request table: offers entries, takes local targets
  task automatic step_rdreq();
    if (sched_rdreq_alloc_valid) rdreq_next_tag = rdreq_next_tag + 1'b1;
    rdreq_sched_alloc_valid <= ($urandom_range(0, 99) < rdreq_percent);
    rdreq_sched_alloc_tag <= RTAG_W'(rdreq_next_tag);
    if (sched_rdreq_target_valid) begin
      check(target_expected[sched_rdreq_target.entry], "target of a taken entry");
      check(sched_rdreq_target == target_expect[sched_rdreq_target.entry], $sformatf(
            "target of entry %0d", sched_rdreq_target.entry));
      target_expected[sched_rdreq_target.entry] = 0;
      rd_targets++;
    end
    if (rdreq_sched_range_valid && rdreq_sched_range_ready) rdreq_sched_range_valid <= 1'b0;
  endtask

  // Post one READ or atomic WQE: one request per 256 MTUs, or one atomic
  task automatic post_rd(int qp, gdr_wqe_op_e op, int len);
    gdr_send_wqe_t wqe;
    logic [63:0] ring_addr;
    int mtu;
    int step;
    int requests;
    mtu = mtu_of(qp);
    step = 256 * mtu;
    wqe = '0;
    wqe.opcode = op;
    wqe.index = posted[qp];
    wqe.signaled = 1'b1;
    wqe.len = 32'(len);
    wqe.laddr = {24'h0, 8'h01, 8'(qp), 21'($urandom), 3'd0};
    wqe.raddr = {$urandom, $urandom};
    wqe.rkey = $urandom;
    wqe.lkey = $urandom;
    wqe.compare = {$urandom, $urandom};
    wqe.swap_add = {$urandom, $urandom};
    ring_addr = cfg[qp].sq_base + 64'((posted[qp] & 16'(RING - 1)) * 64);
    wqe_mem[longint'(ring_addr>>6)] = DATA_W'(wqe);
    requests = (op != WQE_READ) || (len == 0) ? 1 : (len + step - 1) / step;
    for (int k = 0; k < requests; k++) begin
      packet_t p;
      p = '{default: 0};
      p.qp = qp;
      p.wqe_op = wqe.opcode;
      p.opcode = (op == WQE_CMP_SWAP) ? OP_CMP_SWAP : (op == WQE_FETCH_ADD) ? OP_FETCH_ADD :
          OP_READ_REQ;
      p.ack_req = 1;
      p.psn = psn_next[qp];
      psn_next[qp] = psn_next[qp] + 1;
      p.pay_len = 0;
      p.rd = 1;
      p.rd_start = (op == WQE_READ) ? 32'(k * step) : 0;
      p.rd_len = (op != WQE_READ) ? 8 : (k == requests - 1) ? 32'(len - k * step) : 32'(step);
      p.rd_offset = 0;
      p.tag = '1;
      p.vaddr = wqe.laddr + 64'(p.rd_start);
      p.raddr = wqe.raddr + 64'(p.rd_start);
      p.rkey = wqe.rkey;
      p.lkey = wqe.lkey;
      p.swap_add = wqe.swap_add;
      p.compare = wqe.compare;
      p.wqe_index = posted[qp];
      p.msg_offset = p.rd_start;
      expect_new[qp].push_back(p);
    end
    posted[qp] = posted[qp] + 1;
    db_lens.push_back(1);
    db_addrs.push_back({DB_SQ, qpn_of(qp), 6'd0});
    db_records.push_back(DATA_W'(posted[qp]));
  endtask

  // Ask again for a range of a sent request: the same PSN and tag, the range in the RETH
  task automatic rerequest(packet_t p, int offset, int len, gdr_hold_t hold = '0);
    ort_range_t r;
    packet_t e;
    r.hold = hold;
    r.qpn = qpn_of(p.qp);
    r.psn = p.psn;
    r.tag = p.tag;
    r.wqe_index = p.wqe_index;
    r.kind = (p.opcode == OP_READ_REQ) ? ORT_READ : ORT_ATOMIC;
    r.start = p.rd_start;
    r.offset = 32'(offset);
    r.len = 32'(len);
    e = p;
    e.rereq = 1;
    e.oldest = req[p.qp].oldest_psn;
    e.raddr = p.raddr + 64'(offset);
    e.rd_offset = 32'(offset);
    e.rd_len = (p.opcode == OP_READ_REQ) ? 32'(len) : p.rd_len;
    expect_new[p.qp].push_back(e);
    rdreq_sched_range_valid <= 1'b1;
    rdreq_sched_range <= r;
    @(posedge clk);
    while (rdreq_sched_range_valid) @(posedge clk);
  endtask

  // Move the oldest unacknowledged PSN of a QP forward to a given PSN
  task automatic ack_to(int q, logic [23:0] psn);
    gdr_pb_op_t op;
    op = '0;
    op.kind = PB_RX;
    op.qpn = qpn_of(q);
    op.aux[1] = 1'b1;
    op.aux[31:8] = psn;
    client_ops.push_back(op);
  endtask

  // Timer wheel: offers an entry most cycles, with gaps while its pool is empty
  task automatic step_timer();
    if (sched_timer_alloc_valid) timer_next_handle = timer_next_handle + 1'b1;
    if (timer_gap > 0) begin
      timer_gap--;
    end else if (random_phase && ($urandom_range(0, 1999) == 0)) begin
      timer_gap = $urandom_range(50, 800);
    end
    timer_sched_alloc_valid  <= (timer_gap == 0) && ($urandom_range(0, 99) < timer_percent);
    timer_sched_alloc_handle <= timer_next_handle;
  endtask

  // Host memory, translation and the cell_at buffer
  task automatic step_memory();
    // WQE reads
    sched_dma_wqe_rd_req_ready <= ($urandom_range(0, 99) < ready_percent);
    if (sched_dma_wqe_rd_req_valid && sched_dma_wqe_rd_req_ready) begin
      read_t r;
      r.addr = sched_dma_wqe_rd_req.addr;
      r.len  = int'(sched_dma_wqe_rd_req.len);
      r.due  = cycle + dma_latency;
      wqe_reads.push_back(r);
    end
    dma_sched_wqe_rd_data_valid <= 1'b0;
    if ((wqe_reads.size() != 0) && (wqe_reads[0].due <= cycle)) begin
      longint line;
      int beats;
      line  = longint'(wqe_reads[0].addr >> 6) + wqe_beat;
      beats = (int'(wqe_reads[0].addr[5:0]) + wqe_reads[0].len + 63) / 64;
      dma_sched_wqe_rd_data_valid <= 1'b1;
      dma_sched_wqe_rd_data.data  <= wqe_mem.exists(line) ? wqe_mem[line] : '0;
      dma_sched_wqe_rd_data.err   <= (wqe_reads[0].addr[39:32] == FAULT_DMA);
      dma_sched_wqe_rd_data.last  <= (wqe_beat == beats - 1);
      if (wqe_beat == beats - 1) begin
        void'(wqe_reads.pop_front());
        wqe_beat = 0;
      end else begin
        wqe_beat++;
      end
    end

    // Payload reads
    sched_dma_txpay_rd_req_ready <= ($urandom_range(0, 99) < ready_percent);
    if (sched_dma_txpay_rd_req_valid && sched_dma_txpay_rd_req_ready) begin
      read_t r;
      r.addr = sched_dma_txpay_rd_req.addr;
      r.len  = int'(sched_dma_txpay_rd_req.len);
      r.due  = cycle + dma_latency;
      check((int'(r.addr[11:0]) + r.len) <= 4096, "payload read inside a page");
      pay_reads.push_back(r);
    end
    dma_sched_txpay_rd_data_valid <= 1'b0;
    if ((pay_reads.size() != 0) && (pay_reads[0].due <= cycle)) begin
      logic [63:0] base;
      logic [DATA_W-1:0] data;
      int beats;
      base  = {pay_reads[0].addr[63:6], 6'd0} + 64'(pay_beat * 64);
      beats = (int'(pay_reads[0].addr[5:0]) + pay_reads[0].len + 63) / 64;
      for (int b = 0; b < 64; b++) data[b*8+:8] = mem_byte(base + 64'(b));
      dma_sched_txpay_rd_data_valid <= 1'b1;
      dma_sched_txpay_rd_data.data  <= data;
      dma_sched_txpay_rd_data.err   <= (pay_reads[0].addr[39:32] == FAULT_DMA);
      dma_sched_txpay_rd_data.last  <= (pay_beat == beats - 1);
      if (pay_beat == beats - 1) begin
        void'(pay_reads.pop_front());
        pay_beat = 0;
      end else begin
        pay_beat++;
      end
    end

    // Translation: a permutation of pages, answered in order
    sched_mpt_xlate_req_ready <= ($urandom_range(0, 99) < ready_percent);
    if (sched_mpt_xlate_req_valid && sched_mpt_xlate_req_ready) begin
      xlate_t x;
      x.paddr = xlate(sched_mpt_xlate_req.vaddr);
      x.due   = cycle + XLATE_LATENCY;
      xlates.push_back(x);
    end
    mpt_sched_xlate_rsp_valid <= 1'b0;
    if ((xlates.size() != 0) && (xlates[0].due <= cycle)) begin
      xlate_t x;
      x = xlates.pop_front();
      mpt_sched_xlate_rsp_valid  <= 1'b1;
      mpt_sched_xlate_rsp.status <= (x.paddr[39:32] == FAULT_XLATE) ? XS_KEY : XS_OK;
      mpt_sched_xlate_rsp.paddr  <= x.paddr;
    end
  endtask

  // Transmit cell_at buffer
  task automatic step_buffer();
    if (sched_txbuf_alloc_ready) begin
      int c;
      check(free_list.size() != 0, "allocation from an empty buffer");
      c = free_list.pop_front();
      check(c == int'(txbuf_sched_alloc_cell), "allocated cell_at");
      check(cell_free[c], "allocated cell_at was free");
      cell_free[c] = 0;
    end
    if (sched_txbuf_wr_valid) cells[sched_txbuf_wr_cell] = sched_txbuf_wr_data;
    if (sched_txbuf_link_valid) links[sched_txbuf_link_cell] = sched_txbuf_link_next;
    sched_txbuf_free_ready <= ($urandom_range(0, 99) < ready_percent);
    if (sched_txbuf_free_valid && sched_txbuf_free_ready) begin
      check(!cell_free[sched_txbuf_free_cell], "freed cell_at was in use");
      cell_free[sched_txbuf_free_cell] = 1;
      free_list.push_back(int'(sched_txbuf_free_cell));
    end
    txbuf_sched_alloc_valid <= (free_list.size() != 0);
    txbuf_sched_alloc_cell  <= CELL_W'((free_list.size() != 0) ? free_list[0] : 0);
    txbuf_sched_free_count  <= (CELL_W + 1)'(free_list.size());
  endtask

  // Framer: check every descriptor against the expected packet of its QP
  task automatic step_framer();
    if (sched_framer_new_valid && probe && (t_desc == 0)) t_desc = cycle;
    if (sched_framer_new_valid && sched_framer_new_ready) begin
      int q;
      q = qp_of_qpn(sched_framer_new.qpn);
      check(q >= 0, "new descriptor for a known QP");
      while ((q >= 0) && (expect_new[q].size() != 0) && (expect_new[q][0].fault != 0)) begin
        expect_err[q].push_back(expect_new[q].pop_front());
      end
      if ((q >= 0) && (expect_new[q].size() != 0)) begin
        packet_t p;
        p = expect_new[q].pop_front();
        if (measuring) begin
          bytes_measured += longint'(p.pay_len);
          if (t_first == 0) t_first = cycle;
          t_last = cycle;
        end
        take_packet(sched_framer_new, p, "new");
        framer_next = cycle + framer_gap;
        sent_count[q]++;
        sent[q].push_back(p);
        if (sent[q].size() > 32) void'(sent[q].pop_front());
        packets_new++;
      end else begin
        check(0, "unexpected new descriptor");
      end
    end
    sched_framer_new_ready <= ($urandom_range(0, 99) < ready_percent) &&
        (cycle + 1 >= framer_next) && !framer_hold;
    sched_framer_retx_ready <= ($urandom_range(0, 99) < retx_ready_percent);
    if (sched_framer_retx_valid && sched_framer_retx_ready) begin
      drop_discarded();
      if ((expect_retx.size() != 0) && expect_retx[0].confirmed) begin
        take_packet(sched_framer_retx, expect_retx.pop_front(), "retransmission");
        packets_retx++;
      end else begin
        check(0, "unexpected retransmission descriptor");
      end
    end
  endtask

  // Mark the oldest unconfirmed retransmission with the confirm's verdict, which discards
  // a PSN acknowledged since the job was issued
  task automatic confirm_retx(int q, logic [23:0] psn, inout logic keep);
    for (int i = 0; i < expect_retx.size(); i++) begin
      if (!expect_retx[i].confirmed) begin
        check((expect_retx[i].qp == q) && (expect_retx[i].psn == psn), "confirm order");
        expect_retx[i].confirmed = 1;
        keep = keep && !expect_retx[i].acked;
        expect_retx[i].keep = keep;
        return;
      end
    end
    check(0, "confirm without a retransmission");
  endtask

  // Note every waiting retransmission of a QP that an acknowledgment now covers
  function automatic void mark_acked(int q, logic [23:0] acked_psn);
    foreach (expect_retx[i]) begin
      if ((expect_retx[i].qp == q) && gdr_psn_before(expect_retx[i].psn, acked_psn)) begin
        expect_retx[i].acked = 1;
      end
    end
  endfunction

  // Note the waiting retransmission of a QP that a SACK range now covers
  function automatic void mark_psn(int q, logic [23:0] psn);
    foreach (expect_retx[i]) begin
      if ((expect_retx[i].qp == q) && (expect_retx[i].psn == psn)) expect_retx[i].acked = 1;
    end
  endfunction

  // Drop discarded retransmissions from the front of the expected order
  function automatic void drop_discarded();
    while ((expect_retx.size() != 0) && expect_retx[0].confirmed &&
           (!expect_retx[0].keep || expect_retx[0].acked)) begin
      if (expect_retx[0].keep) retx_acked_dropped++;
      void'(expect_retx.pop_front());
    end
  endfunction

  // Retransmission unit: confirm answers and occasional retransmission jobs
  task automatic step_retx();
    sched_retx_err_ready <= ($urandom_range(0, 99) < ready_percent);
    if (sched_retx_err_valid && sched_retx_err_ready) begin
      int q;
      packet_t p;
      q = qp_of_qpn(sched_retx_err.qpn);
      check(q >= 0, "error event for a known QP");
      if ((q >= 0) && (q == fetch_fault_qp)) begin
        gdr_pb_op_t op;
        check(sched_retx_err.status == CQS_DMA_ERROR, "fetch error status");
        fetch_faults++;
        op = '0;
        op.kind = PB_ERROR;
        op.qpn = sched_retx_err.qpn;
        client_ops.push_back(op);
      end else if (q >= 0) begin
        // The error port and the descriptor port are not ordered against each other, so the
        // fault may still sit behind packets whose descriptors have not been taken yet
        if (expect_err[q].size() == 0) begin
          foreach (expect_new[q][i]) begin
            if (expect_new[q][i].fault != 0) begin
              expect_err[q].push_back(expect_new[q][i]);
              expect_new[q].delete(i);
              break;
            end
          end
        end
        if (expect_err[q].size() != 0) begin
          p = expect_err[q].pop_front();
          check(sched_retx_err.status == ((p.fault == 1) ? CQS_LOCAL_ACCESS : CQS_DMA_ERROR),
                "error status");
          errors_seen++;
        end else begin
          check(0, $sformatf(
                "unexpected error event, QP %0d status %0d, %0d expected left",
                q,
                sched_retx_err.status,
                expect_new[q].size()
                ));
        end
      end
    end
    retx_sched_confirm_valid <= 1'b0;
    if ((confirms.size() != 0) && (confirms[0].due <= cycle)) begin
      confirm_t c;
      c = confirms.pop_front();
      retx_sched_confirm_valid <= 1'b1;
      retx_sched_confirm_tag   <= c.tag;
      retx_sched_confirm_keep  <= c.keep;
    end
    if (retx_sched_job_valid && retx_sched_job_ready) retx_sched_job_valid <= 1'b0;
    if (random_phase && !retx_sched_job_valid && ($urandom_range(0, 399) == 0)) begin
      int q;
      int pick;
      q = $urandom_range(0, RANDOM_QPS - 1);
      pick = (sent[q].size() == 0) ? 0 : $urandom_range(0, sent[q].size() - 1);
      if ((sent[q].size() != 0) && (16'(posted[q] - sent[q][pick].wqe_index) < 16'(RING / 2))) begin
        issue_retx(q, pick);
      end
    end
  endtask

  // Resend one sent packet: the job names it and caps it at the MTU, the WQE completes it
  task automatic issue_retx(int q, int pick);
    packet_t p;
    gdr_tx_job_t j;
    p = sent[q][pick];
    j = '0;
    j.retx = 1'b1;
    j.qpn = qpn_of(q);
    j.slot = slot_of(q);
    j.psn = p.psn;
    j.oldest_psn = p.psn;
    j.wqe_index = p.wqe_index;
    j.msg_offset = p.msg_offset;
    j.pay_len = PLEN_W'(mtu_of(q));
    j.peer = gdr_peer_from_cfg(cfg[q]);
    j.pd = cfg[q].pd;
    j.sq_base = cfg[q].sq_base;
    j.sq_log_size = 8'(RING_LOG);
    retx_sched_job_valid <= 1'b1;
    retx_sched_job <= j;
    p.confirmed = 0;
    p.acked = 0;
    expect_retx.push_back(p);
    retx_jobs++;
  endtask

  // A WQE slot is not reused while a retransmission may still read it
  function automatic bit retx_reading(int q);
    foreach (expect_retx[i]) if ((expect_retx[i].qp == q) && !expect_retx[i].confirmed) return 1;
    return 0;
  endfunction

  // Acknowledge everything sent on one QP through pipeline B
  task automatic ack(int q, bit recover = 1'b0);
    gdr_pb_op_t op;
    op = '0;
    op.kind = PB_RX;
    op.qpn = qpn_of(q);
    op.aux[0] = recover;
    client_ops.push_back(op);
  endtask

  // Drop what a QP did not send and its history, give back its MTU and acknowledge the rest
  task automatic restore_qp(int q, logic [7:0] mtu);
    expect_new[q].delete();
    sent[q].delete();
    cfg[q].mtu  = mtu;
    psn_next[q] = req[q].next_psn;
    if (req[q].outstanding) ack(q);
  endtask

  // Acknowledge every QP below a count that has packets out, and say whether work is left
  task automatic ack_sent(int qps, output bit busy);
    busy = (db_records.size() != 0);
    for (int q = 0; q < qps; q++) begin
      if (expect_new[q].size() != 0) busy = 1;
      if (req[q].outstanding) ack(q);
    end
  endtask

  // Close the window of every random QP and post more WQEs on each than it can send
  task automatic fill_closed_windows(int count);
    for (int q = 0; q < RANDOM_QPS; q++) begin
      req[q].oldest_psn  = req[q].next_psn - 24'd256;
      req[q].outstanding = 1'b1;
    end
    for (int q = 0; q < RANDOM_QPS; q++) post(q, count, 1'b0, -1, 0, 200);
    repeat (6000) @(posedge clk);
  endtask

  task automatic wait_idle(int limit);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit; i++) begin
      bit busy;
      @(posedge clk);
      busy = (db_records.size() != 0) || (pipe.size() != 0) || (wqe_reads.size() != 0) ||
          (pay_reads.size() != 0) || (expect_retx.size() != 0 && !expect_retx[$].confirmed);
      for (int q = 0; q < QPS; q++) if (expect_new[q].size() != 0) busy = 1;
      quiet = busy ? 0 : quiet + 1;
      if (quiet > 200) return;
    end

    // Name the QPs still holding packets
    for (int q = 0; q < QPS; q++) begin
      if (expect_new[q].size() != 0) begin
        $display(
            "tb_send_sched: QP %0d idle with %0d packets left, psn %06x oldest %06x timer %0d retx %0d error %0d",
            q, expect_new[q].size(), req[q].next_psn, req[q].oldest_psn, req[q].timer_valid,
            req[q].retx_active, req[q].error);
      end
    end
  endtask

  // Hold the framer until the new-job queue fills. The execute stage's ready must stay high,
  // because confirms, which free the records that queue drains into, wait for it.
  task automatic new_queue_full_keeps_exec_ready();
    localparam int FIRST_QP = 8;
    localparam int FULL_QPS = 64;
    localparam int FULL_WQES = 4;
    localparam int FULL_CYCLES = 4000;
    int most_held;
    int low_cycles;
    $display("tb_send_sched: new-job queue full, execute ready");
    framer_hold = 1;
    for (int w = 0; w < FULL_WQES; w++) begin
      for (int q = FIRST_QP; q < FIRST_QP + FULL_QPS; q++) post(q, 1, 1'b1, 20);
    end
    most_held  = 0;
    low_cycles = 0;
    for (int i = 0; i < FULL_CYCLES; i++) begin
      @(posedge clk);
      if (int'(u_dut.u_front.front_new_count) > most_held) begin
        most_held = int'(u_dut.u_front.front_new_count);
      end
      if ((int'(u_dut.u_front.front_new_count) >= 16) && !sched_ctx_exec_ready) low_cycles++;
    end
    $display("tb_send_sched: %0d jobs queued at most, execute ready low %0d cycles with 16 or more",
             most_held, low_cycles);
    check(most_held >= 24, "new-job queue filled behind the held framer");
    check(low_cycles == 0, "execute ready independent of the new-job queue");
    framer_hold = 0;
    wait_idle(50_000);
    for (int q = FIRST_QP; q < FIRST_QP + FULL_QPS; q++) begin
      check(expect_new[q].size() == 0, "every packet sent after the framer resumes");
      ack(q);
    end
    wait_idle(5000);
  endtask

  // CONTROL.ENABLE at 0: doorbells are taken but no packet starts, and the WQEs are sent
  // once it is 1 again
  task automatic case_enable();
    int count_before;
    $display("tb_send_sched: ENABLE cleared");
    count_before = sent_count[2];
    sched_enable <= 1'b0;
    post(2, 2, 1'b0, -1, 0, 3000);
    post(2, 1, 1'b1, 20);
    repeat (dma_latency + 2000) @(posedge clk);
    check(db_records.size() == 0, "doorbells taken while ENABLE is 0");
    check(sent_count[2] == count_before, $sformatf(
          "%0d packets sent while ENABLE is 0", sent_count[2] - count_before));
    sched_enable <= 1'b1;
    wait_idle(20_000);
    check(expect_new[2].size() == 0, "WQEs sent once ENABLE is 1");
  endtask

  // The retransmission unit tells the scheduler of each job as it queues it
  assign retx_sched_push_valid = (retx_sched_job_valid && !retx_job_announced) || hold_push_valid;

  always @(posedge clk) begin
    if (!rst_n || (retx_sched_job_valid && retx_sched_job_ready)) retx_job_announced <= 1'b0;
    else if (retx_sched_job_valid) retx_job_announced <= 1'b1;
  end

  // First descriptor of the watched QP at each framer port
  bit order_watch;
  logic [QPN_W-1:0] order_qpn;
  longint order_retx_at;
  longint order_new_at;

  always @(posedge clk) begin
    if (order_watch && sched_framer_retx_valid && sched_framer_retx_ready &&
        (sched_framer_retx.qpn == order_qpn) && (order_retx_at == 0)) begin
      order_retx_at = cycle;
    end
    if (order_watch && sched_framer_new_valid && sched_framer_new_ready &&
        (sched_framer_new.qpn == order_qpn) && (order_new_at == 0)) begin
      order_new_at = cycle;
    end
  end

  // Send a READ and a WRITE on a QP, then watch its first descriptor at each framer port
  task automatic read_and_write(int q, output packet_t read_packet, output int write_pick);
    post_rd(q, WQE_READ, 100);
    post(q, 1, 1'b0, -1, 0, 100);
    wait_idle(20_000);
    write_pick = -1;
    foreach (sent[q][i]) begin
      if (sent[q][i].rd) read_packet = sent[q][i];
      else write_pick = i;
    end
    check(read_packet.rd && (write_pick >= 0), "a READ and a WRITE sent on the QP");
    confirm_keep_all = 1;
    order_qpn = qpn_of(q);
    order_retx_at = 0;
    order_new_at = 0;
    order_watch = 1;
  endtask

  // A retransmission queued before later packets of its QP leaves ahead of them, although
  // its WQE is read again and the later packets are inline
  task automatic case_order();
    int q;
    q = 5;
    $display("tb_send_sched: retransmission ahead of later packets of its QP");
    post(q, 1, 1'b0, -1, 0, 100);
    wait_idle(20_000);
    confirm_keep_all = 1;
    order_qpn = qpn_of(q);
    order_retx_at = 0;
    order_new_at = 0;
    order_watch = 1;
    issue_retx(q, sent[q].size() - 1);
    repeat (2) @(posedge clk);
    post(q, 1, 1'b1, 16);
    post(q, 1, 1'b1, 24);
    wait_idle(20_000);
    order_watch = 0;
    confirm_keep_all = 0;
    check((order_retx_at != 0) && (order_new_at > order_retx_at), $sformatf(
          "retransmission at cycle %0d, later packet of its QP at cycle %0d", order_retx_at,
          order_new_at));

    // A READ range asked again after a retransmission of its QP waits for that
    // retransmission's confirm, although the range needs no confirm
    $display("tb_send_sched: range behind a retransmission of its QP");
    begin
      packet_t read_packet;
      int write_pick;
      q = 7;
      read_and_write(q, read_packet, write_pick);
      issue_retx(q, write_pick);
      rerequest(read_packet, 0, 8);
      wait_idle(20_000);
      order_watch = 0;
      confirm_keep_all = 0;
      check((order_retx_at != 0) && (order_new_at > order_retx_at), $sformatf(
            "retransmission at cycle %0d, later range of its QP at cycle %0d", order_retx_at,
            order_new_at));
    end
  endtask

  // Number taken by each place
  logic [ORDER_SEQ_W-1:0] hold_seq_taken;

  always @(posedge clk) begin
    if (hold_push_valid) hold_seq_taken <= sched_retx_push_seq;
  end

  // Take a place in the job order for a lookup of a QP, as the retransmission unit does
  task automatic hold_place(int q, output logic [ORDER_SEQ_W-1:0] seq);
    while (retx_sched_job_valid && !retx_job_announced) @(posedge clk);
    hold_push_valid <= 1'b1;
    hold_push_qpn   <= qpn_of(q);
    @(posedge clk);
    hold_push_valid <= 1'b0;
    @(posedge clk);
    seq = hold_seq_taken;
  endtask

  // Free a place, as the request table does once its ranges are made
  task automatic free_place(logic [ORDER_SEQ_W-1:0] seq);
    rdreq_sched_hold_done_valid <= 1'b1;
    rdreq_sched_hold_done_seq   <= seq;
    @(posedge clk);
    rdreq_sched_hold_done_valid <= 1'b0;
  endtask

  // A READ range made late fills the place its lookup took before a later retransmission of
  // its QP, and leaves first. A place freed without a range lets the retransmission go.
  task automatic case_place();
    packet_t read_packet;
    int write_pick;
    int q;
    logic [ORDER_SEQ_W-1:0] seq;
    gdr_hold_t hold;

    $display("tb_send_sched: range in the place its lookup took");
    q = 11;
    read_and_write(q, read_packet, write_pick);
    hold_place(q, seq);
    issue_retx(q, write_pick);
    repeat (dma_latency + 400) @(posedge clk);
    check(order_retx_at == 0, $sformatf(
          "retransmission behind a held place left at cycle %0d", order_retx_at));
    hold.valid = 1'b1;
    hold.seq = seq;
    rerequest(read_packet, 0, 8, hold);
    repeat (ISSUE_TO_EXEC + 4) @(posedge clk);
    free_place(seq);
    wait_idle(20_000);
    check((order_new_at != 0) && (order_retx_at > order_new_at), $sformatf(
          "range in its place at cycle %0d, later retransmission of its QP at cycle %0d",
          order_new_at, order_retx_at));

    $display("tb_send_sched: place freed without a range");
    order_retx_at = 0;
    hold_place(q, seq);
    issue_retx(q, write_pick);
    repeat (dma_latency + 400) @(posedge clk);
    check(order_retx_at == 0, $sformatf(
          "retransmission behind a held place left at cycle %0d", order_retx_at));
    free_place(seq);
    wait_idle(20_000);
    order_watch = 0;
    confirm_keep_all = 0;
    check(order_retx_at != 0, "retransmission sent after its place was freed");
  endtask

  // Reset the bench models and set up the QPs
  task automatic setup();
    for (int q = 0; q < QPS; q++) begin
      cfg[q] = '0;
      cfg[q].state = QPS_READY;
      cfg[q].mtu = (q % 3 == 0) ? MTU_1K : (q % 3 == 1) ? MTU_2K : MTU_4K;
      cfg[q].timeout_ticks = 16'(100 + q);
      cfg[q].remote_qpn = 32'(24'h00_9000 + q);
      cfg[q].pd = 16'(q + 1);
      cfg[q].sq_log_size = 8'(RING_LOG);
      cfg[q].sq_base = {32'h0000_0002, 8'(q), 12'h000, 6'($urandom_range(0, 60)), 6'd0};
      cfg[q].remote_mac = {16'h0200, 32'(q)};
      req[q] = '0;
      req[q].next_psn = (q == 1) ? 24'hff_fff0 : 24'($urandom);
      req[q].oldest_psn = req[q].next_psn;
      req[q].acked_psn = req[q].next_psn;
      req[q].sq_producer = (q == 2) ? 16'hfffa : 16'($urandom);
      req[q].sq_send = req[q].sq_producer;
      posted[q] = req[q].sq_producer;
      psn_next[q] = req[q].next_psn;
      retx_turns_left[q] = 0;
    end
    for (int c = 0; c < CELLS; c++) begin
      cell_free[c] = 1;
      free_list.push_back(c);
    end
    for (int q = 0; q < QPS; q++) slot_moved[q] = -1;
  endtask

  // Report one slot given to a QP for a cycle, as the cache does when it places a line. The
  // caller ends the last report of a run.
  task automatic report_slot(logic [SLOT_W-1:0] slot, int qp);
    ctx_sched_slot_valid <= 1'b1;
    ctx_sched_slot <= slot;
    ctx_sched_slot_owned <= 1'b1;
    ctx_sched_slot_qpn <= qpn_of(qp);
    @(posedge clk);
  endtask

  // Place every QP's line in its slot
  task automatic report_slots();
    for (int q = 0; q < QPS; q++) report_slot(slot_of(q), q);
    ctx_sched_slot_valid <= 1'b0;
    @(posedge clk);
  endtask

  // A slot that no QP of the fixed map uses
  function automatic int spare_slot(int k);
    int found;
    found = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      bit used;
      used = 0;
      for (int q = 0; q < QPS; q++) if ((q * 173 + 5) % SLOTS == slot) used = 1;
      if (!used) begin
        if (found == k) return slot;
        found++;
      end
    end
    return -1;
  endfunction

  // An operation of the QP is on its way through pipeline B or was in its last two stages
  function automatic bit qp_in_pipeline(int qp);
    foreach (pipe[i]) if (pipe[i].op.qpn == qpn_of(qp)) return 1;
    foreach (client_ops[i]) if (client_ops[i].qpn == qpn_of(qp)) return 1;
    foreach (replay[i]) if (replay[i].qpn == qpn_of(qp)) return 1;
    if (ctx_exec_b_valid && (ctx_exec_b.op.qpn == qpn_of(qp))) return 1;
    if (ctx_sched_wb_valid && (ctx_sched_wb_qpn == qpn_of(qp))) return 1;
    return 0;
  endfunction

  // Give QP a's slot to QP b while a's closed window keeps a's WQE in the scheduler, and place
  // a in a spare slot. The cache takes the slot as soon as neither an operation nor the
  // scheduler pins it, at least settle cycles after a's doorbell, and asks the scheduler for it
  // while a pin holds it. b's WQE comes after a's fetch has landed and has a's index, so a
  // head left over from a would pass b's turn.
  task automatic slot_reuse(int a, int b, int spare, int settle, bit a_inline, bit a_open = 1'b0,
                            bit a_again = 1'b0);
    logic [SLOT_W-1:0] slot;
    int waited;
    bit asked;
    longint asked_at;
    slot = slot_of(a);
    if (!a_open) begin
      req[a].oldest_psn = req[a].next_psn - 24'd256;
      req[a].outstanding = 1'b1;
    end
    req[b].sq_producer = posted[a];
    req[b].sq_send = posted[a];
    posted[b] = posted[a];
    post(a, 1, 1'b0, a_inline ? 24 : -1);

    // Wait for a's doorbell at the execute stage
    waited = 0;
    while (!(ctx_exec_b_valid && (ctx_exec_b.op.kind == PB_SQ_DB) && (ctx_exec_b.op.qpn == qpn_of(
        a
    ))) && (waited < 5000)) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 5000, "doorbell of the QP leaving the slot executed");
    repeat (settle) @(posedge clk);

    // Take the slot once nothing pins it, asking the scheduler again whenever a doorbell of a
    // has pinned it once more
    asked = 0;
    asked_at = 0;
    waited = 0;
    while ((cache_pin[slot] || (sched_ctx_pin_valid && (sched_ctx_pin_slot == slot)) ||
            qp_in_pipeline(
        a
    )) && (waited < 20_000)) begin
      if (cache_pin[slot] && !qp_in_pipeline(a) && (!asked || (cycle - asked_at > 200))) begin
        ctx_sched_evict_req_valid <= 1'b1;
        ctx_sched_evict_req_slot  <= slot;
        @(posedge clk);
        while (!ctx_sched_evict_req_ready) @(posedge clk);
        ctx_sched_evict_req_valid <= 1'b0;
        if (a_again && !asked) post(a, 1, 1'b1);
        asked = 1;
        asked_at = cycle;
      end
      @(posedge clk);
      waited++;
    end
    check(waited < 20_000, "slot released for its new QP");
    $display("tb_send_sched: slot %0d goes from QP %0d to QP %0d %0s", slot, a, b,
             asked ? "after an eviction request" : "unpinned");
    slot_moved[a] = spare;
    slot_moved[b] = int'(slot);
    report_slot(slot, b);
    report_slot(SLOT_W'(spare), a);
    ctx_sched_slot_valid <= 1'b0;

    // Post b's WQE once a's fetch has landed, then open a's window
    repeat (dma_latency + 200) @(posedge clk);
    post(b, 1, 1'b0);
    repeat (dma_latency + 200) @(posedge clk);
    ack(a);
    wait_idle(20_000);
    check(expect_new[a].size() == 0, $sformatf("QP %0d sent its own WQE from its new slot", a));
    check(expect_new[b].size() == 0, $sformatf("QP %0d sent its own WQE from the reused slot", b));
    ack(b);
    ack(a);
    repeat (50) @(posedge clk);
  endtask

  // Ring a QP's last posted WQE with a DB_SQ_INLINE record that carries it without inline_data
  task automatic ring_as_record(int qp);
    logic [63:0] ring_addr;
    ring_addr = cfg[qp].sq_base + 64'(((posted[qp] - 16'd1) & 16'(RING - 1)) * 64);
    void'(db_lens.pop_back());
    void'(db_addrs.pop_back());
    void'(db_records.pop_back());
    db_lens.push_back(1);
    db_addrs.push_back({DB_SQ_INLINE, qpn_of(qp), 6'd0});
    db_records.push_back(wqe_mem[longint'(ring_addr>>6)]);
  endtask

  initial begin
    longint start;
    passed = 0;
    failed = 0;
    ready_percent = 100;
    framer_gap = 0;
    framer_next = 0;
    retx_ready_percent = 100;
    confirm_keep_all = 0;
    retx_acked_dropped = 0;
    miss_model = 0;
    framer_hold = 0;
    fills = 0;
    for (int q = 0; q < QPS; q++) begin
      cached[q] = 0;
      fill_due[q] = 0;
      replay_left[q] = 0;
    end
    dma_latency = 400;
    random_phase = 0;
    probe = 0;
    b_expected = 0;
    wqe_beat = 0;
    pay_beat = 0;
    packets_new = 0;
    packets_retx = 0;
    retx_jobs = 0;
    errors_seen = 0;
    retx_turns = 0;
    timer_percent = 100;
    sched_enable = 1'b1;
    order_watch = 0;
    timer_gap = 0;
    timer_next_handle = '0;
    rdreq_percent = 100;
    rdreq_next_tag = '0;
    closed_tag = '0;
    closed_valid = 1'b0;
    confirm_ops = 0;
    rd_allocs = 0;
    rd_targets = 0;
    rd_refusals = 0;
    for (int e = 0; e < 64; e++) target_expected[e] = 0;
    for (int q = 0; q < QPS; q++) sent_count[q] = 0;
    timer_takes = 0;
    timer_refusals = 0;
    deadline_kept = 0;
    fetch_fault_qp = -1;
    fetch_faults = 0;
    buffer_full_cycles = 0;
    measuring = 0;
    t_db_take = 0;
    t_db_op = 0;
    t_exec_db = 0;
    t_send_op = 0;
    t_exec_send = 0;
    t_desc = 0;
    t_wb = 0;
    rst_n = 1'b0;
    init_done = 1'b0;
    ctx_sched_evict_req_valid = 1'b0;
    ctx_sched_evict_req_slot = '0;
    ctx_sched_slot_valid = 1'b0;
    setup();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    check(!db_sched_sq_ready && !sched_ctx_exec_ready && !db_axi_awready, "ready low before init");
    report_slots();
    init_done <= 1'b1;
    @(posedge clk);

    // Inline send with everything idle: check each stage's latency exactly
    $display("tb_send_sched: inline latency");
    probe = 1;
    post(0, 1, 1'b0, 20);
    wait_idle(5000);
    $display(
        "tb_send_sched: doorbell to op %0d, doorbell exec to send op %0d, send exec to descriptor %0d",
        t_db_op - t_db_take, t_send_op - t_exec_db, t_desc - t_exec_send);
    check(t_db_op - t_db_take == 1 + SCHED_DB_TO_OP, "doorbell W beat to PB_SQ_DB op");
    check(t_send_op - t_exec_db == 2, "inline doorbell exec to PB_SEND op");
    check(t_desc - t_exec_send == SCHED_EXEC_TO_DESC, "PB_SEND exec to inline descriptor");

    // Fetched WQE behind a closed window: the ACK's write-back turns the QP
    $display("tb_send_sched: write-back latency");
    req[3].oldest_psn = req[3].next_psn - 24'd256;
    req[3].outstanding = 1'b1;
    t_send_op = 0;
    t_wb = 0;
    post(3, 1, 1'b0);
    repeat (dma_latency + 100) @(posedge clk);
    check(t_send_op == 0, "closed window holds the QP");
    ack(3);
    wait_idle(5000);
    $display("tb_send_sched: write-back to send op %0d", t_send_op - t_wb);
    check(t_send_op - t_wb == SCHED_WB_TO_SEND, "write-back to PB_SEND op");
    probe = 0;

    new_queue_full_keeps_exec_ready();

    // The cache asks for a QP's slot while its WQE is still being fetched. The QP sends that
    // packet before its WQEs are flushed, as a QP just refilled after an eviction must.
    $display("tb_send_sched: eviction during the WQE fetch");
    begin
      localparam int EVICT_QP = 5;
      logic [23:0] psn_before;
      longint asked;
      longint flushed;
      psn_before = req[EVICT_QP].next_psn;
      post(EVICT_QP, 1, 1'b0);
      repeat (100) @(posedge clk);
      ctx_sched_evict_req_valid <= 1'b1;
      ctx_sched_evict_req_slot  <= slot_of(EVICT_QP);
      @(posedge clk);
      while (!ctx_sched_evict_req_ready) @(posedge clk);
      ctx_sched_evict_req_valid <= 1'b0;
      asked = cycle;
      flushed = 0;
      while (flushed == 0 && cycle - asked < 5000) begin
        @(posedge clk);
        if (u_dut.u_ready.flush_take) flushed = cycle;
      end
      $display("tb_send_sched: slot flushed %0d cycles after the request", flushed - asked);
      check(flushed != 0, "evicted slot flushed");
      check(req[EVICT_QP].next_psn != psn_before, "QP sent its fetched WQE before the flush");
      wait_idle(20_000);
      check(expect_new[EVICT_QP].size() == 0, "evicted QP's WRITE sent");
    end

    // Slot reuse by another QP, first as soon as the doorbell's own pin ends, then later
    $display("tb_send_sched: slot reuse by another QP");
    begin
      int settle[6] = '{3, 3, 4, 8, 40, 700};
      for (int r = 0; r < 6; r++) begin
        slot_reuse(200 + 2 * r, 201 + 2 * r, spare_slot(r), settle[r], r == 1);
      end
    end

    // Slot reuse at random moments, with the leaving QP sending or ringing again meanwhile
    $display("tb_send_sched: slot reuse at random moments");
    for (int r = 0; r < 12; r++) begin
      slot_reuse(212 + 2 * r, 213 + 2 * r, spare_slot(6 + r), $urandom_range(3, 400),
                 1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)));
    end

    // DB_SQ_INLINE records without inline_data at 1 KB MTU: whole messages read from laddr
    $display("tb_send_sched: DB_SQ_INLINE without inline_data");
    begin
      localparam int RECORD_QP = 240;
      int lengths[8] = '{33, 100, 1000, 1024, 1025, 2048, 2049, 3000};
      logic [7:0] mtu_saved;
      mtu_saved = cfg[RECORD_QP].mtu;
      cfg[RECORD_QP].mtu = MTU_1K;
      foreach (lengths[i]) begin
        post(RECORD_QP, 1, 1'b0, -1, 0, lengths[i]);
        ring_as_record(RECORD_QP);
        wait_idle(20_000);
        check(expect_new[RECORD_QP].size() == 0, $sformatf(
              "DB_SQ_INLINE record of %0d bytes without inline_data sent whole", lengths[i]));
        ack(RECORD_QP);
      end
      restore_qp(RECORD_QP, mtu_saved);
      wait_idle(5000);
    end

    // Three 256 KB WRITEs on each of eight QPs at 4 KB MTU, the framer taking one descriptor
    // per 4 KB frame time of a 200 Gb/s link, and the later doorbells arriving while the
    // earlier messages are sent
    $display("tb_send_sched: long messages on a paced framer");
    begin
      localparam int LONG_QPS = 8;
      localparam int LONG_MESSAGES = 3;
      localparam int LONG_LENGTH = 256 * 1024;
      localparam int FRAME_CYCLES = 87;
      localparam int ACK_EVERY = 600;
      logic [7:0] mtu_saved[LONG_QPS];
      for (int q = 0; q < LONG_QPS; q++) begin
        mtu_saved[q] = cfg[q].mtu;
        cfg[q].mtu   = MTU_4K;
      end
      framer_gap = FRAME_CYCLES;
      miss_model = 1;
      ready_percent = 70;

      // Post one message per QP at a time, spread over the traffic
      for (int m = 0; m < LONG_MESSAGES; m++) begin
        for (int q = 0; q < LONG_QPS; q++) begin
          post(q, 1, 1'b0, -1, 0, LONG_LENGTH);
          repeat ($urandom_range(5, 60)) @(posedge clk);
        end
        repeat (800) @(posedge clk);
      end

      // Acknowledge what was sent until every packet is out
      for (int i = 0; i < 400; i++) begin
        bit busy;
        ack_sent(LONG_QPS, busy);
        if (i % 40 == 0) begin
          int left;
          left = 0;
          for (int q = 0; q < LONG_QPS; q++) left += expect_new[q].size();
          $display("tb_send_sched: %0d packets of the long messages left at cycle %0d", left,
                   cycle);
        end
        if (!busy) break;
        repeat (ACK_EVERY) @(posedge clk);
      end
      framer_gap = 0;
      wait (replay.size() == 0);
      miss_model = 0;
      ready_percent = 100;
      for (int q = 0; q < LONG_QPS; q++) begin
        check(expect_new[q].size() == 0, $sformatf(
              "QP %0d sent its long messages, %0d packets left", q, expect_new[q].size()));
        restore_qp(q, mtu_saved[q]);
      end
      wait_idle(20_000);
    end

    // Doorbells of every QP at once: two 4 KB WRITEs each, one doorbell after both, with
    // 400-cycle memory, so the fetch queue and the WQE buffer fill while doorbells arrive
    $display("tb_send_sched: doorbells of %0d QPs at once", QPS);
    begin
      logic [7:0] mtu_saved[QPS];
      int idle_qps;
      int short_qps;
      for (int q = 0; q < QPS; q++) begin
        mtu_saved[q] = cfg[q].mtu;
        cfg[q].mtu   = MTU_4K;
      end
      bytes_measured = 0;
      t_first = 0;
      measuring = 1;
      miss_model = 1;
      ready_percent = 70;
      start = cycle;
      for (int q = 0; q < QPS; q++) post(q, 2, 1'b0, -1, 0, 4096);
      for (int i = 0; i < 600; i++) begin
        bit busy;
        ack_sent(QPS, busy);
        if (!busy) break;
        repeat (250) @(posedge clk);
      end
      measuring = 0;
      wait (replay.size() == 0);
      miss_model = 0;
      ready_percent = 100;

      // Count the QPs that sent nothing and those that sent part of their WRITEs
      idle_qps = 0;
      short_qps = 0;
      for (int q = 0; q < QPS; q++) begin
        if (expect_new[q].size() == 2) idle_qps++;
        else if (expect_new[q].size() != 0) short_qps++;
      end
      $display("tb_send_sched: %0d QPs sent nothing, %0d sent one WRITE, %0d bytes in %0d cycles",
               idle_qps, short_qps, bytes_measured, t_last - t_first);
      $display("tb_send_sched: first descriptor %0d cycles after the first doorbell, last %0d",
               t_first - start, t_last - start);
      check((idle_qps == 0) && (short_qps == 0), "every doorbell of the burst served");

      // Drop what was not sent and the history of this MTU, then acknowledge everything
      for (int q = 0; q < QPS; q++) begin
        restore_qp(q, mtu_saved[q]);
      end
      wait_idle(20_000);
    end

    // Random traffic, first with 400-cycle memory, then with short memory and backpressure
    for (int phase = 0; phase < 2; phase++) begin
      $display("tb_send_sched: random phase %0d", phase);
      random_phase = 1;
      ready_percent = (phase == 0) ? 100 : 70;
      retx_ready_percent = ready_percent;
      timer_percent = (phase == 0) ? 90 : 60;
      dma_latency = (phase == 0) ? 400 : 20;
      start = cycle;
      for (int n = 0; n < RANDOM_WQES;) begin
        int q;
        q = $urandom_range(0, RANDOM_QPS - 1);
        if ((16'(posted[q] - req[q].sq_send) < 16'(RING / 2 - 3)) && !retx_reading(q)) begin
          int count;
          count = $urandom_range(1, 3);
          if ($urandom_range(0, 19) == 0) begin
            post(q, 1, 1'b0, -1, $urandom_range(1, 2));
          end else begin
            post(q, count, 1'b1);
          end
          n += count;
        end
        // Completion and receive doorbells, some as bursts of consecutive records
        if ($urandom_range(0, 3) == 0) begin
          int beats;
          logic [7:0] cqn;
          beats = $urandom_range(1, 3);
          cqn   = {2'($urandom), 6'($urandom_range(0, 64 - beats))};
          db_lens.push_back(beats);
          db_addrs.push_back({DB_CQ, 8'd0, cqn, 6'd0});
          for (int k = 0; k < beats; k++) begin
            gdr_cq_db_t c;
            c.cqn = cqn + 8'(k);
            c.consumer = 16'($urandom);
            c.arm = 1'($urandom);
            expect_cq.push_back(c);
            db_records.push_back(DATA_W'({c.arm, c.consumer}));
          end
        end
        if ($urandom_range(0, 5) == 0) begin
          int beats;
          logic [15:0] qpn;
          beats = $urandom_range(1, 2);
          qpn   = {10'($urandom), 6'($urandom_range(0, 64 - beats))};
          db_lens.push_back(beats);
          db_addrs.push_back({DB_RQ, qpn, 6'd0});
          for (int k = 0; k < beats; k++) begin
            logic [15:0] producer;
            producer = 16'($urandom);
            expect_rq.push_back({qpn + 16'(k), producer});
            db_records.push_back(DATA_W'(producer));
          end
        end
        if ($urandom_range(0, 7) == 0) begin
          ctx_sched_evict_req_valid <= 1'b1;
          ctx_sched_evict_req_slot  <= slot_of($urandom_range(0, RANDOM_QPS - 1));
          @(posedge clk);
          while (!ctx_sched_evict_req_ready) @(posedge clk);
          ctx_sched_evict_req_valid <= 1'b0;
        end
        repeat ($urandom_range(
            5, 120
        )) begin
          @(posedge clk);
          if ($urandom_range(0, 40) == 0) ack($urandom_range(0, RANDOM_QPS - 1));
          if ($urandom_range(0, 400) == 0) ack($urandom_range(0, RANDOM_QPS - 1), 1'b1);
        end
      end
      for (int i = 0; i < 200; i++) begin
        for (int q = 0; q < QPS; q++) if (req[q].outstanding) ack(q);
        repeat (100) @(posedge clk);
      end
      wait_idle(200_000);
      $display("tb_send_sched: phase %0d done in %0d cycles", phase, cycle - start);
    end
    random_phase = 0;
    timer_percent = 100;
    timer_gap = 0;
    repeat (2000) @(posedge clk);
    check(errors_seen > 0, "faults were reported");
    check(timer_refusals > 0, "sends held for a timer entry");
    check(deadline_kept > 0, "sends behind outstanding packets kept the deadline");
    check(retx_turns > 0, "retransmission turns were taken");
    for (int q = 0; q < QPS; q++) check(!req[q].retx_active, "every recovery ended");

    // A confirmed retransmission waits at the framer while the ACK covering it arrives
    $display("tb_send_sched: retransmission acknowledged at the framer");
    ready_percent = 100;
    retx_ready_percent = 0;
    confirm_keep_all = 1;
    begin
      int q;
      int dropped_before;
      int retx_before;
      q = 0;
      while ((q < QPS - 1) && (sent[q].size() == 0)) q++;
      check(sent[q].size() != 0, "a sent packet to resend");
      dropped_before = retx_acked_dropped;
      retx_before = packets_retx;
      req[q].acked_psn = sent[q][$].psn;
      req[q].oldest_psn = sent[q][$].psn;
      req[q].outstanding = 1'b1;
      wait (!retx_sched_job_valid);
      @(posedge clk);

      // Clear verdicts of the random phases that no descriptor has popped yet
      drop_discarded();
      check(expect_retx.size() == 0, "no retransmission left from the random phases");
      issue_retx(q, sent[q].size() - 1);
      for (int i = 0; (i < 5000) && !expect_retx[0].confirmed; i++) @(posedge clk);
      repeat (100) @(posedge clk);
      check(expect_retx[0].confirmed && expect_retx[0].keep, "retransmission confirmed");
      check(u_dut.u_fill.u_confirm.retx_count == 4'd1, "confirmed retransmission waits at the framer");
      ack(q);
      repeat (100) @(posedge clk);
      check(expect_retx[0].acked, "the ACK covers the waiting retransmission");
      check(u_dut.u_fill.u_confirm.retx_count == 4'd0, "acknowledged retransmission withdrawn");
      retx_ready_percent = 100;
      confirm_keep_all = 0;
      repeat (100) @(posedge clk);
      drop_discarded();
      check(expect_retx.size() == 0, "acknowledged retransmission dropped");
      check(retx_acked_dropped == dropped_before + 1, "one retransmission dropped at the framer");
      check(packets_retx == retx_before, "nothing resent after the ACK");

      // The same with a SACK range that marks the waiting retransmission
      $display("tb_send_sched: retransmission marked at the framer");
      retx_ready_percent = 0;
      confirm_keep_all = 1;
      dropped_before = retx_acked_dropped;
      req[q].acked_psn = sent[q][$].psn;
      req[q].oldest_psn = sent[q][$].psn;
      req[q].outstanding = 1'b1;
      issue_retx(q, sent[q].size() - 1);
      for (int i = 0; (i < 5000) && !expect_retx[0].confirmed; i++) @(posedge clk);
      repeat (100) @(posedge clk);
      check(expect_retx[0].confirmed && expect_retx[0].keep, "marked case confirmed");
      check(u_dut.u_fill.u_confirm.retx_count == 4'd1, "confirmed retransmission waits for the mark");
      mark_request_qp = q;
      mark_request_psn = expect_retx[0].psn;
      mark_request = 1'b1;
      repeat (100) @(posedge clk);
      check(expect_retx[0].acked, "the SACK range covers the waiting retransmission");
      check(u_dut.u_fill.u_confirm.retx_count == 4'd0, "marked retransmission withdrawn");
      retx_ready_percent = 100;
      confirm_keep_all = 0;
      repeat (100) @(posedge clk);
      drop_discarded();
      check(expect_retx.size() == 0, "marked retransmission dropped");
      check(retx_acked_dropped == dropped_before + 1, "one marked retransmission dropped");
      check(packets_retx == retx_before, "nothing resent after the mark");
      req[q].acked_psn = req[q].next_psn;
      req[q].oldest_psn = req[q].next_psn;
      req[q].outstanding = 1'b0;
    end

    // A send queue whose reads fail: the QP is reported and sends nothing
    $display("tb_send_sched: WQE fetch error");
    fetch_fault_qp = 1;
    cfg[1].sq_base[39:32] = FAULT_DMA;
    post(1, 2, 1'b0, -1, 0, 300);
    expect_new[1].delete();
    repeat (3000) @(posedge clk);
    check(fetch_faults > 0, "fetch error reported");
    check(req[1].error, "QP in error after the fetch error");
    fetch_fault_qp = -1;
    cfg[1].sq_base[39:32] = 8'h00;
    req[1].error = 1'b0;
    req[1].sq_send = req[1].sq_producer;
    psn_next[1] = req[1].next_psn;

    // WQE buffer pressure: every window closed while each QP posts more than its share
    $display("tb_send_sched: buffer pressure");
    fill_closed_windows(12);
    check(buffer_full_cycles > 0, "the WQE buffer filled up");
    for (int q = 0; q < RANDOM_QPS; q++) ack(q);
    wait_idle(100_000);

    // QPs in error give back their buffered WQEs, so a QP rung later still sends
    $display("tb_send_sched: QPs in error holding the WQE buffer");
    begin
      int count_before;
      int late_qp;
      late_qp = RANDOM_QPS;
      fill_closed_windows(8);
      check(u_dut.u_buf.avail == '0, "closed windows fill the WQE buffer");

      // Put every holder in error through pipeline B
      for (int q = 0; q < RANDOM_QPS; q++) begin
        gdr_pb_op_t op;
        op = '0;
        op.kind = PB_ERROR;
        op.qpn = qpn_of(q);
        client_ops.push_back(op);
        expect_new[q].delete();
      end
      repeat (2000) @(posedge clk);
      $display("tb_send_sched: %0d WQE entries free after the errors", u_dut.u_buf.avail);
      check(int'(u_dut.u_buf.avail) == WQE_ENTRIES, "QPs in error hold no WQE entry");

      // Ring a live QP and wait for its packets
      count_before = sent_count[late_qp];
      post(late_qp, 4, 1'b0, -1, 0, 100);
      wait_idle(20_000);
      check(expect_new[late_qp].size() == 0, "a QP rung after the errors sends");
      check(sent_count[late_qp] == count_before + 4, $sformatf(
            "%0d of 4 packets sent after the errors", sent_count[late_qp] - count_before));
      ack(late_qp);

      // Bring the QPs back with empty send queues
      for (int q = 0; q < RANDOM_QPS; q++) begin
        req[q].error = 1'b0;
        req[q].sq_send = req[q].sq_producer;
        req[q].oldest_psn = req[q].next_psn;
        req[q].acked_psn = req[q].next_psn;
        req[q].outstanding = 1'b0;
        psn_next[q] = req[q].next_psn;
      end
      wait_idle(20_000);
    end

    // Throughput: 4 KB MTU, 64 KB WRITEs on every QP, 400-cycle memory, framer always ready
    $display("tb_send_sched: throughput");
    ready_percent = 100;
    dma_latency   = 400;
    for (int q = 0; q < RANDOM_QPS; q++) cfg[q].mtu = MTU_4K;
    bytes_measured = 0;
    t_first = 0;
    measuring = 1;
    for (int round = 0; round < ((RANDOM_QPS >= 24) ? 1 : 4); round++) begin
      for (int q = 0; q < RANDOM_QPS; q++) post(q, 1, 1'b0, -1, 0, 65536);
    end
    while (1) begin
      bit busy;
      busy = 0;
      for (int q = 0; q < QPS; q++) begin
        if (expect_new[q].size() != 0) busy = 1;
        if (req[q].outstanding) ack(q);
      end
      if (!busy) break;
      repeat (200) @(posedge clk);
    end
    measuring = 0;
    $display("tb_send_sched: %0d payload bytes in %0d cycles, %0d.%02d bytes a cycle",
             bytes_measured, t_last - t_first, bytes_measured / (t_last - t_first),
             (bytes_measured * 100 / (t_last - t_first)) % 100);
    check(bytes_measured * 10 >= (t_last - t_first) * 469, "transmit throughput target");
    wait_idle(20_000);

    // READ requests: split at 256 MTUs, an empty READ, and a WRITE behind them
    $display("tb_send_sched: READ requests");
    rdreq_percent = 70;
    ready_percent = 70;
    dma_latency = 40;
    post_rd(7, WQE_READ, 300 * mtu_of(7) + 5);
    post_rd(7, WQE_READ, 0);
    post_rd(7, WQE_READ, 100);
    post(7, 1, 1'b0, -1, 0, 100);
    post_rd(10, WQE_READ, 256 * mtu_of(10));
    post_rd(10, WQE_FETCH_ADD, 0);
    wait_idle(20_000);
    check(expect_new[7].size() == 0 && expect_new[10].size() == 0, "READ requests sent");
    check(rd_targets == rd_allocs, $sformatf(
          "one target for each of %0d entries, %0d seen", rd_allocs, rd_targets));

    // No free entry: the QP waits and sends once an entry is offered, without an error
    $display("tb_send_sched: READ without a free entry");
    rdreq_percent = 0;
    begin
      int count_before;
      count_before = sent_count[8];
      post_rd(8, WQE_READ, 5000);
      repeat (dma_latency + 2000) @(posedge clk);
      check(sent_count[8] == count_before, "READ held without an entry");
      check(rd_refusals > 0, "READ turn refused for want of an entry");
      check(!req[8].error, "no error for want of an entry");
      rdreq_percent = 100;
      wait_idle(20_000);
      check(sent_count[8] == count_before + 1, "READ sent once an entry is offered");
    end

    // Atomic window: atomic k + 4 leaves only once the oldest PSN has passed atomic k
    $display("tb_send_sched: atomic window");
    begin
      int count_before;
      logic [23:0] first_psn;
      count_before = sent_count[9];
      first_psn = psn_next[9];
      for (int k = 0; k < 6; k++) post_rd(9, (k % 2 == 0) ? WQE_CMP_SWAP : WQE_FETCH_ADD, 8);
      repeat (dma_latency + 3000) @(posedge clk);
      check(sent_count[9] == count_before + 4, $sformatf(
            "four atomics outstanding, %0d sent", sent_count[9] - count_before));
      ack_to(9, first_psn);
      repeat (2000) @(posedge clk);
      check(sent_count[9] == count_before + 4, "atomic 4 waits while atomic 0 is incomplete");
      ack_to(9, first_psn + 24'd1);
      repeat (2000) @(posedge clk);
      check(sent_count[9] == count_before + 5, "atomic 4 sent once atomic 0 completed");
      ack(9);
      wait_idle(20_000);
      check(sent_count[9] == count_before + 6, "every atomic sent");
    end

    // Missing ranges go out under their PSN and tag, with no PSN taken
    $display("tb_send_sched: READ and atomic re-requests");
    begin
      packet_t read_second;
      packet_t atomic_third;
      logic [23:0] psn_before;
      int targets_before;
      read_second = sent[7][0];
      foreach (sent[7][i]) if (sent[7][i].rd && (sent[7][i].rd_start != 0)) read_second = sent[7][i];
      atomic_third = sent[9][$-3];
      check(read_second.rd && (read_second.rd_start != 0), "second request of the long READ");
      check(atomic_third.rd && (atomic_third.opcode != OP_READ_REQ), "an atomic to ask again");
      psn_before = req[7].next_psn;
      targets_before = rd_targets;
      rerequest(read_second, 3 * mtu_of(7), 2 * mtu_of(7));
      rerequest(read_second, 40 * mtu_of(7), 4 * mtu_of(7) + 5);
      rerequest(atomic_third, 0, 8);
      wait_idle(20_000);
      check(expect_new[7].size() == 0 && expect_new[9].size() == 0, "re-requests sent");
      check(req[7].next_psn == psn_before, "a re-request takes no PSN");
      check(rd_targets == targets_before, "a re-request writes no target");
      req[7].error = 1'b1;
      rerequest(read_second, 0, 8);
      void'(expect_new[7].pop_back());
      repeat (dma_latency + 500) @(posedge clk);
      check(expect_new[7].size() == 0, "no re-request on a QP in error");
      req[7].error = 1'b0;
    end

    // A range whose request completes while its WQE is read again stays off the wire, and so
    // does a retransmission that finds a READ or atomic WQE
    $display("tb_send_sched: re-request of a completed request, retransmission of a READ");
    begin
      packet_t atomic_done;
      packet_t read_open;
      gdr_tx_job_t j;
      int confirms_before;
      atomic_done = sent[9][$-2];
      read_open = sent[7][$];
      foreach (sent[7][i]) if (sent[7][i].rd) read_open = sent[7][i];
      check(atomic_done.rd && (atomic_done.opcode != OP_READ_REQ), "an atomic that completes");
      check(read_open.opcode == OP_READ_REQ, "a READ to retransmit");
      rerequest(atomic_done, 0, 8);
      void'(expect_new[9].pop_back());
      closed_tag = atomic_done.tag;
      closed_valid = 1'b1;
      repeat (dma_latency + 500) @(posedge clk);
      closed_valid = 1'b0;
      check(expect_new[9].size() == 0, "completed atomic not asked again");
      confirms_before = confirm_ops;
      j = '0;
      j.retx = 1'b1;
      j.qpn = qpn_of(7);
      j.slot = slot_of(7);
      j.psn = read_open.psn;
      j.oldest_psn = read_open.psn;
      j.wqe_index = read_open.wqe_index;
      j.msg_offset = read_open.msg_offset;
      j.pay_len = PLEN_W'(mtu_of(7));
      j.peer = gdr_peer_from_cfg(cfg[7]);
      j.pd = cfg[7].pd;
      j.sq_base = cfg[7].sq_base;
      j.sq_log_size = 8'(RING_LOG);
      retx_sched_job_valid <= 1'b1;
      retx_sched_job <= j;
      repeat (dma_latency + 500) @(posedge clk);
      check(confirm_ops == confirms_before, "no retransmission of an open READ");
    end
    for (int q = 0; q < QPS; q++) sent[q].delete();
    ready_percent = 100;
    dma_latency = 400;
    $display("tb_send_sched: %0d request entries taken, %0d turns refused for one", rd_allocs,
             rd_refusals);

    case_enable();
    case_order();
    case_place();

    // Reset in mid-traffic, then a doorbell waiting in the first cycle after initialization
    $display("tb_send_sched: reset in mid-traffic");
    random_phase = 1;
    for (int q = 0; q < RANDOM_QPS; q++) post(q, 2, 1'b1);
    repeat (1500) @(posedge clk);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    repeat (3) @(posedge clk);
    random_phase = 0;
    db_records.delete();
    db_addrs.delete();
    db_lens.delete();
    w_left = 0;
    expect_cq.delete();
    expect_rq.delete();
    expect_retx.delete();
    pipe.delete();
    client_ops.delete();
    confirms.delete();
    wqe_reads.delete();
    pay_reads.delete();
    xlates.delete();
    free_list.delete();
    for (int e = 0; e < 64; e++) target_expected[e] = 0;
    wqe_beat   = 0;
    pay_beat   = 0;
    b_expected = 0;
    for (int q = 0; q < QPS; q++) begin
      expect_new[q].delete();
      expect_err[q].delete();
      sent[q].delete();
    end
    setup();
    rst_n <= 1'b1;
    repeat (20) begin
      @(posedge clk);
      check(
          !db_sched_sq_ready && !sched_ctx_exec_ready && !db_axi_awready && !db_axi_wready &&
            !retx_sched_job_ready && !ctx_sched_evict_req_ready,
          "ready low until init");
    end
    report_slots();
    post(4, 1, 1'b0, 24);
    post(5, 2, 1'b0);
    repeat (3) @(posedge clk);
    init_done <= 1'b1;
    wait_idle(50_000);

    // Everything sent, every cell_at back, every write answered
    for (int q = 0; q < QPS; q++) begin
      check(expect_err[q].size() == 0, "every fault reported");
      check(expect_new[q].size() == 0, $sformatf(
            "QP %0d sent everything, %0d left", q, expect_new[q].size()));
    end
    drop_discarded();
    check(expect_retx.size() == 0, "every retransmission sent");
    check(free_list.size() == CELLS, $sformatf("every cell_at returned, %0d free", free_list.size()
          ));
    check(b_expected == 0, "every doorbell write answered");
    check(expect_cq.size() == 0, "every completion-queue doorbell seen");
    check(expect_rq.size() == 0, "every receive doorbell seen");
    $display("tb_send_sched: %0d new packets, %0d retransmission jobs, %0d retransmitted",
             packets_new, retx_jobs, packets_retx);
    $display("tb_send_sched: %0d retransmission turns, %0d cycles with the WQE buffer full",
             retx_turns, buffer_full_cycles);
    $display("tb_send_sched: %0d retransmissions dropped after their ACK", retx_acked_dropped);
    $display("tb_send_sched: %0d timer entries taken, %0d sends held for one, %0d deadlines kept",
             timer_takes, timer_refusals, deadline_kept);
    $display("tb_send_sched: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_send_sched: %0d checks failed", failed);
    $finish;
  end

endmodule
