// Packet lanes for SENDs that wait for their receive WQE

module gdr_recv_park
  import gdr_pkg::*;
  import gdr_recv_pkg::*;
#(
    parameter int REPLAY_DEPTH = 4,
    localparam int ENTRY_W = PARK_PTR_W - 1,
    localparam int ADDR_W_PARK = PARK_LANE_W + ENTRY_W,
    localparam int REPLAY_COUNT_W = $clog2(REPLAY_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Lane of the QP at the execute stage
    input  logic [PARK_LANE_W-1:0] seq_park_lane,
    output logic [ PARK_PTR_W-1:0] park_seq_head,
    output logic [ PARK_PTR_W-1:0] park_seq_used,
    output logic                   park_seq_free_valid,
    output logic [PARK_LANE_W-1:0] park_seq_free_lane,

    // Lane updates from the execute stage
    input logic        seq_park_take,
    input logic        seq_park_push,
    input park_entry_t seq_park_entry,
    input logic        seq_park_release,
    input logic        seq_park_consume,
    input logic        seq_park_rewind,

    // Operation at the execute stage whose context names no lane
    input logic        seq_park_unnamed,

    // Replayed packet events into pipeline A
    output logic       park_ctx_replay_valid,
    input  logic       park_ctx_replay_ready,
    output gdr_pa_op_t park_ctx_replay
);

  // Lowest free lane
  function automatic logic [PARK_LANE_W-1:0] lowest_lane(logic [PARK_LANES-1:0] lanes);
    logic [PARK_LANE_W-1:0] found;
    found = '0;
    for (int l = PARK_LANES - 1; l >= 0; l--) begin
      if (lanes[l]) found = PARK_LANE_W'(l);
    end
    return found;
  endfunction

  // Lane state
  logic [PARK_LANES-1:0]                 taken_q;
  logic [PARK_LANES-1:0]                 go_q;
  logic [PARK_LANES-1:0]                 drain_q;
  logic [PARK_LANES-1:0][     QPN_W-1:0] owner_q;
  logic [PARK_LANES-1:0][PARK_PTR_W-1:0] write_q;
  logic [PARK_LANES-1:0][PARK_PTR_W-1:0] head_q;
  logic [PARK_LANES-1:0][PARK_PTR_W-1:0] read_q;

  assign park_seq_head = head_q[seq_park_lane];
  assign park_seq_used = write_q[seq_park_lane] - head_q[seq_park_lane];
  assign park_seq_free_valid = taken_q != '1;
  assign park_seq_free_lane = lowest_lane(~taken_q);

  // Find a lane whose QP's context no longer names it. This happens when the
  // line fails to fill and reads as zeros. The lane is then drained, its
  // events handed back as new arrivals, and it is freed once the last is read.
  logic [PARK_LANES-1:0] orphan;

  always_comb begin
    for (int l = 0; l < PARK_LANES; l++) begin
      orphan[l] = seq_park_unnamed && taken_q[l] && !drain_q[l] &&
          (owner_q[l] == seq_park_entry.qpn);
    end
  end

  // Pick a released lane with events left to replay
  logic [PARK_LANES-1:0]  replay_req;
  logic [PARK_LANES-1:0]  replay_grant;
  logic [PARK_LANE_W-1:0] replay_lane;
  logic                   replay_any;
  logic                   replay_read;
  logic [REPLAY_COUNT_W-1:0] replay_fill;
  logic                   read_q_valid;

  always_comb begin
    for (int l = 0; l < PARK_LANES; l++) begin
      replay_req[l] = taken_q[l] && (go_q[l] || drain_q[l]) && (read_q[l] != write_q[l]);
    end
  end

  // Keep a place in the output queue for the read in flight
  assign replay_read = replay_any &&
      ((REPLAY_COUNT_W + 1)'(replay_fill) + (REPLAY_COUNT_W + 1)'(read_q_valid) <
       (REPLAY_COUNT_W + 1)'(REPLAY_DEPTH));

  gdr_rr_arb #(
      .N(PARK_LANES)
  ) u_replay_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (replay_req),
      .grant_en   (replay_read),
      .grant_valid(replay_any),
      .grant      (replay_grant),
      .grant_index(replay_lane)
  );

  // Free a draining lane with its last read
  logic drain_last;

  assign drain_last = replay_read && drain_q[replay_lane] &&
      ((read_q[replay_lane] + 1'b1) == write_q[replay_lane]);

  // Update the lanes; one execute-stage update and one replay read a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      go_q    <= '0;
      drain_q <= '0;
      write_q <= '0;
      head_q  <= '0;
      read_q  <= '0;
    end else begin
      if (seq_park_take) taken_q[park_seq_free_lane] <= 1'b1;
      if (seq_park_push) write_q[seq_park_lane] <= write_q[seq_park_lane] + 1'b1;
      if (seq_park_release && !drain_q[seq_park_lane]) go_q[seq_park_lane] <= 1'b1;
      if (seq_park_consume) begin
        head_q[seq_park_lane] <= head_q[seq_park_lane] + 1'b1;
        if (park_seq_used == PARK_PTR_W'(1)) begin
          taken_q[seq_park_lane] <= 1'b0;
          go_q[seq_park_lane]    <= 1'b0;
        end
      end
      if (replay_read) read_q[replay_lane] <= read_q[replay_lane] + 1'b1;
      if (seq_park_rewind) begin
        go_q[seq_park_lane]   <= 1'b0;
        read_q[seq_park_lane] <= head_q[seq_park_lane];
      end

      // Start the drain from the oldest event, since replays already read
      // are ignored at the execute stage
      for (int l = 0; l < PARK_LANES; l++) begin
        if (orphan[l]) begin
          drain_q[l] <= 1'b1;
          go_q[l]    <= 1'b0;
          read_q[l]  <= head_q[l];
        end
      end
      if (drain_last) begin
        taken_q[replay_lane] <= 1'b0;
        drain_q[replay_lane] <= 1'b0;
        head_q[replay_lane]  <= write_q[replay_lane];
      end
    end
  end

  // Owner of every lane, for the drain
  always_ff @(posedge clk) begin
    if (seq_park_take) owner_q[park_seq_free_lane] <= seq_park_entry.qpn;
  end

  // Entries of every lane in one RAM
  logic [ADDR_W_PARK-1:0] write_addr;
  logic [ADDR_W_PARK-1:0] read_addr;
  park_entry_t            read_entry;

  assign write_addr = {seq_park_lane, write_q[seq_park_lane][ENTRY_W-1:0]};
  assign read_addr  = {replay_lane, read_q[replay_lane][ENTRY_W-1:0]};

  gdr_ram_1r1w #(
      .DEPTH(PARK_LANES * PARK_DEPTH),
      .WIDTH($bits(park_entry_t))
  ) u_entry_ram (
      .clk    (clk),
      .wr_en  (seq_park_push),
      .wr_addr(write_addr),
      .wr_data(seq_park_entry),
      .wr_strb(1'b1),
      .rd_en  (replay_read),
      .rd_addr(read_addr),
      .rd_data(read_entry)
  );

  // Tag the read with its lane and entry
  logic [PARK_LANE_W-1:0] read_lane_q;
  logic [ PARK_PTR_W-1:0] read_entry_q;
  logic                   read_drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q_valid <= 1'b0;
    else read_q_valid <= replay_read;
  end

  always_ff @(posedge clk) begin
    if (replay_read) begin
      read_lane_q  <= replay_lane;
      read_entry_q <= read_q[replay_lane];
      read_drain_q <= drain_q[replay_lane];
    end
  end

  // Queue the replayed operations
  gdr_pa_op_t replay_op;
  logic       unused_replay_in_ready;
  logic       unused_replay_almost_full;

  always_comb begin
    replay_op = '0;
    replay_op.kind = PA_RX;
    replay_op.qpn = read_entry.qpn;
    replay_op.rx = read_entry.rx;
    replay_op.prot = read_entry.prot;
    if (!read_drain_q) begin
      replay_op.aux[PARK_AUX_ENTRY_LSB+:PARK_PTR_W] = read_entry_q;
      replay_op.aux[PARK_AUX_LANE_LSB+:PARK_LANE_W] = read_lane_q;
      replay_op.aux[PARK_AUX_REPLAY] = 1'b1;
    end
  end

  gdr_fifo #(
      .T    (gdr_pa_op_t),
      .DEPTH(REPLAY_DEPTH)
  ) u_replay_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (read_q_valid),
      .in_ready   (unused_replay_in_ready),
      .in_data    (replay_op),
      .out_valid  (park_ctx_replay_valid),
      .out_ready  (park_ctx_replay_ready),
      .out_data   (park_ctx_replay),
      .count      (replay_fill),
      .almost_full(unused_replay_almost_full)
  );

  logic unused_grant;
  assign unused_grant = ^replay_grant;

endmodule
