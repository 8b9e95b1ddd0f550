// Retransmission bitmap stages

module gdr_retx_bitmap
  import gdr_pkg::*;
  import gdr_retx_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage 1, registered by the execute stage
    input logic                                          exec_post_valid,
    input post_t                                         exec_post,
    input bitmap_op_t                                    exec_bitmap,
    input logic       [gdr_sched_pkg::CONFIRM_TAG_W-1:0] exec_confirm_tag,

    // Stage occupancy before the outputs
    output logic [1:0] bitmap_busy_job,
    output logic [1:0] bitmap_busy_lookup,
    output logic [1:0] bitmap_busy_run,
    output logic [1:0] bitmap_busy_search,
    output logic       bitmap_single_next,

    // Jobs that survived the mark check, and completion runs
    output logic  bitmap_post_valid,
    output post_t bitmap_post,

    // Lookups of open requests that survived the mark check
    output logic        bitmap_lookup_valid,
    output ort_lookup_t bitmap_lookup,

    // Hole searches, rotated so that bit 0 is the first PSN searched
    output logic               bitmap_search_valid,
    output post_t              bitmap_search,
    output logic  [WINDOW-1:0] bitmap_search_holes,

    // Confirm verdict
    output logic                                    bitmap_confirm_valid,
    output logic [gdr_sched_pkg::CONFIRM_TAG_W-1:0] bitmap_confirm_tag,
    output logic                                    bitmap_confirm_keep
);

  localparam int unsigned SPAN_W = WINDOW_W + 1;

  // Positions first + 0 .. first + count - 1 of the ring
  function automatic logic [WINDOW-1:0] ring_span(logic [WINDOW_W-1:0] first,
                                                  logic [SPAN_W-1:0] count);
    logic [WINDOW-1:0] low;
    for (int i = 0; i < WINDOW; i++) low[i] = (SPAN_W'(i) < count);
    return WINDOW'({low, low} >> (WINDOW_W'(WINDOW) - first));
  endfunction

  // ---------------------------------------------------------------------
  // Stage 1: window and mark masks, bitmap read
  // ---------------------------------------------------------------------

  logic [WINDOW-1:0] window_s1;
  logic [WINDOW-1:0] marks_s1;

  always_comb begin
    window_s1 = ring_span(exec_bitmap.window_start[WINDOW_W-1:0], exec_bitmap.window_len);
    marks_s1  = '0;
    for (int k = 0; k < SACK_RANGES; k++) begin
      if (exec_bitmap.range_valid[k]) begin
        marks_s1 = marks_s1 | ring_span(exec_bitmap.ranges[k].start[WINDOW_W-1:0],
                                        SPAN_W'(exec_bitmap.ranges[k].len_m1) + 1'b1);
      end
    end
    marks_s1 = marks_s1 & window_s1;
  end

  logic              read_en;
  logic [WINDOW-1:0] read_word_s2;
  logic [WINDOW-1:0] read_resent_s2;
  logic              write_en;
  logic [ BMP_W-1:0] write_handle;
  logic [WINDOW-1:0] write_word;
  logic [WINDOW-1:0] write_resent;

  assign read_en = exec_post_valid && exec_bitmap.held && !exec_bitmap.fresh;

  gdr_ram_1r1w #(
      .DEPTH(BITMAPS),
      .WIDTH(WINDOW)
  ) u_bitmap_ram (
      .clk    (clk),
      .wr_en  (write_en),
      .wr_addr(write_handle),
      .wr_data(write_word),
      .wr_strb(1'b1),
      .rd_en  (read_en),
      .rd_addr(exec_bitmap.handle),
      .rd_data(read_word_s2)
  );

  // PSNs resent for a selective NAK since the last timeout or go-back round
  gdr_ram_1r1w #(
      .DEPTH(BITMAPS),
      .WIDTH(WINDOW)
  ) u_resent_ram (
      .clk    (clk),
      .wr_en  (write_en),
      .wr_addr(write_handle),
      .wr_data(write_resent),
      .wr_strb(1'b1),
      .rd_en  (read_en),
      .rd_addr(exec_bitmap.handle),
      .rd_data(read_resent_s2)
  );

  logic                                          valid_s2;
  post_t                                         post_s2;
  bitmap_op_t                                    op_s2;
  logic       [                      WINDOW-1:0] window_s2;
  logic       [                      WINDOW-1:0] marks_s2;
  logic       [gdr_sched_pkg::CONFIRM_TAG_W-1:0] confirm_tag_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= exec_post_valid;
  end

  always_ff @(posedge clk) begin
    if (exec_post_valid) begin
      post_s2   <= exec_post;
      op_s2     <= exec_bitmap;
      window_s2 <= window_s1;
      marks_s2  <= marks_s1;
    end
    if (exec_post_valid && exec_bitmap.confirm) confirm_tag_s2 <= exec_confirm_tag;
  end

  // The mask fields were used in stage 1
  logic unused_masks_s2;

  assign unused_masks_s2 = ^{op_s2.window_start, op_s2.window_len, op_s2.range_valid, op_s2.ranges,
      op_s2.resend_near};

  // ---------------------------------------------------------------------
  // Stage 2: merge the marks, write back, read the verdicts
  // ---------------------------------------------------------------------

  logic              forward_valid;
  logic [ BMP_W-1:0] forward_handle;
  logic [WINDOW-1:0] forward_word;
  logic [WINDOW-1:0] forward_resent;
  logic [WINDOW-1:0] old_s2;
  logic [WINDOW-1:0] old_resent_s2;
  logic [WINDOW-1:0] word_s2;
  logic [WINDOW-1:0] kept_resent_s2;
  logic [WINDOW-1:0] resent_s2;
  logic              job_marked_s2;
  logic              confirm_marked_s2;
  logic              resend_seen_s2;
  logic              resend_drop_s2;

  // Take the words written in the cycle of the read, which the RAM does not return
  always_comb begin
    if (!op_s2.held || op_s2.fresh) begin
      old_s2 = '0;
      old_resent_s2 = '0;
    end else if (forward_valid && (forward_handle == op_s2.handle)) begin
      old_s2 = forward_word;
      old_resent_s2 = forward_resent;
    end else begin
      old_s2 = read_word_s2;
      old_resent_s2 = read_resent_s2;
    end
  end

  assign word_s2 = (old_s2 & window_s2) | marks_s2;
  assign job_marked_s2 = word_s2[post_s2.carry.psn[WINDOW_W-1:0]];
  assign confirm_marked_s2 = word_s2[op_s2.confirm_psn[WINDOW_W-1:0]];

  // Test and set the resent bit of a selective resend
  assign kept_resent_s2 = op_s2.resend_clear ? '0 : (old_resent_s2 & window_s2);
  assign resend_seen_s2 = kept_resent_s2[op_s2.resend_psn[WINDOW_W-1:0]];
  assign resend_drop_s2 = op_s2.resend_test && resend_seen_s2;

  always_comb begin
    resent_s2 = kept_resent_s2;
    if (op_s2.resend_test) begin
      resent_s2[op_s2.resend_psn[WINDOW_W-1:0]] = window_s2[op_s2.resend_psn[WINDOW_W-1:0]];
    end
  end

  assign write_en = valid_s2 && op_s2.write;
  assign write_handle = op_s2.handle;
  assign write_word = word_s2;
  assign write_resent = resent_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) forward_valid <= 1'b0;
    else forward_valid <= write_en;
  end

  always_ff @(posedge clk) begin
    if (write_en) begin
      forward_handle <= write_handle;
      forward_word   <= write_word;
      forward_resent <= write_resent;
    end
  end

  logic                                     valid_s3;
  post_t                                    post_s3;
  logic                                     search_s3;
  logic  [                       PSN_W-1:0] search_start_s3;
  logic  [                      SPAN_W-1:0] search_len_s3;
  logic  [                      WINDOW-1:0] word_s3;
  logic                                     confirm_s3;
  logic  [gdr_sched_pkg::CONFIRM_TAG_W-1:0] confirm_tag_s3;
  logic                                     confirm_keep_s3;
  logic                                     job_kept_s2;
  logic                                     lookup_kept_s2;
  logic                                     lookup_s3;
  ort_lookup_t                              lookup_data_s3;

  // A marked PSN is held by the responder, whether it is a packet or an open request
  // A selective resend already made in this round is dropped the same way
  assign job_kept_s2 = post_s2.carry.job && !job_marked_s2 && !resend_drop_s2;
  assign lookup_kept_s2 = post_s2.carry.lookup && !job_marked_s2 && !resend_drop_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3   <= 1'b0;
      search_s3  <= 1'b0;
      confirm_s3 <= 1'b0;
      lookup_s3  <= 1'b0;
    end else begin
      valid_s3   <= valid_s2 && (job_kept_s2 || post_s2.carry.run);
      search_s3  <= valid_s2 && op_s2.search;
      confirm_s3 <= valid_s2 && op_s2.confirm;
      lookup_s3  <= valid_s2 && lookup_kept_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && lookup_kept_s2) begin
      lookup_data_s3.sweep <= post_s2.carry.sweep;
      lookup_data_s3.close <= 1'b0;
      lookup_data_s3.hold_seq <= '0;
      lookup_data_s3.sweep_end <= post_s2.carry.acked_psn;
      lookup_data_s3.qpn <= post_s2.carry.qpn;
      lookup_data_s3.psn <= post_s2.carry.psn;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      post_s3 <= post_s2;
      post_s3.carry.job <= job_kept_s2;
      search_start_s3 <= op_s2.search_start;
      search_len_s3 <= resend_drop_s2 ? '0 : op_s2.search_len;
      word_s3 <= word_s2;
      confirm_tag_s3 <= confirm_tag_s2;
      confirm_keep_s3 <= op_s2.confirm_keep && !confirm_marked_s2;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 3: outputs
  // ---------------------------------------------------------------------

  logic [WINDOW-1:0] unmarked_s3;
  logic [WINDOW-1:0] span_s3;

  // Rotate the unmarked positions so that bit 0 is the first PSN of the search
  always_comb begin
    unmarked_s3 = WINDOW'({~word_s3, ~word_s3} >> search_start_s3[WINDOW_W-1:0]);
    for (int i = 0; i < WINDOW; i++) span_s3[i] = (SPAN_W'(i) < search_len_s3);
  end

  assign bitmap_post_valid = valid_s3;
  assign bitmap_post = post_s3;

  always_comb begin
    bitmap_search = post_s3;
    bitmap_search.carry.job = 1'b1;
    bitmap_search.carry.run = 1'b0;
    bitmap_search.carry.flush = 1'b0;
    bitmap_search.carry.psn = search_start_s3;
  end

  assign bitmap_search_valid = search_s3;
  assign bitmap_search_holes = unmarked_s3 & span_s3;

  assign bitmap_lookup_valid = lookup_s3;
  assign bitmap_lookup = lookup_data_s3;

  assign bitmap_confirm_valid = confirm_s3;
  assign bitmap_confirm_tag = confirm_tag_s3;
  assign bitmap_confirm_keep = confirm_keep_s3;

  assign bitmap_busy_job = {exec_post_valid && exec_post.carry.job, valid_s2 && post_s2.carry.job};
  assign bitmap_busy_lookup = {
    exec_post_valid && exec_post.carry.lookup, valid_s2 && post_s2.carry.lookup
  };
  assign bitmap_busy_run = {exec_post_valid && exec_post.carry.run, valid_s2 && post_s2.carry.run};
  assign bitmap_busy_search = {exec_post_valid && exec_bitmap.search, valid_s2 && op_s2.search};

  // Stage 3 presents a job or run in the next cycle
  assign bitmap_single_next = valid_s2 && (post_s2.carry.job || post_s2.carry.run);

endmodule
