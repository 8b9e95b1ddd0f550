// Responder message-end records

module gdr_rsp_msgend
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
#(
    parameter  int JOB_DEPTH   = 32,
    localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Operation in the first stage after execute, with its slot row
    input  logic                    track_end_valid_s1,
    input  logic                    track_end_tracked_s1,
    input  end_row_t                track_end_row_s1,
    output end_row_t                end_track_row_s1,
    input  logic        [POS_W-1:0] track_end_position_s1,
    input  logic                    track_end_take_s1,
    input  logic                    track_end_wqe_s1,
    input  logic                    track_end_split_s1,
    input  logic                    track_end_tail_s1,
    input  logic                    track_end_fill_s1,
    input  logic                    track_end_ends_s1,
    input  logic                    track_end_run_s1,
    input  logic                    track_end_release_s1,
    input  logic                    track_end_moved_s1,
    input  logic                    track_end_whole_s1,
    input  logic        [POS_W-1:0] track_end_before_s1,
    input  logic        [POS_W-1:0] track_end_after_s1,
    input  end_record_t             track_end_record_s1,
    input  logic        [BMP_W-1:0] track_end_handle_s1,
    output logic                    end_track_refuse_s1,
    output logic                    end_track_keep_s1,

    // Room for a new record, as the execute stage sees it
    input  logic [BMP_W-1:0] track_end_exec_handle,
    output logic             end_track_exec_pool_room,
    output logic             end_track_exec_slot_room,

    // Held SEND ends, which stop an advance, second stage
    output logic [MAP_W-1:0] end_track_wqe_ends_s2,

    // Completion queued by the operation in the second stage
    input logic         track_end_cpl_valid_s2,
    input gdr_cpl_req_t track_end_cpl_s2,
    input logic         track_end_marker_s2,

    // Completions in PSN order, one a cycle
    input  logic                           seq_end_cpl_room,
    output logic                           end_seq_cpl_push,
    output gdr_cpl_req_t                   end_seq_cpl_req,
    output logic                           end_seq_cpl_marker,
    output logic                           end_seq_cpl_busy,
    output logic         [JOB_COUNT_W-1:0] end_seq_job_fill,

    // Free records for the register read
    output logic [END_COUNT_W-1:0] end_regs_free_count
);

  localparam int RECORD_W = $bits(end_record_t);
  localparam int SLOT_INDEX_W = $clog2(END_SLOTS);
  localparam int SLOT_COUNT_W = $clog2(END_SLOTS + 1);

  end_row_t row_s1;
  end_row_t row_write_data;

  assign row_s1 = track_end_row_s1;
  assign end_track_row_s1 = row_write_data;

  // Pool of records: free bits and their count
  logic [END_RECORDS-1:0] free_q;
  logic [END_COUNT_W-1:0] free_count_q;
  logic [        POS_W:0] alloc;

  assign alloc = lowest_set(free_q);
  assign end_regs_free_count = free_count_q;

  // Find the slot of the PSN, a spare slot, the slots that ePSN passes and
  // those before the PSN
  logic [   END_SLOTS-1:0] match;
  logic [   END_SLOTS-1:0] spare;
  logic [   END_SLOTS-1:0] passed;
  logic [   END_SLOTS-1:0] earlier;
  logic [SLOT_INDEX_W-1:0] spare_slot;
  logic                    spare_found;
  logic [ END_INDEX_W-1:0] match_index;
  logic [       POS_W-1:0] span_length;
  logic [       POS_W-1:0] psn_distance;
  logic [       POS_W-1:0] slot_distance[END_SLOTS];

  assign span_length  = track_end_after_s1 - track_end_before_s1;
  assign psn_distance = track_end_position_s1 - track_end_before_s1;

  always_comb begin
    spare_slot  = '0;
    spare_found = 1'b0;
    match_index = '0;
    for (int k = END_SLOTS - 1; k >= 0; k--) begin
      slot_distance[k] = row_s1.slot[k].position - track_end_before_s1;
      match[k] = row_s1.slot[k].valid && (row_s1.slot[k].position == track_end_position_s1);
      spare[k] = !row_s1.slot[k].valid;
      passed[k] = row_s1.slot[k].valid && track_end_moved_s1 &&
          (track_end_whole_s1 || (slot_distance[k] < span_length));
      earlier[k] = row_s1.slot[k].valid && (slot_distance[k] < psn_distance);
      if (spare[k]) begin
        spare_slot  = SLOT_INDEX_W'(k);
        spare_found = 1'b1;
      end
    end
    for (int k = 0; k < END_SLOTS; k++) begin
      if (match[k]) match_index = match_index | row_s1.slot[k].index;
    end
  end

  // A WRITE with immediate whose PSNs before it are all marked is at the
  // true ePSN, which RSP may not show yet while an advance is on its way.
  // It takes no record, and when it marks it passes the records before it,
  // so its completion follows theirs. A SEND end before it, which must
  // complete its receive WQE at an advance, stops this.
  logic early;
  logic early_pass;

  always_comb begin
    early = track_end_run_s1 && !track_end_wqe_s1;
    for (int k = 0; k < END_SLOTS; k++) begin
      if (earlier[k] && row_s1.slot[k].wqe) early = 1'b0;
    end
  end

  // Take a record only while two are free, so one stays for the ePSN of a
  // context that has not yet seen its advance. A TAIL uses the record of
  // its HEAD even when ePSN has reached it since, and follows the refusal
  // of its HEAD.
  logic                 active;
  logic                 taken;
  logic                 refused_head;
  logic                 tail_found;
  logic                 tail_refused;
  logic                 tail_free;
  logic [END_SLOTS-1:0] passing;
  logic                 fill;

  assign active = track_end_valid_s1 && track_end_tracked_s1;
  assign taken = active && track_end_take_s1 && !early && spare_found &&
      (free_count_q >= END_COUNT_W'(2)) && alloc[POS_W];
  assign refused_head = active && track_end_take_s1 && !early && !taken;
  assign tail_found = active && track_end_tail_s1 && (match != '0);
  assign tail_refused = active && track_end_tail_s1 && !tail_found && row_s1.head_refused;
  assign tail_free = tail_found && !track_end_fill_s1;
  assign early_pass = active && early && track_end_fill_s1 && track_end_ends_s1 && !tail_found &&
      !tail_refused;
  assign passing = (active && !track_end_release_s1) ? (passed | (early_pass ? earlier : '0)) : '0;
  assign fill = track_end_fill_s1 && (taken || tail_found);
  assign end_track_refuse_s1 = refused_head || tail_refused;
  assign end_track_keep_s1 = taken || tail_found;

  // Slots cleared here: all on a release, else the passed ones or a failed
  // TAIL. A passed record goes back to the pool only once it is read out.
  logic [END_SLOTS-1:0] freed;
  logic [END_SLOTS-1:0] dropped;

  always_comb begin
    for (int k = 0; k < END_SLOTS; k++) begin
      dropped[k] = active && row_s1.slot[k].valid &&
          (track_end_release_s1 || (tail_free && match[k]));
      freed[k] = dropped[k] || passing[k];
    end
  end

  // Slot row after the operation
  always_comb begin
    row_write_data = row_s1;
    if (refused_head && track_end_split_s1) row_write_data.head_refused = 1'b1;
    else if (track_end_tail_s1 || track_end_release_s1) row_write_data.head_refused = 1'b0;
    for (int k = 0; k < END_SLOTS; k++) begin
      if (freed[k]) row_write_data.slot[k].valid = 1'b0;
    end
    if (taken) begin
      row_write_data.slot[spare_slot].valid    = 1'b1;
      row_write_data.slot[spare_slot].wqe      = track_end_wqe_s1;
      row_write_data.slot[spare_slot].position = track_end_position_s1;
      row_write_data.slot[spare_slot].index    = alloc[END_INDEX_W-1:0];
    end
  end

  // Count the slots of every bitmap, so that the execute stage can refuse a
  // message end that will find no record before it writes RSP. The count
  // lags by the operation in this stage, which is added when it may take a
  // slot, so the view is never short of what this stage will find.
  logic [     BITMAPS-1:0][SLOT_COUNT_W-1:0] slot_count_q;
  logic [SLOT_COUNT_W-1:0]                   slot_count_next;
  logic                                      pending_take;
  logic                                      pending_same;
  logic [SLOT_COUNT_W-1:0]                   exec_slot_count;

  always_comb begin
    slot_count_next = '0;
    for (int k = 0; k < END_SLOTS; k++) begin
      slot_count_next = slot_count_next + SLOT_COUNT_W'(row_write_data.slot[k].valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
    end else begin
      for (int h = 0; h < BITMAPS; h++) begin
        if (active && (track_end_handle_s1 == BMP_W'(h))) slot_count_q[h] <= slot_count_next;
      end
    end
  end

  assign pending_take = active && track_end_take_s1;
  assign pending_same = pending_take && (track_end_handle_s1 == track_end_exec_handle);
  assign exec_slot_count = slot_count_q[track_end_exec_handle] + SLOT_COUNT_W'(pending_same);
  assign end_track_exec_slot_room = exec_slot_count < SLOT_COUNT_W'(END_SLOTS);
  assign end_track_exec_pool_room = free_count_q >= (END_COUNT_W'(2) + END_COUNT_W'(pending_take));

  // Return dropped records and the one read out to the pool
  logic                   emit_read;
  logic [END_INDEX_W-1:0] emit_index;
  logic [END_RECORDS-1:0] free_next;
  logic [END_COUNT_W-1:0] returned;

  always_comb begin
    free_next = free_q;
    returned  = '0;
    if (taken) free_next[alloc[END_INDEX_W-1:0]] = 1'b0;
    for (int k = 0; k < END_SLOTS; k++) begin
      if (dropped[k]) begin
        free_next[row_s1.slot[k].index] = 1'b1;
        returned = returned + 1'b1;
      end
    end
    if (emit_read) begin
      free_next[emit_index] = 1'b1;
      returned = returned + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q       <= '1;
      free_count_q <= END_COUNT_W'(END_RECORDS);
    end else if (active || emit_read) begin
      free_q       <= free_next;
      free_count_q <= free_count_q - END_COUNT_W'(taken) + returned;
    end
  end

  // Record data, written when the message end marks and read when passed.
  // A record returns to the pool in the cycle of its read, and a new owner
  // writes it one cycle later at the earliest, after the read has taken
  // the old word.
  logic [RECORD_W-1:0] record_read_data;

  gdr_ram_1r1w #(
      .DEPTH(END_RECORDS),
      .WIDTH(RECORD_W)
  ) u_record_ram (
      .clk    (clk),
      .wr_en  (fill),
      .wr_addr(taken ? alloc[END_INDEX_W-1:0] : match_index),
      .wr_data(track_end_record_s1),
      .wr_strb(1'b1),
      .rd_en  (emit_read),
      .rd_addr(emit_index),
      .rd_data(record_read_data)
  );

  // Second stage: held SEND ends, and the passed records with their
  // distance from the old ePSN
  logic [MAP_W-1:0] wqe_ends_s1;

  always_comb begin
    wqe_ends_s1 = '0;
    for (int k = 0; k < END_SLOTS; k++) begin
      if (active && row_write_data.slot[k].valid && row_write_data.slot[k].wqe)
        wqe_ends_s1[row_write_data.slot[k].position] = 1'b1;
    end
  end

  logic [END_SLOTS-1:0]                  passing_s2;
  logic [END_SLOTS-1:0][END_INDEX_W-1:0] index_s2;
  logic [END_SLOTS-1:0][      POS_W-1:0] distance_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passing_s2 <= '0;
    end else begin
      passing_s2 <= passing;
    end
  end

  always_ff @(posedge clk) begin
    if (track_end_valid_s1) begin
      end_track_wqe_ends_s2 <= wqe_ends_s1;
      for (int k = 0; k < END_SLOTS; k++) begin
        index_s2[k]    <= row_s1.slot[k].index;
        distance_s2[k] <= slot_distance[k];
      end
    end
  end

  // Order the passed records by PSN: a record's rank is the number of
  // passed records nearer the old ePSN
  logic     [   END_SLOTS-1:0][SLOT_COUNT_W-1:0] rank_s2;
  logic     [SLOT_COUNT_W-1:0]                   passing_count_s2;
  end_job_t                                      job_in;
  logic                                          job_push;

  always_comb begin
    passing_count_s2 = '0;
    for (int k = 0; k < END_SLOTS; k++) begin
      passing_count_s2 = passing_count_s2 + SLOT_COUNT_W'(passing_s2[k]);
      rank_s2[k] = '0;
      for (int j = 0; j < END_SLOTS; j++) begin
        if (passing_s2[j] && (distance_s2[j] < distance_s2[k])) rank_s2[k] = rank_s2[k] + 1'b1;
      end
    end

    job_in        = '0;
    job_in.marker = track_end_marker_s2;
    job_in.cpl    = track_end_cpl_s2;
    job_in.count  = passing_count_s2;
    job_in.last   = passing_count_s2 + SLOT_COUNT_W'(track_end_cpl_valid_s2) - 1'b1;
    for (int r = 0; r < END_SLOTS; r++) begin
      for (int k = 0; k < END_SLOTS; k++) begin
        if (passing_s2[k] && (rank_s2[k] == SLOT_COUNT_W'(r))) begin
          job_in.order[r] = job_in.order[r] | index_s2[k];
        end
      end
    end
  end

  assign job_push = track_end_cpl_valid_s2 || (passing_s2 != '0);

  // Completions wait in one queue, so those of the records an operation
  // passes leave ahead of its own and of every later completion
  logic                       job_in_ready;
  logic                       job_valid;
  logic                       job_pop;
  end_job_t                   job;
  logic     [JOB_COUNT_W-1:0] job_count;
  logic                       unused_job_almost_full;
  logic                       unused_job_in_ready;

  assign unused_job_in_ready = job_in_ready;

  gdr_fifo #(
      .T    (end_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (job_push),
      .in_ready   (job_in_ready),
      .in_data    (job_in),
      .out_valid  (job_valid),
      .out_ready  (job_pop),
      .out_data   (job),
      .count      (job_count),
      .almost_full(unused_job_almost_full)
  );

  assign end_seq_job_fill = job_count;
  assign end_seq_cpl_busy = job_push || (job_count != '0);

  // Read out one completion a cycle: the records in order, then the
  // operation's own
  logic [SLOT_COUNT_W-1:0] step_q;
  logic                    issue;
  logic                    job_done;
  logic                    step_record;

  assign issue = job_valid && seq_end_cpl_room;
  assign job_done = (step_q == job.last);
  assign job_pop = issue && job_done;
  assign step_record = (step_q < job.count);
  assign emit_read = issue && step_record;
  assign emit_index = job.order[SLOT_INDEX_W'(step_q)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (issue) begin
      step_q <= job_done ? '0 : step_q + 1'b1;
    end
  end

  // Completion leaves with the record data one cycle later
  logic         out_valid_q;
  logic         out_record_q;
  logic         out_marker_q;
  gdr_cpl_req_t out_cpl_q;
  end_record_t  out_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      out_record_q <= step_record;
      out_marker_q <= job.marker && !step_record;
      out_cpl_q    <= job.cpl;
    end
  end

  assign out_data = end_record_t'(record_read_data);
  assign end_seq_cpl_push = out_valid_q;
  assign end_seq_cpl_marker = out_marker_q;

  always_comb begin
    end_seq_cpl_req = out_cpl_q;
    if (out_record_q) begin
      end_seq_cpl_req.cqe.opcode    = out_data.opcode;
      end_seq_cpl_req.cqe.imm_valid = out_data.imm_valid;
      end_seq_cpl_req.cqe.wqe_index = out_data.wqe_index;
      end_seq_cpl_req.cqe.byte_len  = out_data.byte_len;
      end_seq_cpl_req.cqe.imm       = out_data.imm;
    end
  end

endmodule
