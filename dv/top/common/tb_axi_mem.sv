// Host memory model on the DMA master

module tb_axi_mem #(
    parameter int ENGINE = 0
) (
    input logic   clk,
    input logic   rst_n,
    input longint cycle,

    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         wvalid,
    output logic         wready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);
  import tb_top_pkg::*;

  localparam int IDS = 16;
  localparam int READS_OUTSTANDING = 64;
  localparam int WRITES_OUTSTANDING = 32;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    logic [3:0]  id;
    logic [63:0] addr;
    int          beats;
    int          beat;
    longint      due;
    bit          error;
  } burst_t;

  // Stall percentage of every channel and the read and write latencies, set by the test. Each
  // latency is drawn from its value up to its value plus its spread.
  int stall_pct = 0;
  int write_latency = MEMORY_LATENCY;
  int read_latency = MEMORY_LATENCY;
  int write_spread = 0;
  int read_spread = 0;

  burst_t reads[IDS][$];
  burst_t writes[$];
  burst_t responses[$];
  int reads_open;
  int writes_open;
  int read_beats;
  int write_beats;

  function automatic bit stall();
    return ($urandom % 100) < stall_pct;
  endfunction

  function automatic longint latency(input int base, input int spread);
    return longint'(base) + (spread > 0 ? longint'($urandom % (spread + 1)) : 0);
  endfunction

  // Check the master's address rules
  function automatic void check_request(input string kind, input logic [63:0] addr,
                                        input logic [7:0] len, input logic [2:0] size,
                                        input logic [1:0] burst);
    check(size == 3'd6 && burst == 2'b01, $sformatf(
          "engine %0d %s size %0d burst %0d", ENGINE, kind, size, burst));
    check(addr[5:0] == 6'd0 && len <= 8'd63 && ({52'd0, addr[11:0]} + 64 * (64'(len) + 1)) <= 4096,
          $sformatf("engine %0d %s 0x%0h len %0d breaks the burst rules", ENGINE, kind, addr, len));
  endfunction

  function automatic int reads_waiting();
    int total = 0;
    for (int id = 0; id < IDS; id++) total += reads[id].size();
    return total;
  endfunction

  // Outstanding transfers of the memory, for the idle check
  function automatic int busy();
    return reads_waiting() + writes.size() + responses.size();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Forget what the engine had in flight, which it will not absorb
      for (int id = 0; id < IDS; id++) reads[id].delete();
      writes.delete();
      responses.delete();
      reads_open <= 0;
      writes_open <= 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rresp <= '0;
      rdata <= '0;
      bid <= '0;
      bresp <= '0;
    end else begin
      // Read requests
      if (arvalid && arready) begin
        burst_t burst;
        check_request("read", araddr, arlen, arsize, arburst);
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.beat = 0;
        burst.due = cycle + latency(read_latency, read_spread);
        burst.error = tb_mem_read_error(ENGINE, longint'(araddr)) != 0;
        reads[arid].push_back(burst);
        check(reads_waiting() <= READS_OUTSTANDING, $sformatf(
              "engine %0d has more than %0d reads outstanding", ENGINE, READS_OUTSTANDING));
        read_beats <= read_beats + burst.beats;
      end

      // Write requests
      if (awvalid && awready) begin
        burst_t burst;
        check_request("write", awaddr, awlen, awsize, awburst);
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.beat = 0;
        burst.due = cycle + latency(write_latency, write_spread);
        burst.error = tb_mem_error(ENGINE, longint'(awaddr)) != 0;
        writes.push_back(burst);
        check(writes.size() + responses.size() <= WRITES_OUTSTANDING, $sformatf(
              "engine %0d has more than %0d writes outstanding", ENGINE, WRITES_OUTSTANDING));
      end

      // Write data, in AW order
      if (wvalid && wready) begin
        if (writes.size() == 0) begin
          fail($sformatf("engine %0d write data ahead of its address", ENGINE));
        end else begin
          automatic burst_t burst = writes[0];
          automatic logic [63:0] beat_addr = burst.addr + 64 * 64'(burst.beat);
          if (!burst.error) void'(tb_mem_write(ENGINE, longint'(beat_addr), wdata, wstrb));
          check(wlast == (burst.beat + 1 == burst.beats), $sformatf(
                "engine %0d wlast wrong on beat %0d of %0d at 0x%0h",
                ENGINE,
                burst.beat,
                burst.beats,
                burst.addr
                ));
          burst.beat++;
          if (burst.beat == burst.beats) begin
            void'(writes.pop_front());
            if (burst.due <= cycle) burst.due = cycle + 1;
            responses.push_back(burst);
          end else begin
            writes[0] = burst;
          end
        end
        write_beats <= write_beats + 1;
      end

      // Write responses
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && responses.size() != 0 && responses[0].due <= cycle && !stall())
      begin
        bvalid <= 1'b1;
        bid <= responses[0].id;
        bresp <= responses[0].error ? RESP_SLVERR : RESP_OKAY;
        void'(responses.pop_front());
      end
      if (bvalid && !bready) fail($sformatf("engine %0d bready low with a response", ENGINE));

      // Read data, IDs interleaved at random
      if (rvalid && rready) rvalid <= 1'b0;
      if ((!rvalid || rready) && !stall()) begin
        automatic int start = $urandom % IDS;
        for (int step = 0; step < IDS; step++) begin
          automatic int id = (start + step) % IDS;
          if (reads[id].size() != 0 && reads[id][0].due <= cycle) begin
            automatic burst_t burst = reads[id][0];
            bit [511:0] data;
            tb_mem_read(ENGINE, longint'(burst.addr + 64 * 64'(burst.beat)), data);
            rvalid <= 1'b1;
            rid <= 4'(id);
            rdata <= data;
            rresp <= burst.error ? RESP_SLVERR : RESP_OKAY;
            burst.beat++;
            rlast <= burst.beat == burst.beats;
            if (burst.beat == burst.beats) begin
              void'(reads[id].pop_front());
            end else begin
              reads[id][0] = burst;
            end
            break;
          end
        end
      end
      if (rvalid && !rready) fail($sformatf("engine %0d rready low with read data", ENGINE));

      // Ready patterns
      awready <= !stall();
      wready  <= !stall();
      arready <= !stall();
    end
  end

endmodule
