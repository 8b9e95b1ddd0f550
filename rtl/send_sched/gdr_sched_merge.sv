// Scheduler operations and error events

module gdr_sched_merge
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_rate_pkg::*;
#(
    parameter  int EXEC_SLACK  = 11,
    parameter  int NEW_DEPTH   = 32,
    localparam int NEW_COUNT_W = $clog2(NEW_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic regs_sched_enable,

    // Send doorbells
    input  logic       db_sched_sq_valid,
    output logic       db_sched_sq_ready,
    input  gdr_sq_db_t db_sched_sq,

    // Inline WQEs to the buffer
    input  logic                        buf_intake_alloc_valid,
    input  logic          [ENTRY_W-1:0] buf_intake_alloc_entry,
    output logic                        intake_buf_alloc,
    input  logic                        buf_intake_wr_ready,
    output logic                        intake_buf_wr_valid,
    output logic          [ENTRY_W-1:0] intake_buf_wr_entry,
    output gdr_send_wqe_t               intake_buf_wr_wqe,

    // Operation sources
    input  logic            fill_confirm_valid,
    output logic            fill_confirm_ready,
    input  turn_t           fill_confirm,
    input  logic            rereq_op_valid,
    output logic            rereq_op_ready,
    input  gdr_pb_op_t      rereq_op,
    input  logic            ready_turn_valid,
    output logic            ready_turn_ready,
    input  turn_t           ready_turn,
    input  gdr_rate_grant_t ready_turn_grant,

    // Pipeline B client 0
    output logic       sched_ctx_op_valid,
    input  logic       sched_ctx_op_ready,
    output gdr_pb_op_t sched_ctx_op,

    // Pipeline B client for doorbells
    output logic       sched_ctx_db_valid,
    input  logic       sched_ctx_db_ready,
    output gdr_pb_op_t sched_ctx_db,

    // New-job queue credits of the sends in pipeline B
    input logic                   exec_send_seen,
    input logic [NEW_COUNT_W-1:0] new_job_held,

    // Error sources
    input  logic           exec_err_valid,
    input  gdr_err_event_t exec_err,
    output logic           exec_err_full,
    input  logic           fetch_err_valid,
    output logic           fetch_err_ready,
    input  gdr_err_event_t fetch_err,
    input  logic           fill_err_valid,
    output logic           fill_err_ready,
    input  gdr_err_event_t fill_err,

    // Errors to the retransmission unit
    output logic           sched_retx_err_valid,
    input  logic           sched_retx_err_ready,
    output gdr_err_event_t sched_retx_err
);

  // FIFO status not needed here, the pushes are bounded by credits
  logic exec_err_q_in_ready;
  logic unused_fifo_status;

  localparam int EXEC_ERR_DEPTH = 16;

  typedef enum logic [1:0] {
    SRC_CONFIRM = 2'd0,
    SRC_TURN = 2'd2,
    SRC_REREQ = 2'd3
  } op_source_e;

  typedef enum logic [1:0] {
    ERR_EXEC  = 2'd0,
    ERR_FETCH = 2'd1,
    ERR_FILL  = 2'd2
  } err_source_e;

  // Doorbell intake
  logic                           intake_valid;
  gdr_sq_db_t                     intake_db;
  logic                           intake_has_entry;
  logic           [  ENTRY_W-1:0] intake_entry;
  logic                           intake_write_pending;
  logic                           intake_take;
  logic                           intake_op_done;
  logic                           intake_alloc_now;
  sq_db_aux_t                     intake_aux;

  // Operations
  logic                           op_locked;
  op_source_e                     op_locked_source;
  op_source_e                     op_source;
  logic                           op_doorbell_valid;
  turn_t                          op_doorbell;
  turn_t                          op_selected;
  logic                           turn_send;
  logic                           turn_kept;
  logic                           turn_open;
  logic                           turn_valid;
  logic                           send_taken;
  logic           [NEW_COUNT_W:0] send_in_pipe;
  logic                           new_credit;

  // Errors
  logic                           exec_err_q_valid;
  logic                           exec_err_q_ready;
  gdr_err_event_t                 exec_err_q;
  logic           [          4:0] exec_err_count;
  logic                           err_locked;
  err_source_e                    err_locked_source;
  err_source_e                    err_source;

  // Doorbell intake: an inline WQE is written to the buffer before its doorbell is issued. A
  // DB_SQ_INLINE record without inline_data only moves the producer, as a DB_SQ does, and its
  // WQE is fetched from the send queue.
  assign intake_op_done = op_doorbell_valid && sched_ctx_db_ready;
  assign db_sched_sq_ready = init_done && (!intake_valid || intake_op_done);
  assign intake_take = db_sched_sq_valid && db_sched_sq_ready;
  assign intake_alloc_now = intake_take && db_sched_sq.has_wqe && db_sched_sq.wqe.inline_data &&
      buf_intake_alloc_valid;
  assign intake_buf_alloc = intake_alloc_now;
  assign intake_buf_wr_valid = (intake_alloc_now || intake_write_pending) && buf_intake_wr_ready;
  assign intake_buf_wr_entry = intake_write_pending ? intake_entry : buf_intake_alloc_entry;
  assign intake_buf_wr_wqe = intake_write_pending ? intake_db.wqe : db_sched_sq.wqe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid <= 1'b0;
      intake_has_entry <= 1'b0;
      intake_write_pending <= 1'b0;
    end else begin
      if (intake_take) begin
        intake_valid <= 1'b1;
        intake_has_entry <= intake_alloc_now;
        intake_write_pending <= intake_alloc_now && !buf_intake_wr_ready;
      end else begin
        if (intake_op_done) intake_valid <= 1'b0;
        if (buf_intake_wr_ready) intake_write_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_take) begin
      intake_db <= db_sched_sq;
      intake_entry <= buf_intake_alloc_entry;
    end
  end

  always_comb begin
    intake_aux = '0;
    intake_aux.inline_valid = intake_has_entry;
    intake_aux.entry = intake_entry;
    intake_aux.opcode = {intake_db.wqe.fence, intake_db.wqe.opcode[WQE_OP_W-2:0]};
    intake_aux.inline_len = (intake_db.wqe.len > MLEN_W'(INLINE_BYTES)) ? 6'(INLINE_BYTES) :
        intake_db.wqe.len[5:0];
    intake_aux.producer = intake_db.producer;
    op_doorbell.kind = PB_SQ_DB;
    op_doorbell.qpn = intake_db.qpn;
    op_doorbell.aux = AUX_W'(intake_aux);
  end

  assign op_doorbell_valid = intake_valid && !intake_write_pending;

  // Doorbells have a client port of their own. A doorbell of a QP that misses in a set whose
  // ways are pinned waits there, and the turns that end those pins pass it.
  always_comb begin
    sched_ctx_db = '0;
    sched_ctx_db.kind = op_doorbell.kind;
    sched_ctx_db.qpn = op_doorbell.qpn;
    sched_ctx_db.aux = op_doorbell.aux;
  end

  assign sched_ctx_db_valid = op_doorbell_valid;

  // Reserve a place in the new-job queue for every send issued into pipeline B, and give it
  // back when the send executes without a job or its job leaves the queue. A send turn
  // waits for a place here, so the execute stage never waits on the queue, and a confirm,
  // which frees the records the queue drains into, never waits behind a send.
  assign turn_send = ready_turn.kind == PB_SEND;
  assign new_credit = (send_in_pipe + (NEW_COUNT_W + 1)'(new_job_held)) <
      (NEW_COUNT_W + 1)'(NEW_DEPTH);

  // Gate every turn here. No packet starts while CONTROL.ENABLE is 0, but a turn already
  // offered to pipeline B stays offered, because an offered operation may not be withdrawn,
  // and refetch pokes still pass. The credit of an offered send cannot be lost, since the
  // places held only grow when a send is taken.
  assign turn_kept = op_locked && (op_locked_source == SRC_TURN);
  assign turn_open = (ready_turn.kind == PB_SQ_DB) ||
      ((regs_sched_enable || turn_kept) && (!turn_send || new_credit));
  assign turn_valid = ready_turn_valid && turn_open;
  assign send_taken = ready_turn_valid && ready_turn_ready && turn_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_in_pipe <= '0;
    end else if (send_taken != exec_send_seen) begin
      send_in_pipe <= send_taken ? send_in_pipe + 1'b1 : send_in_pipe - 1'b1;
    end
  end

  // Operations on pipeline B client 0: confirms, then missing ranges, then turns. The choice
  // holds until it is taken, so the payload never changes under a stalled valid.
  always_comb begin
    if (op_locked) begin
      op_source = op_locked_source;
    end else if (fill_confirm_valid) begin
      op_source = SRC_CONFIRM;
    end else if (rereq_op_valid) begin
      op_source = SRC_REREQ;
    end else begin
      op_source = SRC_TURN;
    end

    unique case (op_source)
      SRC_CONFIRM: begin
        sched_ctx_op_valid = fill_confirm_valid;
        op_selected = fill_confirm;
      end
      SRC_REREQ: begin
        sched_ctx_op_valid = rereq_op_valid;
        op_selected.kind = rereq_op.kind;
        op_selected.qpn = rereq_op.qpn;
        op_selected.aux = rereq_op.aux;
      end
      default: begin
        sched_ctx_op_valid = turn_valid;
        op_selected = ready_turn;
      end
    endcase

    sched_ctx_op = '0;
    sched_ctx_op.kind = op_selected.kind;
    sched_ctx_op.qpn = op_selected.qpn;
    sched_ctx_op.aux = op_selected.aux;
    if (op_source == SRC_TURN) sched_ctx_op.rx.ext.raw = EXT_W'(ready_turn_grant);
    if (op_source == SRC_REREQ) sched_ctx_op.rx = rereq_op.rx;
  end

  assign fill_confirm_ready = sched_ctx_op_ready && (op_source == SRC_CONFIRM);
  assign ready_turn_ready = sched_ctx_op_ready && (op_source == SRC_TURN) && turn_open;
  assign rereq_op_ready = sched_ctx_op_ready && (op_source == SRC_REREQ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_locked <= 1'b0;
      op_locked_source <= SRC_CONFIRM;
    end else begin
      op_locked <= sched_ctx_op_valid && !sched_ctx_op_ready;
      op_locked_source <= op_source;
    end
  end

  // Errors to the retransmission unit
  gdr_fifo #(
      .T          (gdr_err_event_t),
      .DEPTH      (EXEC_ERR_DEPTH),
      .ALMOST_FULL(EXEC_ERR_DEPTH - EXEC_SLACK)
  ) u_exec_err_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (exec_err_valid),
      .in_ready   (exec_err_q_in_ready),
      .in_data    (exec_err),
      .out_valid  (exec_err_q_valid),
      .out_ready  (exec_err_q_ready),
      .out_data   (exec_err_q),
      .count      (exec_err_count),
      .almost_full(exec_err_full)
  );

  always_comb begin
    if (err_locked) begin
      err_source = err_locked_source;
    end else if (exec_err_q_valid) begin
      err_source = ERR_EXEC;
    end else if (fetch_err_valid) begin
      err_source = ERR_FETCH;
    end else begin
      err_source = ERR_FILL;
    end

    unique case (err_source)
      ERR_EXEC: begin
        sched_retx_err_valid = exec_err_q_valid;
        sched_retx_err = exec_err_q;
      end
      ERR_FETCH: begin
        sched_retx_err_valid = fetch_err_valid;
        sched_retx_err = fetch_err;
      end
      default: begin
        sched_retx_err_valid = fill_err_valid;
        sched_retx_err = fill_err;
      end
    endcase
  end

  assign exec_err_q_ready = sched_retx_err_ready && (err_source == ERR_EXEC);
  assign fetch_err_ready  = sched_retx_err_ready && (err_source == ERR_FETCH);
  assign fill_err_ready   = sched_retx_err_ready && (err_source == ERR_FILL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_locked <= 1'b0;
      err_locked_source <= ERR_EXEC;
    end else begin
      err_locked <= sched_retx_err_valid && !sched_retx_err_ready;
      err_locked_source <= err_source;
    end
  end

  assign unused_fifo_status = ^{exec_err_q_in_ready, exec_err_count, intake_db.has_wqe};

endmodule
