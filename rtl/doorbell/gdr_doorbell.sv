// Doorbell AXI4 slave

module gdr_doorbell
  import gdr_pkg::*;
#(
    parameter int BURSTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI4 write address
    input  logic        db_axi_awvalid,
    output logic        db_axi_awready,
    input  logic [ 3:0] db_axi_awid,
    input  logic [23:0] db_axi_awaddr,
    input  logic [ 7:0] db_axi_awlen,
    input  logic [ 2:0] db_axi_awsize,
    input  logic [ 1:0] db_axi_awburst,

    // AXI4 write data
    input  logic              db_axi_wvalid,
    output logic              db_axi_wready,
    input  logic [DATA_W-1:0] db_axi_wdata,
    input  logic [KEEP_W-1:0] db_axi_wstrb,
    input  logic              db_axi_wlast,

    // AXI4 write response
    output logic       db_axi_bvalid,
    input  logic       db_axi_bready,
    output logic [3:0] db_axi_bid,
    output logic [1:0] db_axi_bresp,

    // AXI4 read address
    input  logic        db_axi_arvalid,
    output logic        db_axi_arready,
    input  logic [ 3:0] db_axi_arid,
    input  logic [23:0] db_axi_araddr,
    input  logic [ 7:0] db_axi_arlen,
    input  logic [ 2:0] db_axi_arsize,
    input  logic [ 1:0] db_axi_arburst,

    // AXI4 read data
    output logic              db_axi_rvalid,
    input  logic              db_axi_rready,
    output logic [       3:0] db_axi_rid,
    output logic [DATA_W-1:0] db_axi_rdata,
    output logic [       1:0] db_axi_rresp,
    output logic              db_axi_rlast,

    // Send-queue doorbells to the scheduler
    output logic       db_sched_sq_valid,
    input  logic       db_sched_sq_ready,
    output gdr_sq_db_t db_sched_sq,

    // Completion-queue doorbells
    output logic       db_cpl_cq_valid,
    input  logic       db_cpl_cq_ready,
    output gdr_cq_db_t db_cpl_cq,

    // Receive-queue doorbells, pipeline A client
    output logic       db_ctx_rq_valid,
    input  logic       db_ctx_rq_ready,
    output gdr_pa_op_t db_ctx_rq
);

  // W beat accepted to its record valid at the output, read by the checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int DB_W_TO_OUT = 1;
  /* verilator lint_on UNUSEDPARAM */

  localparam int BURST_W = $clog2(BURSTS);
  localparam int RECORD_SHIFT = 6;
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;

  typedef enum logic [1:0] {
    OUT_SQ = 2'd0,
    OUT_CQ = 2'd1,
    OUT_RQ = 2'd2
  } out_e;

  localparam int OUTS = 3;

  // Record tagged with its burst, so the B response follows the last one
  typedef struct packed {
    logic [BURST_W-1:0] burst;
    logic               last;
  } tag_t;

  typedef struct packed {
    tag_t       tag;
    gdr_sq_db_t db;
  } sq_item_t;

  typedef struct packed {
    tag_t       tag;
    gdr_cq_db_t db;
  } cq_item_t;

  typedef struct packed {
    tag_t       tag;
    gdr_pa_op_t op;
  } rq_item_t;

  logic                        active;
  logic          [        7:0] burst_left;
  logic          [BURST_W-1:0] burst_slot;
  logic          [       23:0] burst_addr;
  logic                        burst_fixed;
  logic                        aw_take;
  logic                        w_take;
  logic                        w_last_take;

  logic          [BURST_W-1:0] wr_ptr;
  logic          [BURST_W-1:0] rd_ptr;
  logic          [  BURST_W:0] bursts_open;
  logic          [ BURSTS-1:0] burst_done;
  logic          [        3:0] burst_ids     [BURSTS];
  logic                        b_take;

  gdr_db_kind_e                kind;
  logic          [  QPN_W-1:0] qpn;
  gdr_send_wqe_t               wqe;
  tag_t                        tag;
  logic          [   OUTS-1:0] out_in_valid;
  logic          [   OUTS-1:0] out_in_ready;
  logic          [   OUTS-1:0] out_done;
  tag_t          [   OUTS-1:0] out_tag;
  out_e                        target;
  sq_item_t                    sq_in;
  sq_item_t                    sq_out;
  cq_item_t                    cq_in;
  cq_item_t                    cq_out;
  rq_item_t                    rq_in;
  rq_item_t                    rq_out;

  logic                        rd_active;
  logic          [        7:0] rd_left;
  logic                        ar_take;
  logic                        r_take;

  logic                        ports_open;
  logic                        unused_inputs;

  assign unused_inputs = ^{db_axi_awsize, db_axi_wstrb, db_axi_wlast, db_axi_araddr, db_axi_arsize,
                           db_axi_arburst};

  // Decode the record at the current address
  assign kind = gdr_db_kind_e'(burst_addr[23:22]);
  assign qpn = burst_addr[21:6];
  assign wqe = gdr_send_wqe_t'(db_axi_wdata);
  assign tag.burst = burst_slot;
  assign tag.last = (burst_left == '0);

  always_comb begin
    unique case (kind)
      DB_SQ, DB_SQ_INLINE: target = OUT_SQ;
      DB_CQ:               target = OUT_CQ;
      default:             target = OUT_RQ;
    endcase
  end

  // Open the ports one cycle after the initialization sweep ends, so no
  // ready depends on an input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_open <= 1'b0;
    end else begin
      ports_open <= init_done;
    end
  end

  assign aw_take = db_axi_awvalid && db_axi_awready;
  assign w_take = db_axi_wvalid && db_axi_wready;
  assign w_last_take = w_take && (burst_left == '0);

  // Write burst state, one burst open at a time
  assign db_axi_awready = ports_open && !active && (bursts_open != (BURST_W + 1)'(BURSTS));
  assign db_axi_wready = ports_open && active && out_in_ready[target];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      burst_left <= '0;
      burst_addr <= '0;
      burst_fixed <= 1'b0;
      burst_slot <= '0;
    end else begin
      if (aw_take) begin
        active <= 1'b1;
        burst_left <= db_axi_awlen;
        burst_addr <= db_axi_awaddr;
        burst_fixed <= (db_axi_awburst == AXI_BURST_FIXED);
        burst_slot <= wr_ptr;
      end else if (w_take) begin
        if (w_last_take) active <= 1'b0;
        burst_left <= burst_left - 8'd1;
        if (!burst_fixed) burst_addr <= burst_addr + (24'd1 << RECORD_SHIFT);
      end
    end
  end

  // Build each output record
  always_comb begin
    sq_in.tag = tag;
    sq_in.db.qpn = qpn;
    sq_in.db.has_wqe = (kind == DB_SQ_INLINE);
    sq_in.db.wqe = wqe;
    sq_in.db.producer = (kind == DB_SQ_INLINE) ? wqe.index + 16'd1 : db_axi_wdata[15:0];

    cq_in.tag = tag;
    cq_in.db.cqn = burst_addr[13:6];
    cq_in.db.consumer = db_axi_wdata[15:0];
    cq_in.db.arm = db_axi_wdata[16];

    rq_in.tag = tag;
    rq_in.op = '0;
    rq_in.op.kind = PA_RQ_DB;
    rq_in.op.qpn = qpn;
    rq_in.op.aux = AUX_W'(db_axi_wdata[15:0]);
  end

  always_comb begin
    for (int i = 0; i < OUTS; i++) begin
      out_in_valid[i] = db_axi_wvalid && ports_open && active && (target == out_e'(i));
    end
  end

  gdr_skid #(
      .T(sq_item_t)
  ) u_sq_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_in_valid[OUT_SQ]),
      .in_ready (out_in_ready[OUT_SQ]),
      .in_data  (sq_in),
      .out_valid(db_sched_sq_valid),
      .out_ready(db_sched_sq_ready),
      .out_data (sq_out)
  );

  gdr_skid #(
      .T(cq_item_t)
  ) u_cq_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_in_valid[OUT_CQ]),
      .in_ready (out_in_ready[OUT_CQ]),
      .in_data  (cq_in),
      .out_valid(db_cpl_cq_valid),
      .out_ready(db_cpl_cq_ready),
      .out_data (cq_out)
  );

  gdr_skid #(
      .T(rq_item_t)
  ) u_rq_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_in_valid[OUT_RQ]),
      .in_ready (out_in_ready[OUT_RQ]),
      .in_data  (rq_in),
      .out_valid(db_ctx_rq_valid),
      .out_ready(db_ctx_rq_ready),
      .out_data (rq_out)
  );

  assign db_sched_sq = sq_out.db;
  assign db_cpl_cq = cq_out.db;
  assign db_ctx_rq = rq_out.op;

  // Mark a burst done when its last record leaves
  assign out_done[OUT_SQ] = db_sched_sq_valid && db_sched_sq_ready && sq_out.tag.last;
  assign out_done[OUT_CQ] = db_cpl_cq_valid && db_cpl_cq_ready && cq_out.tag.last;
  assign out_done[OUT_RQ] = db_ctx_rq_valid && db_ctx_rq_ready && rq_out.tag.last;
  assign out_tag[OUT_SQ] = sq_out.tag;
  assign out_tag[OUT_CQ] = cq_out.tag;
  assign out_tag[OUT_RQ] = rq_out.tag;

  // Response table, answered in burst order
  assign b_take = db_axi_bvalid && db_axi_bready;
  assign db_axi_bvalid = (bursts_open != '0) && burst_done[rd_ptr];
  assign db_axi_bid = burst_ids[rd_ptr];
  assign db_axi_bresp = AXI_OKAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      bursts_open <= '0;
      burst_done <= '0;
    end else begin
      if (aw_take) wr_ptr <= wr_ptr + 1'b1;
      if (b_take) rd_ptr <= rd_ptr + 1'b1;
      if (aw_take != b_take) bursts_open <= aw_take ? bursts_open + 1'b1 : bursts_open - 1'b1;
      for (int i = 0; i < BURSTS; i++) begin
        if (aw_take && (wr_ptr == BURST_W'(i))) begin
          burst_done[i] <= 1'b0;
        end else begin
          for (int o = 0; o < OUTS; o++) begin
            if (out_done[o] && (out_tag[o].burst == BURST_W'(i))) burst_done[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) burst_ids[wr_ptr] <= db_axi_awid;
  end

  // Reads return zeros
  assign ar_take = db_axi_arvalid && db_axi_arready;
  assign r_take = db_axi_rvalid && db_axi_rready;
  assign db_axi_arready = ports_open && !rd_active;
  assign db_axi_rvalid = rd_active;
  assign db_axi_rdata = '0;
  assign db_axi_rresp = AXI_OKAY;
  assign db_axi_rlast = (rd_left == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active <= 1'b0;
      rd_left <= '0;
      db_axi_rid <= '0;
    end else if (ar_take) begin
      rd_active <= 1'b1;
      rd_left <= db_axi_arlen;
      db_axi_rid <= db_axi_arid;
    end else if (r_take) begin
      if (db_axi_rlast) rd_active <= 1'b0;
      rd_left <= rd_left - 8'd1;
    end
  end

endmodule
