// Two-level round-robin find-first

module gdr_sched_find_first #(
    parameter int N = 1024,
    parameter int GROUP = 32,
    localparam int INDEX_W = $clog2(N)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    input  logic               take,
    output logic               pick_valid,
    output logic [INDEX_W-1:0] pick_index
);

  localparam int GROUPS = N / GROUP;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int BIT_W = $clog2(GROUP);

  logic [ GROUPS-1:0] group_any;
  logic [ GROUPS-1:0] group_upper;
  logic [  GROUP-1:0] pointer_word;
  logic [GROUP_W-1:0] pointer_group;
  logic [  BIT_W-1:0] pointer_bit;
  logic [INDEX_W-1:0] pointer;
  logic               group_valid_s1;
  logic [GROUP_W-1:0] group_s1;
  logic [GROUP_W-1:0] group_pick;
  logic               group_found;
  logic [  GROUP-1:0] word_s2;
  logic [  GROUP-1:0] masked_s2;
  logic [  BIT_W-1:0] bit_pick;

  assign pointer_group = pointer[INDEX_W-1:BIT_W];
  assign pointer_bit   = pointer[BIT_W-1:0];

  // Bits at or above the pointer within its group
  function automatic logic [GROUP-1:0] at_or_above(logic [BIT_W-1:0] position);
    return ~((GROUP'(1) << position) - GROUP'(1));
  endfunction

  // Stage 1: the first group with a request at or after the pointer, else the first overall
  always_comb begin
    pointer_word = request[pointer_group*GROUP+:GROUP];
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]   = |request[g*GROUP+:GROUP];
      group_upper[g] = (GROUP_W'(g) > pointer_group) && group_any[g];
    end
    group_upper[pointer_group] = |(pointer_word & at_or_above(pointer_bit));

    group_pick = '0;
    group_found = 1'b0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group_pick  = GROUP_W'(g);
        group_found = 1'b1;
      end
    end
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_upper[g]) group_pick = GROUP_W'(g);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_s1 <= 1'b0;
      group_s1 <= '0;
    end else begin
      group_valid_s1 <= group_found;
      group_s1 <= group_pick;
    end
  end

  // Stage 2: the first request of that group as it is now
  always_comb begin
    word_s2   = request[group_s1*GROUP+:GROUP];
    masked_s2 = (group_s1 == pointer_group) ? (word_s2 & at_or_above(pointer_bit)) : word_s2;
    if (masked_s2 == '0) masked_s2 = word_s2;
    bit_pick = '0;
    for (int b = GROUP - 1; b >= 0; b--) begin
      if (masked_s2[b]) bit_pick = BIT_W'(b);
    end
  end

  assign pick_valid = group_valid_s1 && (word_s2 != '0);
  assign pick_index = {group_s1, bit_pick};

  // Move the pointer past each pick taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (take && pick_valid) begin
      pointer <= pick_index + 1'b1;
    end
  end

endmodule
