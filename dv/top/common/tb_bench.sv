// Two-engine testbench

// The cycle budget of each test ends it first, so the watchdog only catches a stuck start
`ifndef TB_WATCHDOG
`define TB_WATCHDOG 200000000
`endif

module tb_top;
  import tb_top_pkg::*;

  localparam int ENGINES = 2;
  localparam int TICK_CYCLES = 64;
  localparam int TIMEOUT_TICKS = 64;
  localparam longint VA_BASE = 64'h0000_7F00_0000_0000;
  localparam longint REGION_BYTES = 64'h0008_0000;
  localparam int DATA_REGION = 5;
  localparam int CANARY_REGION = 9;
  // Keep a CI-form test inside make test's hour per simulation at about 800 cycles a second
  localparam longint CI_CYCLE_LIMIT = 2_000_000;
  localparam longint FULL_CYCLE_LIMIT = 60_000_000;
  localparam int PD = 1;
  localparam int CQN = 1;
  localparam int VECTOR = 3;

  logic   clk;
  longint cycle;

  tb_clock #(
      .NAME("top"),
      .WATCHDOG_CYCLES(`TB_WATCHDOG)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // Streams between the engines and the link
  logic           rst_n    [ENGINES];
  logic           rx_tvalid[ENGINES];
  logic           rx_tready[ENGINES];
  logic   [511:0] rx_tdata [ENGINES];
  logic   [ 63:0] rx_tkeep [ENGINES];
  logic           rx_tlast [ENGINES];
  logic           rx_tuser [ENGINES];
  logic           tx_tvalid[ENGINES];
  logic           tx_tready[ENGINES];
  logic   [511:0] tx_tdata [ENGINES];
  logic   [ 63:0] tx_tkeep [ENGINES];
  logic           tx_tlast [ENGINES];
  logic           tx_tuser [ENGINES];
  longint         tx_idle  [ENGINES];

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    logic         dma_awvalid;
    logic         dma_awready;
    logic [  3:0] dma_awid;
    logic [ 63:0] dma_awaddr;
    logic [  7:0] dma_awlen;
    logic [  2:0] dma_awsize;
    logic [  1:0] dma_awburst;
    logic         dma_wvalid;
    logic         dma_wready;
    logic [511:0] dma_wdata;
    logic [ 63:0] dma_wstrb;
    logic         dma_wlast;
    logic         dma_bvalid;
    logic         dma_bready;
    logic [  3:0] dma_bid;
    logic [  1:0] dma_bresp;
    logic         dma_arvalid;
    logic         dma_arready;
    logic [  3:0] dma_arid;
    logic [ 63:0] dma_araddr;
    logic [  7:0] dma_arlen;
    logic [  2:0] dma_arsize;
    logic [  1:0] dma_arburst;
    logic         dma_rvalid;
    logic         dma_rready;
    logic [  3:0] dma_rid;
    logic [511:0] dma_rdata;
    logic [  1:0] dma_rresp;
    logic         dma_rlast;
    logic         db_awvalid;
    logic         db_awready;
    logic [  3:0] db_awid;
    logic [ 23:0] db_awaddr;
    logic [  7:0] db_awlen;
    logic [  2:0] db_awsize;
    logic [  1:0] db_awburst;
    logic         db_wvalid;
    logic         db_wready;
    logic [511:0] db_wdata;
    logic [ 63:0] db_wstrb;
    logic         db_wlast;
    logic         db_bvalid;
    logic         db_bready;
    logic [  3:0] db_bid;
    logic [  1:0] db_bresp;
    logic         db_arvalid;
    logic         db_arready;
    logic [  3:0] db_arid;
    logic [ 23:0] db_araddr;
    logic [  7:0] db_arlen;
    logic [  2:0] db_arsize;
    logic [  1:0] db_arburst;
    logic         db_rvalid;
    logic         db_rready;
    logic [  3:0] db_rid;
    logic [511:0] db_rdata;
    logic [  1:0] db_rresp;
    logic         db_rlast;
    logic         reg_awvalid;
    logic         reg_awready;
    logic [ 15:0] reg_awaddr;
    logic         reg_wvalid;
    logic         reg_wready;
    logic [ 31:0] reg_wdata;
    logic [  3:0] reg_wstrb;
    logic         reg_bvalid;
    logic         reg_bready;
    logic [  1:0] reg_bresp;
    logic         reg_arvalid;
    logic         reg_arready;
    logic [ 15:0] reg_araddr;
    logic         reg_rvalid;
    logic         reg_rready;
    logic [ 31:0] reg_rdata;
    logic [  1:0] reg_rresp;

    gdr_engine u_dut (
        .clk             (clk),
        .rst_n           (rst_n[e]),
        .rx_axis_tvalid  (rx_tvalid[e]),
        .rx_axis_tready  (rx_tready[e]),
        .rx_axis_tdata   (rx_tdata[e]),
        .rx_axis_tkeep   (rx_tkeep[e]),
        .rx_axis_tlast   (rx_tlast[e]),
        .rx_axis_tuser   (rx_tuser[e]),
        .tx_axis_tvalid  (tx_tvalid[e]),
        .tx_axis_tready  (tx_tready[e]),
        .tx_axis_tdata   (tx_tdata[e]),
        .tx_axis_tkeep   (tx_tkeep[e]),
        .tx_axis_tlast   (tx_tlast[e]),
        .tx_axis_tuser   (tx_tuser[e]),
        .dma_axi_awvalid (dma_awvalid),
        .dma_axi_awready (dma_awready),
        .dma_axi_awid    (dma_awid),
        .dma_axi_awaddr  (dma_awaddr),
        .dma_axi_awlen   (dma_awlen),
        .dma_axi_awsize  (dma_awsize),
        .dma_axi_awburst (dma_awburst),
        .dma_axi_wvalid  (dma_wvalid),
        .dma_axi_wready  (dma_wready),
        .dma_axi_wdata   (dma_wdata),
        .dma_axi_wstrb   (dma_wstrb),
        .dma_axi_wlast   (dma_wlast),
        .dma_axi_bvalid  (dma_bvalid),
        .dma_axi_bready  (dma_bready),
        .dma_axi_bid     (dma_bid),
        .dma_axi_bresp   (dma_bresp),
        .dma_axi_arvalid (dma_arvalid),
        .dma_axi_arready (dma_arready),
        .dma_axi_arid    (dma_arid),
        .dma_axi_araddr  (dma_araddr),
        .dma_axi_arlen   (dma_arlen),
        .dma_axi_arsize  (dma_arsize),
        .dma_axi_arburst (dma_arburst),
        .dma_axi_rvalid  (dma_rvalid),
        .dma_axi_rready  (dma_rready),
        .dma_axi_rid     (dma_rid),
        .dma_axi_rdata   (dma_rdata),
        .dma_axi_rresp   (dma_rresp),
        .dma_axi_rlast   (dma_rlast),
        .db_axi_awvalid  (db_awvalid),
        .db_axi_awready  (db_awready),
        .db_axi_awid     (db_awid),
        .db_axi_awaddr   (db_awaddr),
        .db_axi_awlen    (db_awlen),
        .db_axi_awsize   (db_awsize),
        .db_axi_awburst  (db_awburst),
        .db_axi_wvalid   (db_wvalid),
        .db_axi_wready   (db_wready),
        .db_axi_wdata    (db_wdata),
        .db_axi_wstrb    (db_wstrb),
        .db_axi_wlast    (db_wlast),
        .db_axi_bvalid   (db_bvalid),
        .db_axi_bready   (db_bready),
        .db_axi_bid      (db_bid),
        .db_axi_bresp    (db_bresp),
        .db_axi_arvalid  (db_arvalid),
        .db_axi_arready  (db_arready),
        .db_axi_arid     (db_arid),
        .db_axi_araddr   (db_araddr),
        .db_axi_arlen    (db_arlen),
        .db_axi_arsize   (db_arsize),
        .db_axi_arburst  (db_arburst),
        .db_axi_rvalid   (db_rvalid),
        .db_axi_rready   (db_rready),
        .db_axi_rid      (db_rid),
        .db_axi_rdata    (db_rdata),
        .db_axi_rresp    (db_rresp),
        .db_axi_rlast    (db_rlast),
        .reg_axil_awvalid(reg_awvalid),
        .reg_axil_awready(reg_awready),
        .reg_axil_awaddr (reg_awaddr),
        .reg_axil_wvalid (reg_wvalid),
        .reg_axil_wready (reg_wready),
        .reg_axil_wdata  (reg_wdata),
        .reg_axil_wstrb  (reg_wstrb),
        .reg_axil_bvalid (reg_bvalid),
        .reg_axil_bready (reg_bready),
        .reg_axil_bresp  (reg_bresp),
        .reg_axil_arvalid(reg_arvalid),
        .reg_axil_arready(reg_arready),
        .reg_axil_araddr (reg_araddr),
        .reg_axil_rvalid (reg_rvalid),
        .reg_axil_rready (reg_rready),
        .reg_axil_rdata  (reg_rdata),
        .reg_axil_rresp  (reg_rresp)
    );

    tb_axi_mem #(
        .ENGINE(e)
    ) u_mem (
        .clk    (clk),
        .rst_n  (rst_n[e]),
        .cycle  (cycle),
        .awvalid(dma_awvalid),
        .awready(dma_awready),
        .awid   (dma_awid),
        .awaddr (dma_awaddr),
        .awlen  (dma_awlen),
        .awsize (dma_awsize),
        .awburst(dma_awburst),
        .wvalid (dma_wvalid),
        .wready (dma_wready),
        .wdata  (dma_wdata),
        .wstrb  (dma_wstrb),
        .wlast  (dma_wlast),
        .bvalid (dma_bvalid),
        .bready (dma_bready),
        .bid    (dma_bid),
        .bresp  (dma_bresp),
        .arvalid(dma_arvalid),
        .arready(dma_arready),
        .arid   (dma_arid),
        .araddr (dma_araddr),
        .arlen  (dma_arlen),
        .arsize (dma_arsize),
        .arburst(dma_arburst),
        .rvalid (dma_rvalid),
        .rready (dma_rready),
        .rid    (dma_rid),
        .rdata  (dma_rdata),
        .rresp  (dma_rresp),
        .rlast  (dma_rlast)
    );

    tb_host_drv #(
        .ENGINE(e)
    ) u_host (
        .clk        (clk),
        .cycle      (cycle),
        .db_awvalid (db_awvalid),
        .db_awready (db_awready),
        .db_awid    (db_awid),
        .db_awaddr  (db_awaddr),
        .db_awlen   (db_awlen),
        .db_awsize  (db_awsize),
        .db_awburst (db_awburst),
        .db_wvalid  (db_wvalid),
        .db_wready  (db_wready),
        .db_wdata   (db_wdata),
        .db_wstrb   (db_wstrb),
        .db_wlast   (db_wlast),
        .db_bvalid  (db_bvalid),
        .db_bready  (db_bready),
        .db_bid     (db_bid),
        .db_bresp   (db_bresp),
        .db_arvalid (db_arvalid),
        .db_arready (db_arready),
        .db_arid    (db_arid),
        .db_araddr  (db_araddr),
        .db_arlen   (db_arlen),
        .db_arsize  (db_arsize),
        .db_arburst (db_arburst),
        .db_rvalid  (db_rvalid),
        .db_rready  (db_rready),
        .db_rid     (db_rid),
        .db_rdata   (db_rdata),
        .db_rresp   (db_rresp),
        .db_rlast   (db_rlast),
        .reg_awvalid(reg_awvalid),
        .reg_awready(reg_awready),
        .reg_awaddr (reg_awaddr),
        .reg_wvalid (reg_wvalid),
        .reg_wready (reg_wready),
        .reg_wdata  (reg_wdata),
        .reg_wstrb  (reg_wstrb),
        .reg_bvalid (reg_bvalid),
        .reg_bready (reg_bready),
        .reg_bresp  (reg_bresp),
        .reg_arvalid(reg_arvalid),
        .reg_arready(reg_arready),
        .reg_araddr (reg_araddr),
        .reg_rvalid (reg_rvalid),
        .reg_rready (reg_rready),
        .reg_rdata  (reg_rdata),
        .reg_rresp  (reg_rresp)
    );

    // Every ready and valid output stays low in reset
    // Skip the first edge, since a reset that starts low from a random initial value acts only on it
    always @(posedge clk) begin
      if (!rst_n[e] && cycle != 0) begin
        if (dma_awvalid || dma_wvalid || dma_arvalid || db_bvalid || db_rvalid || reg_bvalid ||
            reg_rvalid || db_awready || db_wready || db_arready || reg_awready || reg_wready ||
            reg_arready) begin
          fail($sformatf("engine %0d drives a valid or ready in reset", e));
        end
      end
    end
  end

  // Receive side of each link port, before the loop-back switches route it to an engine
  logic           link_rx_tvalid[ENGINES];
  logic           link_rx_tready[ENGINES];
  logic   [511:0] link_rx_tdata [ENGINES];
  logic   [ 63:0] link_rx_tkeep [ENGINES];
  logic           link_rx_tlast [ENGINES];
  logic           link_rx_tuser [ENGINES];
  logic           link_rx_rst_n [ENGINES];
  longint         link_rx_idle  [ENGINES];
  int             link_rx_engine[ENGINES];

  // A looped-back engine receives its own frames, and an engine whose peer is looped back
  // receives nothing
  bit             loop_back     [ENGINES];

  always_comb begin
    for (int d = 0; d < ENGINES; d++) begin
      int target;
      target = loop_back[d] ? d : 1 - d;
      link_rx_engine[d] = loop_back[d] || !loop_back[1-d] ? target : -1;
      link_rx_tready[d] = link_rx_engine[d] >= 0 && rx_tready[target];
      link_rx_rst_n[d] = rst_n[target];
      link_rx_idle[d] = tx_idle[target];
    end
    for (int e = 0; e < ENGINES; e++) begin
      int source;
      source = loop_back[e] ? e : 1 - e;
      rx_tvalid[e] = (loop_back[e] || !loop_back[1-e]) && link_rx_tvalid[source];
      rx_tdata[e] = link_rx_tdata[source];
      rx_tkeep[e] = link_rx_tkeep[source];
      rx_tlast[e] = link_rx_tlast[source];
      rx_tuser[e] = link_rx_tuser[source];
    end
  end

  for (genvar d = 0; d < ENGINES; d++) begin : g_link
    tb_link_port #(
        .DIR(d)
    ) u_link (
        .clk           (clk),
        .tx_rst_n      (rst_n[d]),
        .rx_rst_n      (link_rx_rst_n[d]),
        .cycle         (cycle),
        .rx_engine     (link_rx_engine[d]),
        .rx_engine_idle(link_rx_idle[d]),
        .tx_idle       (tx_idle[d]),
        .tx_tvalid     (tx_tvalid[d]),
        .tx_tready     (tx_tready[d]),
        .tx_tdata      (tx_tdata[d]),
        .tx_tkeep      (tx_tkeep[d]),
        .tx_tlast      (tx_tlast[d]),
        .tx_tuser      (tx_tuser[d]),
        .rx_tvalid     (link_rx_tvalid[d]),
        .rx_tready     (link_rx_tready[d]),
        .rx_tdata      (link_rx_tdata[d]),
        .rx_tkeep      (link_rx_tkeep[d]),
        .rx_tlast      (link_rx_tlast[d]),
        .rx_tuser      (link_rx_tuser[d])
    );
  end

  // Test selection by +test=NAME, and the short CI form by +ci
  string test_name;
  bit    test_started;
  bit    test_found;
  bit    ci_form;
  longint cycle_limit;

  // Pick a size by form: the full form for make regress, the CI form for make test
  function automatic int sized(input int full, input int ci);
    return ci_form ? ci : full;
  endfunction

  `include "tb_library.svh"
  `include "tb_tests.svh"
  `include "tb_tests_read.svh"
  `include "tb_tests_send.svh"
  `include "tb_tests_sack.svh"
  // The receive stall probe reads signals inside the units, which a build with unit netlists
  // (TB_NETLIST) does not have
`ifndef TB_NETLIST
  `include "tb_rx_probe.svh"
`endif
  // A development build given +define+TB_ONLY leaves out every other test file but those it
  // names with +define+TB_WITH_<FILE>, and builds in less time; make test compiles them all
