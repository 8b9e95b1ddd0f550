// Acknowledgment generator

module gdr_ack_gen
  import gdr_pkg::*;
#(
    parameter int TIMER_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    // Requests from the sequence tracker
    input  logic         rspseq_ackgen_req_valid,
    output logic         rspseq_ackgen_req_ready,
    input  gdr_ack_req_t rspseq_ackgen_req,
    output logic         ackgen_rspseq_arm_credit,

    // Descriptors to the framer
    output logic         ackgen_framer_desc_valid,
    input  logic         ackgen_framer_desc_ready,
    output gdr_tx_desc_t ackgen_framer_desc,

    // Coalescing flushes on pipeline A
    output logic       ackgen_ctx_flush_valid,
    input  logic       ackgen_ctx_flush_ready,
    output gdr_pa_op_t ackgen_ctx_flush,

    // Registers and time
    input logic [TICK_W-1:0] regs_ack_time,
    input logic [TICK_W-1:0] regs_tick_count,

    // Counter pulses
    output logic ackgen_regs_ack_sent,
    output logic ackgen_regs_nak_sent,
    output logic ackgen_regs_cnp_sent
);

  localparam int TIMER_COUNT_W = $clog2(TIMER_DEPTH + 1);

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [TICK_W-1:0] tick;
  } timer_entry_t;

  gdr_ack_req_t request;
  logic         request_take;
  logic         desc_in_valid;
  logic         desc_in_ready;
  logic         timer_push;

  assign request = rspseq_ackgen_req;

  // Take every request while the descriptor buffer has room. Timer arms
  // could always go, but the ready must not depend on the request itself.
  assign rspseq_ackgen_req_ready = desc_in_ready;
  assign request_take = rspseq_ackgen_req_valid && rspseq_ackgen_req_ready;
  assign desc_in_valid = rspseq_ackgen_req_valid && request.now;
  assign timer_push = request_take && !request.now;

  // Build the descriptor
  gdr_tx_desc_t desc;

  always_comb begin
    desc          = '0;
    desc.tx_class = TXC_ACK;
    desc.qpn      = request.qpn;
    desc.opcode   = request.opcode;
    desc.psn      = request.cum_psn;
    desc.peer     = request.peer;
    desc.pay_len  = '0;
    if (request.opcode == OP_ACK) begin
      desc.ext.ack.syndrome   = request.syndrome;
      desc.ext.ack.cum_psn    = request.cum_psn;
      desc.ext.ack.sack_count = request.sack_count;
      desc.ext.ack.nak_psn    = request.nak_psn;
      desc.ext.ack.sack       = request.sack;
    end
  end

  // Descriptor register with a skid entry behind it
  gdr_skid #(
      .T(gdr_tx_desc_t)
  ) u_desc_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_in_valid),
      .in_ready (desc_in_ready),
      .in_data  (desc),
      .out_valid(ackgen_framer_desc_valid),
      .out_ready(ackgen_framer_desc_ready),
      .out_data (ackgen_framer_desc)
  );

  // Coalescing timers in arming order
  timer_entry_t                     timer_in;
  timer_entry_t                     timer_head;
  logic                             timer_head_valid;
  logic                             timer_pop;
  logic                             timer_in_ready;
  logic         [TIMER_COUNT_W-1:0] unused_timer_count;
  logic                             unused_timer_almost_full;
  logic                             unused_timer_in_ready;

  assign timer_in.qpn = request.qpn;
  assign timer_in.tick = regs_tick_count;
  assign unused_timer_in_ready = timer_in_ready;

  gdr_fifo #(
      .T    (timer_entry_t),
      .DEPTH(TIMER_DEPTH)
  ) u_timer_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (timer_push),
      .in_ready   (timer_in_ready),
      .in_data    (timer_in),
      .out_valid  (timer_head_valid),
      .out_ready  (timer_pop),
      .out_data   (timer_head),
      .count      (unused_timer_count),
      .almost_full(unused_timer_almost_full)
  );

  // The age compare of the head is registered, so a new head is judged one
  // cycle after it arrives
  logic [TICK_W-1:0] head_age;
  logic [TICK_W-1:0] ack_time_q;
  logic              head_due_q;
  logic              flush_load;

  // A coalescing time of 0 acts as 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_time_q <= TICK_W'(1);
    end else begin
      ack_time_q <= (regs_ack_time == '0) ? TICK_W'(1) : regs_ack_time;
    end
  end

  assign head_age   = regs_tick_count - timer_head.tick;
  assign flush_load = head_due_q && (!ackgen_ctx_flush_valid || ackgen_ctx_flush_ready);
  assign timer_pop  = flush_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_due_q <= 1'b0;
    end else begin
      head_due_q <= timer_head_valid && !timer_pop && (head_age >= ack_time_q);
    end
  end

  // Flush op register, carrying the arming tick
  logic [ QPN_W-1:0] flush_qpn_q;
  logic [TICK_W-1:0] flush_tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ackgen_ctx_flush_valid <= 1'b0;
    end else if (flush_load || ackgen_ctx_flush_ready) begin
      ackgen_ctx_flush_valid <= flush_load;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_load) begin
      flush_qpn_q  <= timer_head.qpn;
      flush_tick_q <= timer_head.tick;
    end
  end

  always_comb begin
    ackgen_ctx_flush      = '0;
    ackgen_ctx_flush.kind = PA_ACK_FLUSH;
    ackgen_ctx_flush.qpn  = flush_qpn_q;
    ackgen_ctx_flush.aux  = AUX_W'(flush_tick_q);
  end

  // Return a credit for every timer entry that leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ackgen_rspseq_arm_credit <= 1'b0;
    end else begin
      ackgen_rspseq_arm_credit <= timer_pop;
    end
  end

  // Counter pulses
  logic desc_sent;

  assign desc_sent = ackgen_framer_desc_valid && ackgen_framer_desc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ackgen_regs_ack_sent <= 1'b0;
      ackgen_regs_nak_sent <= 1'b0;
      ackgen_regs_cnp_sent <= 1'b0;
    end else begin
      ackgen_regs_ack_sent <= desc_sent && (ackgen_framer_desc.opcode == OP_ACK) &&
          (ackgen_framer_desc.ext.ack.syndrome == SYN_ACK);
      ackgen_regs_nak_sent <= desc_sent && (ackgen_framer_desc.opcode == OP_ACK) &&
          (ackgen_framer_desc.ext.ack.syndrome != SYN_ACK);
      ackgen_regs_cnp_sent <= desc_sent && (ackgen_framer_desc.opcode == OP_CNP);
    end
  end

endmodule
