// Cell chain free

module gdr_cell_chain_free
  import gdr_pkg::*;
#(
    parameter  int DEPTH   = 4,
    parameter  int CELLS_W = 7,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Chains to free, and the links of every chain written
    input  logic               chain_push,
    input  logic [ CELL_W-1:0] chain_head,
    input  logic [CELLS_W-1:0] chain_cells,
    output logic               chain_ready,
    output logic [COUNT_W-1:0] chain_count,
    input  logic               link_valid,
    input  logic [ CELL_W-1:0] link_cell,
    input  logic [ CELL_W-1:0] link_next,

    // Cells back to the buffer
    output logic              free_valid,
    input  logic              free_ready,
    output logic [CELL_W-1:0] free_cell
);

  typedef struct packed {
    logic [CELL_W-1:0]  head;
    logic [CELLS_W-1:0] cells;
  } chain_t;

  chain_t               chain_in;
  chain_t               walk_head;
  logic                 walk_valid;
  logic                 walk_pop;
  logic                 walk_active;
  logic                 walk_follow;
  logic   [ CELL_W-1:0] walk_cell;
  logic   [CELLS_W-1:0] walk_left;
  logic   [ CELL_W-1:0] walk_current;
  logic   [ CELL_W-1:0] shadow_next;
  logic                 walk_step;
  logic                 chain_almost_full;
  logic                 unused_status;

  assign chain_in.head  = chain_head;
  assign chain_in.cells = chain_cells;

  gdr_fifo #(
      .T    (chain_t),
      .DEPTH(DEPTH)
  ) u_chain_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (chain_push),
      .in_ready   (chain_ready),
      .in_data    (chain_in),
      .out_valid  (walk_valid),
      .out_ready  (walk_pop),
      .out_data   (walk_head),
      .count      (chain_count),
      .almost_full(chain_almost_full)
  );

  // The caller checks the count before it pushes
  assign unused_status = chain_almost_full;

  // Keep a copy of the links, since the buffer's read port belongs to the framer
  gdr_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CELL_W)
  ) u_shadow_link (
      .clk    (clk),
      .wr_en  (link_valid),
      .wr_addr(link_cell),
      .wr_data(link_next),
      .wr_strb(1'b1),
      .rd_en  (walk_step),
      .rd_addr(walk_current),
      .rd_data(shadow_next)
  );

  // Free one cell a cycle along the chain
  assign walk_pop = walk_valid && !walk_active;
  assign walk_current = walk_follow ? shadow_next : walk_cell;
  assign free_valid = walk_active;
  assign free_cell = walk_current;
  assign walk_step = walk_active && free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_follow <= 1'b0;
      walk_left   <= '0;
      walk_cell   <= '0;
    end else begin
      walk_follow <= walk_step;
      if (walk_pop) begin
        walk_active <= 1'b1;
        walk_cell   <= walk_head.head;
        walk_left   <= walk_head.cells;
      end else if (walk_active) begin
        walk_cell <= walk_current;
        if (walk_step) begin
          walk_left <= walk_left - 1'b1;
          if (walk_left == CELLS_W'(1)) walk_active <= 1'b0;
        end
      end
    end
  end

endmodule
