// Context RAM checker

module gdr_ctx_ram_chk #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int LANES = WIDTH / 8
) (
    input logic                  clk,
    input logic                  a_en,
    input logic                  a_wr,
    input logic [ADDR_WIDTH-1:0] a_addr,
    input logic [     LANES-1:0] a_strb,
    input logic                  b_en,
    input logic                  b_wr,
    input logic [ADDR_WIDTH-1:0] b_addr,
    input logic [     LANES-1:0] b_strb,
    input logic [     LANES-1:0] overlap_lanes
);

  // Requests are known and in range
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(a_en));

  b_enable_known :
  assert property (@(posedge clk) !$isunknown(b_en));

  a_request_known :
  assert property (@(posedge clk) a_en |-> !$isunknown({a_wr, a_addr, a_strb}));

  b_request_known :
  assert property (@(posedge clk) b_en |-> !$isunknown({b_wr, b_addr, b_strb}));

  a_address_in_range :
  assert property (@(posedge clk) a_en |-> 32'(a_addr) < DEPTH);

  b_address_in_range :
  assert property (@(posedge clk) b_en |-> 32'(b_addr) < DEPTH);

  // Overlap only from two writes of one word
  overlap_needs_two_writes :
  assert property (@(posedge clk)
      overlap_lanes != '0 |-> a_en && a_wr && b_en && b_wr && a_addr == b_addr);

  overlap_seen :
  cover property (@(posedge clk) overlap_lanes != '0);

endmodule

bind gdr_ctx_ram gdr_ctx_ram_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_gdr_ctx_ram_chk (
    .clk          (clk),
    .a_en         (a_en),
    .a_wr         (a_wr),
    .a_addr       (a_addr),
    .a_strb       (a_strb),
    .b_en         (b_en),
    .b_wr         (b_wr),
    .b_addr       (b_addr),
    .b_strb       (b_strb),
    .overlap_lanes(overlap_lanes)
);
