// Doorbell and register drivers of one engine

module tb_host_drv #(
    parameter int ENGINE = 0
) (
    input logic   clk,
    input longint cycle,

    output logic         db_awvalid,
    input  logic         db_awready,
    output logic [  3:0] db_awid,
    output logic [ 23:0] db_awaddr,
    output logic [  7:0] db_awlen,
    output logic [  2:0] db_awsize,
    output logic [  1:0] db_awburst,
    output logic         db_wvalid,
    input  logic         db_wready,
    output logic [511:0] db_wdata,
    output logic [ 63:0] db_wstrb,
    output logic         db_wlast,
    input  logic         db_bvalid,
    output logic         db_bready,
    input  logic [  3:0] db_bid,
    input  logic [  1:0] db_bresp,
    output logic         db_arvalid,
    input  logic         db_arready,
    output logic [  3:0] db_arid,
    output logic [ 23:0] db_araddr,
    output logic [  7:0] db_arlen,
    output logic [  2:0] db_arsize,
    output logic [  1:0] db_arburst,
    input  logic         db_rvalid,
    output logic         db_rready,
    input  logic [  3:0] db_rid,
    input  logic [511:0] db_rdata,
    input  logic [  1:0] db_rresp,
    input  logic         db_rlast,

    output logic        reg_awvalid,
    input  logic        reg_awready,
    output logic [15:0] reg_awaddr,
    output logic        reg_wvalid,
    input  logic        reg_wready,
    output logic [31:0] reg_wdata,
    output logic [ 3:0] reg_wstrb,
    input  logic        reg_bvalid,
    output logic        reg_bready,
    input  logic [ 1:0] reg_bresp,
    output logic        reg_arvalid,
    input  logic        reg_arready,
    output logic [15:0] reg_araddr,
    input  logic        reg_rvalid,
    output logic        reg_rready,
    input  logic [31:0] reg_rdata,
    input  logic [ 1:0] reg_rresp
);
  import tb_top_pkg::*;

  // Stall percentage of the driver's own handshakes, set by the test
  int stall_pct = 0;

  // Cycle of the last doorbell W beat accepted
  longint db_last_cycle;

  bit db_busy;
  bit reg_busy;
  logic [3:0] db_next_id;

  initial begin
    db_awvalid = 1'b0;
    db_wvalid = 1'b0;
    db_bready = 1'b0;
    db_arvalid = 1'b0;
    db_rready = 1'b0;
    db_awid = '0;
    db_awaddr = '0;
    db_awlen = '0;
    db_awsize = 3'd6;
    db_awburst = 2'b01;
    db_wdata = '0;
    db_wstrb = '1;
    db_wlast = 1'b0;
    db_arid = '0;
    db_araddr = '0;
    db_arlen = '0;
    db_arsize = 3'd6;
    db_arburst = 2'b01;
    reg_awvalid = 1'b0;
    reg_wvalid = 1'b0;
    reg_bready = 1'b0;
    reg_arvalid = 1'b0;
    reg_rready = 1'b0;
    reg_awaddr = '0;
    reg_wdata = '0;
    reg_wstrb = '0;
    reg_araddr = '0;
    db_next_id = '0;
  end

  task automatic pause();
    while (($urandom % 100) < stall_pct) @(posedge clk);
  endtask

  // Take the driver; the first caller in a cycle wins
  task automatic take(ref bit busy);
    while (busy) @(posedge clk);
    busy = 1'b1;
  endtask

  // Doorbell burst of consecutive records
  task automatic db_write(input logic [1:0] kind, input int qpn, input logic [511:0] records[$]);
    int beat = 0;
    bit address_done = 0;
    take(db_busy);
    pause();
    @(posedge clk);
    db_awvalid <= 1'b1;
    db_awid <= db_next_id;
    db_awaddr <= {kind, 16'(qpn), 6'd0};
    db_awlen <= 8'(records.size() - 1);
    db_wvalid <= 1'b1;
    db_wdata <= records[0];
    db_wlast <= records.size() == 1;
    db_next_id <= db_next_id + 1;
    while (beat < records.size()) begin
      @(posedge clk);
      if (db_awvalid && db_awready) begin
        db_awvalid <= 1'b0;
        address_done = 1;
      end
      if (db_wvalid && db_wready) begin
        beat++;
        if (beat == records.size()) begin
          db_wvalid <= 1'b0;
          db_last_cycle = cycle;
        end else begin
          db_wdata <= records[beat];
          db_wlast <= beat + 1 == records.size();
        end
      end
    end
    while (!address_done) begin
      @(posedge clk);
      if (db_awvalid && db_awready) begin
        db_awvalid <= 1'b0;
        address_done = 1;
      end
    end
    db_bready <= 1'b1;
    do @(posedge clk); while (!db_bvalid);
    check(db_bresp == 2'b00, $sformatf("engine %0d doorbell response %0d", ENGINE, db_bresp));
    db_bready <= 1'b0;
    db_busy = 1'b0;
  endtask

  task automatic db_ring(input logic [1:0] kind, input int qpn, input logic [511:0] record);
    logic [511:0] records[$];
    records.push_back(record);
    db_write(kind, qpn, records);
  endtask

  // Doorbell read: zeros with OKAY
  task automatic db_read(input int beats);
    int seen = 0;
    take(db_busy);
    @(posedge clk);
    db_arvalid <= 1'b1;
    db_araddr  <= 24'h000040;
    db_arlen   <= 8'(beats - 1);
    do @(posedge clk); while (!db_arready);
    db_arvalid <= 1'b0;
    db_rready  <= 1'b1;
    while (seen < beats) begin
      @(posedge clk);
      if (db_rvalid) begin
        seen++;
        check(db_rdata == '0 && db_rresp == 2'b00 && db_rlast == (seen == beats), $sformatf(
              "engine %0d doorbell read beat %0d: data %0s, resp %0d, last %0d",
              ENGINE,
              seen,
              db_rdata == '0 ? "zero" : "nonzero",
              db_rresp,
              db_rlast
              ));
      end
    end
    db_rready <= 1'b0;
    db_busy = 1'b0;
  endtask

  // Register write, AW and W in a random order
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    bit address_done = 0;
    bit data_done = 0;
    int lead = $urandom % 3;
    take(reg_busy);
    pause();
    @(posedge clk);
    if (lead != 2) begin
      reg_awvalid <= 1'b1;
      reg_awaddr  <= addr;
    end
    if (lead != 1) begin
      reg_wvalid <= 1'b1;
      reg_wdata  <= data;
      reg_wstrb  <= 4'hF;
    end
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (reg_awvalid && reg_awready) begin
        reg_awvalid <= 1'b0;
        address_done = 1;
      end
      if (reg_wvalid && reg_wready) begin
        reg_wvalid <= 1'b0;
        data_done = 1;
      end
      if (!reg_awvalid && !address_done) begin
        reg_awvalid <= 1'b1;
        reg_awaddr  <= addr;
      end
      if (!reg_wvalid && !data_done) begin
        reg_wvalid <= 1'b1;
        reg_wdata  <= data;
        reg_wstrb  <= 4'hF;
      end
    end
    reg_bready <= 1'b1;
    do @(posedge clk); while (!reg_bvalid);
    check(reg_bresp == 2'b00, $sformatf("engine %0d register write response %0d", ENGINE, reg_bresp
          ));
    reg_bready <= 1'b0;
    reg_busy = 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    take(reg_busy);
    pause();
    @(posedge clk);
    reg_arvalid <= 1'b1;
    reg_araddr  <= addr;
    do @(posedge clk); while (!reg_arready);
    reg_arvalid <= 1'b0;
    reg_rready  <= 1'b1;
    do @(posedge clk); while (!reg_rvalid);
    data = reg_rdata;
    check(reg_rresp == 2'b00, $sformatf("engine %0d register read response %0d", ENGINE, reg_rresp
          ));
    reg_rready <= 1'b0;
    reg_busy = 1'b0;
  endtask

  // Present an access on every channel in the first cycle after reset, before any ready
  task automatic first_cycle_access(output logic [31:0] status, output logic [31:0] ack_time);
    logic [511:0] record;
    take(db_busy);
    take(reg_busy);
    reg_arvalid <= 1'b1;
    reg_araddr  <= REG_STATUS;
    reg_awvalid <= 1'b1;
    reg_awaddr  <= REG_ACK_TIME;
    reg_wvalid  <= 1'b1;
    reg_wdata   <= 32'd5;
    reg_wstrb   <= 4'hF;
    record = '0;
    record[15:0] = 16'd3;
    db_awvalid <= 1'b1;
    db_awaddr  <= {DB_SQ, 16'hFFF0, 6'd0};
    db_awlen   <= 8'd0;
    db_wvalid  <= 1'b1;
    db_wdata   <= record;
    db_wlast   <= 1'b1;
    db_arvalid <= 1'b1;
    db_araddr  <= 24'h000080;
    db_arlen   <= 8'd0;
    fork
      begin
        do @(posedge clk); while (!reg_arready);
        reg_arvalid <= 1'b0;
        reg_rready  <= 1'b1;
        do @(posedge clk); while (!reg_rvalid);
        status = reg_rdata;
        reg_rready <= 1'b0;
      end
      begin
        fork
          begin
            do @(posedge clk); while (!reg_awready);
            reg_awvalid <= 1'b0;
          end
          begin
            do @(posedge clk); while (!reg_wready);
            reg_wvalid <= 1'b0;
          end
        join
        reg_bready <= 1'b1;
        do @(posedge clk); while (!reg_bvalid);
        check(reg_bresp == 2'b00, "first register write after reset answered OKAY");
        reg_bready <= 1'b0;
      end
      begin
        fork
          begin
            do @(posedge clk); while (!db_awready);
            db_awvalid <= 1'b0;
          end
          begin
            do @(posedge clk); while (!db_wready);
            db_wvalid <= 1'b0;
          end
        join
        db_bready <= 1'b1;
        do @(posedge clk); while (!db_bvalid);
        check(db_bresp == 2'b00, "first doorbell after reset answered OKAY");
        db_bready <= 1'b0;
      end
      begin
        do @(posedge clk); while (!db_arready);
        db_arvalid <= 1'b0;
        db_rready  <= 1'b1;
        do @(posedge clk); while (!db_rvalid);
        check(db_rdata == '0 && db_rlast, "first doorbell read after reset returns zeros");
        db_rready <= 1'b0;
      end
    join
    reg_busy = 1'b0;
    db_busy  = 1'b0;
    reg_read(REG_ACK_TIME, ack_time);
  endtask

endmodule
