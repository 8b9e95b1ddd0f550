// Retransmission confirm and release

module gdr_sched_tx_confirm
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Retransmissions to park
    output logic         confirm_fill_room,
    input  logic         fill_confirm_turn,
    output logic         confirm_fill_release,
    input  logic         fill_confirm_park,
    input  gdr_tx_desc_t fill_confirm_desc,

    // Confirm requests to pipeline B and their answers
    output logic                      fill_confirm_valid,
    input  logic                      fill_confirm_ready,
    output turn_t                     fill_confirm,
    input  logic                      retx_sched_confirm_valid,
    input  logic  [CONFIRM_TAG_W-1:0] retx_sched_confirm_tag,
    input  logic                      retx_sched_confirm_keep,

    // Acknowledgments seen while a retransmission waits
    input logic                              retx_sched_acked_valid,
    input logic            [      QPN_W-1:0] retx_sched_acked_qpn,
    input logic            [      PSN_W-1:0] retx_sched_acked_psn,
    input logic            [SACK_RANGES-1:0] retx_sched_marks_valid,
    input gdr_sack_range_t [SACK_RANGES-1:0] retx_sched_marks,

    // Confirmed descriptors to the framer
    output logic         sched_framer_retx_valid,
    input  logic         sched_framer_retx_ready,
    output gdr_tx_desc_t sched_framer_retx,

    // Chains of discarded and stale descriptors to free
    input  logic        fill_confirm_free_room,
    output logic        confirm_fill_free_hold,
    output logic        confirm_fill_free_valid,
    output free_chain_t confirm_fill_free
);

  // FIFO status not needed here, the pushes are bounded by credits
  logic confirm_q_in_ready;
  logic confirm_q_almost_full;
  logic unused_fifo_status;

  localparam int DESC_W = $bits(gdr_tx_desc_t);
  localparam int TAGS_COUNT_W = $clog2(CONFIRM_TAGS + 1);
  localparam int TAG_INDEX_W = $clog2(CONFIRM_TAGS);

  // Parking
  logic         [CONFIRM_TAGS-1:0]            tag_busy;
  logic         [ TAG_INDEX_W-1:0]            tag_free;
  logic                                       tag_any;
  logic         [TAGS_COUNT_W-1:0]            tags_held;
  logic                                       park;
  logic                                       confirm_push;
  turn_t                                      confirm_in;
  logic         [             3:0]            confirm_count;
  logic                                       answer_s1;
  logic                                       keep_s1;
  logic         [ TAG_INDEX_W-1:0]            tag_s1;
  gdr_tx_desc_t                               parked_s1;
  logic                                       retx_push;
  logic                                       drop_s1;
  logic         [             3:0]            retx_count;

  // Late acknowledgment check
  logic         [CONFIRM_TAGS-1:0][QPN_W-1:0] parked_qpn;
  logic         [CONFIRM_TAGS-1:0][PSN_W-1:0] parked_psn;
  logic         [CONFIRM_TAGS-1:0]            parked_acked;
  logic         [CONFIRM_TAGS-1:0]            parked_hit;
  gdr_tx_desc_t [CONFIRM_TAGS-1:0]            ready_desc;
  logic         [CONFIRM_TAGS-1:0]            ready_acked;
  logic         [CONFIRM_TAGS-1:0]            ready_hit;
  logic         [ TAG_INDEX_W-1:0]            ready_head;
  logic         [ TAG_INDEX_W-1:0]            ready_tail;
  logic                                       head_stale;
  logic                                       head_send;
  logic                                       head_drop;
  logic                                       ready_pop;

  logic                                       unused_bits;

  // Park a retransmission until pipeline B confirms it
  always_comb begin
    tag_free = '0;
    tag_any  = 1'b0;
    for (int t = CONFIRM_TAGS - 1; t >= 0; t--) begin
      if (!tag_busy[t]) begin
        tag_free = TAG_INDEX_W'(t);
        tag_any  = 1'b1;
      end
    end
  end

  assign tags_held = TAGS_COUNT_W'($countones(tag_busy)) + TAGS_COUNT_W'(retx_count);
  assign confirm_fill_room = tag_any && (tags_held < TAGS_COUNT_W'(CONFIRM_TAGS)) &&
      (confirm_count < 4'(CONFIRM_TAGS));
  assign park = fill_confirm_park;

  always_comb begin
    confirm_in.kind = PB_CONFIRM;
    confirm_in.qpn = fill_confirm_desc.qpn;
    confirm_in.aux = '0;
    confirm_in.aux[PSN_W-1:0] = fill_confirm_desc.psn;
    confirm_in.aux[CONFIRM_TAG_LSB+:CONFIRM_TAG_W] = CONFIRM_TAG_W'(tag_free);
  end

  assign confirm_push = park;

  gdr_fifo #(
      .T    (turn_t),
      .DEPTH(CONFIRM_TAGS)
  ) u_confirm_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (confirm_push),
      .in_ready   (confirm_q_in_ready),
      .in_data    (confirm_in),
      .out_valid  (fill_confirm_valid),
      .out_ready  (fill_confirm_ready),
      .out_data   (fill_confirm),
      .count      (confirm_count),
      .almost_full(confirm_q_almost_full)
  );

  gdr_ram_1r1w #(
      .DEPTH(CONFIRM_TAGS),
      .WIDTH(DESC_W)
  ) u_parked (
      .clk    (clk),
      .wr_en  (park),
      .wr_addr(tag_free),
      .wr_data(fill_confirm_desc),
      .wr_strb(1'b1),
      .rd_en  (retx_sched_confirm_valid),
      .rd_addr(TAG_INDEX_W'(retx_sched_confirm_tag)),
      .rd_data(parked_s1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_s1 <= 1'b0;
      keep_s1 <= 1'b0;
      tag_s1 <= '0;
      tag_busy <= '0;
    end else begin
      answer_s1 <= retx_sched_confirm_valid;
      if (retx_sched_confirm_valid) begin
        keep_s1 <= retx_sched_confirm_keep;
        tag_s1  <= TAG_INDEX_W'(retx_sched_confirm_tag);
      end
      if (park) tag_busy[tag_free] <= 1'b1;
      if (answer_s1) tag_busy[tag_s1] <= 1'b0;
    end
  end

  // A PSN inside one of the broadcast SACK ranges of the QP
  function automatic logic marked(logic [QPN_W-1:0] qpn, logic [PSN_W-1:0] psn);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < SACK_RANGES; k++) begin
      logic [PSN_W-1:0] offset;
      offset = psn - retx_sched_marks[k].start;
      if (retx_sched_marks_valid[k] && (offset <= PSN_W'(retx_sched_marks[k].len_m1))) hit = 1'b1;
    end
    return hit && (qpn == retx_sched_acked_qpn);
  endfunction

  // A PSN the broadcast ACK covers, cumulatively or by a SACK range
  function automatic logic covered(logic [QPN_W-1:0] qpn, logic [PSN_W-1:0] psn);
    return (retx_sched_acked_valid && (qpn == retx_sched_acked_qpn) &&
            gdr_psn_before(psn, retx_sched_acked_psn)) || marked(qpn, psn);
  endfunction

  // Snoop acknowledgments and SACK marks that arrive after a retransmission was parked. The
  // confirm verdict is read in pipeline B, and both the answer and the wait behind the framer
  // come later.
  always_comb begin
    for (int t = 0; t < CONFIRM_TAGS; t++) begin
      parked_hit[t] = covered(parked_qpn[t], parked_psn[t]);
      ready_hit[t]  = covered(ready_desc[t].qpn, ready_desc[t].psn);
    end
  end

  always_ff @(posedge clk) begin
    if (park) begin
      parked_qpn[tag_free] <= fill_confirm_desc.qpn;
      parked_psn[tag_free] <= fill_confirm_desc.psn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_acked <= '0;
    end else begin
      for (int t = 0; t < CONFIRM_TAGS; t++) begin
        if (park && (tag_free == TAG_INDEX_W'(t))) parked_acked[t] <= 1'b0;
        else if (parked_hit[t]) parked_acked[t] <= 1'b1;
      end
    end
  end

  // Queue every answer in order. A discarded descriptor, or a kept one whose PSN was
  // acknowledged while it waited for its answer, is dropped at the head of the queue, because
  // the descriptors popped after it are released behind it.
  assign drop_s1   = !keep_s1 || parked_acked[tag_s1] || parked_hit[tag_s1];
  assign retx_push = answer_s1;

  // Queue confirmed descriptors for the framer
  always_ff @(posedge clk) begin
    if (retx_push) ready_desc[ready_tail] <= parked_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_head  <= '0;
      ready_tail  <= '0;
      retx_count  <= '0;
      ready_acked <= '0;
    end else begin
      if (retx_push) ready_tail <= ready_tail + 1'b1;
      if (ready_pop) ready_head <= ready_head + 1'b1;
      retx_count <= retx_count + 4'(retx_push) - 4'(ready_pop);
      for (int t = 0; t < CONFIRM_TAGS; t++) begin
        if (retx_push && (ready_tail == TAG_INDEX_W'(t))) ready_acked[t] <= drop_s1;
        else if (ready_hit[t]) ready_acked[t] <= 1'b1;
      end
    end
  end

  // Offer the head only in a cycle the framer takes it. A valid may not fall before it is
  // taken, and the framer's ready does not depend on this valid, so the last check can still
  // withdraw a head that waits behind higher-priority descriptors.
  assign head_stale = ready_acked[ready_head] || ready_hit[ready_head];
  assign sched_framer_retx_valid = (retx_count != '0) && !head_stale && sched_framer_retx_ready &&
      fill_confirm_turn;
  assign sched_framer_retx = ready_desc[ready_head];
  assign head_send = sched_framer_retx_valid && sched_framer_retx_ready;

  // Drop a stale head in its turn and free its chain
  assign head_drop = (retx_count != '0) && head_stale && fill_confirm_turn && fill_confirm_free_room;
  assign ready_pop = head_send || head_drop;
  assign confirm_fill_release = ready_pop;

  assign confirm_fill_free_hold = head_drop;
  assign confirm_fill_free_valid = head_drop && (sched_framer_retx.pay_len != '0);
  assign confirm_fill_free.head = sched_framer_retx.head_cell;
  assign confirm_fill_free.cells = 7'((sched_framer_retx.pay_len + PLEN_W'(BEAT_BYTES - 1)) >> 6);

  assign unused_bits = ^retx_sched_confirm_tag;
  assign unused_fifo_status = ^{confirm_q_in_ready, confirm_q_almost_full};

endmodule