`ifndef TB_ONLY
  `define TB_WITH_RATE
  `define TB_WITH_TPUT
  `define TB_WITH_CTX
  `define TB_WITH_POOLS
  `define TB_WITH_COMMANDS
  `define TB_WITH_REVIEW
  `define TB_WITH_REVIEW2
  `define TB_WITH_REQUESTER
  `define TB_WITH_RESPONDER
  `define TB_WITH_LOOPBACK
  `define TB_WITH_ERRORS
  `define TB_WITH_REFUSE
  `define TB_WITH_LOOPS
  `define TB_WITH_WIRE
`endif
`ifdef TB_WITH_WIRE
  `define TB_WITH_REQUESTER
`endif
`ifdef TB_WITH_RATE
  `include "tb_tests_rate.svh"
`endif
`ifdef TB_WITH_TPUT
  `include "tb_tests_tput.svh"
`endif
`ifdef TB_WITH_CTX
  `include "tb_tests_ctx.svh"
`endif
`ifdef TB_WITH_POOLS
  `include "tb_tests_pools.svh"
`endif
`ifdef TB_WITH_COMMANDS
  `include "tb_tests_commands.svh"
`endif
`ifdef TB_WITH_REVIEW
  `include "tb_tests_review.svh"
`endif
`ifdef TB_WITH_REVIEW2
  `include "tb_tests_review2.svh"
`endif
`ifdef TB_WITH_REQUESTER
  `include "tb_tests_requester.svh"
  `include "tb_tests_order.svh"
`endif
`ifdef TB_WITH_RESPONDER
  `include "tb_tests_responder.svh"
