// Responder message-end records

module gdr_rsp_msgend
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operation in the first stage after execute, with its slot row
    input  logic                    track_end_valid_s1,
    input  logic                    track_end_tracked_s1,
    input  end_row_t                track_end_row_s1,
    output end_row_t                end_track_row_s1,
    input  logic        [POS_W-1:0] track_end_position_s1,
    input  logic                    track_end_take_s1,
    input  logic                    track_end_split_s1,
    input  logic                    track_end_tail_s1,
    input  logic                    track_end_fill_s1,
    input  logic                    track_end_release_s1,
    input  logic                    track_end_moved_s1,
    input  logic                    track_end_whole_s1,
    input  logic        [POS_W-1:0] track_end_before_s1,
    input  logic        [POS_W-1:0] track_end_after_s1,
    input  end_record_t             track_end_record_s1,
    output logic                    end_track_refuse_s1,
    output logic                    end_track_keep_s1,

    // Held message ends and the completion of a passed one, second stage
    output logic        [MAP_W-1:0] end_track_records_s2,
    output logic                    end_track_emit_s2,
    output end_record_t             end_track_record_s2,

    // Free records for the register read
    output logic [END_COUNT_W-1:0] end_regs_free_count
);

  localparam int RECORD_W = $bits(end_record_t);
  localparam int SLOT_INDEX_W = $clog2(END_SLOTS);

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

  // Find the slot of the PSN, a spare slot, and a passed one
  logic [   END_SLOTS-1:0] match;
  logic [   END_SLOTS-1:0] spare;
  logic [   END_SLOTS-1:0] passed;
  logic [SLOT_INDEX_W-1:0] spare_slot;
  logic                    spare_found;
  logic [ END_INDEX_W-1:0] match_index;
  logic [ END_INDEX_W-1:0] passed_index;
  logic [       POS_W-1:0] span_length;

  assign span_length = track_end_after_s1 - track_end_before_s1;

  always_comb begin
    spare_slot   = '0;
    spare_found  = 1'b0;
    match_index  = '0;
    passed_index = '0;
    for (int k = END_SLOTS - 1; k >= 0; k--) begin
      match[k] = row_s1.slot[k].valid && (row_s1.slot[k].position == track_end_position_s1);
      spare[k] = !row_s1.slot[k].valid;
      passed[k] = row_s1.slot[k].valid && track_end_moved_s1 && (track_end_whole_s1 ||
          (POS_W'(row_s1.slot[k].position - track_end_before_s1) < span_length));
      if (spare[k]) begin
        spare_slot  = SLOT_INDEX_W'(k);
        spare_found = 1'b1;
      end
    end
    for (int k = 0; k < END_SLOTS; k++) begin
      if (match[k]) match_index = match_index | row_s1.slot[k].index;
      if (passed[k]) passed_index = passed_index | row_s1.slot[k].index;
    end
  end

  // Take a record only while two are free, so one stays for the ePSN of a
  // context that has not yet seen its advance. A TAIL uses the record of
  // its HEAD even when ePSN has reached it since, and follows the refusal
  // of its HEAD.
  logic active;
  logic taken;
  logic refused_head;
  logic tail_found;
  logic tail_refused;
  logic tail_free;
  logic emit_s1;
  logic fill;

  assign active = track_end_valid_s1 && track_end_tracked_s1;
  assign taken = active && track_end_take_s1 && spare_found && (free_count_q >= END_COUNT_W'(2)) &&
      alloc[POS_W];
  assign refused_head = active && track_end_take_s1 && !taken;
  assign tail_found = active && track_end_tail_s1 && (match != '0);
  assign tail_refused = active && track_end_tail_s1 && !tail_found && row_s1.head_refused;
  assign tail_free = tail_found && !track_end_fill_s1;
  assign emit_s1 = active && !track_end_release_s1 && (passed != '0);
  assign fill = track_end_fill_s1 && (taken || tail_found);
  assign end_track_refuse_s1 = refused_head || tail_refused;
  assign end_track_keep_s1 = taken || tail_found;

  // Slots freed here: all on a release, else the passed one or a failed TAIL
  logic [END_SLOTS-1:0] freed;

  always_comb begin
    for (int k = 0; k < END_SLOTS; k++) begin
      freed[k] = active && row_s1.slot[k].valid &&
          (track_end_release_s1 || passed[k] || (tail_free && match[k]));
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
      row_write_data.slot[spare_slot].position = track_end_position_s1;
      row_write_data.slot[spare_slot].index    = alloc[END_INDEX_W-1:0];
    end
  end

  // Return freed records to the pool
  logic [END_RECORDS-1:0] free_next;
  logic [END_COUNT_W-1:0] returned;

  always_comb begin
    free_next = free_q;
    returned  = '0;
    if (taken) free_next[alloc[END_INDEX_W-1:0]] = 1'b0;
    for (int k = 0; k < END_SLOTS; k++) begin
      if (freed[k]) begin
        free_next[row_s1.slot[k].index] = 1'b1;
        returned = returned + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q       <= '1;
      free_count_q <= END_COUNT_W'(END_RECORDS);
    end else if (active) begin
      free_q       <= free_next;
      free_count_q <= free_count_q - END_COUNT_W'(taken) + returned;
    end
  end

  // Record data, written when the message end marks and read when passed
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
      .rd_en  (emit_s1),
      .rd_addr(passed_index),
      .rd_data(record_read_data)
  );

  // Second stage: held positions, which cut the ePSN runs, and the emission
  logic [MAP_W-1:0] records_s1;

  always_comb begin
    records_s1 = '0;
    for (int k = 0; k < END_SLOTS; k++) begin
      if (active && row_write_data.slot[k].valid)
        records_s1[row_write_data.slot[k].position] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_track_emit_s2 <= 1'b0;
    end else begin
      end_track_emit_s2 <= emit_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (track_end_valid_s1) end_track_records_s2 <= records_s1;
  end

  assign end_track_record_s2 = end_record_t'(record_read_data);

endmodule
