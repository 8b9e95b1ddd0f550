// Doorbell checker

module gdr_doorbell_chk
  import gdr_pkg::*;
#(
    parameter  int BURSTS   = 4,
    parameter  int W_TO_OUT = 1,
    localparam int BURST_W  = $clog2(BURSTS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    init_done,
    input logic                    db_axi_awready,
    input logic                    db_axi_wvalid,
    input logic                    db_axi_wready,
    input logic                    db_axi_bvalid,
    input logic                    db_axi_bready,
    input logic       [       3:0] db_axi_bid,
    input logic       [       1:0] db_axi_bresp,
    input logic                    db_axi_arready,
    input logic                    db_axi_rvalid,
    input logic                    db_axi_rready,
    input logic       [       3:0] db_axi_rid,
    input logic       [DATA_W-1:0] db_axi_rdata,
    input logic       [       1:0] db_axi_rresp,
    input logic                    db_axi_rlast,
    input logic                    db_sched_sq_valid,
    input logic                    db_sched_sq_ready,
    input gdr_sq_db_t              db_sched_sq,
    input logic                    db_cpl_cq_valid,
    input logic                    db_cpl_cq_ready,
    input gdr_cq_db_t              db_cpl_cq,
    input logic                    db_ctx_rq_valid,
    input logic                    db_ctx_rq_ready,
    input gdr_pa_op_t              db_ctx_rq,
    input logic                    active,
    input logic       [       1:0] target,
    input logic       [ BURST_W:0] bursts_open
);

  localparam logic [1:0] OUT_SQ = 2'd0;

  logic checks_off;

  assign checks_off = !rst_n;

  // Nothing is accepted before the initialization sweep ends
  idle_until_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !init_done |-> !db_axi_awready && !db_axi_wready && !db_axi_arready);

  // The sweep ends once, so the registered copy of init_done never lags a fall
  init_stays_done :
  assert property (@(posedge clk) disable iff (checks_off) init_done |=> init_done);

  // Responses hold until taken
  b_held :
  assert property (@(posedge clk) disable iff (checks_off)
      db_axi_bvalid && !db_axi_bready |=> db_axi_bvalid && $stable(
      {db_axi_bid, db_axi_bresp}
  ));

  r_held :
  assert property (@(posedge clk) disable iff (checks_off)
      db_axi_rvalid && !db_axi_rready |=> db_axi_rvalid && $stable(
      {db_axi_rid, db_axi_rresp, db_axi_rlast}
  ));

  r_zero :
  assert property (@(posedge clk) disable iff (checks_off)
      db_axi_rvalid |-> (db_axi_rdata == '0) && (db_axi_rresp == 2'b00));

  b_okay :
  assert property (@(posedge clk) disable iff (checks_off)
      db_axi_bvalid |-> (db_axi_bresp == 2'b00));

  // Records hold until taken
  sq_held :
  assert property (@(posedge clk) disable iff (checks_off)
      db_sched_sq_valid && !db_sched_sq_ready |=> db_sched_sq_valid && $stable(
      db_sched_sq
  ));

  cq_held :
  assert property (@(posedge clk) disable iff (checks_off)
      db_cpl_cq_valid && !db_cpl_cq_ready |=> db_cpl_cq_valid && $stable(
      db_cpl_cq
  ));

  rq_held :
  assert property (@(posedge clk) disable iff (checks_off)
      db_ctx_rq_valid && !db_ctx_rq_ready |=> db_ctx_rq_valid && $stable(
      db_ctx_rq
  ));

  rq_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      db_ctx_rq_valid |-> db_ctx_rq.kind == PA_RQ_DB);

  // W only inside an open burst, and the response table never overflows
  w_in_burst :
  assert property (@(posedge clk) disable iff (checks_off) db_axi_wready |-> active);

  table_bound :
  assert property (@(posedge clk) disable iff (checks_off) bursts_open <= (BURST_W + 1)'(BURSTS));

  // A send doorbell beat is valid at the scheduler exactly W_TO_OUT cycles later
  sq_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      db_axi_wvalid && db_axi_wready && (target == OUT_SQ) |-> ##W_TO_OUT db_sched_sq_valid);

  sq_seen :
  cover property (@(posedge clk) disable iff (checks_off)
      db_sched_sq_valid && db_sched_sq_ready && db_sched_sq.has_wqe);

  backpressure_seen :
  cover property (@(posedge clk) disable iff (checks_off)
      db_axi_wvalid && active && !db_axi_wready);

endmodule

bind gdr_doorbell gdr_doorbell_chk #(
    .BURSTS  (BURSTS),
    .W_TO_OUT(DB_W_TO_OUT)
) u_gdr_doorbell_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .db_axi_awready   (db_axi_awready),
    .db_axi_wvalid    (db_axi_wvalid),
    .db_axi_wready    (db_axi_wready),
    .db_axi_bvalid    (db_axi_bvalid),
    .db_axi_bready    (db_axi_bready),
    .db_axi_bid       (db_axi_bid),
    .db_axi_bresp     (db_axi_bresp),
    .db_axi_arready   (db_axi_arready),
    .db_axi_rvalid    (db_axi_rvalid),
    .db_axi_rready    (db_axi_rready),
    .db_axi_rid       (db_axi_rid),
    .db_axi_rdata     (db_axi_rdata),
    .db_axi_rresp     (db_axi_rresp),
    .db_axi_rlast     (db_axi_rlast),
    .db_sched_sq_valid(db_sched_sq_valid),
    .db_sched_sq_ready(db_sched_sq_ready),
    .db_sched_sq      (db_sched_sq),
    .db_cpl_cq_valid  (db_cpl_cq_valid),
    .db_cpl_cq_ready  (db_cpl_cq_ready),
    .db_cpl_cq        (db_cpl_cq),
    .db_ctx_rq_valid  (db_ctx_rq_valid),
    .db_ctx_rq_ready  (db_ctx_rq_ready),
    .db_ctx_rq        (db_ctx_rq),
    .active           (active),
    .target           (target),
    .bursts_open      (bursts_open)
);
