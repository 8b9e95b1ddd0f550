// READ and atomic hand-over checker

module gdr_rsp_rdat_chk
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
#(
    parameter int PENDING_W = 7
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         push_s1,
    input logic                         unused_in_ready,
    input logic                         rspseq_rdat_req_valid,
    input logic                         rdat_rspseq_req_ready,
    input logic                         rspseq_rdat_req_held,
    input logic                         rspseq_rdat_release_valid,
    input logic                         rdat_rspseq_release_ready,
    input logic                         rspseq_rdat_replay_valid,
    input logic                         rdat_rspseq_replay_ready,
    input gdr_tx_desc_t                 rspseq_rdat_replay,
    input logic         [PENDING_W-1:0] pending_q,
    input logic         [PENDING_W-1:0] available,
    input logic                         ctx_rspseq_exec_valid,
    input logic                         ctx_rspseq_cmd_flush_valid
);

  logic checks_off;

  assign checks_off = !rst_n;

  // The execute stage keeps room for every event in flight
  event_queue_room :
  assert property (@(posedge clk) disable iff (checks_off) push_s1 |-> unused_in_ready);

  // A command's flush takes the place of an execute operation, never comes beside one
  command_flush_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      ctx_rspseq_cmd_flush_valid |-> !ctx_rspseq_exec_valid);

  command_flush_seen :
  cover property (@(posedge clk) disable iff (checks_off) ctx_rspseq_cmd_flush_valid);

  // Entries are promised only while the table has them
  request_finds_entry :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_rdat_req_valid |-> rdat_rspseq_req_ready);

  // A request that runs at once never passes a release scan
  run_after_scan :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_rdat_req_valid && !rspseq_rdat_req_held |-> rdat_rspseq_release_ready);

  pending_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      pending_q <= PENDING_W'(RDAT_ENTRIES) && !available[PENDING_W-1]);

  replay_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rspseq_rdat_replay_valid && !rdat_rspseq_replay_ready |=>
      rspseq_rdat_replay_valid && $stable(
      rspseq_rdat_replay
  ));

  // One event leaves at a time
  one_port :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {rspseq_rdat_req_valid, rspseq_rdat_release_valid, rspseq_rdat_replay_valid}
  ));

  replay_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      rspseq_rdat_replay_valid && rdat_rspseq_replay_ready);

endmodule

bind gdr_rsp_rdat gdr_rsp_rdat_chk #(
    .PENDING_W(PENDING_W)
) u_gdr_rsp_rdat_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .push_s1                  (push_s1),
    .unused_in_ready          (unused_in_ready),
    .rspseq_rdat_req_valid    (rspseq_rdat_req_valid),
    .rdat_rspseq_req_ready    (rdat_rspseq_req_ready),
    .rspseq_rdat_req_held     (rspseq_rdat_req.held),
    .rspseq_rdat_release_valid(rspseq_rdat_release_valid),
    .rdat_rspseq_release_ready(rdat_rspseq_release_ready),
    .rspseq_rdat_replay_valid (rspseq_rdat_replay_valid),
    .rdat_rspseq_replay_ready (rdat_rspseq_replay_ready),
    .rspseq_rdat_replay       (rspseq_rdat_replay),
    .pending_q                (pending_q),
    .available                (available),
    .ctx_rspseq_exec_valid    (ctx_rspseq_exec_valid),
    .ctx_rspseq_cmd_flush_valid(ctx_rspseq_cmd_flush_valid)
);
