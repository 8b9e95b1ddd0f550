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

  // Values the tasks drive on each channel group
  typedef struct packed {
    logic         awvalid;
    logic [3:0]   awid;
    logic [23:0]  awaddr;
    logic [7:0]   awlen;
    logic         wvalid;
    logic [511:0] wdata;
    logic         wlast;
    logic         bready;
    logic         arvalid;
    logic [23:0]  araddr;
    logic [7:0]   arlen;
    logic         rready;
  } db_drive_t;

  typedef struct packed {
    logic        awvalid;
    logic [15:0] awaddr;
    logic        wvalid;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
    logic        bready;
    logic        arvalid;
    logic [15:0] araddr;
    logic        rready;
  } reg_drive_t;

  // The tasks are inlined at every call site, so they set these with blocking assignments and
  // the two processes below make the only nonblocking assignments to the ports. An NBA in an
  // inlined task would cost a commit flag per call site, scanned on every time step.
  db_drive_t  db_drive;
  reg_drive_t reg_drive;

  // Drive the ports in the NBA region, as a nonblocking assignment in the task would
  always @(db_drive) begin
    db_awvalid <= db_drive.awvalid;
    db_awid    <= db_drive.awid;
    db_awaddr  <= db_drive.awaddr;
    db_awlen   <= db_drive.awlen;
    db_wvalid  <= db_drive.wvalid;
    db_wdata   <= db_drive.wdata;
    db_wlast   <= db_drive.wlast;
    db_bready  <= db_drive.bready;
    db_arvalid <= db_drive.arvalid;
    db_araddr  <= db_drive.araddr;
    db_arlen   <= db_drive.arlen;
    db_rready  <= db_drive.rready;
  end

  always @(reg_drive) begin
    reg_awvalid <= reg_drive.awvalid;
    reg_awaddr  <= reg_drive.awaddr;
    reg_wvalid  <= reg_drive.wvalid;
    reg_wdata   <= reg_drive.wdata;
    reg_wstrb   <= reg_drive.wstrb;
    reg_bready  <= reg_drive.bready;
    reg_arvalid <= reg_drive.arvalid;
    reg_araddr  <= reg_drive.araddr;
    reg_rready  <= reg_drive.rready;
  end

  initial begin
    db_drive = '0;
    reg_drive = '0;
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
    db_drive.awvalid = 1'b1;
    db_drive.awid = db_next_id;
    db_drive.awaddr = {kind, 16'(qpn), 6'd0};
    db_drive.awlen = 8'(records.size() - 1);
    db_drive.wvalid = 1'b1;
    db_drive.wdata = records[0];
    db_drive.wlast = records.size() == 1;
    db_next_id = db_next_id + 1;
    while (beat < records.size()) begin
      @(posedge clk);
      if (db_awvalid && db_awready) begin
        db_drive.awvalid = 1'b0;
        address_done = 1;
      end
      if (db_wvalid && db_wready) begin
        beat++;
        if (beat == records.size()) begin
          db_drive.wvalid = 1'b0;
          db_last_cycle = cycle;
        end else begin
          db_drive.wdata = records[beat];
          db_drive.wlast = beat + 1 == records.size();
        end
      end
    end
    while (!address_done) begin
      @(posedge clk);
      if (db_awvalid && db_awready) begin
        db_drive.awvalid = 1'b0;
        address_done = 1;
      end
    end
    db_drive.bready = 1'b1;
    do @(posedge clk); while (!db_bvalid);
    check(db_bresp == 2'b00, $sformatf("engine %0d doorbell response %0d", ENGINE, db_bresp));
    db_drive.bready = 1'b0;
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
    db_drive.arvalid = 1'b1;
    db_drive.araddr  = 24'h000040;
    db_drive.arlen   = 8'(beats - 1);
    do @(posedge clk); while (!db_arready);
    db_drive.arvalid = 1'b0;
    db_drive.rready  = 1'b1;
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
    db_drive.rready = 1'b0;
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
      reg_drive.awvalid = 1'b1;
      reg_drive.awaddr  = addr;
    end
    if (lead != 1) begin
      reg_drive.wvalid = 1'b1;
      reg_drive.wdata  = data;
      reg_drive.wstrb  = 4'hF;
    end
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (reg_awvalid && reg_awready) begin
        reg_drive.awvalid = 1'b0;
        address_done = 1;
      end
      if (reg_wvalid && reg_wready) begin
        reg_drive.wvalid = 1'b0;
        data_done = 1;
      end
      if (!reg_awvalid && !address_done) begin
        reg_drive.awvalid = 1'b1;
        reg_drive.awaddr  = addr;
      end
      if (!reg_wvalid && !data_done) begin
        reg_drive.wvalid = 1'b1;
        reg_drive.wdata  = data;
        reg_drive.wstrb  = 4'hF;
      end
    end
    reg_drive.bready = 1'b1;
    do @(posedge clk); while (!reg_bvalid);
    check(reg_bresp == 2'b00, $sformatf("engine %0d register write response %0d", ENGINE, reg_bresp
          ));
    reg_drive.bready = 1'b0;
    reg_busy = 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    take(reg_busy);
    pause();
    @(posedge clk);
    reg_drive.arvalid = 1'b1;
    reg_drive.araddr  = addr;
    do @(posedge clk); while (!reg_arready);
    reg_drive.arvalid = 1'b0;
    reg_drive.rready  = 1'b1;
    do @(posedge clk); while (!reg_rvalid);
    data = reg_rdata;
    check(reg_rresp == 2'b00, $sformatf("engine %0d register read response %0d", ENGINE, reg_rresp
          ));
    reg_drive.rready = 1'b0;
    reg_busy = 1'b0;
  endtask

  // Present an access on every channel in the first cycle after reset, before any ready
  task automatic first_cycle_access(output logic [31:0] status, output logic [31:0] ack_time);
    logic [511:0] record;
    take(db_busy);
    take(reg_busy);
    reg_drive.arvalid = 1'b1;
    reg_drive.araddr  = REG_STATUS;
    reg_drive.awvalid = 1'b1;
    reg_drive.awaddr  = REG_ACK_TIME;
    reg_drive.wvalid  = 1'b1;
    reg_drive.wdata   = 32'd5;
    reg_drive.wstrb   = 4'hF;
    record = '0;
    record[15:0] = 16'd3;
    db_drive.awvalid = 1'b1;
    db_drive.awaddr  = {DB_SQ, 16'hFFF0, 6'd0};
    db_drive.awlen   = 8'd0;
    db_drive.wvalid  = 1'b1;
    db_drive.wdata   = record;
    db_drive.wlast   = 1'b1;
    db_drive.arvalid = 1'b1;
    db_drive.araddr  = 24'h000080;
    db_drive.arlen   = 8'd0;
    fork
      begin
        do @(posedge clk); while (!reg_arready);
        reg_drive.arvalid = 1'b0;
        reg_drive.rready  = 1'b1;
        do @(posedge clk); while (!reg_rvalid);
        status = reg_rdata;
        reg_drive.rready = 1'b0;
      end
      begin
        fork
          begin
            do @(posedge clk); while (!reg_awready);
            reg_drive.awvalid = 1'b0;
          end
          begin
            do @(posedge clk); while (!reg_wready);
            reg_drive.wvalid = 1'b0;
          end
        join
        reg_drive.bready = 1'b1;
        do @(posedge clk); while (!reg_bvalid);
        check(reg_bresp == 2'b00, "first register write after reset answered OKAY");
        reg_drive.bready = 1'b0;
      end
      begin
        fork
          begin
            do @(posedge clk); while (!db_awready);
            db_drive.awvalid = 1'b0;
          end
          begin
            do @(posedge clk); while (!db_wready);
            db_drive.wvalid = 1'b0;
          end
        join
        db_drive.bready = 1'b1;
        do @(posedge clk); while (!db_bvalid);
        check(db_bresp == 2'b00, "first doorbell after reset answered OKAY");
        db_drive.bready = 1'b0;
      end
      begin
        do @(posedge clk); while (!db_arready);
        db_drive.arvalid = 1'b0;
        db_drive.rready  = 1'b1;
        do @(posedge clk); while (!db_rvalid);
        check(db_rdata == '0 && db_rlast, "first doorbell read after reset returns zeros");
        db_drive.rready = 1'b0;
      end
    join
    reg_busy = 1'b0;
    db_busy  = 1'b0;
    reg_read(REG_ACK_TIME, ack_time);
  endtask

endmodule
