// SACK range search

module gdr_rsp_sack
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       track_sack_work_valid,
    input sack_work_t track_sack_work,

    output logic                        sack_seq_ack_push,
    output gdr_ack_req_t                sack_seq_ack_req,
    output logic                        sack_seq_ack_marker,
    output logic         [TICKET_W-1:0] sack_seq_ack_bound
);

  // One stage per range, lowest PSN first. The stage registers are packed
  // arrays indexed by stage, so that no memory is inferred.
  logic       [SACK_RANGES-1:0]                             valid_q;
  sack_work_t [SACK_RANGES-1:0]                             work_q;
  logic       [SACK_RANGES-1:0][      POS_W-1:0]            found_start;
  logic       [SACK_RANGES-1:0][      POS_W-1:0]            found_end;
  logic       [SACK_RANGES-1:0]                             found;
  logic       [SACK_RANGES-1:0][      MAP_W-1:0]            starts_left;
  logic       [SACK_RANGES-1:0][      MAP_W-1:0]            ends_left;
  logic       [SACK_RANGES-1:0][SACK_RANGES-1:0][POS_W-1:0] range_start;
  logic       [SACK_RANGES-1:0][SACK_RANGES-1:0][POS_W-1:0] range_end;
  logic       [SACK_RANGES-1:0][SACK_RANGES-1:0]            range_valid;

  // Drop the end of the run that ePSN is about to pass
  logic       [      MAP_W-1:0]                             passed_end;

  assign passed_end = work_q[0].run_end ? (MAP_W'(1) << (work_q[0].first_zero - 1'b1)) : '0;

  for (genvar k = 0; k < SACK_RANGES; k++) begin : g_round
    logic [MAP_W-1:0] starts_in;
    logic [MAP_W-1:0] ends_in;
    logic [  POS_W:0] start_hit;
    logic [  POS_W:0] end_hit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[k] <= 1'b0;
      end else begin
        valid_q[k] <= (k == 0) ? track_sack_work_valid : valid_q[k-1];
      end
    end

    if (k == 0) begin : g_first
      always_ff @(posedge clk) begin
        if (track_sack_work_valid) work_q[k] <= track_sack_work;
      end
      assign starts_in = work_q[k].starts;
      assign ends_in   = work_q[k].ends & ~passed_end;
    end else begin : g_later
      always_ff @(posedge clk) begin
        if (valid_q[k-1]) begin
          work_q[k] <= work_q[k-1];
          if (k == 1) work_q[k].cum <= work_q[k-1].base - 1'b1;
          work_q[k].starts    <= starts_left[k-1];
          work_q[k].ends      <= ends_left[k-1];
          range_start[k]      <= range_start[k-1];
          range_end[k]        <= range_end[k-1];
          range_valid[k]      <= range_valid[k-1];
          range_start[k][k-1] <= found_start[k-1];
          range_end[k][k-1]   <= found_end[k-1];
          range_valid[k][k-1] <= found[k-1];
        end
      end
      assign starts_in = work_q[k].starts;
      assign ends_in   = work_q[k].ends;
    end

    // Find the next run above ePSN and take it out
    assign start_hit = first_from(starts_in, work_q[k].first_zero);
    assign end_hit = first_from(ends_in, work_q[k].first_zero);
    assign found[k] = start_hit[POS_W] && end_hit[POS_W] && work_q[k].ranges;
    assign found_start[k] = start_hit[POS_W-1:0];
    assign found_end[k] = end_hit[POS_W-1:0];
    assign starts_left[k] = starts_in & ~(MAP_W'(start_hit[POS_W]) << found_start[k]);
    assign ends_left[k] = ends_in & ~(MAP_W'(end_hit[POS_W]) << found_end[k]);
  end

  // The first round has no ranges from earlier rounds
  always_ff @(posedge clk) begin
    if (track_sack_work_valid) begin
      for (int r = 0; r < SACK_RANGES; r++) begin
        range_start[0][r] <= '0;
        range_end[0][r]   <= '0;
        range_valid[0][r] <= 1'b0;
      end
    end
  end

  // Build the request from the last round
  localparam int LAST = SACK_RANGES - 1;

  logic [SACK_RANGES-1:0][POS_W-1:0] last_start;
  logic [SACK_RANGES-1:0][POS_W-1:0] last_end;
  logic [SACK_RANGES-1:0]            last_valid;

  always_comb begin
    for (int r = 0; r < SACK_RANGES; r++) begin
      last_start[r] = range_start[LAST][r];
      last_end[r]   = range_end[LAST][r];
      last_valid[r] = range_valid[LAST][r];
    end
    last_start[LAST] = found_start[LAST];
    last_end[LAST]   = found_end[LAST];
    last_valid[LAST] = found[LAST];
  end

  assign sack_seq_ack_push   = valid_q[LAST] && work_q[LAST].ack;
  assign sack_seq_ack_marker = work_q[LAST].marker;
  assign sack_seq_ack_bound  = work_q[LAST].bound;

  // The last round leaves nothing for a later one
  logic unused_left;
  assign unused_left = ^{starts_left[LAST], ends_left[LAST]};

  // A range start below the first hole's position lies in the next block
  logic [PSN_W-1:POS_W] base_block;
  logic [PSN_W-1:POS_W] next_block;

  assign base_block = work_q[LAST].base[PSN_W-1:POS_W];
  assign next_block = base_block + 1'b1;

  always_comb begin
    sack_seq_ack_req = work_q[LAST].ack_req;
    if (work_q[LAST].tracked) begin
      sack_seq_ack_req.cum_psn = work_q[LAST].cum;
      if (work_q[LAST].names_epsn) sack_seq_ack_req.nak_psn = work_q[LAST].base;
    end
    sack_seq_ack_req.sack_count = '0;
    sack_seq_ack_req.sack = '0;
    for (int r = 0; r < SACK_RANGES; r++) begin
      if (last_valid[r]) begin
        sack_seq_ack_req.sack_count = 8'(r + 1);
        sack_seq_ack_req.sack[SACK_RANGES-1-r].start = {
          (last_start[r] < work_q[LAST].first_zero) ? next_block : base_block, last_start[r]
        };
        sack_seq_ack_req.sack[SACK_RANGES-1-r].len_m1 = 8'(last_end[r] - last_start[r]);
      end
    end
  end

endmodule
