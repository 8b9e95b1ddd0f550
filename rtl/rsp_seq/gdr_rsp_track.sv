// Responder bitmap tracking

module gdr_rsp_track
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
#(
    parameter int ADVANCE_DEPTH = 8,
    parameter int CPL_DEPTH = 32,
    localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Execute stage: bitmap read, borrow and mark intent
    input  logic                    seq_track_read_valid,
    input  logic      [  BMP_W-1:0] seq_track_read_handle,
    input  logic                    seq_track_borrow,
    input  logic      [  QPN_W-1:0] seq_track_borrow_qpn,
    output logic                    track_seq_handle_valid,
    output logic      [  BMP_W-1:0] track_seq_handle,
    input  logic                    seq_track_dirty_set,
    input  logic      [  BMP_W-1:0] seq_track_dirty_handle,
    output logic      [BITMAPS-1:0] track_seq_dirty,
    input  logic                    seq_track_post_valid,
    input  rsp_post_t               seq_track_post,
    output logic                    track_seq_end_pool_room,
    output logic                    track_seq_end_slot_room,

    // Placement and completion requests, one stage after execute
    output logic           track_seq_place_push,
    output gdr_place_req_t track_seq_place_req,
    output logic           track_seq_duplicate,

    // PSN of each ticket, for a failed translation
    input  logic [TICKET_TABLE_W-1:0] seq_track_fail_ticket,
    output logic [         PSN_W-1:0] track_seq_fail_psn,

    // Responder completions in PSN order
    input  logic                           seq_track_cpl_room,
    output logic                           track_seq_cpl_push,
    output gdr_cpl_req_t                   track_seq_cpl_req,
    output logic                           track_seq_cpl_marker,
    output logic                           track_seq_cpl_busy,
    output logic         [CPL_COUNT_W-1:0] track_seq_cpl_fill,

    // ACK requests into the SACK search
    output logic       track_sack_work_valid,
    output sack_work_t track_sack_work,

    // Follow-up operations into pipeline A
    output logic       track_ctx_advance_valid,
    input  logic       track_ctx_advance_ready,
    output gdr_pa_op_t track_ctx_advance,

    // ePSN moves, for units that release held work in PSN order
    output logic             track_epsn_valid,
    output logic [QPN_W-1:0] track_epsn_qpn,
    output logic [PSN_W-1:0] track_epsn_psn,

    // Counter pulses
    output logic track_regs_drop_window,
    output logic track_regs_duplicate,
    output logic track_regs_drop_qp_state,
    output logic track_regs_drop_no_bitmap,
    output logic track_regs_drop_resource,
    output logic track_regs_drop_rnr,
    output logic track_regs_access_err,
    output logic track_regs_qp_error,

    // Free bitmaps and message-end records for the register read
    output logic [        BMP_W:0] track_regs_free_bitmaps,
    output logic [END_COUNT_W-1:0] track_regs_free_msg_ends
);

  localparam int HANDLE_COUNT_W = BMP_W + 1;
  localparam int ADVANCE_COUNT_W = $clog2(ADVANCE_DEPTH + 1);

  // Stage 1 register
  logic      post_valid_s1;
  rsp_post_t post_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_valid_s1 <= 1'b0;
    end else begin
      post_valid_s1 <= seq_track_post_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_track_post_valid) post_s1 <= seq_track_post;
  end

  // Bitmap RAM, one row per handle: the map and its message-end slots
  localparam int ROW_W = MAP_W + $bits(end_row_t);

  logic             map_write;
  logic [BMP_W-1:0] map_write_handle;
  logic [ROW_W-1:0] map_write_data;
  logic [ROW_W-1:0] map_read_data;

  gdr_ram_1r1w #(
      .DEPTH(BITMAPS),
      .WIDTH(ROW_W)
  ) u_map_ram (
      .clk    (clk),
      .wr_en  (map_write),
      .wr_addr(map_write_handle),
      .wr_data(map_write_data),
      .wr_strb(1'b1),
      .rd_en  (seq_track_read_valid),
      .rd_addr(seq_track_read_handle),
      .rd_data(map_read_data)
  );

  // Forward the write of the last cycle, which the RAM read missed
  logic             forward_valid_q;
  logic [BMP_W-1:0] forward_handle_q;
  logic [ROW_W-1:0] forward_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= map_write;
    end
  end

  always_ff @(posedge clk) begin
    if (map_write) begin
      forward_handle_q <= map_write_handle;
      forward_data_q   <= map_write_data;
    end
  end

  // Newest bitmap of the operation
  logic     [ROW_W-1:0] row_s1;
  end_row_t             end_row_s1;
  end_row_t             end_row_next_s1;
  logic     [MAP_W-1:0] map_s1;
  logic     [POS_W-1:0] psn_position_s1;
  logic     [POS_W-1:0] before_position_s1;
  logic     [POS_W-1:0] after_position_s1;
  logic                 marked_s1;
  logic     [MAP_W-1:0] mark_bit_s1;
  logic     [MAP_W-1:0] passed_s1;
  logic     [MAP_W-1:0] map_next_s1;

  always_comb begin
    if (post_s1.fresh) begin
      row_s1 = '0;
    end else if (forward_valid_q && (forward_handle_q == post_s1.handle)) begin
      row_s1 = forward_data_q;
    end else begin
      row_s1 = map_read_data;
    end
  end

  assign map_s1 = row_s1[MAP_W-1:0];
  assign end_row_s1 = end_row_t'(row_s1[ROW_W-1:MAP_W]);

  assign psn_position_s1 = post_s1.psn[POS_W-1:0];
  assign before_position_s1 = post_s1.epsn_before[POS_W-1:0];
  assign after_position_s1 = post_s1.epsn_after[POS_W-1:0];
  assign marked_s1 = map_s1[psn_position_s1];

  // Message ends ahead of ePSN take a record at HEAD, fill it when they
  // mark, and complete when ePSN passes them
  logic                     refused_s1;
  logic                     end_keep_s1;
  logic                     end_take_s1;
  logic                     end_tail_s1;
  logic                     end_fill_s1;
  logic                     end_run_s1;
  end_record_t              end_record_s1;
  logic         [MAP_W-1:0] end_wqe_ends_s2;
  logic                     cpl_valid_s2;
  gdr_cpl_req_t             cpl_req_s2;
  logic                     cpl_marker_s2;

  assign end_take_s1 = post_s1.end_ahead && post_s1.verdict && !marked_s1;
  assign end_run_s1  = ((span(before_position_s1, psn_position_s1, 1'b0) & ~map_s1) == '0);
  assign end_tail_s1 = post_s1.end_tail && !marked_s1;
  assign end_fill_s1 = post_s1.mark && !marked_s1;

  always_comb begin
    end_record_s1           = '0;
    end_record_s1.opcode    = post_s1.cpl_req.cqe.opcode;
    end_record_s1.imm_valid = post_s1.cpl_req.cqe.imm_valid;
    end_record_s1.wqe_index = post_s1.cpl_req.cqe.wqe_index;
    end_record_s1.byte_len  = post_s1.cpl_req.cqe.byte_len;
    end_record_s1.imm       = post_s1.cpl_req.cqe.imm;
  end

  gdr_rsp_msgend #(
      .JOB_DEPTH(CPL_DEPTH)
  ) u_msgend (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .track_end_valid_s1      (post_valid_s1),
      .track_end_tracked_s1    (post_s1.tracked),
      .track_end_row_s1        (end_row_s1),
      .end_track_row_s1        (end_row_next_s1),
      .track_end_position_s1   (psn_position_s1),
      .track_end_take_s1       (end_take_s1),
      .track_end_wqe_s1        (post_s1.end_wqe),
      .track_end_split_s1      (post_s1.split_tail),
      .track_end_tail_s1       (end_tail_s1),
      .track_end_fill_s1       (end_fill_s1),
      .track_end_ends_s1       (post_s1.cpl),
      .track_end_run_s1        (end_run_s1),
      .track_end_release_s1    (post_s1.release_map),
      .track_end_moved_s1      (post_s1.moved),
      .track_end_whole_s1      (post_s1.whole),
      .track_end_before_s1     (before_position_s1),
      .track_end_after_s1      (after_position_s1),
      .track_end_record_s1     (end_record_s1),
      .track_end_handle_s1     (post_s1.handle),
      .end_track_refuse_s1     (refused_s1),
      .end_track_keep_s1       (end_keep_s1),
      .track_end_exec_handle   (seq_track_read_handle),
      .end_track_exec_pool_room(track_seq_end_pool_room),
      .end_track_exec_slot_room(track_seq_end_slot_room),
      .end_track_wqe_ends_s2   (end_wqe_ends_s2),
      .track_end_cpl_valid_s2  (cpl_valid_s2),
      .track_end_cpl_s2        (cpl_req_s2),
      .track_end_marker_s2     (cpl_marker_s2),
      .seq_end_cpl_room        (seq_track_cpl_room),
      .end_seq_cpl_push        (track_seq_cpl_push),
      .end_seq_cpl_req         (track_seq_cpl_req),
      .end_seq_cpl_marker      (track_seq_cpl_marker),
      .end_seq_cpl_busy        (track_seq_cpl_busy),
      .end_seq_job_fill        (track_seq_cpl_fill),
      .end_regs_free_count     (track_regs_free_msg_ends)
  );

  // Duplicate verdicts against the bitmap
  logic duplicate_head_s1;
  logic duplicate_tail_s1;
  logic refused_head_s1;
  logic mark_kept_s1;
  logic place_kept_s1;
  logic ack_kept_s1;
  logic cpl_kept_s1;

  assign duplicate_head_s1 = post_s1.tracked && post_s1.verdict && marked_s1;
  assign duplicate_tail_s1 = post_s1.tracked && post_s1.mark && marked_s1;
  assign refused_head_s1 = post_s1.verdict && refused_s1;
  assign mark_kept_s1 = post_s1.mark && !refused_s1;
  assign place_kept_s1 = post_s1.place && post_s1.verdict && !duplicate_head_s1 && !refused_s1 &&
      (post_s1.place_req.kind == PL_PLACE);
  assign cpl_kept_s1 = post_s1.cpl && !duplicate_tail_s1 && !refused_s1 && !end_keep_s1;

  // A duplicate or refused HEAD is answered at once; its TAIL stays silent
  always_comb begin
    ack_kept_s1 = post_s1.ack;
    if (duplicate_head_s1 || refused_head_s1) ack_kept_s1 = 1'b1;
    else if ((duplicate_tail_s1 || refused_s1) && post_s1.split_tail) ack_kept_s1 = 1'b0;
  end

  // Mark the committed PSN, clear the PSNs that ePSN passed
  assign mark_bit_s1 = mark_kept_s1 ? (MAP_W'(1) << psn_position_s1) : '0;
  assign passed_s1 = post_s1.moved ? span(
      before_position_s1, after_position_s1, post_s1.whole
  ) : '0;
  assign map_next_s1 = (map_s1 | mark_bit_s1) & ~passed_s1;

  assign map_write = post_valid_s1 && post_s1.tracked;
  assign map_write_handle = post_s1.handle;
  assign map_write_data = {end_row_next_s1, map_next_s1};

  // Placement tickets in pipeline A order
  logic [TICKET_W-1:0] ticket_q;
  logic [TICKET_W-1:0] ticket_after_s1;
  logic                place_taken_s1;

  assign place_taken_s1  = post_valid_s1 && place_kept_s1;
  assign ticket_after_s1 = ticket_q + TICKET_W'(place_taken_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticket_q <= '0;
    end else if (place_taken_s1) begin
      ticket_q <= ticket_after_s1;
    end
  end

  // Keep the PSN of every ticket that placement may still translate
  logic [TICKET_TABLE-1:0][PSN_W-1:0] ticket_psn_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < TICKET_TABLE; t++) begin
      if (place_taken_s1 && (ticket_q[TICKET_TABLE_W-1:0] == TICKET_TABLE_W'(t))) begin
        ticket_psn_q[t] <= post_s1.psn;
      end
    end
  end

  assign track_seq_fail_psn = ticket_psn_q[seq_track_fail_ticket];

  // Build placement requests
  assign track_seq_place_push = post_valid_s1 && post_s1.place;
  assign track_seq_duplicate  = post_valid_s1 && duplicate_head_s1;

  always_comb begin
    track_seq_place_req        = post_s1.place_req;
    track_seq_place_req.kind   = place_kept_s1 ? PL_PLACE : PL_DROP;
    track_seq_place_req.ticket = ticket_q;
  end

  // Completions join the queue one stage later, beside those of passed
  // records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_s2 <= 1'b0;
    end else begin
      cpl_valid_s2 <= post_valid_s1 && (cpl_kept_s1 || post_s1.marker);
    end
  end

  always_ff @(posedge clk) begin
    if (post_valid_s1) begin
      cpl_req_s2        <= post_s1.cpl_req;
      cpl_req_s2.ticket <= ticket_after_s1;
      cpl_marker_s2     <= post_s1.marker;
    end
  end

  // Release decision: an empty bitmap with no HEAD waiting for its TAIL. An
  // advance that did not move asks for no release, or a refused release
  // would keep asking while a HEAD waits.
  logic empty_s1;
  logic snapshot_s1;

  assign empty_s1 = (map_next_s1 == '0);
  assign snapshot_s1 = post_valid_s1 && post_s1.tracked && !post_s1.release_map &&
      !post_s1.still && empty_s1;

  // Marks since the last empty snapshot; a mark in the same cycle wins
  logic [BITMAPS-1:0] dirty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
    end else begin
      for (int h = 0; h < BITMAPS; h++) begin
        if (seq_track_dirty_set && (seq_track_dirty_handle == BMP_W'(h))) begin
          dirty_q[h] <= 1'b1;
        end else if (snapshot_s1 && (post_s1.handle == BMP_W'(h))) begin
          dirty_q[h] <= 1'b0;
        end
      end
    end
  end

  assign track_seq_dirty = dirty_q;

  // Handle pool: the counter hands out fresh handles, the free list the rest
  logic [HANDLE_COUNT_W-1:0] fresh_q;
  logic                      fresh_left;
  logic                      free_push;
  logic                      free_in_ready;
  logic                      free_out_valid;
  logic [         BMP_W-1:0] free_out;
  logic [HANDLE_COUNT_W-1:0] free_count;
  logic                      unused_free_almost_full;
  logic                      unused_free_in_ready;

  assign fresh_left = !fresh_q[BMP_W];
  assign track_seq_handle_valid = fresh_left || free_out_valid;
  assign track_seq_handle = fresh_left ? fresh_q[BMP_W-1:0] : free_out;
  assign free_push = post_valid_s1 && post_s1.release_map;
  assign unused_free_in_ready = free_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (seq_track_borrow && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  gdr_fifo #(
      .WIDTH(BMP_W),
      .DEPTH(BITMAPS)
  ) u_free_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (free_push),
      .in_ready   (free_in_ready),
      .in_data    (post_s1.handle),
      .out_valid  (free_out_valid),
      .out_ready  (seq_track_borrow && !fresh_left),
      .out_data   (free_out),
      .count      (free_count),
      .almost_full(unused_free_almost_full)
  );

  // Count unused fresh handles and the free list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_regs_free_bitmaps <= HANDLE_COUNT_W'(BITMAPS);
    end else begin
      track_regs_free_bitmaps <= HANDLE_COUNT_W'(BITMAPS) - fresh_q + free_count;
    end
  end

  // ePSN moves
  assign track_epsn_valid = post_valid_s1 && (post_s1.epsn_after != post_s1.epsn_before);
  assign track_epsn_qpn   = post_s1.qpn;
  assign track_epsn_psn   = post_s1.epsn_after;

  // Counter pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_regs_drop_window    <= 1'b0;
      track_regs_duplicate      <= 1'b0;
      track_regs_drop_qp_state  <= 1'b0;
      track_regs_drop_no_bitmap <= 1'b0;
      track_regs_drop_resource  <= 1'b0;
      track_regs_drop_rnr       <= 1'b0;
      track_regs_access_err     <= 1'b0;
      track_regs_qp_error       <= 1'b0;
    end else begin
      track_regs_drop_window    <= post_valid_s1 && post_s1.drop_window;
      track_regs_duplicate      <= post_valid_s1 && (post_s1.duplicate || duplicate_head_s1);
      track_regs_drop_qp_state  <= post_valid_s1 && post_s1.drop_qp_state;
      track_regs_drop_no_bitmap <= post_valid_s1 && post_s1.drop_no_bitmap;
      track_regs_drop_resource  <= post_valid_s1 && (post_s1.drop_resource || refused_head_s1);
      track_regs_drop_rnr       <= post_valid_s1 && post_s1.drop_rnr;
      track_regs_access_err     <= post_valid_s1 && post_s1.access_err;
      track_regs_qp_error       <= post_valid_s1 && post_s1.qp_error;
    end
  end

  // Stage 2 register
  logic                        valid_s2;
  logic                        tracked_s2;
  logic                        held_s2;
  logic                        ack_s2;
  logic                        release_s2;
  logic                        names_epsn_s2;
  logic                        marker_s2;
  logic         [TICKET_W-1:0] bound_s2;
  logic                        probe_s2;
  logic         [   QPN_W-1:0] qpn_s2;
  logic         [   BMP_W-1:0] handle_s2;
  logic         [   PSN_W-1:0] base_s2;
  logic         [   MAP_W-1:0] map_s2;
  gdr_ack_req_t                ack_req_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= post_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (post_valid_s1) begin
      tracked_s2    <= post_s1.tracked && !post_s1.release_map;
      held_s2       <= post_s1.tracked;
      ack_s2        <= ack_kept_s1;
      release_s2    <= empty_s1 && !post_s1.still;
      names_epsn_s2 <= post_s1.names_epsn && !refused_head_s1;
      marker_s2     <= post_s1.marker;
      bound_s2      <= ticket_after_s1;
      probe_s2      <= post_s1.probe;
      qpn_s2        <= post_s1.qpn;
      handle_s2     <= post_s1.handle;
      base_s2       <= post_s1.epsn_after;
      map_s2        <= map_next_s1;
      ack_req_s2    <= post_s1.ack_req;
      if (duplicate_head_s1 || refused_head_s1) ack_req_s2.now <= 1'b1;
      if (refused_head_s1) begin
        ack_req_s2.syndrome <= SYN_NAK_SEL;
        ack_req_s2.nak_psn  <= post_s1.psn;
      end
    end
  end

  // Find the first unmarked PSN at or after ePSN. An advance passes every
  // held WRITE with immediate of the run but stops after the first held
  // SEND end, because it completes at most one receive WQE.
  logic [POS_W-1:0] base_position_s2;
  logic [  POS_W:0] zero_s2;
  logic             zero_found_s2;
  logic [POS_W-1:0] zero_position_s2;
  logic             run_s2;
  logic [PSN_W-1:0] target_s2;
  logic [MAP_W-1:0] cut_s2;
  logic [  POS_W:0] stop_s2;
  logic [PSN_W-1:0] stop_target_s2;

  assign base_position_s2 = base_s2[POS_W-1:0];
  assign zero_s2 = first_from(~map_s2, base_position_s2);
  assign cut_s2 = {end_wqe_ends_s2[MAP_W-2:0], end_wqe_ends_s2[MAP_W-1]} &
      ~(MAP_W'(1) << base_position_s2);
  assign stop_s2 = first_from(~map_s2 | cut_s2, base_position_s2);
  assign stop_target_s2 = run_target(base_s2, stop_s2);
  assign zero_found_s2 = zero_s2[POS_W];
  assign zero_position_s2 = zero_s2[POS_W-1:0];
  assign run_s2 = map_s2[base_position_s2];
  assign target_s2 = run_target(base_s2, zero_s2);

  // Run edges, positions taken round the map. The run at ePSN starts no
  // range, and the bit before ePSN is the far end of the window, so a run
  // reaching it ends there even when ePSN itself is marked.
  logic [MAP_W-1:0] previous_s2;
  logic [MAP_W-1:0] following_s2;
  logic [MAP_W-1:0] base_bit_s2;
  logic [MAP_W-1:0] last_bit_s2;
  logic [MAP_W-1:0] starts_s2;
  logic [MAP_W-1:0] ends_s2;

  assign previous_s2 = {map_s2[MAP_W-2:0], map_s2[MAP_W-1]};
  assign following_s2 = {map_s2[0], map_s2[MAP_W-1:1]};
  assign base_bit_s2 = MAP_W'(1) << base_position_s2;
  assign last_bit_s2 = MAP_W'(1) << (base_position_s2 - 1'b1);
  assign starts_s2 = map_s2 & ~previous_s2 & ~base_bit_s2;
  assign ends_s2 = (map_s2 & ~following_s2) | (map_s2 & last_bit_s2);

  // An error that gives the bitmap back still answers from it, because RSP
  // may show a stale ePSN behind marked packets whose advance has not run.
  // A NAK that names a PSN inside that marked run, or a failed translation
  // behind it, acknowledges nothing from the named PSN on. The run test
  // works on the map beside the search, so only a select follows it.
  logic [PSN_W-1:0] named_distance_s2;
  logic [MAP_W-1:0] named_before_s2;
  logic             named_in_run_s2;
  logic             named_behind_s2;
  logic             named_cut_s2;
  logic [PSN_W-1:0] answer_base_s2;

  assign named_distance_s2 = ack_req_s2.nak_psn - base_s2;
  assign named_before_s2 = span(base_position_s2, ack_req_s2.nak_psn[POS_W-1:0], 1'b0);
  assign named_in_run_s2 = (named_distance_s2[PSN_W-1:POS_W] == '0) &&
      ((named_before_s2 & ~map_s2) == '0);
  assign named_behind_s2 = marker_s2 && named_distance_s2[PSN_W-1];
  assign named_cut_s2 = held_s2 && !tracked_s2 && !names_epsn_s2 &&
      (named_in_run_s2 || named_behind_s2);
  assign answer_base_s2 = named_cut_s2 ? ack_req_s2.nak_psn : target_s2;

  // Hand the request to the SACK search
  assign track_sack_work_valid = valid_s2;

  always_comb begin
    track_sack_work            = '0;
    track_sack_work.ack        = ack_s2;
    track_sack_work.ack_req    = ack_req_s2;
    track_sack_work.tracked    = held_s2;
    track_sack_work.ranges     = tracked_s2 && zero_found_s2;
    track_sack_work.names_epsn = names_epsn_s2;
    track_sack_work.marker     = marker_s2;
    track_sack_work.bound      = bound_s2;
    track_sack_work.base       = answer_base_s2;
    track_sack_work.run_end    = run_s2;
    track_sack_work.first_zero = zero_position_s2;
    track_sack_work.starts     = starts_s2;
    track_sack_work.ends       = ends_s2;
  end

  // Owner of every lent bitmap, for the probes below. A register file with
  // one enable per handle, so that synthesis keeps it in flops.
  logic [BITMAPS-1:0][QPN_W-1:0] owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else begin
      for (int h = 0; h < BITMAPS; h++) begin
        if (seq_track_borrow && (track_seq_handle == BMP_W'(h))) begin
          owner_q[h] <= seq_track_borrow_qpn;
        end
      end
    end
  end

  // Follow-up operation: move ePSN over the run, or give the bitmap back
  logic                   advance_wanted;
  logic                   advance_push;
  logic                   advance_in_ready;
  gdr_pa_op_t             advance_op;
  logic                   unused_advance_almost_full;
  logic                   probe_valid_q;
  logic       [BMP_W-1:0] probe_handle_q;

  assign advance_wanted = valid_s2 && tracked_s2 && (run_s2 || release_s2);

  always_comb begin
    advance_op                            = '0;
    advance_op.kind                       = PA_ADVANCE;
    advance_op.qpn                        = qpn_s2;
    advance_op.aux[ADV_TARGET_LSB+:PSN_W] = run_s2 ? stop_target_s2 : base_s2;
    advance_op.aux[ADV_HANDLE_LSB+:BMP_W] = handle_s2;
    advance_op.aux[ADV_RELEASE]           = !run_s2 && release_s2;
    if (!advance_wanted) begin
      advance_op.qpn                        = owner_q[probe_handle_q];
      advance_op.aux                        = '0;
      advance_op.aux[ADV_HANDLE_LSB+:BMP_W] = probe_handle_q;
      advance_op.aux[ADV_PROBE]             = 1'b1;
    end
  end

  // A follow-up that finds the queue full is owed to its bitmap. A probe
  // later makes the QP look at its bitmap again, which asks for the
  // follow-up anew from the newest state, so none is lost and pipeline A
  // never waits for the queue. One probe is out at a time, and the queue
  // keeps a place for the follow-up it asks for, so probes cannot crowd out
  // the follow-ups they exist for.
  logic [        BITMAPS-1:0] owed_q;
  logic [        BITMAPS-1:0] owed_taken;
  logic                       owed_new;
  logic                       probe_push;
  logic                       probe_busy_q;
  logic [            POS_W:0] owed_first;
  logic [ADVANCE_COUNT_W-1:0] advance_count;
  logic                       room_spare;
  logic                       advance_fits;

  assign room_spare = advance_count < ADVANCE_COUNT_W'(ADVANCE_DEPTH - 1);
  assign advance_fits = (probe_s2 || !probe_busy_q) ? advance_in_ready : room_spare;
  assign owed_new = advance_wanted && !advance_fits;
  assign probe_push = probe_valid_q && !probe_busy_q && !advance_wanted && room_spare;
  assign advance_push = (advance_wanted && advance_fits) || probe_push;
  assign owed_taken = probe_push ? (BITMAPS'(1) << probe_handle_q) : '0;
  assign owed_first = lowest_set(owed_q & ~owed_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q        <= '0;
      probe_valid_q <= 1'b0;
      probe_busy_q  <= 1'b0;
    end else begin
      owed_q        <= (owed_q & ~owed_taken) | (owed_new ? (BITMAPS'(1) << handle_s2) : '0);
      probe_valid_q <= owed_first[POS_W];
      if (probe_push) probe_busy_q <= 1'b1;
      else if (valid_s2 && probe_s2) probe_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    probe_handle_q <= owed_first[POS_W-1:0];
  end

  gdr_fifo #(
      .T    (gdr_pa_op_t),
      .DEPTH(ADVANCE_DEPTH)
  ) u_advance_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (advance_push),
      .in_ready   (advance_in_ready),
      .in_data    (advance_op),
      .out_valid  (track_ctx_advance_valid),
      .out_ready  (track_ctx_advance_ready),
      .out_data   (track_ctx_advance),
      .count      (advance_count),
      .almost_full(unused_advance_almost_full)
  );

endmodule
