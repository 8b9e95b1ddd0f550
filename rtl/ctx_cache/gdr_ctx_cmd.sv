// QP command sequencer

module gdr_ctx_cmd
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic init_done,

    // The receive queue has a place for the flush of a MODIFY
    input logic flush_room,

    input  logic                    regs_ctx_cmd_valid,
    output logic                    regs_ctx_cmd_ready,
    input  gdr_qp_cmd_e             regs_ctx_cmd,
    input  logic        [QPN_W-1:0] regs_ctx_cmd_qpn,
    output logic                    ctx_regs_cmd_done,
    output logic                    ctx_regs_cmd_err,

    // Lookup through pipeline A, or a release to execute there
    output logic       cmd_valid,
    input  logic       cmd_ready,
    output gdr_pa_op_t cmd_op,
    output logic       cmd_exec,

    // Release to execute in pipeline B
    output logic       cmd_b_valid,
    input  logic       cmd_b_ready,
    output gdr_pb_op_t cmd_b_op,

    input logic            cmd_res_valid,
    input ctx_cmd_result_e cmd_res,
    input logic            cmd_done,
    input logic            cmd_err,

    // Every way of the command's set holds a failed line
    input logic cmd_set_failed,

    // A release of this sequencer at the execute stage of each pipeline
    input logic a_release_seen,
    input logic b_release_seen,

    // Pipeline B writes the CFG of the command's QP
    input logic b_cfg_written
);

  typedef enum logic [2:0] {
    C_IDLE,
    C_ISSUE,
    C_RESULT,
    C_BACKOFF,
    C_WAIT,
    C_RELEASE,
    C_SETTLE
  } cmd_state_e;

  localparam int BACKOFF_W = 4;

  cmd_state_e state;
  logic [BACKOFF_W-1:0] backoff;
  gdr_qp_cmd_e cmd_q;
  logic [QPN_W-1:0] qpn_q;
  logic load_q;
  logic fill_err_q;
  logic a_sent_q;
  logic b_sent_q;
  logic a_seen_q;
  logic b_seen_q;
  logic a_seen;
  logic b_seen;

  assign regs_ctx_cmd_ready = init_done && flush_room && (state == C_IDLE);

  // Lookup of the command or of its LOAD, then the releases of a MODIFY
  assign cmd_exec = (state == C_RELEASE);
  assign cmd_valid = (state == C_ISSUE) || (cmd_exec && !a_sent_q);
  assign cmd_b_valid = cmd_exec && !b_sent_q;

  always_comb begin
    cmd_op = '0;
    cmd_op.qpn = qpn_q;
    if (cmd_exec) begin
      cmd_op.kind = PA_RELEASE;
      cmd_op.aux[CTX_AUX_KEEP_LIVE] = 1'b1;
      cmd_op.aux[CTX_AUX_FROM_CMD] = 1'b1;
    end else begin
      cmd_op.kind = PA_CMD;
      cmd_op.aux  = AUX_W'(load_q ? QPC_LOAD : cmd_q);
    end
    cmd_b_op = '0;
    cmd_b_op.kind = PB_RELEASE;
    cmd_b_op.qpn = qpn_q;
    cmd_b_op.aux[CTX_AUX_KEEP_LIVE] = 1'b1;
    cmd_b_op.aux[CTX_AUX_FROM_CMD] = 1'b1;
  end

  assign a_seen = a_seen_q || a_release_seen;
  assign b_seen = b_seen_q || b_release_seen;

  // Issue, then retry or wait for the miss entry. A MODIFY or DESTROY that finds its QP not
  // cached loads the line first, so that the pool entries its RSP and REQ name come back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= C_IDLE;
      backoff <= '0;
      cmd_q <= QPC_LOAD;
      qpn_q <= '0;
      load_q <= 1'b0;
      fill_err_q <= 1'b0;
      a_sent_q <= 1'b0;
      b_sent_q <= 1'b0;
      a_seen_q <= 1'b0;
      b_seen_q <= 1'b0;
      ctx_regs_cmd_done <= 1'b0;
      ctx_regs_cmd_err <= 1'b0;
    end else begin
      ctx_regs_cmd_done <= 1'b0;
      unique case (state)
        C_IDLE: begin
          if (regs_ctx_cmd_valid && regs_ctx_cmd_ready) begin
            state <= C_ISSUE;
            cmd_q <= regs_ctx_cmd;
            qpn_q <= regs_ctx_cmd_qpn;
            load_q <= 1'b0;
            fill_err_q <= 1'b0;
          end
        end
        C_ISSUE: begin
          if (cmd_ready) state <= C_RESULT;
        end
        C_RESULT: begin
          if (cmd_res_valid) begin
            unique case (cmd_res)
              CMD_RES_DONE: begin
                // Load a line that a MODIFY or DESTROY did not find, unless no way of its set
                // can take it. A LOAD that finds the line cached or being read lets the command
                // look it up again.
                if (load_q) begin
                  state  <= C_ISSUE;
                  load_q <= 1'b0;
                end else if (cmd_q != QPC_LOAD && !cmd_set_failed) begin
                  state  <= C_ISSUE;
                  load_q <= 1'b1;
                end else begin
                  state <= C_IDLE;
                  ctx_regs_cmd_done <= 1'b1;
                  ctx_regs_cmd_err <= 1'b0;
                end
              end
              CMD_RES_ERROR: begin
                if (load_q) begin
                  state  <= C_ISSUE;
                  load_q <= 1'b0;
                end else begin
                  state <= C_IDLE;
                  ctx_regs_cmd_done <= 1'b1;
                  ctx_regs_cmd_err <= 1'b1;
                end
              end
              CMD_RES_RETRY: begin
                state   <= C_BACKOFF;
                backoff <= '1;
              end
              default: state <= C_WAIT;
            endcase
          end
        end
        C_BACKOFF: begin
          backoff <= backoff - 1'b1;
          if (backoff == '0) state <= C_ISSUE;
        end
        C_WAIT: begin
          if (cmd_done && !load_q && cmd_q != QPC_DESTROY) begin
            // The miss entry ends a fill when pipeline B takes it, or at a failed read, before
            // the new CFG is written. Pipeline A takes its copy first, so B's write covers both.
            state <= C_SETTLE;
            fill_err_q <= cmd_err;
          end else if (cmd_done && !load_q) begin
            state <= C_IDLE;
            ctx_regs_cmd_done <= 1'b1;
            ctx_regs_cmd_err <= cmd_err || fill_err_q;
          end else if (cmd_done && cmd_q == QPC_MODIFY && cmd_err) begin
            state <= C_IDLE;
            ctx_regs_cmd_done <= 1'b1;
            ctx_regs_cmd_err <= 1'b1;
          end else if (cmd_done && cmd_q == QPC_MODIFY) begin
            // The fill has read the new CFG, so only the releases of the MODIFY are left
            state <= C_RELEASE;
            load_q <= 1'b0;
            a_sent_q <= 1'b0;
            b_sent_q <= 1'b0;
            a_seen_q <= 1'b0;
            b_seen_q <= 1'b0;
          end else if (cmd_done) begin
            state <= C_ISSUE;
            load_q <= 1'b0;
            fill_err_q <= cmd_err;
          end
        end
        C_SETTLE: begin
          if (b_cfg_written) begin
            state <= C_IDLE;
            ctx_regs_cmd_done <= 1'b1;
            ctx_regs_cmd_err <= fill_err_q;
          end
        end
        default: begin
          if (cmd_valid && cmd_ready) a_sent_q <= 1'b1;
          if (cmd_b_valid && cmd_b_ready) b_sent_q <= 1'b1;
          a_seen_q <= a_seen;
          b_seen_q <= b_seen;
          if (a_seen && b_seen) begin
            state <= C_IDLE;
            ctx_regs_cmd_done <= 1'b1;
            ctx_regs_cmd_err <= 1'b0;
          end
        end
      endcase
    end
  end

endmodule
