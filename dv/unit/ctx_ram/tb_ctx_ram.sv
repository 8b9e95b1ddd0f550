// Context RAM testbench

module tb_ctx_ram;

  localparam int DEPTH = 8;
  localparam int LANES = 8;
  localparam int WIDTH = LANES * 8;
  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int RANDOM_CYCLES = 50_000;
  localparam int WATCHDOG_CYCLES = 500_000;
  localparam int SEED = 32'h0c7a_0064;

  typedef struct packed {
    logic                  en;
    logic                  wr;
    logic [ADDR_WIDTH-1:0] addr;
    logic [WIDTH-1:0]      data;
    logic [LANES-1:0]      strb;
  } request_t;

  logic                     clk;
  logic         [WIDTH-1:0] a_rdata;
  logic         [WIDTH-1:0] b_rdata;
  logic         [LANES-1:0] overlap_lanes;
  request_t                 a;
  request_t                 b;

  longint                   cycle;
  int                       passed;
  int                       failed;
  byte unsigned             model         [DEPTH][LANES];
  logic         [WIDTH-1:0] a_last;
  logic         [WIDTH-1:0] b_last;
  bit                       a_known;
  bit                       b_known;

  gdr_ctx_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk          (clk),
      .a_en         (a.en),
      .a_wr         (a.wr),
      .a_addr       (a.addr),
      .a_wdata      (a.data),
      .a_strb       (a.strb),
      .a_rdata      (a_rdata),
      .b_en         (b.en),
      .b_wr         (b.wr),
      .b_addr       (b.addr),
      .b_wdata      (b.data),
      .b_strb       (b.strb),
      .b_rdata      (b_rdata),
      .overlap_lanes(overlap_lanes)
  );

  tb_clock #(
      .NAME           ("tb_ctx_ram"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  function automatic logic [WIDTH-1:0] model_word(int addr);
    logic [WIDTH-1:0] word;
    for (int lane = 0; lane < LANES; lane++) word[lane*8+:8] = model[addr][lane];
    return word;
  endfunction

  task automatic check(string what, logic [WIDTH-1:0] actual, logic [WIDTH-1:0] expected);
    if (actual === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("tb_ctx_ram: FAIL %s at cycle %0d: %016x, expected %016x", what, cycle, actual,
                 expected);
      end
    end
  endtask

  // Apply one edge to the RAM and to the byte model, then check both ports
  task automatic step(request_t next_a, request_t next_b);
    logic [WIDTH-1:0] a_expect;
    logic [WIDTH-1:0] b_expect;
    logic [LANES-1:0] overlap_expect;
    bit a_write;
    bit b_write;

    @(negedge clk);
    a = next_a;
    b = next_b;
    a_write = a.en && a.wr;
    b_write = b.en && b.wr;

    // Reads see the word from before the edge
    a_expect = (a.en && !a.wr) ? model_word(int'(a.addr)) : a_last;
    b_expect = (b.en && !b.wr) ? model_word(int'(b.addr)) : b_last;
    overlap_expect = (a_write && b_write && a.addr == b.addr) ? (a.strb & b.strb) : '0;
    #1;
    check("overlap lanes", WIDTH'(overlap_lanes), WIDTH'(overlap_expect));

    // Lane by lane: B where only B writes, then A over it
    for (int lane = 0; lane < LANES; lane++) begin
      if (b_write && b.strb[lane]) model[b.addr][lane] = b.data[lane*8+:8];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (a_write && a.strb[lane]) model[a.addr][lane] = a.data[lane*8+:8];
    end

    @(posedge clk);
    #1;
    // Read data holds between reads, known once the port has read
    a_known |= a.en && !a.wr;
    b_known |= b.en && !b.wr;
    if (a_known) check("port A read", a_rdata, a_expect);
    if (b_known) check("port B read", b_rdata, b_expect);
    a_last = a_expect;
    b_last = b_expect;
  endtask

  function automatic request_t idle();
    return
    '{
        en: 1'b0,
        wr: 1'($urandom),
        addr: ADDR_WIDTH'($urandom),
        data: {$urandom, $urandom},
        strb: LANES'($urandom)
    }
    ;
  endfunction

  function automatic request_t read(int addr);
    request_t request;
    request = idle();
    request.en = 1'b1;
    request.wr = 1'b0;
    request.addr = ADDR_WIDTH'(addr);
    return request;
  endfunction

  function automatic request_t write(int addr, logic [LANES-1:0] strb);
    request_t request;
    request = read(addr);
    request.wr = 1'b1;
    request.strb = strb;
    return request;
  endfunction

  function automatic request_t random_request();
    case ($urandom_range(
        3
    ))
      0: return idle();
      1: return read($urandom_range(DEPTH - 1));
      default: return write($urandom_range(DEPTH - 1), LANES'($urandom));
    endcase
  endfunction

  initial begin
    void'($urandom(SEED));
    cycle   = 0;
    passed  = 0;
    failed  = 0;
    a       = idle();
    b       = idle();
    a_known = 1'b0;
    b_known = 1'b0;

    // Fill every word through port A and read it back through port B
    $display("tb_ctx_ram: fill");
    for (int addr = 0; addr < DEPTH; addr++) step(write(addr, '1), idle());
    for (int addr = 0; addr < DEPTH; addr++) step(idle(), read(addr));

    // Every pair of strobes on one word in one edge, then both ports read it
    $display("tb_ctx_ram: every strobe pair on one word");
    for (int a_strb = 0; a_strb < (1 << LANES); a_strb++) begin
      for (int b_strb = 0; b_strb < (1 << LANES); b_strb++) begin
        automatic int addr = $urandom_range(DEPTH - 1);
        step(write(addr, LANES'(a_strb)), write(addr, LANES'(b_strb)));
        step(read(addr), read(addr));
      end
    end

    // Random traffic on both ports, with reads of a word being written
    $display("tb_ctx_ram: random traffic");
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      automatic request_t next_a = random_request();
      automatic request_t next_b = random_request();
      if ($urandom_range(3) == 0) next_b.addr = next_a.addr;
      step(next_a, next_b);
    end

    $display("tb_ctx_ram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ctx_ram: failed");
    $finish;
  end

endmodule
