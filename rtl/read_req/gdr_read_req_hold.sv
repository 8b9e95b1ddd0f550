// Outstanding-request table order holds

module gdr_read_req_hold
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry generations, for the ranges of the entry's current request
    input logic [ORT_ENTRIES-1:0][ORT_GEN_W-1:0] gen_q,

    // Holds still on their way: the sweep in progress and the lookup stage
    input logic                   sweep_hold_busy,
    input logic [ORDER_SEQ_W-1:0] sweep_hold_seq,
    input logic                   look_hold_valid,
    input logic [ORDER_SEQ_W-1:0] look_hold_seq,

    // Lookup at the decision stage of the response pipeline, and whether it walks its entry
    input logic                   s1_hold_valid,
    input logic                   s1_hold_walk,
    input logic [      ORT_W-1:0] s1_hold_entry,
    input logic [ORDER_SEQ_W-1:0] s1_hold_seq,

    // Entries with ranges still to issue, ranges taken by the scheduler and ranges executed
    input logic [ORT_ENTRIES-1:0] walk_pending,
    input logic                   range_take,
    input logic [      ORT_W-1:0] range_take_entry,
    input logic                   retx_rdreq_range_done_valid,
    input logic [      ORT_W-1:0] retx_rdreq_range_done_entry,

    // Hold of each entry, for the ranges it offers
    output logic [ORT_ENTRIES-1:0]                  hold_q,
    output logic [ORT_ENTRIES-1:0][ORDER_SEQ_W-1:0] hold_seq_q,
    output logic [ORT_ENTRIES-1:0][  ORT_GEN_W-1:0] hold_gen_q,

    // Hold whose ranges have all passed pipeline B's execute stage
    output logic                   rdreq_sched_hold_done_valid,
    output logic [ORDER_SEQ_W-1:0] rdreq_sched_hold_done_seq,

    // Ranges of each entry between the take and the execute stage
    output logic [ORT_ENTRIES-1:0][RANGE_FLIGHT_W-1:0] range_flight_q
);

  logic                   s2_hold_valid;
  logic                   s2_hold_walk;
  logic [      ORT_W-1:0] s2_hold_entry;
  logic [ORDER_SEQ_W-1:0] s2_hold_seq;
  logic [ORT_ENTRIES-1:0] finish_candidates;
  logic                   finish_any;
  logic [      ORT_W-1:0] finish_entry;
  logic                   finish;
  logic                   s2_attach;
  logic                   s2_release;
  logic                   release_any;
  logic [ORDER_SEQ_W-1:0] release_seq;
  logic                   release_shared;

  // Count each entry's ranges from the take to the execute stage
  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_flight
    logic take_here;
    logic done_here;

    assign take_here = range_take && (range_take_entry == ORT_W'(e));
    assign done_here = retx_rdreq_range_done_valid && (retx_rdreq_range_done_entry == ORT_W'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        range_flight_q[e] <= '0;
      end else if (take_here != done_here) begin
        range_flight_q[e] <= take_here ? range_flight_q[e] + 1'b1 : range_flight_q[e] - 1'b1;
      end
    end
  end

  // Finish an entry's hold once nothing of it is walked, offered or in pipeline B
  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_finish
    assign finish_candidates[e] = hold_q[e] && !walk_pending[e] && (range_flight_q[e] == '0);
  end

  // Take the lookup's decision a cycle late, because the walk decision of stage 1 comes from
  // its RAM reads. The walk itself needs at least three cycles before its first range, so the
  // hold is attached before the range that carries it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_hold_valid <= 1'b0;
    end else begin
      s2_hold_valid <= s1_hold_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_hold_valid) begin
      s2_hold_walk  <= s1_hold_walk;
      s2_hold_entry <= s1_hold_entry;
      s2_hold_seq   <= s1_hold_seq;
    end
  end

  // Give a walked entry the lookup's hold unless it keeps an older one. Let go of the hold of
  // any other lookup first, and finish entries in other cycles, so at most one hold is let go
  // in a cycle.
  assign s2_attach = s2_hold_valid && s2_hold_walk && !hold_q[s2_hold_entry];
  assign s2_release = s2_hold_valid && !s2_attach;
  assign finish_any = |finish_candidates;
  assign finish_entry = ort_first_entry(finish_candidates);
  assign finish = finish_any && !s2_release;
  assign release_any = s2_release || finish;
  assign release_seq = s2_release ? s2_hold_seq : hold_seq_q[finish_entry];

  // A sweep gives one hold to every entry it walks. Close the hold only when its last holder
  // lets it go.
  always_comb begin
    release_shared = (sweep_hold_busy && (sweep_hold_seq == release_seq)) ||
        (look_hold_valid && (look_hold_seq == release_seq)) ||
        (s1_hold_valid && (s1_hold_seq == release_seq)) ||
        (finish && s2_hold_valid && (s2_hold_seq == release_seq));
    for (int e = 0; e < ORT_ENTRIES; e++) begin
      if (hold_q[e] && (hold_seq_q[e] == release_seq) && !(finish && (finish_entry == ORT_W'(e))))
      begin
        release_shared = 1'b1;
      end
    end
  end

  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_hold
    logic attach_here;
    logic finish_here;

    assign attach_here = s2_attach && (s2_hold_entry == ORT_W'(e));
    assign finish_here = finish && (finish_entry == ORT_W'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q[e] <= 1'b0;
      end else if (attach_here || finish_here) begin
        hold_q[e] <= attach_here;
      end
    end

    always_ff @(posedge clk) begin
      if (attach_here) begin
        hold_seq_q[e] <= s2_hold_seq;
        hold_gen_q[e] <= gen_q[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdreq_sched_hold_done_valid <= 1'b0;
    end else begin
      rdreq_sched_hold_done_valid <= release_any && !release_shared;
    end
  end

  always_ff @(posedge clk) begin
    if (release_any) rdreq_sched_hold_done_seq <= release_seq;
  end

endmodule
