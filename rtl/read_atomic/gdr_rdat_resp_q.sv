// Response queue that forgets flushed QPs

module gdr_rdat_resp_q
  import gdr_pkg::*;
#(
    parameter int DEPTH = 4,
    // A push in the cycle of a flush is older than the flush
    parameter bit PUSH_OLDER = 1'b1,
    localparam int INDEX_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Responses in
    input  logic                       push,
    input  gdr_tx_desc_t               push_desc,
    output logic         [COUNT_W-1:0] count,

    // QP reset or error
    input logic             flush_valid,
    input logic [QPN_W-1:0] flush_qpn,

    // Responses out, and flushed ones whose cells must be freed
    output logic         out_valid,
    input  logic         out_ready,
    output gdr_tx_desc_t out_desc,
    output logic         drop_valid,
    input  logic         drop_ready,
    output gdr_tx_desc_t drop_desc
);

  gdr_tx_desc_t [  DEPTH-1:0] slot_desc;
  logic         [  DEPTH-1:0] slot_kill;
  logic         [INDEX_W-1:0] head;
  logic         [INDEX_W-1:0] tail;
  logic                       head_valid;
  logic                       head_kill;
  logic                       pop;
  logic                       out_shown;

  assign head_valid = (count != '0);
  assign head_kill = slot_kill[head] ||
      (flush_valid && !out_shown && (slot_desc[head].qpn == flush_qpn));

  // A response already offered to the framer stays offered
  assign out_valid = head_valid && (out_shown || !head_kill);
  assign out_desc = slot_desc[head];
  assign drop_valid = head_valid && !out_shown && head_kill;
  assign drop_desc = slot_desc[head];
  assign pop = (out_valid && out_ready) || (drop_valid && drop_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      count <= '0;
      slot_kill <= '0;
      out_shown <= 1'b0;
    end else begin
      // Mark every waiting response of a flushed QP
      for (int i = 0; i < DEPTH; i++) begin
        if (flush_valid && (slot_desc[i].qpn == flush_qpn)) slot_kill[i] <= 1'b1;
      end
      if (push) begin
        slot_kill[tail] <= PUSH_OLDER && flush_valid && (push_desc.qpn == flush_qpn);
        tail <= (tail == INDEX_W'(DEPTH - 1)) ? '0 : tail + 1'b1;
      end
      if (pop) head <= (head == INDEX_W'(DEPTH - 1)) ? '0 : head + 1'b1;
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
      out_shown <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (push) slot_desc[tail] <= push_desc;
  end

endmodule
