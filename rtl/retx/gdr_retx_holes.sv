// Retransmission hole expander

module gdr_retx_holes
  import gdr_pkg::*;
  import gdr_retx_pkg::*;
#(
    parameter  int DEPTH   = 16,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Searches from the bitmap stages; the execute stage keeps room for them
    input logic               bitmap_search_valid,
    input post_t              bitmap_search,
    input logic  [WINDOW-1:0] bitmap_search_holes,

    output logic [COUNT_W-1:0] holes_count,
    output logic               holes_active,

    // One hole a cycle while allowed
    input  logic  holes_go,
    output logic  holes_post_valid,
    output post_t holes_post
);

  localparam int unsigned GROUPS = 16;
  localparam int unsigned GROUP_BITS = WINDOW / GROUPS;
  localparam int unsigned GROUP_W = $clog2(GROUP_BITS);
  localparam int unsigned GROUP_INDEX_W = $clog2(GROUPS);

  typedef struct packed {
    post_t             post;
    logic [WINDOW-1:0] holes;
  } entry_t;

  // ---------------------------------------------------------------------
  // Search queue
  // ---------------------------------------------------------------------

  entry_t queue_in;
  entry_t queue_head;
  logic   queue_valid;
  logic   queue_pop;
  logic   queue_in_ready;
  logic   queue_almost_full;
  logic   unused_queue_status;

  assign queue_in.post = bitmap_search;
  assign queue_in.holes = bitmap_search_holes;
  assign unused_queue_status = ^{queue_in_ready, queue_almost_full};

  gdr_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_search_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (bitmap_search_valid),
      .in_ready   (queue_in_ready),
      .in_data    (queue_in),
      .out_valid  (queue_valid),
      .out_ready  (queue_pop),
      .out_data   (queue_head),
      .count      (holes_count),
      .almost_full(queue_almost_full)
  );

  // ---------------------------------------------------------------------
  // Working search: per-group flags kept beside the bits
  // ---------------------------------------------------------------------

  logic                               work_valid;
  post_t                              work_post;
  logic  [GROUPS-1:0][GROUP_BITS-1:0] work_bits;
  logic  [GROUPS-1:0]                 work_any;
  logic                               load;
  logic                               emit;
  logic  [GROUPS-1:0][GROUP_BITS-1:0] head_bits;
  logic  [GROUPS-1:0]                 head_any;

  assign head_bits = queue_head.holes;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) head_any[g] = |head_bits[g];
  end

  // Pick the first set group, then the first set bit inside it
  logic [GROUP_INDEX_W-1:0] pick_group;
  logic [      GROUP_W-1:0] pick_bit;
  logic [   GROUP_BITS-1:0] group_bits;
  logic [   GROUP_BITS-1:0] group_left;

  always_comb begin
    pick_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (work_any[g]) pick_group = GROUP_INDEX_W'(g);
    end
    group_bits = work_bits[pick_group];
    pick_bit   = '0;
    for (int b = GROUP_BITS - 1; b >= 0; b--) begin
      if (group_bits[b]) pick_bit = GROUP_W'(b);
    end
    group_left = group_bits & ~(GROUP_BITS'(1) << pick_bit);
  end

  logic last_hole;

  assign last_hole = (work_any == (GROUPS'(1) << pick_group)) && (group_left == '0);
  assign holes_active = work_valid || queue_valid;
  assign emit = work_valid && holes_go;
  assign load = queue_valid && (!work_valid || (emit && last_hole));
  assign queue_pop = load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid <= 1'b0;
      work_any   <= '0;
    end else if (load) begin
      work_valid <= (head_any != '0);
      work_any   <= head_any;
    end else if (emit) begin
      work_any[pick_group] <= (group_left != '0);
      if (last_hole) work_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      work_post <= queue_head.post;
      work_bits <= head_bits;
    end else if (emit) begin
      work_bits[pick_group] <= group_left;
    end
  end

  // ---------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) holes_post_valid <= 1'b0;
    else holes_post_valid <= emit;
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      holes_post <= work_post;
      holes_post.carry.psn <= work_post.carry.psn + PSN_W'({pick_group, pick_bit});
    end
  end

endmodule
