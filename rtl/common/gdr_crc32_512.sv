// CRC-32 over 512-bit beats

module gdr_crc32_512 #(
    // Result of a message whose last beat is presented in cycle t has
    // out_valid high in cycle t + CRC_LATENCY. Published for users only.
    /* verilator lint_off UNUSEDPARAM */
    localparam int CRC_LATENCY = 4,
    /* verilator lint_on UNUSEDPARAM */
    localparam int BEAT_BYTES  = 64,
    localparam int BEAT_BITS   = BEAT_BYTES * 8,
    localparam int INDEX_WIDTH = $clog2(BEAT_BYTES),
    localparam int CRC_WIDTH   = 32
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic                   in_sop,
    input  logic                   in_eop,
    input  logic [  BEAT_BITS-1:0] in_data,
    input  logic [ BEAT_BYTES-1:0] in_keep,
    input  logic [INDEX_WIDTH-1:0] in_first_byte,
    output logic                   out_valid,
    output logic [  CRC_WIDTH-1:0] out_crc
);

  localparam int BYTE = 8;
  localparam int GROUPS = 8;
  localparam int GROUP_BITS = BEAT_BITS / GROUPS;
  localparam int SHIFT_STEPS = 8;
  localparam int SHIFT_SELECT = $clog2(SHIFT_STEPS);
  localparam logic [CRC_WIDTH-1:0] POLY = 32'hEDB88320;
  localparam logic [CRC_WIDTH-1:0] INIT = 32'hFFFFFFFF;
  localparam logic [CRC_WIDTH-1:0] FINAL_XOR = 32'hFFFFFFFF;

  typedef logic [CRC_WIDTH-1:0][CRC_WIDTH-1:0] matrix_t;
  typedef logic [SHIFT_STEPS-1:0][CRC_WIDTH-1:0][CRC_WIDTH-1:0] matrix_set_t;

  // Step the reflected register over zero bits, forward or back
  function automatic logic [CRC_WIDTH-1:0] step_forward(logic [CRC_WIDTH-1:0] state, int bits);
    for (int i = 0; i < bits; i++) begin
      state = state[0] ? (state >> 1) ^ POLY : (state >> 1);
    end
    return state;
  endfunction

  function automatic logic [CRC_WIDTH-1:0] step_back(logic [CRC_WIDTH-1:0] state, int bits);
    for (int i = 0; i < bits; i++) begin
      state = state[CRC_WIDTH-1] ? {state[CRC_WIDTH-2:0] ^ POLY[CRC_WIDTH-2:0], 1'b1} :
          {state[CRC_WIDTH-2:0], 1'b0};
    end
    return state;
  endfunction

  // Contribution of every data bit to the register after a whole beat
  function automatic logic [BEAT_BITS-1:0][CRC_WIDTH-1:0] data_columns();
    logic [BEAT_BITS-1:0][CRC_WIDTH-1:0] columns;
    logic [CRC_WIDTH-1:0] column;
    for (int bit_index = 0; bit_index < BYTE; bit_index++) begin
      column = CRC_WIDTH'(1) << bit_index;
      for (int byte_index = BEAT_BYTES - 1; byte_index >= 0; byte_index--) begin
        column = step_forward(column, BYTE);
        columns[byte_index*BYTE+bit_index] = column;
      end
    end
    return columns;
  endfunction

  // Initial register moved back over the bytes ahead of the first one, then
  // forward over the whole beat
  function automatic logic [BEAT_BYTES-1:0][CRC_WIDTH-1:0] start_states();
    logic [BEAT_BYTES-1:0][CRC_WIDTH-1:0] states;
    logic [CRC_WIDTH-1:0] state;
    state = INIT;
    for (int first = BEAT_BYTES - 1; first >= 0; first--) begin
      state = step_forward(state, BYTE);
      states[first] = state;
    end
    return states;
  endfunction

  function automatic matrix_t forward_matrix(int bits);
    matrix_t matrix;
    for (int i = 0; i < CRC_WIDTH; i++) matrix[i] = step_forward(CRC_WIDTH'(1) << i, bits);
    return matrix;
  endfunction

  // Undo 0 to 7 steps of the given number of zero bytes
  function automatic matrix_set_t back_matrices(int step_bytes);
    matrix_set_t matrices;
    for (int step = 0; step < SHIFT_STEPS; step++) begin
      for (int i = 0; i < CRC_WIDTH; i++) begin
        matrices[step][i] = step_back(CRC_WIDTH'(1) << i, step * step_bytes * BYTE);
      end
    end
    return matrices;
  endfunction

  function automatic logic [CRC_WIDTH-1:0] multiply(matrix_t matrix, logic [CRC_WIDTH-1:0] vector);
    logic [CRC_WIDTH-1:0] result;
    result = '0;
    for (int i = 0; i < CRC_WIDTH; i++) begin
      if (vector[i]) result ^= matrix[i];
    end
    return result;
  endfunction

  localparam logic [BEAT_BITS-1:0][CRC_WIDTH-1:0] DATA_COLUMNS = data_columns();
  localparam logic [BEAT_BYTES-1:0][CRC_WIDTH-1:0] START_STATES = start_states();
  localparam matrix_t BEAT_SHIFT = forward_matrix(BEAT_BITS);
  localparam matrix_set_t BACK_LOW = back_matrices(1);
  localparam matrix_set_t BACK_HIGH = back_matrices(SHIFT_STEPS);

  // Stage 0: mask the beat and fold each group of bytes
  logic [BEAT_BYTES-1:0] byte_valid_s0;
  logic [BEAT_BITS-1:0] data_s0;
  logic [BEAT_BYTES-1:0] last_byte_s0;
  logic [INDEX_WIDTH-1:0] last_index_s0;
  logic [GROUPS-1:0][CRC_WIDTH-1:0] partial_s0;

  assign byte_valid_s0 = in_keep & (in_sop ? ~((BEAT_BYTES'(1) << in_first_byte) - 1'b1) : '1);
  assign last_byte_s0  = byte_valid_s0 & ~(byte_valid_s0 >> 1);

  always_comb begin
    for (int i = 0; i < BEAT_BYTES; i++) begin
      data_s0[i*BYTE+:BYTE] = byte_valid_s0[i] ? in_data[i*BYTE+:BYTE] : '0;
    end
  end

  always_comb begin
    last_index_s0 = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (last_byte_s0[i]) last_index_s0 |= INDEX_WIDTH'(i);
    end
  end

  always_comb begin
    partial_s0 = '0;
    for (int group = 0; group < GROUPS; group++) begin
      for (int i = 0; i < GROUP_BITS; i++) begin
        if (data_s0[group*GROUP_BITS+i]) partial_s0[group] ^= DATA_COLUMNS[group*GROUP_BITS+i];
      end
    end
  end

  // Control pipeline
  logic valid_s1;
  logic done_s1;
  logic done_s2;
  logic done_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      done_s2   <= 1'b0;
      done_s3   <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      done_s2   <= done_s1;
      done_s3   <= done_s2;
      out_valid <= done_s3;
    end
  end

  logic sop_s1;
  logic eop_s1;
  logic [GROUPS-1:0][CRC_WIDTH-1:0] partial_s1;
  logic [CRC_WIDTH-1:0] start_s1;
  logic [INDEX_WIDTH-1:0] tail_zeros_s1;

  // Bytes after the last one are zeros that the back steps remove
  always_ff @(posedge clk) begin
    if (in_valid) begin
      sop_s1        <= in_sop;
      eop_s1        <= in_eop;
      partial_s1    <= partial_s0;
      start_s1      <= START_STATES[in_first_byte];
      tail_zeros_s1 <= ~last_index_s0;
    end
  end

  // Stage 1: running register, one beat a cycle
  logic [CRC_WIDTH-1:0] beat_term_s1;
  logic [CRC_WIDTH-1:0] state;
  logic [CRC_WIDTH-1:0] next_state_s1;

  always_comb begin
    beat_term_s1 = '0;
    for (int group = 0; group < GROUPS; group++) beat_term_s1 ^= partial_s1[group];
  end

  assign next_state_s1 = (sop_s1 ? start_s1 : multiply(BEAT_SHIFT, state)) ^ beat_term_s1;
  assign done_s1 = valid_s1 && eop_s1;

  always_ff @(posedge clk) begin
    if (valid_s1) state <= next_state_s1;
  end

  logic [  CRC_WIDTH-1:0] raw_s2;
  logic [INDEX_WIDTH-1:0] tail_zeros_s2;

  always_ff @(posedge clk) begin
    if (done_s1) begin
      raw_s2        <= next_state_s1;
      tail_zeros_s2 <= tail_zeros_s1;
    end
  end

  // Stage 2: step back over the low three bits of the tail length
  logic [SHIFT_STEPS-1:0][CRC_WIDTH-1:0] back_low_s2;
  logic [CRC_WIDTH-1:0] raw_s3;
  logic [SHIFT_SELECT-1:0] tail_high_s3;

  always_comb begin
    for (int step = 0; step < SHIFT_STEPS; step++) begin
      back_low_s2[step] = multiply(BACK_LOW[step], raw_s2);
    end
  end

  always_ff @(posedge clk) begin
    if (done_s2) begin
      raw_s3       <= back_low_s2[tail_zeros_s2[SHIFT_SELECT-1:0]];
      tail_high_s3 <= tail_zeros_s2[INDEX_WIDTH-1:SHIFT_SELECT];
    end
  end

  // Stage 3: step back over the high bits and invert
  logic [SHIFT_STEPS-1:0][CRC_WIDTH-1:0] back_high_s3;

  always_comb begin
    for (int step = 0; step < SHIFT_STEPS; step++) begin
      back_high_s3[step] = multiply(BACK_HIGH[step], raw_s3);
    end
  end

  always_ff @(posedge clk) begin
    if (done_s3) out_crc <= back_high_s3[tail_high_s3] ^ FINAL_XOR;
  end

endmodule
