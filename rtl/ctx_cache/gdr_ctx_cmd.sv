// QP command sequencer

module gdr_ctx_cmd
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic init_done,

    input  logic                    regs_ctx_cmd_valid,
    output logic                    regs_ctx_cmd_ready,
    input  gdr_qp_cmd_e             regs_ctx_cmd,
    input  logic        [QPN_W-1:0] regs_ctx_cmd_qpn,
    output logic                    ctx_regs_cmd_done,
    output logic                    ctx_regs_cmd_err,

    // Lookup through pipeline A
    output logic       cmd_valid,
    input  logic       cmd_ready,
    output gdr_pa_op_t cmd_op,

    input logic            cmd_res_valid,
    input ctx_cmd_result_e cmd_res,
    input logic            cmd_done,
    input logic            cmd_err
);

  typedef enum logic [2:0] {
    C_IDLE,
    C_ISSUE,
    C_RESULT,
    C_BACKOFF,
    C_WAIT
  } cmd_state_e;

  localparam int BACKOFF_W = 4;

  cmd_state_e state;
  logic [BACKOFF_W-1:0] backoff;
  gdr_qp_cmd_e cmd_q;
  logic [QPN_W-1:0] qpn_q;

  assign regs_ctx_cmd_ready = init_done && (state == C_IDLE);
  assign cmd_valid = (state == C_ISSUE);

  always_comb begin
    cmd_op = '0;
    cmd_op.kind = PA_CMD;
    cmd_op.qpn = qpn_q;
    cmd_op.aux = AUX_W'(cmd_q);
  end

  // Issue, then retry or wait for the miss entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= C_IDLE;
      backoff <= '0;
      cmd_q <= QPC_LOAD;
      qpn_q <= '0;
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
          end
        end
        C_ISSUE: begin
          if (cmd_ready) state <= C_RESULT;
        end
        C_RESULT: begin
          if (cmd_res_valid) begin
            unique case (cmd_res)
              CMD_RES_DONE: begin
                state <= C_IDLE;
                ctx_regs_cmd_done <= 1'b1;
                ctx_regs_cmd_err <= 1'b0;
              end
              CMD_RES_ERROR: begin
                state <= C_IDLE;
                ctx_regs_cmd_done <= 1'b1;
                ctx_regs_cmd_err <= 1'b1;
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
        default: begin
          if (cmd_done) begin
            state <= C_IDLE;
            ctx_regs_cmd_done <= 1'b1;
            ctx_regs_cmd_err <= cmd_err;
          end
        end
      endcase
    end
  end

endmodule