`endif
`ifdef TB_WITH_LOOPBACK
  `include "tb_tests_loopback.svh"
`endif
`ifdef TB_WITH_ERRORS
  `include "tb_tests_errors.svh"
`endif
`ifdef TB_WITH_REFUSE
  `include "tb_tests_refuse.svh"
`endif
`ifdef TB_WITH_LOOPS
  `include "tb_tests_loops.svh"
`endif
`ifdef TB_WITH_WIRE
  `include "tb_tests_wire.svh"
`endif

  // Start reset with a falling edge, so every asynchronous reset takes effect before the first clock
  initial begin
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    #1;
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    tb_init(1);

    // Default link: lossless, always ready, 40 cycles of delay
    for (int d = 0; d < ENGINES; d++) tb_link_config(d, 0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 40);

    // Hand over to the registered test of that name
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "tb: no +test=NAME given");
    ci_form = $test$plusargs("ci");
    cycle_limit = ci_form ? CI_CYCLE_LIMIT : FULL_CYCLE_LIMIT;
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    $display("tb: running test %s in its %s form, at most %0d cycles", test_name,
             ci_form ? "CI" : "full", cycle_limit);
    test_started = 1'b1;
    repeat (2) @(posedge clk);
    if (!test_found) $fatal(1, "tb: no test registered as %s", test_name);
  end

  // End a test that runs past its budget as one failed check, whatever it waits for
  always @(posedge clk) begin
    if (test_started && cycle == cycle_limit) begin
      fail($sformatf("%s still running after its budget of %0d cycles", test_name, cycle_limit));
      finish_test();
    end
  end

endmodule
