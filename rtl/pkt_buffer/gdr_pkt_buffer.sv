// Packet cell buffer

module gdr_pkt_buffer
  import gdr_pkg::*;
#(
    localparam int COUNT_W = $clog2(CELLS + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               init_done,
    output logic [COUNT_W-1:0] free_count,
    // Allocation
    output logic               alloc_valid,
    output logic [ CELL_W-1:0] alloc_cell,
    input  logic               alloc_ready,
    // Cell data
    input  logic               wr_valid,
    input  logic [ CELL_W-1:0] wr_cell,
    input  logic [ DATA_W-1:0] wr_data,
    // Chain links
    input  logic               link_valid,
    input  logic [ CELL_W-1:0] link_cell,
    input  logic [ CELL_W-1:0] link_next,
    // Read
    input  logic               rd_valid,
    input  logic [ CELL_W-1:0] rd_cell,
    output logic               rd_data_valid,
    output logic [ DATA_W-1:0] rd_data,
    output logic [ CELL_W-1:0] rd_next,
    // Release
    input  logic               free_valid,
    input  logic [ CELL_W-1:0] free_cell
);

  logic [CELL_W-1:0] sweep_cell;
  logic list_push;
  logic [CELL_W-1:0] list_push_cell;
  logic list_ready;
  logic list_valid;
  logic list_pop;
  logic list_almost_full;

  // Fill the free list once after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cell <= '0;
      init_done  <= 1'b0;
    end else if (!init_done && list_ready) begin
      sweep_cell <= sweep_cell + 1'b1;
      if (sweep_cell == CELL_W'(CELLS - 1)) init_done <= 1'b1;
    end
  end

  assign list_push = init_done ? free_valid : 1'b1;
  assign list_push_cell = init_done ? free_cell : sweep_cell;
  assign alloc_valid = init_done && list_valid;
  assign list_pop = alloc_valid && alloc_ready;

  gdr_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(CELLS)
  ) u_free_list (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (list_push),
      .in_ready   (list_ready),
      .in_data    (list_push_cell),
      .out_valid  (list_valid),
      .out_ready  (list_pop),
      .out_data   (alloc_cell),
      .count      (free_count),
      .almost_full(list_almost_full)
  );

  // The list holds every cell at most once, so after the sweep it never
  // refuses a push
  logic unused_list;
  assign unused_list = list_almost_full;

  // Cell data and links
  gdr_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (wr_valid),
      .wr_addr(wr_cell),
      .wr_data(wr_data),
      .wr_strb(1'b1),
      .rd_en  (rd_valid),
      .rd_addr(rd_cell),
      .rd_data(rd_data)
  );

  gdr_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CELL_W)
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (link_valid),
      .wr_addr(link_cell),
      .wr_data(link_next),
      .wr_strb(1'b1),
      .rd_en  (rd_valid),
      .rd_addr(rd_cell),
      .rd_data(rd_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_data_valid <= 1'b0;
    else rd_data_valid <= rd_valid;
  end

endmodule
