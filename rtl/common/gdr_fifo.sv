// Synchronous FIFO

module gdr_fifo #(
    parameter int WIDTH = 8,
    parameter type T = logic [WIDTH-1:0],
    parameter int DEPTH = 4,
    parameter int ALMOST_FULL = DEPTH,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  T                       in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output T                       out_data,
    output logic [COUNT_WIDTH-1:0] count,
    output logic                   almost_full
);

  localparam int DATA_WIDTH = $bits(T);
  localparam int PTR_WIDTH = $clog2(DEPTH);
  localparam int REG_LIMIT_BITS = 4096;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("gdr_fifo: DEPTH must be a power of two of at least 2");
  end

  logic push;
  logic pop;
  logic [COUNT_WIDTH-1:0] count_next;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
  assign almost_full = (count >= COUNT_WIDTH'(ALMOST_FULL));

  // Occupancy, and ready held low until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count    <= '0;
      in_ready <= 1'b0;
    end else begin
      if (push != pop) count <= count_next;
      in_ready <= (count_next != COUNT_WIDTH'(DEPTH));
    end
  end

  if (DATA_WIDTH * DEPTH <= REG_LIMIT_BITS) begin : g_regs
    T mem[DEPTH];
    logic [PTR_WIDTH-1:0] wr_ptr;
    logic [PTR_WIDTH-1:0] rd_ptr;

    assign out_valid = (count != '0);
    assign out_data  = mem[rd_ptr];

    // Pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
      end else begin
        if (push) wr_ptr <= wr_ptr + 1'b1;
        if (pop) rd_ptr <= rd_ptr + 1'b1;
      end
    end

    // Storage
    always_ff @(posedge clk) begin
      if (push) mem[wr_ptr] <= in_data;
    end

  end else begin : g_ram
    localparam int HEAD_DEPTH = 2;

    logic [PTR_WIDTH-1:0] ram_wr_ptr;
    logic [PTR_WIDTH-1:0] ram_rd_ptr;
    logic [COUNT_WIDTH-1:0] ram_count;
    logic ram_write;
    logic ram_read;
    logic read_pending;
    logic [DATA_WIDTH-1:0] ram_rd_data;

    T head_mem[HEAD_DEPTH];
    logic head_rd_ptr;
    logic [1:0] head_count;
    logic head_write;
    logic head_wr_ptr;
    T head_wr_data;
    logic bypass;

    assign out_valid = (head_count != '0);
    assign out_data = head_mem[head_rd_ptr];

    // Read ahead while the head buffer has room for the returning word
    assign ram_read = (ram_count != '0) && ({1'b0, head_count} + 3'(read_pending) <= 3'(1 + pop));

    // Write straight to the head buffer while the RAM holds nothing older
    assign bypass = push && (ram_count == '0) && !read_pending && (head_count <= 2'(1 + pop));
    assign ram_write = push && !bypass;

    assign head_write = read_pending || bypass;
    assign head_wr_data = read_pending ? T'(ram_rd_data) : in_data;
    assign head_wr_ptr = head_rd_ptr ^ head_count[0];

    // RAM pointers and read tracking
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_wr_ptr   <= '0;
        ram_rd_ptr   <= '0;
        ram_count    <= '0;
        read_pending <= 1'b0;
      end else begin
        if (ram_write) ram_wr_ptr <= ram_wr_ptr + 1'b1;
        if (ram_read) ram_rd_ptr <= ram_rd_ptr + 1'b1;
        if (ram_write != ram_read) ram_count <= ram_write ? ram_count + 1'b1 : ram_count - 1'b1;
        read_pending <= ram_read;
      end
    end

    // Head buffer control
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_rd_ptr <= 1'b0;
        head_count  <= '0;
      end else begin
        if (pop) head_rd_ptr <= !head_rd_ptr;
        if (head_write != pop) head_count <= head_write ? head_count + 1'b1 : head_count - 1'b1;
      end
    end

    // Head buffer data
    always_ff @(posedge clk) begin
      if (head_write) head_mem[head_wr_ptr] <= head_wr_data;
    end

    gdr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(DATA_WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_write),
        .wr_addr(ram_wr_ptr),
        .wr_data(DATA_WIDTH'(in_data)),
        .wr_strb(1'b1),
        .rd_en  (ram_read),
        .rd_addr(ram_rd_ptr),
        .rd_data(ram_rd_data)
    );
  end

endmodule
