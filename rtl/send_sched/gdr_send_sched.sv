// Send scheduler

module gdr_send_sched
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_rate_pkg::*;
  import gdr_read_req_pkg::*;
#(
    parameter int ISSUE_TO_EXEC = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [TICK_W-1:0] regs_tick_count,
    input logic              regs_sched_enable,

    // Timer entries
    input  logic              timer_sched_alloc_valid,
    input  logic [ TMR_W-1:0] timer_sched_alloc_handle,
    output logic              sched_timer_alloc_valid,
    output logic [ QPN_W-1:0] sched_timer_alloc_qpn,
    output logic [TICK_W-1:0] sched_timer_alloc_deadline,

    // Outstanding-request table
    input  logic                          rdreq_sched_alloc_valid,
    input  logic        [     RTAG_W-1:0] rdreq_sched_alloc_tag,
    output logic                          sched_rdreq_alloc_valid,
    output ort_alloc_t                    sched_rdreq_alloc,
    output logic                          sched_rdreq_target_valid,
    output ort_target_t                   sched_rdreq_target,
    input  logic                          rdreq_sched_range_valid,
    output logic                          rdreq_sched_range_ready,
    input  ort_range_t                    rdreq_sched_range,
    input  logic                          rdreq_sched_hold_done_valid,
    input  logic        [ORDER_SEQ_W-1:0] rdreq_sched_hold_done_seq,
    output logic        [     RTAG_W-1:0] sched_rdreq_open_tag,
    input  logic                          rdreq_sched_open,
    output logic                          sched_rdreq_check_valid,
    output logic        [     RTAG_W-1:0] sched_rdreq_check_tag,
    output logic        [           31:0] sched_rdreq_check_offset,
    input  logic                          rdreq_sched_check_have,

    // Rate limiter
    output logic                         sched_rate_grant_rd_en,
    output logic            [SLOT_W-1:0] sched_rate_grant_rd_slot,
    input  gdr_rate_grant_t              rate_sched_grant,
    input  logic                         rate_sched_release_valid,
    input  logic            [SLOT_W-1:0] rate_sched_release_slot,

    // Send doorbells
    input  logic       db_sched_sq_valid,
    output logic       db_sched_sq_ready,
    input  gdr_sq_db_t db_sched_sq,

    // Pipeline B client 0
    output logic       sched_ctx_op_valid,
    input  logic       sched_ctx_op_ready,
    output gdr_pb_op_t sched_ctx_op,

    // Pipeline B client for doorbells
    output logic       sched_ctx_db_valid,
    input  logic       sched_ctx_db_ready,
    output gdr_pb_op_t sched_ctx_db,

    // Pipeline B execute stage
    input  logic         ctx_exec_b_valid,
    input  gdr_pb_exec_t ctx_exec_b,
    output gdr_req_t     sched_ctx_req_next,
    output logic         sched_ctx_exec_ready,

    // REQ write-backs
    input logic                  ctx_sched_wb_valid,
    input logic     [SLOT_W-1:0] ctx_sched_wb_slot,
    input logic     [ QPN_W-1:0] ctx_sched_wb_qpn,
    input gdr_req_t              ctx_sched_wb_req,

    // Pins and eviction requests
    output logic              sched_ctx_pin_valid,
    output logic [SLOT_W-1:0] sched_ctx_pin_slot,
    output logic              sched_ctx_pin_set,
    input  logic              ctx_sched_evict_req_valid,
    output logic              ctx_sched_evict_req_ready,
    input  logic [SLOT_W-1:0] ctx_sched_evict_req_slot,

    // Slots that change hands in the cache
    input logic              ctx_sched_slot_valid,
    input logic [SLOT_W-1:0] ctx_sched_slot,
    input logic              ctx_sched_slot_owned,
    input logic [ QPN_W-1:0] ctx_sched_slot_qpn,

    // Retransmission unit
    input  logic                                retx_sched_job_valid,
    output logic                                retx_sched_job_ready,
    input  gdr_tx_job_t                         retx_sched_job,
    input  logic                                retx_sched_push_valid,
    input  logic                                retx_sched_push_hold,
    input  logic            [        QPN_W-1:0] retx_sched_push_qpn,
    output logic            [  ORDER_SEQ_W-1:0] sched_retx_push_seq,
    input  logic                                retx_sched_confirm_valid,
    input  logic            [CONFIRM_TAG_W-1:0] retx_sched_confirm_tag,
    input  logic                                retx_sched_confirm_keep,
    input  logic                                retx_sched_acked_valid,
    input  logic            [        QPN_W-1:0] retx_sched_acked_qpn,
    input  logic            [        PSN_W-1:0] retx_sched_acked_psn,
    input  logic            [  SACK_RANGES-1:0] retx_sched_marks_valid,
    input  gdr_sack_range_t [  SACK_RANGES-1:0] retx_sched_marks,
    output logic                                sched_retx_err_valid,
    input  logic                                sched_retx_err_ready,
    output gdr_err_event_t                      sched_retx_err,

    // DMA client DMA_WQE
    output logic           sched_dma_wqe_rd_req_valid,
    input  logic           sched_dma_wqe_rd_req_ready,
    output gdr_dma_req_t   sched_dma_wqe_rd_req,
    input  logic           dma_sched_wqe_rd_data_valid,
    input  gdr_dma_rdata_t dma_sched_wqe_rd_data,

    // DMA client DMA_TXPAY
    output logic           sched_dma_txpay_rd_req_valid,
    input  logic           sched_dma_txpay_rd_req_ready,
    output gdr_dma_req_t   sched_dma_txpay_rd_req,
    input  logic           dma_sched_txpay_rd_data_valid,
    input  gdr_dma_rdata_t dma_sched_txpay_rd_data,

    // Translation client 1
    output logic           sched_mpt_xlate_req_valid,
    input  logic           sched_mpt_xlate_req_ready,
    output gdr_xlate_req_t sched_mpt_xlate_req,
    input  logic           mpt_sched_xlate_rsp_valid,
    input  gdr_xlate_rsp_t mpt_sched_xlate_rsp,

    // Transmit packet buffer
    input  logic              txbuf_sched_alloc_valid,
    input  logic [CELL_W-1:0] txbuf_sched_alloc_cell,
    output logic              sched_txbuf_alloc_ready,
    output logic              sched_txbuf_wr_valid,
    output logic [CELL_W-1:0] sched_txbuf_wr_cell,
    output logic [DATA_W-1:0] sched_txbuf_wr_data,
    output logic              sched_txbuf_link_valid,
    output logic [CELL_W-1:0] sched_txbuf_link_cell,
    output logic [CELL_W-1:0] sched_txbuf_link_next,
    input  logic [  CELL_W:0] txbuf_sched_free_count,
    output logic              sched_txbuf_free_valid,
    input  logic              sched_txbuf_free_ready,
    output logic [CELL_W-1:0] sched_txbuf_free_cell,

    // Descriptors to the framer
    output logic         sched_framer_new_valid,
    input  logic         sched_framer_new_ready,
    output gdr_tx_desc_t sched_framer_new,
    output logic         sched_framer_retx_valid,
    input  logic         sched_framer_retx_ready,
    output gdr_tx_desc_t sched_framer_retx
);

  // Room each exec output keeps for operations already issued, plus its own registers
  localparam int EXEC_SLACK = ISSUE_TO_EXEC + 3;
  localparam int EXEC_EV_DEPTH = 16;
  localparam int NEW_JOB_DEPTH = 32;
  localparam int NEW_COUNT_W = $clog2(NEW_JOB_DEPTH + 1);

  // Execute stage
  logic                              exec_job_valid;
  exec_job_t                         exec_job;
  logic                              exec_ev_valid;
  sq_ev_t                            exec_ev;
  logic                              exec_direct_valid;
  logic            [     SLOT_W-1:0] exec_direct_slot;
  turn_t                             exec_direct_turn;
  logic                              exec_retx_done_valid;
  logic            [     SLOT_W-1:0] exec_retx_done_slot;
  logic                              exec_stop_valid;
  logic            [     SLOT_W-1:0] exec_stop_slot;
  logic                              exec_stop;
  logic                              exec_err_valid;
  logic                              exec_fence_valid;
  logic                              exec_timer_wait_valid;
  logic                              exec_atomic_wait_valid;
  logic                              exec_rd_wait_valid;
  logic                              exec_rereq_valid;
  logic                              exec_rereq_seen;
  reread_job_t                       exec_rereq;
  gdr_hold_t                         exec_rereq_hold;
  logic                              rereq_op_valid;
  logic                              rereq_op_ready;
  gdr_pb_op_t                        rereq_op;
  logic                              reread_valid;
  reread_job_t                       reread;
  logic            [     SLOT_W-1:0] exec_fence_slot;
  gdr_err_event_t                    exec_err;
  logic                              table_exec_full;
  logic                              exec_err_full;
  logic                              exec_send_seen;
  logic            [NEW_COUNT_W-1:0] front_new_count;
  logic            [NEW_COUNT_W-1:0] new_job_held;

  // Table and buffer
  logic                              fetch_land_valid;
  logic                              fetch_land_ready;
  sq_ev_t                            fetch_land;
  logic                              ready_flush_valid;
  logic                              ready_flush_ready;
  sq_ev_t                            ready_flush;
  logic                              table_fetch_valid;
  logic                              fetch_table_space;
  fetch_t                            table_fetch;
  logic            [     HELD_W-1:0] buf_table_avail;
  logic            [     HELD_W-1:0] table_buf_reserve;
  logic            [WQE_ENTRIES-1:0] table_buf_free_mask;
  logic            [            4:0] table_buf_free_count;
  logic                              table_buf_summary_en;
  logic            [    ENTRY_W-1:0] table_buf_summary_entry;
  wqe_summary_t                      buf_table_summary;
  logic                              table_ready_valid;
  logic            [     SLOT_W-1:0] table_ready_slot;
  logic                              table_ready_holds;
  logic                              table_ready_head_valid;
  head_t                             table_ready_head;
  logic                              table_ready_done_valid;
  logic            [     SLOT_W-1:0] table_ready_done_slot;
  logic                              table_ready_poke_valid;
  logic            [     SLOT_W-1:0] table_ready_poke_slot;

  // Doorbell intake
  logic                              buf_intake_alloc_valid;
  logic            [    ENTRY_W-1:0] buf_intake_alloc_entry;
  logic                              intake_buf_alloc;
  logic                              buf_intake_wr_ready;
  logic                              intake_buf_wr_valid;
  logic            [    ENTRY_W-1:0] intake_buf_wr_entry;
  gdr_send_wqe_t                     intake_buf_wr_wqe;

  // Fetch and transmit
  logic                              retx_sched_job_ready_raw;
  logic                              evict_ready_raw;
  logic            [    ENTRY_W-1:0] buf_fetch_alloc_entry;
  logic                              fetch_buf_wr_valid;
  gdr_send_wqe_t                     fetch_buf_wr_wqe;
  logic                              fetch_tx_job_valid;
  logic                              fetch_tx_job_ready;
  job_wqe_t                          fetch_tx_job;
  logic                              rereq_front_job_valid;
  logic                              front_rereq_job_ready;
  job_wqe_t                          rereq_front_job;
  logic                              fetch_err_valid;
  logic                              fetch_err_ready;
  gdr_err_event_t                    fetch_err;
  logic                              buf_tx_job_valid;
  job_wqe_t                          buf_tx_job;

  logic                              front_fill_fast_valid;
  logic                              fill_front_fast_ready;
  gdr_tx_desc_t                      front_fill_fast_desc;
  logic            [          255:0] front_fill_fast_payload;
  logic                              fill_front_rec_space;
  logic                              fill_front_empty;
  logic            [   TX_REC_W-1:0] fill_front_rec_index;
  logic                              front_fill_rec_valid;
  tx_rec_t                           front_fill_rec;
  logic                              fill_front_inline_space;
  logic                              front_fill_inline_valid;
  tx_inline_t                        front_fill_inline;
  logic            [           12:0] fill_front_cells_avail;
  logic            [            6:0] front_fill_reserve;
  logic                              front_fill_piece_err_valid;
  logic            [   TX_REC_W-1:0] front_fill_piece_err_index;
  logic                              fill_front_piece_space;
  logic                              front_fill_piece_valid;
  tx_piece_t                         front_fill_piece;
  logic                              fill_confirm_valid;
  logic                              fill_confirm_ready;
  turn_t                             fill_confirm;
  logic                              fill_err_valid;
  logic                              fill_err_ready;
  gdr_err_event_t                    fill_err;

  // Turns and operations
  logic                              ready_turn_valid;
  logic                              ready_turn_ready;

  // Transmit order
  logic                              order_rereq_retx_first;
  logic                              order_rereq_range_first;
  logic                              rereq_order_retx_take;
  logic                              rereq_order_range_take;
  logic                              rereq_order_drop;
  logic                              order_front_read_first;
  logic                              order_front_new_held;
  logic                              front_order_new_take;
  logic                              front_order_read_take;
  turn_t                             ready_turn;
  gdr_rate_grant_t                   ready_turn_grant;

  // Execute stage
  gdr_sched_exec u_exec (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctx_exec_b_valid          (ctx_exec_b_valid),
      .ctx_exec_b                (ctx_exec_b),
      .sched_ctx_req_next        (sched_ctx_req_next),
      .regs_tick_count           (regs_tick_count),
      .timer_sched_alloc_valid   (timer_sched_alloc_valid),
      .timer_sched_alloc_handle  (timer_sched_alloc_handle),
      .sched_timer_alloc_valid   (sched_timer_alloc_valid),
      .sched_timer_alloc_qpn     (sched_timer_alloc_qpn),
      .sched_timer_alloc_deadline(sched_timer_alloc_deadline),
      .rdreq_sched_alloc_valid   (rdreq_sched_alloc_valid),
      .rdreq_sched_alloc_tag     (rdreq_sched_alloc_tag),
      .sched_rdreq_alloc_valid   (sched_rdreq_alloc_valid),
      .sched_rdreq_alloc         (sched_rdreq_alloc),
      .exec_job_valid            (exec_job_valid),
      .exec_job                  (exec_job),
      .exec_ev_valid             (exec_ev_valid),
      .exec_ev                   (exec_ev),
      .exec_direct_valid         (exec_direct_valid),
      .exec_direct_slot          (exec_direct_slot),
      .exec_direct_turn          (exec_direct_turn),
      .exec_retx_done_valid      (exec_retx_done_valid),
      .exec_retx_done_slot       (exec_retx_done_slot),
      .exec_stop_valid           (exec_stop_valid),
      .exec_stop_slot            (exec_stop_slot),
      .exec_stop                 (exec_stop),
      .exec_rereq_valid          (exec_rereq_valid),
      .exec_rereq_seen           (exec_rereq_seen),
      .exec_rereq                (exec_rereq),
      .exec_rereq_hold           (exec_rereq_hold),
      .exec_fence_valid          (exec_fence_valid),
      .exec_timer_wait_valid     (exec_timer_wait_valid),
      .exec_atomic_wait_valid    (exec_atomic_wait_valid),
      .exec_rd_wait_valid        (exec_rd_wait_valid),
      .exec_fence_slot           (exec_fence_slot),
      .exec_err_valid            (exec_err_valid),
      .exec_err                  (exec_err)
  );

  // Sends and doorbells wait for the table and error queues, which drain without pipeline B.
  // The new-job queue is reserved at issue instead.
  assign sched_ctx_exec_ready = init_done && !table_exec_full && !exec_err_full;

  // Count the sends that reach the execute stage and the jobs on their way to the queue
  assign exec_send_seen = ctx_exec_b_valid && send_turn(ctx_exec_b.op);
  assign new_job_held = front_new_count + NEW_COUNT_W'(exec_job_valid) +
      NEW_COUNT_W'(buf_tx_job_valid);

  // Send-queue table
  gdr_sched_sq_table #(
      .EXEC_DEPTH(EXEC_EV_DEPTH),
      .EXEC_SLACK(EXEC_SLACK)
  ) u_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .exec_ev_valid          (exec_ev_valid),
      .exec_ev                (exec_ev),
      .table_exec_full        (table_exec_full),
      .fetch_land_valid       (fetch_land_valid),
      .fetch_land_ready       (fetch_land_ready),
      .fetch_land             (fetch_land),
      .ready_flush_valid      (ready_flush_valid),
      .ready_flush_ready      (ready_flush_ready),
      .ready_flush            (ready_flush),
      .ctx_sched_slot_valid   (ctx_sched_slot_valid),
      .ctx_sched_slot         (ctx_sched_slot),
      .ctx_sched_slot_owned   (ctx_sched_slot_owned),
      .ctx_sched_slot_qpn     (ctx_sched_slot_qpn),
      .table_fetch_valid      (table_fetch_valid),
      .fetch_table_space      (fetch_table_space),
      .table_fetch            (table_fetch),
      .buf_table_avail        (buf_table_avail),
      .table_buf_reserve      (table_buf_reserve),
      .table_buf_free_mask    (table_buf_free_mask),
      .table_buf_free_count   (table_buf_free_count),
      .table_buf_summary_en   (table_buf_summary_en),
      .table_buf_summary_entry(table_buf_summary_entry),
      .buf_table_summary      (buf_table_summary),
      .table_ready_valid      (table_ready_valid),
      .table_ready_slot       (table_ready_slot),
      .table_ready_holds      (table_ready_holds),
      .table_ready_head_valid (table_ready_head_valid),
      .table_ready_head       (table_ready_head),
      .table_ready_done_valid (table_ready_done_valid),
      .table_ready_done_slot  (table_ready_done_slot),
      .table_ready_poke_valid (table_ready_poke_valid),
      .table_ready_poke_slot  (table_ready_poke_slot)
  );

  // WQE buffer
  gdr_sched_wqe_buf u_buf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .buf_intake_alloc_valid (buf_intake_alloc_valid),
      .buf_intake_alloc_entry (buf_intake_alloc_entry),
      .intake_buf_alloc       (intake_buf_alloc),
      .buf_intake_wr_ready    (buf_intake_wr_ready),
      .intake_buf_wr_valid    (intake_buf_wr_valid),
      .intake_buf_wr_entry    (intake_buf_wr_entry),
      .intake_buf_wr_wqe      (intake_buf_wr_wqe),
      .buf_fetch_alloc_entry  (buf_fetch_alloc_entry),
      .fetch_buf_wr_valid     (fetch_buf_wr_valid),
      .fetch_buf_wr_wqe       (fetch_buf_wr_wqe),
      .buf_table_avail        (buf_table_avail),
      .table_buf_reserve      (table_buf_reserve),
      .table_buf_free_mask    (table_buf_free_mask),
      .table_buf_free_count   (table_buf_free_count),
      .table_buf_summary_en   (table_buf_summary_en),
      .table_buf_summary_entry(table_buf_summary_entry),
      .buf_table_summary      (buf_table_summary),
      .exec_job_valid         (exec_job_valid),
      .exec_job               (exec_job),
      .buf_tx_job_valid       (buf_tx_job_valid),
      .buf_tx_job             (buf_tx_job)
  );

  // Doorbell intake, operations and error events
  gdr_sched_merge #(
      .EXEC_SLACK(EXEC_SLACK),
      .NEW_DEPTH (NEW_JOB_DEPTH)
  ) u_merge (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .regs_sched_enable     (regs_sched_enable),
      .db_sched_sq_valid     (db_sched_sq_valid),
      .db_sched_sq_ready     (db_sched_sq_ready),
      .db_sched_sq           (db_sched_sq),
      .buf_intake_alloc_valid(buf_intake_alloc_valid),
      .buf_intake_alloc_entry(buf_intake_alloc_entry),
      .intake_buf_alloc      (intake_buf_alloc),
      .buf_intake_wr_ready   (buf_intake_wr_ready),
      .intake_buf_wr_valid   (intake_buf_wr_valid),
      .intake_buf_wr_entry   (intake_buf_wr_entry),
      .intake_buf_wr_wqe     (intake_buf_wr_wqe),
      .fill_confirm_valid    (fill_confirm_valid),
      .fill_confirm_ready    (fill_confirm_ready),
      .fill_confirm          (fill_confirm),
      .rereq_op_valid        (rereq_op_valid),
      .rereq_op_ready        (rereq_op_ready),
      .rereq_op              (rereq_op),
      .ready_turn_valid      (ready_turn_valid),
      .ready_turn_ready      (ready_turn_ready),
      .ready_turn            (ready_turn),
      .ready_turn_grant      (ready_turn_grant),
      .sched_ctx_op_valid    (sched_ctx_op_valid),
      .sched_ctx_op_ready    (sched_ctx_op_ready),
      .sched_ctx_op          (sched_ctx_op),
      .sched_ctx_db_valid    (sched_ctx_db_valid),
      .sched_ctx_db_ready    (sched_ctx_db_ready),
      .sched_ctx_db          (sched_ctx_db),
      .exec_send_seen        (exec_send_seen),
      .new_job_held          (new_job_held),
      .exec_err_valid        (exec_err_valid),
      .exec_err              (exec_err),
      .exec_err_full         (exec_err_full),
      .fetch_err_valid       (fetch_err_valid),
      .fetch_err_ready       (fetch_err_ready),
      .fetch_err             (fetch_err),
      .fill_err_valid        (fill_err_valid),
      .fill_err_ready        (fill_err_ready),
      .fill_err              (fill_err),
      .sched_retx_err_valid  (sched_retx_err_valid),
      .sched_retx_err_ready  (sched_retx_err_ready),
      .sched_retx_err        (sched_retx_err)
  );

  // WQE fetch and retransmission re-reads
  gdr_sched_fetch u_fetch (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .table_fetch_valid          (table_fetch_valid),
      .fetch_table_space          (fetch_table_space),
      .table_fetch                (table_fetch),
      .fetch_land_valid           (fetch_land_valid),
      .fetch_land_ready           (fetch_land_ready),
      .fetch_land                 (fetch_land),
      .retx_sched_job_valid       (reread_valid),
      .retx_sched_job_ready       (retx_sched_job_ready_raw),
      .retx_sched_job             (reread),
      .fetch_tx_job_valid         (fetch_tx_job_valid),
      .fetch_tx_job_ready         (fetch_tx_job_ready),
      .fetch_tx_job               (fetch_tx_job),
      .sched_dma_wqe_rd_req_valid (sched_dma_wqe_rd_req_valid),
      .sched_dma_wqe_rd_req_ready (sched_dma_wqe_rd_req_ready),
      .sched_dma_wqe_rd_req       (sched_dma_wqe_rd_req),
      .dma_sched_wqe_rd_data_valid(dma_sched_wqe_rd_data_valid),
      .dma_sched_wqe_rd_data      (dma_sched_wqe_rd_data),
      .buf_fetch_alloc_entry      (buf_fetch_alloc_entry),
      .fetch_buf_wr_valid         (fetch_buf_wr_valid),
      .fetch_buf_wr_wqe           (fetch_buf_wr_wqe),
      .fetch_err_valid            (fetch_err_valid),
      .fetch_err_ready            (fetch_err_ready),
      .fetch_err                  (fetch_err)
  );

  // Missing READ and atomic ranges, beside the retransmission jobs
  gdr_sched_rereq u_rereq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_done               (init_done),
      .rdreq_sched_range_valid (rdreq_sched_range_valid),
      .rdreq_sched_range_ready (rdreq_sched_range_ready),
      .rdreq_sched_range       (rdreq_sched_range),
      .rereq_op_valid          (rereq_op_valid),
      .rereq_op_ready          (rereq_op_ready),
      .rereq_op                (rereq_op),
      .exec_rereq_valid        (exec_rereq_valid),
      .exec_rereq_seen         (exec_rereq_seen),
      .exec_rereq              (exec_rereq),
      .retx_sched_job_valid    (retx_sched_job_valid),
      .retx_sched_job_ready    (retx_sched_job_ready),
      .retx_sched_job          (retx_sched_job),
      .reread_valid            (reread_valid),
      .reread_ready            (retx_sched_job_ready_raw),
      .reread                  (reread),
      .fetch_tx_job_valid      (fetch_tx_job_valid),
      .fetch_tx_job_ready      (fetch_tx_job_ready),
      .fetch_tx_job            (fetch_tx_job),
      .rereq_front_job_valid   (rereq_front_job_valid),
      .front_rereq_job_ready   (front_rereq_job_ready),
      .rereq_front_job         (rereq_front_job),
      .sched_rdreq_open_tag    (sched_rdreq_open_tag),
      .rdreq_sched_open        (rdreq_sched_open),
      .order_rereq_retx_first  (order_rereq_retx_first),
      .order_rereq_range_first (order_rereq_range_first),
      .rereq_order_retx_take   (rereq_order_retx_take),
      .rereq_order_range_take  (rereq_order_range_take),
      .rereq_order_drop        (rereq_order_drop),
      .sched_rdreq_check_valid (sched_rdreq_check_valid),
      .sched_rdreq_check_tag   (sched_rdreq_check_tag),
      .sched_rdreq_check_offset(sched_rdreq_check_offset),
      .rdreq_sched_check_have  (rdreq_sched_check_have)
  );

  // Order of transmit jobs per QP
  gdr_sched_tx_order u_order (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .exec_order_new_valid   (exec_job_valid),
      .exec_order_new_qpn     (exec_job.job.qpn),
      .exec_order_rereq_valid (exec_rereq_valid),
      .exec_order_rereq_qpn   (exec_rereq.job.qpn),
      .retx_order_push_valid  (retx_sched_push_valid),
      .retx_order_push_hold   (retx_sched_push_hold),
      .retx_order_push_qpn    (retx_sched_push_qpn),
      .order_retx_push_seq    (sched_retx_push_seq),
      .exec_order_rereq_hold  (exec_rereq_hold),
      .rdreq_order_done_valid (rdreq_sched_hold_done_valid),
      .rdreq_order_done_seq   (rdreq_sched_hold_done_seq),
      .rereq_order_retx_take  (rereq_order_retx_take),
      .rereq_order_range_take (rereq_order_range_take),
      .order_rereq_retx_first (order_rereq_retx_first),
      .order_rereq_range_first(order_rereq_range_first),
      .rereq_order_drop       (rereq_order_drop),
      .front_order_new_take   (front_order_new_take),
      .front_order_read_take  (front_order_read_take),
      .order_front_read_first (order_front_read_first),
      .order_front_new_held   (order_front_new_held)
  );

  // Ready set
  gdr_sched_ready u_ready (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctx_sched_wb_valid       (ctx_sched_wb_valid),
      .ctx_sched_wb_slot        (ctx_sched_wb_slot),
      .ctx_sched_wb_qpn         (ctx_sched_wb_qpn),
      .ctx_sched_wb_req         (ctx_sched_wb_req),
      .table_ready_valid        (table_ready_valid),
      .table_ready_slot         (table_ready_slot),
      .table_ready_holds        (table_ready_holds),
      .table_ready_head_valid   (table_ready_head_valid),
      .table_ready_head         (table_ready_head),
      .table_ready_done_valid   (table_ready_done_valid),
      .table_ready_done_slot    (table_ready_done_slot),
      .table_ready_poke_valid   (table_ready_poke_valid),
      .table_ready_poke_slot    (table_ready_poke_slot),
      .exec_direct_valid        (exec_direct_valid),
      .exec_direct_slot         (exec_direct_slot),
      .exec_direct_turn         (exec_direct_turn),
      .exec_retx_done_valid     (exec_retx_done_valid),
      .exec_retx_done_slot      (exec_retx_done_slot),
      .exec_stop_valid          (exec_stop_valid),
      .exec_stop_slot           (exec_stop_slot),
      .exec_stop                (exec_stop),
      .exec_fence_valid         (exec_fence_valid),
      .exec_timer_wait_valid    (exec_timer_wait_valid),
      .exec_atomic_wait_valid   (exec_atomic_wait_valid),
      .exec_rd_wait_valid       (exec_rd_wait_valid),
      .exec_fence_slot          (exec_fence_slot),
      .timer_sched_alloc_valid  (timer_sched_alloc_valid),
      .rdreq_sched_alloc_valid  (rdreq_sched_alloc_valid),
      .sched_rate_grant_rd_en   (sched_rate_grant_rd_en),
      .sched_rate_grant_rd_slot (sched_rate_grant_rd_slot),
      .rate_sched_grant         (rate_sched_grant),
      .rate_sched_release_valid (rate_sched_release_valid),
      .rate_sched_release_slot  (rate_sched_release_slot),
      .exec_db_valid            (exec_ev_valid && (exec_ev.kind == EV_DB)),
      .exec_db_slot             (exec_ev.slot),
      .buf_table_avail          (buf_table_avail),
      .fetch_ready_space        (fetch_table_space),
      .ctx_sched_evict_req_valid(ctx_sched_evict_req_valid && init_done),
      .ctx_sched_evict_req_ready(evict_ready_raw),
      .ctx_sched_evict_req_slot (ctx_sched_evict_req_slot),
      .ctx_sched_slot_valid     (ctx_sched_slot_valid),
      .ctx_sched_slot           (ctx_sched_slot),
      .ready_flush_valid        (ready_flush_valid),
      .ready_flush_ready        (ready_flush_ready),
      .ready_flush              (ready_flush),
      .sched_ctx_pin_valid      (sched_ctx_pin_valid),
      .sched_ctx_pin_slot       (sched_ctx_pin_slot),
      .sched_ctx_pin_set        (sched_ctx_pin_set),
      .ready_turn_valid         (ready_turn_valid),
      .ready_turn_ready         (ready_turn_ready),
      .ready_turn               (ready_turn),
      .ready_turn_grant         (ready_turn_grant)
  );

  assign ctx_sched_evict_req_ready = evict_ready_raw && init_done;

  // Transmit side
  gdr_sched_tx_front #(
      .NEW_DEPTH(NEW_JOB_DEPTH)
  ) u_front (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .buf_tx_job_valid            (buf_tx_job_valid),
      .buf_tx_job                  (buf_tx_job),
      .front_new_count             (front_new_count),
      .sched_rdreq_target_valid    (sched_rdreq_target_valid),
      .sched_rdreq_target          (sched_rdreq_target),
      .order_front_read_first      (order_front_read_first),
      .order_front_new_held        (order_front_new_held),
      .front_order_new_take        (front_order_new_take),
      .front_order_read_take       (front_order_read_take),
      .fetch_tx_job_valid          (rereq_front_job_valid),
      .fetch_tx_job_ready          (front_rereq_job_ready),
      .fetch_tx_job                (rereq_front_job),
      .front_fill_fast_valid       (front_fill_fast_valid),
      .fill_front_fast_ready       (fill_front_fast_ready),
      .front_fill_fast_desc        (front_fill_fast_desc),
      .front_fill_fast_payload     (front_fill_fast_payload),
      .fill_front_rec_space        (fill_front_rec_space),
      .fill_front_empty            (fill_front_empty),
      .fill_front_rec_index        (fill_front_rec_index),
      .front_fill_rec_valid        (front_fill_rec_valid),
      .front_fill_rec              (front_fill_rec),
      .fill_front_inline_space     (fill_front_inline_space),
      .front_fill_inline_valid     (front_fill_inline_valid),
      .front_fill_inline           (front_fill_inline),
      .fill_front_cells_avail      (fill_front_cells_avail),
      .front_fill_reserve          (front_fill_reserve),
      .front_fill_piece_err_valid  (front_fill_piece_err_valid),
      .front_fill_piece_err_index  (front_fill_piece_err_index),
      .fill_front_piece_space      (fill_front_piece_space),
      .front_fill_piece_valid      (front_fill_piece_valid),
      .front_fill_piece            (front_fill_piece),
      .sched_mpt_xlate_req_valid   (sched_mpt_xlate_req_valid),
      .sched_mpt_xlate_req_ready   (sched_mpt_xlate_req_ready),
      .sched_mpt_xlate_req         (sched_mpt_xlate_req),
      .mpt_sched_xlate_rsp_valid   (mpt_sched_xlate_rsp_valid),
      .mpt_sched_xlate_rsp         (mpt_sched_xlate_rsp),
      .sched_dma_txpay_rd_req_valid(sched_dma_txpay_rd_req_valid),
      .sched_dma_txpay_rd_req_ready(sched_dma_txpay_rd_req_ready),
      .sched_dma_txpay_rd_req      (sched_dma_txpay_rd_req)
  );

  gdr_sched_tx_fill u_fill (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .front_fill_fast_valid        (front_fill_fast_valid),
      .fill_front_fast_ready        (fill_front_fast_ready),
      .front_fill_fast_desc         (front_fill_fast_desc),
      .front_fill_fast_payload      (front_fill_fast_payload),
      .fill_front_rec_space         (fill_front_rec_space),
      .fill_front_empty             (fill_front_empty),
      .fill_front_rec_index         (fill_front_rec_index),
      .front_fill_rec_valid         (front_fill_rec_valid),
      .front_fill_rec               (front_fill_rec),
      .fill_front_inline_space      (fill_front_inline_space),
      .front_fill_inline_valid      (front_fill_inline_valid),
      .front_fill_inline            (front_fill_inline),
      .fill_front_cells_avail       (fill_front_cells_avail),
      .front_fill_reserve           (front_fill_reserve),
      .front_fill_piece_err_valid   (front_fill_piece_err_valid),
      .front_fill_piece_err_index   (front_fill_piece_err_index),
      .fill_front_piece_space       (fill_front_piece_space),
      .front_fill_piece_valid       (front_fill_piece_valid),
      .front_fill_piece             (front_fill_piece),
      .dma_sched_txpay_rd_data_valid(dma_sched_txpay_rd_data_valid),
      .dma_sched_txpay_rd_data      (dma_sched_txpay_rd_data),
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
      .sched_framer_retx            (sched_framer_retx),
      .fill_confirm_valid           (fill_confirm_valid),
      .fill_confirm_ready           (fill_confirm_ready),
      .fill_confirm                 (fill_confirm),
      .retx_sched_confirm_valid     (retx_sched_confirm_valid),
      .retx_sched_confirm_tag       (retx_sched_confirm_tag),
      .retx_sched_confirm_keep      (retx_sched_confirm_keep),
      .retx_sched_acked_valid       (retx_sched_acked_valid),
      .retx_sched_acked_qpn         (retx_sched_acked_qpn),
      .retx_sched_acked_psn         (retx_sched_acked_psn),
      .retx_sched_marks_valid       (retx_sched_marks_valid),
      .retx_sched_marks             (retx_sched_marks),
      .fill_err_valid               (fill_err_valid),
      .fill_err_ready               (fill_err_ready),
      .fill_err                     (fill_err)
  );

endmodule
