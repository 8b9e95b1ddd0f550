// Retransmission unit

module gdr_retx
  import gdr_pkg::*;
  import gdr_retx_pkg::*;
  import gdr_read_req_pkg::*;
#(
    parameter int EXEC_SLACK = 8,
    parameter int OUT_DEPTH = 32,
    parameter int HOLE_DEPTH = 16,
    localparam int COUNT_W = $clog2(OUT_DEPTH + 1),
    localparam int HOLE_COUNT_W = $clog2(HOLE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [TICK_W-1:0] regs_tick_count,

    // Execute stage of pipeline B. The failed flag marks an operation on a line whose fill failed.
    input  logic         ctx_exec_b_valid,
    input  gdr_pb_exec_t ctx_exec_b,
    input  logic         ctx_exec_b_failed,
    output gdr_req_t     retx_ctx_req_next,
    output logic         retx_ctx_exec_ready,
    output logic         retx_ctx_client_ready,
    output logic         retx_ctx_run_ready,

    // Retransmission jobs and confirm verdicts to the scheduler
    output logic                                               retx_sched_job_valid,
    input  logic                                               retx_sched_job_ready,
    output gdr_tx_job_t                                        retx_sched_job,
    output logic                                               retx_sched_push_valid,
    output logic            [                       QPN_W-1:0] retx_sched_push_qpn,
    output logic                                               retx_sched_push_hold,
    input  logic            [                 ORDER_SEQ_W-1:0] sched_retx_push_seq,
    output logic                                               retx_sched_confirm_valid,
    output logic            [gdr_sched_pkg::CONFIRM_TAG_W-1:0] retx_sched_confirm_tag,
    output logic                                               retx_sched_confirm_keep,
    output logic                                               retx_sched_acked_valid,
    output logic            [                       QPN_W-1:0] retx_sched_acked_qpn,
    output logic            [                       PSN_W-1:0] retx_sched_acked_psn,
    output logic            [                 SACK_RANGES-1:0] retx_sched_marks_valid,
    output gdr_sack_range_t [                 SACK_RANGES-1:0] retx_sched_marks,

    // Errors found by the scheduler
    input  logic           sched_retx_err_valid,
    output logic           sched_retx_err_ready,
    input  gdr_err_event_t sched_retx_err,

    // Error events to pipeline A, client 1
    output logic       retx_ctx_err_valid,
    input  logic       retx_ctx_err_ready,
    output gdr_pa_op_t retx_ctx_err,

    // Timer wheel
    output logic              retx_timer_insert_valid,
    input  logic              retx_timer_insert_ready,
    output logic [ TMR_W-1:0] retx_timer_insert_handle,
    output logic [ QPN_W-1:0] retx_timer_insert_qpn,
    output logic [TICK_W-1:0] retx_timer_insert_deadline,
    output logic              retx_timer_free_valid,
    input  logic              retx_timer_free_ready,
    output logic [ TMR_W-1:0] retx_timer_free_handle,

    // READ and atomic responses and QP errors for the request table
    output logic                   retx_rdreq_event_valid,
    input  logic                   retx_rdreq_event_ready,
    output ort_event_t             retx_rdreq_event,
    output logic                   retx_rdreq_kill_valid,
    output logic                   retx_rdreq_kill_keep,
    output logic       [QPN_W-1:0] retx_rdreq_kill_qpn,

    // Open requests of the QP in the execute stage, and requests to send again by range
    output ort_probe_t     retx_rdreq_probe,
    input  ort_probe_hit_t rdreq_retx_probe,
    output ort_lookup_t    retx_rdreq_job_probe,
    input  logic           rdreq_retx_job_open,
    input  logic           rdreq_retx_job_busy,
    output logic           retx_rdreq_lookup_valid,
    input  logic           retx_rdreq_lookup_ready,
    output ort_lookup_t    retx_rdreq_lookup,

    // Missing range that reached the execute stage, registered
    output logic             retx_rdreq_range_done_valid,
    output logic [ORT_W-1:0] retx_rdreq_range_done_entry,

    // Retired requests, sent round pipeline B to walk the QP on
    input  logic        rdreq_retx_report_valid,
    output logic        rdreq_retx_report_ready,
    input  ort_report_t rdreq_retx_report,
    output logic        retx_ctx_op_valid,
    input  logic        retx_ctx_op_ready,
    output gdr_pb_op_t  retx_ctx_op,

    // Cells of ACKs, NAKs, CNPs and stale events, freed through placement
    output logic           retx_place_drop_valid,
    input  logic           retx_place_drop_ready,
    output gdr_place_req_t retx_place_drop,

    // Requester completions, which take the retired request held for their WQE
    output logic               retx_cpl_req_valid,
    input  logic               retx_cpl_req_ready,
    output gdr_cpl_req_t       retx_cpl_req,
    output logic               retx_rdreq_cpl_valid,
    output ort_cpl_t           retx_rdreq_cpl,
    input  logic               rdreq_retx_cpl_hit,
    input  logic         [7:0] rdreq_retx_cpl_opcode,

    // Counter pulses
    output logic retx_regs_ack_rx,
    output logic retx_regs_nak_rx,
    output logic retx_regs_cnp_rx,
    output logic retx_regs_stale,
    output logic retx_regs_drop_qp_state,
    output logic retx_regs_fallback,
    output logic retx_regs_timeout,
    output logic retx_regs_retry_err,
    output logic retx_regs_qp_error,

    // Free bitmaps for the register read
    output logic [BMP_W:0] retx_regs_free_bitmaps
);

  localparam int FREE_MIN = EXEC_SLACK + LOCATE_STAGES + BITMAP_STAGES + 1;
  localparam int HOLE_FREE_MIN = EXEC_SLACK + BITMAP_STAGES + 1;

  // Soft limit for turns and holes, below the ready limit by a margin that single jobs of
  // received events may use
  localparam int JOB_SOFT = OUT_DEPTH - FREE_MIN - EXEC_SLACK;
  localparam int BUSY_W = $clog2(LOCATE_STAGES + BITMAP_STAGES + 1);
  localparam int SUM_W = COUNT_W + 1;
  localparam int HOLE_SUM_W = HOLE_COUNT_W + 1;

  if (OUT_DEPTH < FREE_MIN + 1) begin : g_bad_depth
    $error("gdr_retx: OUT_DEPTH must exceed EXEC_SLACK plus the bitmap and locator stages");
  end

  if (HOLE_DEPTH < HOLE_FREE_MIN + 1) begin : g_bad_hole_depth
    $error("gdr_retx: HOLE_DEPTH must exceed EXEC_SLACK plus the bitmap stages");
  end

  if (JOB_SOFT < 1) begin : g_bad_job_soft
    $error("gdr_retx: OUT_DEPTH leaves no job queue room for turns");
  end

  // Bitmap pool
  logic             pool_available;
  logic [BMP_W-1:0] pool_handle;
  logic             pool_take;
  logic             pool_release;
  logic [BMP_W-1:0] pool_release_handle;
  logic [  BMP_W:0] pool_free_count;

  gdr_retx_pool u_pool (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pool_exec_available     (pool_available),
      .pool_exec_handle        (pool_handle),
      .exec_pool_take          (pool_take),
      .exec_pool_release       (pool_release),
      .exec_pool_release_handle(pool_release_handle),
      .pool_free_count         (pool_free_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_regs_free_bitmaps <= (BMP_W + 1)'(BITMAPS);
    end else begin
      retx_regs_free_bitmaps <= pool_free_count;
    end
  end

  // Execute stage
  logic                                              holes_exec_busy;
  logic                                              jobs_exec_room;
  logic                                              lookups_busy;
  logic                                              lookups_exec;
  logic           [                 SACK_RANGES-1:0] exec_marks_valid;
  logic                                              exec_post_valid;
  post_t                                             exec_post;
  bitmap_op_t                                        exec_bitmap;
  logic           [gdr_sched_pkg::CONFIRM_TAG_W-1:0] exec_confirm_tag;
  logic                                              exec_timer_valid;
  timer_req_t                                        exec_timer;
  logic                                              exec_err_valid;
  gdr_pa_op_t                                        exec_err;
  logic                                              exec_resp_valid;
  ort_event_t                                        exec_resp;
  logic                                              exec_drop_valid;
  gdr_place_req_t                                    exec_drop;

  gdr_retx_exec u_exec (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctx_exec_b_valid        (ctx_exec_b_valid),
      .ctx_exec_b              (ctx_exec_b),
      .ctx_exec_b_failed       (ctx_exec_b_failed),
      .retx_ctx_req_next       (retx_ctx_req_next),
      .regs_tick_count         (regs_tick_count),
      .holes_exec_busy         (holes_exec_busy),
      .jobs_exec_room          (jobs_exec_room),
      .lookups_exec_busy       (lookups_exec),
      .pool_exec_available     (pool_available),
      .pool_exec_handle        (pool_handle),
      .exec_pool_take          (pool_take),
      .exec_pool_release       (pool_release),
      .exec_pool_release_handle(pool_release_handle),
      .exec_marks_valid        (exec_marks_valid),
      .exec_post_valid         (exec_post_valid),
      .exec_post               (exec_post),
      .exec_bitmap             (exec_bitmap),
      .exec_confirm_tag        (exec_confirm_tag),
      .exec_timer_valid        (exec_timer_valid),
      .exec_timer              (exec_timer),
      .exec_err_valid          (exec_err_valid),
      .exec_err                (exec_err),
      .exec_resp_valid         (exec_resp_valid),
      .exec_resp               (exec_resp),
      .exec_kill_valid         (retx_rdreq_kill_valid),
      .exec_kill_keep          (retx_rdreq_kill_keep),
      .exec_kill_qpn           (retx_rdreq_kill_qpn),
      .exec_probe              (retx_rdreq_probe),
      .probe_exec_hit          (rdreq_retx_probe),
      .exec_drop_valid         (exec_drop_valid),
      .exec_drop               (exec_drop),
      .exec_stat_ack_rx        (retx_regs_ack_rx),
      .exec_stat_nak_rx        (retx_regs_nak_rx),
      .exec_stat_cnp_rx        (retx_regs_cnp_rx),
      .exec_stat_stale         (retx_regs_stale),
      .exec_stat_drop_state    (retx_regs_drop_qp_state),
      .exec_stat_fallback      (retx_regs_fallback),
      .exec_stat_timeout       (retx_regs_timeout),
      .exec_stat_retry_err     (retx_regs_retry_err),
      .exec_stat_qp_error      (retx_regs_qp_error)
  );

  // Bitmap stages
  logic        [       1:0] bitmap_busy_job;
  logic        [       1:0] bitmap_busy_lookup;
  logic        [       1:0] bitmap_busy_run;
  logic        [       1:0] bitmap_busy_search;
  logic                     bitmap_single_next;
  logic                     bitmap_post_valid;
  post_t                    bitmap_post;
  logic                     bitmap_lookup_valid;
  ort_lookup_t              bitmap_lookup;
  logic                     bitmap_search_valid;
  post_t                    bitmap_search;
  logic        [WINDOW-1:0] bitmap_search_holes;
  logic                     bitmap_confirm_keep;

  gdr_retx_bitmap u_bitmap (
      .clk                 (clk),
      .rst_n               (rst_n),
      .exec_post_valid     (exec_post_valid),
      .exec_post           (exec_post),
      .exec_bitmap         (exec_bitmap),
      .exec_confirm_tag    (exec_confirm_tag),
      .bitmap_busy_job     (bitmap_busy_job),
      .bitmap_busy_lookup  (bitmap_busy_lookup),
      .bitmap_busy_run     (bitmap_busy_run),
      .bitmap_busy_search  (bitmap_busy_search),
      .bitmap_single_next  (bitmap_single_next),
      .bitmap_post_valid   (bitmap_post_valid),
      .bitmap_post         (bitmap_post),
      .bitmap_lookup_valid (bitmap_lookup_valid),
      .bitmap_lookup       (bitmap_lookup),
      .bitmap_search_valid (bitmap_search_valid),
      .bitmap_search       (bitmap_search),
      .bitmap_search_holes (bitmap_search_holes),
      .bitmap_confirm_valid(retx_sched_confirm_valid),
      .bitmap_confirm_tag  (retx_sched_confirm_tag),
      .bitmap_confirm_keep (bitmap_confirm_keep)
  );

  assign retx_sched_confirm_keep = bitmap_confirm_keep;

  // Broadcast each forward move of the acknowledged PSN, and the SACK ranges of each ACK. A
  // retransmission that passed its confirm before the ACK was processed still waits for the
  // framer, and the transmit side withdraws it when either covers its PSN.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_sched_acked_valid <= 1'b0;
      retx_sched_marks_valid <= '0;
    end else begin
      retx_sched_acked_valid <= ctx_exec_b_valid &&
        (retx_ctx_req_next.acked_psn != ctx_exec_b.req.acked_psn);
      retx_sched_marks_valid <= exec_marks_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_exec_b_valid) begin
      retx_sched_acked_qpn <= ctx_exec_b.op.qpn;
      retx_sched_acked_psn <= retx_ctx_req_next.acked_psn;
    end
    if (exec_marks_valid != '0) retx_sched_marks <= ctx_exec_b.op.rx.ext.ack.sack;
  end

  // Hole expander
  logic  [HOLE_COUNT_W-1:0] holes_count;
  logic                     holes_active;
  logic                     holes_go;
  logic                     holes_post_valid;
  post_t                    holes_post;

  gdr_retx_holes #(
      .DEPTH(HOLE_DEPTH)
  ) u_holes (
      .clk                (clk),
      .rst_n              (rst_n),
      .bitmap_search_valid(bitmap_search_valid),
      .bitmap_search      (bitmap_search),
      .bitmap_search_holes(bitmap_search_holes),
      .holes_count        (holes_count),
      .holes_active       (holes_active),
      .holes_go           (holes_go),
      .holes_post_valid   (holes_post_valid),
      .holes_post         (holes_post)
  );

  // Locator, fed by the bitmap stages first and by the expander in their gaps
  logic                            locate_in_valid;
  post_t                           locate_in;
  logic        [LOCATE_STAGES-1:0] locate_busy_job;
  logic        [LOCATE_STAGES-1:0] locate_busy_run;
  logic                            locate_job_valid;
  gdr_tx_job_t                     locate_job;
  logic                            locate_run_valid;
  cpl_run_t                        locate_run;

  // Searches in the bitmap stages, the queue or the expander
  assign holes_exec_busy = holes_active || (bitmap_busy_search != '0) || bitmap_search_valid;

  // Turn a hole of an open READ or atomic, or of one that waits for its ACK, into a lookup
  // before the locator, as the execute stage does with its own jobs, because the request
  // would go out without its table fields. The hole search runs after the execute stage's
  // probe.
  logic hole_open;
  logic lookups_moving;

  // Lookups on their way from the bitmap stages to the lookup queue
  localparam int LOOKUP_DELAY = LOCATE_STAGES - 1;

  logic        [LOOKUP_DELAY-1:0] lookup_delay_valid_q;
  ort_lookup_t [LOOKUP_DELAY-1:0] lookup_delay_q;

  assign retx_rdreq_job_probe.sweep = 1'b0;
  assign retx_rdreq_job_probe.close = 1'b0;
  assign retx_rdreq_job_probe.hold_seq = '0;
  assign retx_rdreq_job_probe.sweep_end = '0;
  assign retx_rdreq_job_probe.qpn = holes_post.carry.qpn;
  assign retx_rdreq_job_probe.psn = holes_post.carry.psn;
  assign hole_open = holes_post_valid && rdreq_retx_job_open;

  // Lookups on their way to the table, of any QP, or still walking there, of the QP asked about
  assign lookups_moving = retx_rdreq_lookup_valid || (bitmap_busy_lookup != '0) ||
      bitmap_lookup_valid || (lookup_delay_valid_q != '0);
  assign lookups_exec = lookups_moving || rdreq_retx_probe.walking;
  assign lookups_busy = lookups_moving || rdreq_retx_job_busy;

  assign locate_in_valid = bitmap_post_valid || (holes_post_valid && !hole_open);
  assign locate_in = bitmap_post_valid ? bitmap_post : holes_post;

  gdr_retx_locate u_locate (
      .clk             (clk),
      .rst_n           (rst_n),
      .exec_post_valid (locate_in_valid),
      .exec_post       (locate_in),
      .locate_busy_job (locate_busy_job),
      .locate_busy_run (locate_busy_run),
      .locate_job_valid(locate_job_valid),
      .locate_job      (locate_job),
      .locate_run_valid(locate_run_valid),
      .locate_run      (locate_run)
  );

  // ---------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------

  logic [COUNT_W-1:0] job_count;
  logic [COUNT_W-1:0] run_count;
  logic [COUNT_W-1:0] timer_count;
  logic [COUNT_W-1:0] err_count;
  logic               job_in_ready;
  logic               run_in_ready;
  logic               timer_in_ready;
  logic               err_in_ready;
  logic               job_almost_full;
  logic               run_almost_full;
  logic               timer_almost_full;
  logic               err_almost_full;
  logic               unused_fifo_status;

  assign unused_fifo_status = ^{
    job_in_ready,
    run_in_ready,
    timer_in_ready,
    err_in_ready,
    job_almost_full,
    run_almost_full,
    timer_almost_full,
    err_almost_full
  };

  logic        job_push;
  logic        lookup_push;
  ort_lookup_t lookup_in;

  assign job_push = locate_job_valid;

  // Tell the transmit side when a job or a lookup is queued, which orders it against new
  // packets. The delay of the lookups keeps the two apart.
  assign retx_sched_push_valid = job_push || lookup_push;
  assign retx_sched_push_qpn = lookup_push ? lookup_in.qpn : locate_job.qpn;
  assign retx_sched_push_hold = lookup_push;

  // Tell the request table when one of its ranges executes, kept or dropped, so the place its
  // lookup holds in the job order can be let go
  gdr_sched_pkg::send_aux_t exec_send_aux;
  ort_range_t               exec_range;
  ort_tag_t                 exec_range_tag;
  logic                     exec_range_seen;
  logic                     unused_exec_range;

  assign exec_send_aux = gdr_sched_pkg::send_aux_t'(ctx_exec_b.op.aux);
  assign exec_range = ort_range_t'(ctx_exec_b.op.rx.ext.raw[EXT_W-1-:$bits(ort_range_t)]);
  assign exec_range_tag = ort_tag_t'(exec_range.tag);
  assign exec_range_seen = ctx_exec_b_valid && (ctx_exec_b.op.kind == PB_SEND) &&
      exec_send_aux.rereq;
  assign unused_exec_range = ^{exec_send_aux.rsvd, exec_send_aux.slot, exec_send_aux.entry,
      exec_send_aux.index, exec_send_aux.opcode, exec_send_aux.len, exec_range_tag.gen,
      exec_range_tag.rsvd, exec_range.hold, exec_range.qpn,
      exec_range.psn, exec_range.wqe_index, exec_range.kind, exec_range.start,
      exec_range.offset, exec_range.len};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_rdreq_range_done_valid <= 1'b0;
    end else begin
      retx_rdreq_range_done_valid <= exec_range_seen;
    end
  end

  always_ff @(posedge clk) begin
    if (exec_range_seen) retx_rdreq_range_done_entry <= exec_range_tag.entry;
  end

  gdr_fifo #(
      .T    (gdr_tx_job_t),
      .DEPTH(OUT_DEPTH)
  ) u_job_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (job_push),
      .in_ready   (job_in_ready),
      .in_data    (locate_job),
      .out_valid  (retx_sched_job_valid),
      .out_ready  (retx_sched_job_ready),
      .out_data   (retx_sched_job),
      .count      (job_count),
      .almost_full(job_almost_full)
  );

  // Timer requests, split by kind at the head
  logic       timer_valid;
  logic       timer_pop;
  timer_req_t timer_head;

  gdr_fifo #(
      .T    (timer_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_timer_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (exec_timer_valid),
      .in_ready   (timer_in_ready),
      .in_data    (exec_timer),
      .out_valid  (timer_valid),
      .out_ready  (timer_pop),
      .out_data   (timer_head),
      .count      (timer_count),
      .almost_full(timer_almost_full)
  );

  assign retx_timer_insert_valid = timer_valid && timer_head.insert;
  assign retx_timer_insert_handle = timer_head.handle;
  assign retx_timer_insert_qpn = timer_head.qpn;
  assign retx_timer_insert_deadline = timer_head.deadline;
  assign retx_timer_free_valid = timer_valid && !timer_head.insert;
  assign retx_timer_free_handle = timer_head.handle;
  assign timer_pop = timer_head.insert ? retx_timer_insert_ready : retx_timer_free_ready;

  // Error events: the execute stage first, then errors of the scheduler, which go round
  // pipeline A so that both pipelines enter the error state through their own events
  logic       err_push;
  gdr_pa_op_t err_in;
  logic       sched_err_take;

  assign sched_err_take = sched_retx_err_valid && !exec_err_valid &&
      (SUM_W'(err_count) < SUM_W'(OUT_DEPTH - FREE_MIN - 1));
  assign sched_retx_err_ready = sched_err_take;
  assign err_push = exec_err_valid || sched_err_take;

  always_comb begin
    err_in = exec_err;
    if (!exec_err_valid) begin
      err_in = '0;
      err_in.kind = PA_ERROR;
      err_in.qpn = sched_retx_err.qpn;
      err_in.aux[ERR_AUX_STATUS_W-1:0] = sched_retx_err.status;
      err_in.aux[ERR_AUX_SEND_SIDE] = 1'b1;
    end
  end

  gdr_fifo #(
      .T    (gdr_pa_op_t),
      .DEPTH(OUT_DEPTH)
  ) u_err_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (err_push),
      .in_ready   (err_in_ready),
      .in_data    (err_in),
      .out_valid  (retx_ctx_err_valid),
      .out_ready  (retx_ctx_err_ready),
      .out_data   (retx_ctx_err),
      .count      (err_count),
      .almost_full(err_almost_full)
  );

  // ---------------------------------------------------------------------
  // Completion runs, one entry a cycle
  // ---------------------------------------------------------------------

  logic                         run_valid;
  logic                         run_pop;
  cpl_run_t                     run_head;
  logic                         run_started;
  logic         [WQE_IDX_W-1:0] run_next_index;
  logic         [WQE_IDX_W-1:0] run_index;
  logic                         run_empty;
  logic                         run_last;
  logic                         cpl_push;
  logic                         cpl_in_ready;
  gdr_cpl_req_t                 cpl_in;
  logic         [          1:0] cpl_count;
  logic                         cpl_almost_full;
  logic                         unused_cpl_status;

  gdr_fifo #(
      .T    (cpl_run_t),
      .DEPTH(OUT_DEPTH)
  ) u_run_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (locate_run_valid),
      .in_ready   (run_in_ready),
      .in_data    (locate_run),
      .out_valid  (run_valid),
      .out_ready  (run_pop),
      .out_data   (run_head),
      .count      (run_count),
      .almost_full(run_almost_full)
  );

  assign run_index = run_started ? run_next_index : run_head.first;
  assign run_empty = (run_head.first == run_head.run_end);
  assign run_last  = (run_index + 1'b1 == run_head.run_end);
  assign cpl_push  = run_valid && !run_empty && cpl_in_ready;
  assign run_pop   = run_valid && (run_empty || (cpl_push && run_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_started <= 1'b0;
    end else if (run_pop) begin
      run_started <= 1'b0;
    end else if (cpl_push) begin
      run_started <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_push) run_next_index <= run_index + 1'b1;
  end

  // Ask the request table for a READ or atomic held for this WQE, and free it with the entry
  assign retx_rdreq_cpl_valid = cpl_push;
  assign retx_rdreq_cpl.qpn = run_head.qpn;
  assign retx_rdreq_cpl.wqe_index = run_index;

  // Status of one entry: OK below ok_end, the cause at ok_end, flushed above
  always_comb begin
    logic [WQE_IDX_W-1:0] done;
    logic [WQE_IDX_W-1:0] ok_count;
    done = run_index - run_head.first;
    ok_count = run_head.ok_end - run_head.first;
    cpl_in = '0;
    cpl_in.cqn = run_head.cqn;
    cpl_in.cqe.qpn = 32'(run_head.qpn);
    cpl_in.cqe.wqe_index = run_index;
    if (done < ok_count) cpl_in.cqe.status = CQS_OK;
    else if (done == ok_count) cpl_in.cqe.status = run_head.fail_status;
    else cpl_in.cqe.status = CQS_FLUSHED;
    cpl_in.cqe.opcode = (rdreq_retx_cpl_hit && (cpl_in.cqe.status == CQS_OK)) ?
        rdreq_retx_cpl_opcode : CPL_OPCODE_NONE;
  end

  gdr_fifo #(
      .T    (gdr_cpl_req_t),
      .DEPTH(2)
  ) u_cpl_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (cpl_push),
      .in_ready   (cpl_in_ready),
      .in_data    (cpl_in),
      .out_valid  (retx_cpl_req_valid),
      .out_ready  (retx_cpl_req_ready),
      .out_data   (retx_cpl_req),
      .count      (cpl_count),
      .almost_full(cpl_almost_full)
  );

  assign unused_cpl_status = ^{cpl_count, cpl_almost_full};

  // READ and atomic responses for the request table
  logic               resp_in_ready;
  logic               resp_almost_full;
  logic [COUNT_W-1:0] resp_count;
  logic               unused_resp_status;

  gdr_fifo #(
      .T    (ort_event_t),
      .DEPTH(OUT_DEPTH)
  ) u_resp_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (exec_resp_valid),
      .in_ready   (resp_in_ready),
      .in_data    (exec_resp),
      .out_valid  (retx_rdreq_event_valid),
      .out_ready  (retx_rdreq_event_ready),
      .out_data   (retx_rdreq_event),
      .count      (resp_count),
      .almost_full(resp_almost_full)
  );

  assign unused_resp_status = ^{resp_in_ready, resp_almost_full};

  // Lookups of open requests for the table
  logic                      lookup_in_ready;
  logic                      lookup_almost_full;
  logic        [COUNT_W-1:0] lookup_count;
  logic                      unused_lookup_status;
  logic                      hole_lookup;
  logic                      lookup_early;
  ort_lookup_t               lookup_early_data;

  // Take every hole's lookup. The expander sends a hole only while no lookup is queued or in
  // the bitmap stages, so the queue is empty and the bitmap stages offer none beside it.
  assign hole_lookup = hole_open;
  assign lookup_early = bitmap_lookup_valid || hole_lookup;
  assign lookup_early_data = bitmap_lookup_valid ? bitmap_lookup : retx_rdreq_job_probe;

  // Delay each lookup as long as the locator delays a job, so lookups and jobs reach the
  // transmit order in the order the execute stage made them. The lookup then holds its place
  // in that order under the number the scheduler gives it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_delay_valid_q <= '0;
    end else begin
      lookup_delay_valid_q <= {lookup_delay_valid_q[LOOKUP_DELAY-2:0], lookup_early};
    end
  end

  always_ff @(posedge clk) begin
    lookup_delay_q[0] <= lookup_early_data;
    for (int i = 1; i < LOOKUP_DELAY; i++) lookup_delay_q[i] <= lookup_delay_q[i-1];
  end

  assign lookup_push = lookup_delay_valid_q[LOOKUP_DELAY-1];

  always_comb begin
    lookup_in = lookup_delay_q[LOOKUP_DELAY-1];
    lookup_in.hold_seq = sched_retx_push_seq;
  end

  gdr_fifo #(
      .T    (ort_lookup_t),
      .DEPTH(OUT_DEPTH)
  ) u_lookup_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (lookup_push),
      .in_ready   (lookup_in_ready),
      .in_data    (lookup_in),
      .out_valid  (retx_rdreq_lookup_valid),
      .out_ready  (retx_rdreq_lookup_ready),
      .out_data   (retx_rdreq_lookup),
      .count      (lookup_count),
      .almost_full(lookup_almost_full)
  );

  assign unused_lookup_status = ^{lookup_in_ready, lookup_almost_full};

  // Retired requests as pipeline B events of their QP
  always_comb begin
    retx_ctx_op = '0;
    retx_ctx_op.kind = PB_RDREQ;
    retx_ctx_op.qpn = rdreq_retx_report.qpn;
    retx_ctx_op.aux[PSN_W-1:0] = rdreq_retx_report.psn;
    retx_ctx_op.aux[RETIRE_STATUS_LSB+:8] = rdreq_retx_report.status;
  end

  assign retx_ctx_op_valid = rdreq_retx_report_valid;
  assign rdreq_retx_report_ready = retx_ctx_op_ready;

  // Cells of the other received events
  logic               drop_in_ready;
  logic               drop_almost_full;
  logic [COUNT_W-1:0] drop_count;
  logic               unused_drop_status;

  gdr_fifo #(
      .T    (gdr_place_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_drop_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (exec_drop_valid),
      .in_ready   (drop_in_ready),
      .in_data    (exec_drop),
      .out_valid  (retx_place_drop_valid),
      .out_ready  (retx_place_drop_ready),
      .out_data   (retx_place_drop),
      .count      (drop_count),
      .almost_full(drop_almost_full)
  );

  assign unused_drop_status = ^{drop_in_ready, drop_almost_full};

  // ---------------------------------------------------------------------
  // Room for every operation the cache may have issued
  // ---------------------------------------------------------------------

  logic [    BUSY_W-1:0] busy_job;
  logic [    BUSY_W-1:0] busy_run;

  logic [    BUSY_W-1:0] busy_lookup;
  logic [HOLE_SUM_W-1:0] busy_search;

  assign busy_job = BUSY_W'($countones({locate_busy_job, bitmap_busy_job}));
  assign busy_run = BUSY_W'($countones({locate_busy_run, bitmap_busy_run}));
  assign busy_lookup = BUSY_W'($countones(
      {bitmap_busy_lookup, bitmap_lookup_valid, lookup_delay_valid_q}
  ));
  assign busy_search = HOLE_SUM_W'($countones({bitmap_busy_search, bitmap_search_valid}));

  // Room for error events, releases and doorbells, which write only completion runs. An
  // error event must not wait for the error queue, because pipeline A drains that queue and
  // waits in turn for the sequence tracker's error queue, which error events drain.
  assign retx_ctx_run_ready =
      (SUM_W'(run_count) + SUM_W'(busy_run) <= SUM_W'(OUT_DEPTH - FREE_MIN));

  // Give client operations a ready without the job and search queues. They never start a
  // search and post a job only below the soft limit, checked in the execute stage, and the
  // scheduler drains the job queue only as fast as pipeline B confirms its retransmissions, so a
  // confirm must never wait for room in that queue.
  assign retx_ctx_client_ready = retx_ctx_run_ready &&
      (SUM_W'(timer_count) + SUM_W'(exec_timer_valid) <= SUM_W'(OUT_DEPTH - FREE_MIN)) &&
      (SUM_W'(err_count) + SUM_W'(exec_err_valid) <= SUM_W'(OUT_DEPTH - FREE_MIN)) &&
      (SUM_W'(resp_count) + SUM_W'(exec_resp_valid) <= SUM_W'(OUT_DEPTH - FREE_MIN)) &&
      (SUM_W'(lookup_count) + SUM_W'(busy_lookup) <= SUM_W'(OUT_DEPTH - FREE_MIN)) &&
      (SUM_W'(drop_count) + SUM_W'(exec_drop_valid) <= SUM_W'(OUT_DEPTH - FREE_MIN));

  // Hold parser events back also for the job and search queues, because a received event may
  // pass the job queue's soft limit and is the only operation that starts a search
  assign retx_ctx_exec_ready = retx_ctx_client_ready &&
      (SUM_W'(job_count) + SUM_W'(busy_job) <= SUM_W'(OUT_DEPTH - FREE_MIN)) &&
      (HOLE_SUM_W'(holes_count) + busy_search <= HOLE_SUM_W'(HOLE_DEPTH - HOLE_FREE_MIN));

  // Let the expander use a locator slot the bitmap stages leave free, while the job queue
  // stays below its soft limit. Hold the next hole behind a hole's lookup until the table has
  // issued its ranges, so the round's jobs leave in PSN order.
  assign holes_go = !bitmap_single_next && jobs_exec_room && !lookups_busy && !hole_open;

  // Keep turns and holes below the soft limit
  assign jobs_exec_room = (SUM_W'(job_count) + SUM_W'(busy_job) + 1'b1 <= SUM_W'(JOB_SOFT));

endmodule
