// Missing-range walk of the request table

module gdr_read_req_walk
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Bitmap to walk, with the bits past the last index set
    input  logic      walk_in_valid,
    output logic      walk_in_ready,
    input  ort_walk_t walk_in,

    // Entry being walked and whether it still holds the request
    output logic [    ORT_W-1:0] walk_entry,
    output logic [ORT_GEN_W-1:0] walk_gen,
    input  logic                 walk_live,

    // Place in the job order that the entry's current request keeps
    input gdr_hold_t walk_hold,

    output logic       rdreq_sched_range_valid,
    input  logic       rdreq_sched_range_ready,
    output ort_range_t rdreq_sched_range,

    // A bitmap is being walked or its last range waits for the scheduler
    output logic walk_busy
);

  localparam int INDEX_W = RESP_IDX_W + 1;
  localparam int HAVE_W = RESP_MAX + 1;
  localparam int BYTES_W = REQ_LEN_W + 2;

  typedef enum logic [1:0] {
    WALK_IDLE  = 2'd0,
    WALK_START = 2'd1,
    WALK_END   = 2'd2,
    WALK_EMIT  = 2'd3
  } walk_state_e;

  walk_state_e               state_q;
  ort_walk_t                 walk_q;
  logic        [ HAVE_W-1:0] have;
  logic        [INDEX_W-1:0] cursor_q;
  logic        [INDEX_W-1:0] start_q;
  logic        [INDEX_W-1:0] end_q;
  logic        [ HAVE_W-1:0] missing;
  logic                      found;
  logic        [INDEX_W-1:0] first_missing;
  logic        [INDEX_W-1:0] first_present;
  logic                      emit;
  logic        [BYTES_W-1:0] start_bytes;
  logic        [BYTES_W-1:0] end_bytes;
  logic        [BYTES_W-1:0] limit_bytes;
  logic        [BYTES_W-1:0] len_bytes;
  logic                      range_valid_q;
  ort_range_t                range_q;

  // Find the first set bit of a vector
  function automatic logic [INDEX_W-1:0] first_set(logic [HAVE_W-1:0] bits);
    logic [INDEX_W-1:0] index;
    index = INDEX_W'(HAVE_W - 1);
    for (int i = HAVE_W - 1; i >= 0; i--) begin
      if (bits[i]) index = INDEX_W'(i);
    end
    return index;
  endfunction

  function automatic logic [HAVE_W-1:0] from_index(logic [INDEX_W-1:0] index);
    return ~((HAVE_W'(1) << index) - HAVE_W'(1));
  endfunction

  assign have = {1'b1, walk_q.have};
  assign walk_entry = walk_q.entry;
  assign walk_gen = walk_q.gen;
  assign walk_in_ready = (state_q == WALK_IDLE);

  // Find a missing run, its start and then its end
  assign missing = ~have & from_index(cursor_q);
  assign found = (missing != '0);
  assign first_missing = first_set(missing);
  assign first_present = first_set(have & from_index(start_q));

  // Convert the run to bytes, the end capped at the request length
  assign start_bytes = BYTES_W'(start_q) << walk_q.meta.mtu_shift;
  assign end_bytes = BYTES_W'(end_q) << walk_q.meta.mtu_shift;
  assign limit_bytes = BYTES_W'(walk_q.meta.len);
  assign len_bytes = ((end_bytes < limit_bytes) ? end_bytes : limit_bytes) - start_bytes;
  assign emit = (state_q == WALK_EMIT) && walk_live && (!range_valid_q || rdreq_sched_range_ready);

  // Step through the runs, and stop when the entry no longer holds the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
    end else begin
      unique case (state_q)
        WALK_IDLE:  if (walk_in_valid) state_q <= WALK_START;
        WALK_START: state_q <= found ? WALK_END : WALK_IDLE;
        WALK_END:   state_q <= WALK_EMIT;
        default: begin
          if (!walk_live) state_q <= WALK_IDLE;
          else if (emit) state_q <= WALK_START;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (walk_in_valid && walk_in_ready) begin
      walk_q   <= walk_in;
      cursor_q <= '0;
    end
    if (state_q == WALK_START) start_q <= first_missing;
    if (state_q == WALK_END) end_q <= first_present;
    if (emit) cursor_q <= end_q;
  end

  // Hold the range until the scheduler takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid_q <= 1'b0;
    end else if (emit || rdreq_sched_range_ready) begin
      range_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      range_q.hold <= walk_hold;
      range_q.qpn <= walk_q.qpn;
      range_q.psn <= walk_q.psn;
      range_q.tag <= ort_tag(walk_q.entry, walk_q.gen);
      range_q.wqe_index <= walk_q.meta.wqe_index;
      range_q.kind <= walk_q.meta.kind;
      range_q.start <= walk_q.meta.start;
      range_q.offset <= 32'(start_bytes);
      range_q.len <= 32'(len_bytes);
    end
  end

  assign rdreq_sched_range_valid = range_valid_q;
  assign walk_busy = (state_q != WALK_IDLE) || range_valid_q;
  assign rdreq_sched_range = range_q;

endmodule
