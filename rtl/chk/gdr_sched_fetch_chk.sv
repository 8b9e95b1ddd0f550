// WQE fetch checker

module gdr_sched_fetch_chk
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  dma_sched_wqe_rd_data_valid,
    input logic                  read_q_valid,
    input logic                  read_q_retx,
    input logic     [HELD_W-1:0] beat,
    input logic     [HELD_W-1:0] read_count,
    input logic                  table_fetch_valid,
    input logic                  fetch_q_in_ready,
    input logic                  req_load,
    input logic                  read_q_in_ready,
    input logic                  retx_fly_push,
    input logic                  retx_fly_in_ready,
    input logic                  retx_out_push,
    input logic                  retx_out_in_ready,
    input logic                  land_push,
    input logic                  land_q_in_ready,
    input logic                  err_push,
    input logic                  err_q_in_ready,
    input logic                  retx_fly_valid,
    input logic                  fetch_land_valid,
    input logic                  fetch_land_ready,
    input sq_ev_t                fetch_land,
    input logic                  fetch_tx_job_valid,
    input logic                  fetch_tx_job_ready,
    input job_wqe_t              fetch_tx_job
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Read data comes back only for reads in flight
  data_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_sched_wqe_rd_data_valid |-> read_q_valid);

  retx_paired :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_sched_wqe_rd_data_valid && read_q_retx |-> retx_fly_valid);

  fetch_beats_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_sched_wqe_rd_data_valid && !read_q_retx |-> beat < read_count);

  // Every queue push is covered by a credit
  credits :
  assert property (@(posedge clk) disable iff (checks_off)
      (!table_fetch_valid || fetch_q_in_ready) && (!req_load || read_q_in_ready) &&
      (!retx_fly_push || retx_fly_in_ready) && (!retx_out_push || retx_out_in_ready) &&
      (!land_push || land_q_in_ready) && (!err_push || err_q_in_ready));

  land_held :
  assert property (@(posedge clk) disable iff (checks_off)
      fetch_land_valid && !fetch_land_ready |=> fetch_land_valid && $stable(
      fetch_land
  ));

  retx_job_held :
  assert property (@(posedge clk) disable iff (checks_off)
      fetch_tx_job_valid && !fetch_tx_job_ready |=> fetch_tx_job_valid && $stable(
      fetch_tx_job
  ));

endmodule

bind gdr_sched_fetch gdr_sched_fetch_chk u_gdr_sched_fetch_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .dma_sched_wqe_rd_data_valid(dma_sched_wqe_rd_data_valid),
    .read_q_valid               (read_q_valid),
    .read_q_retx                (read_q.retx),
    .beat                       (beat),
    .read_count                 (read_q.fetch.count),
    .table_fetch_valid          (table_fetch_valid),
    .fetch_q_in_ready           (fetch_q_in_ready),
    .req_load                   (req_load),
    .read_q_in_ready            (read_q_in_ready),
    .retx_fly_push              (retx_fly_push),
    .retx_fly_in_ready          (retx_fly_in_ready),
    .retx_out_push              (retx_out_push),
    .retx_out_in_ready          (retx_out_in_ready),
    .land_push                  (land_push),
    .land_q_in_ready            (land_q_in_ready),
    .err_push                   (err_push),
    .err_q_in_ready             (err_q_in_ready),
    .retx_fly_valid             (retx_fly_valid),
    .fetch_land_valid           (fetch_land_valid),
    .fetch_land_ready           (fetch_land_ready),
    .fetch_land                 (fetch_land),
    .fetch_tx_job_valid         (fetch_tx_job_valid),
    .fetch_tx_job_ready         (fetch_tx_job_ready),
    .fetch_tx_job               (fetch_tx_job)
);
