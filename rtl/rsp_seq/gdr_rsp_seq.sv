// Responder sequence tracker

module gdr_rsp_seq
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
  import gdr_recv_pkg::*;
  import gdr_rdat_pkg::*;
#(
    parameter int EXEC_SLACK = 8,
    parameter int OUT_DEPTH = 32,
    parameter int ARM_CREDITS = 64,
    localparam int CREDIT_W = $clog2(ARM_CREDITS + 1),
    localparam int COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Execute stage of pipeline A
    input  logic         ctx_rspseq_exec_valid,
    input  gdr_pa_exec_t ctx_rspseq_exec,
    output gdr_rsp_t     rspseq_ctx_rsp_next,
    output logic         rspseq_ctx_exec_ready,
    output logic         rspseq_ctx_place_ready,
    output logic         rspseq_ctx_spare_ready,

    // Registers and time
    input logic [       7:0] regs_ack_count,
    input logic [TICK_W-1:0] regs_cnp_interval,
    input logic [TICK_W-1:0] regs_tick_count,

    // Placement requests, and the outcome of their translations in ticket
    // order
    output logic                                         rspseq_place_req_valid,
    input  logic                                         rspseq_place_req_ready,
    output gdr_place_req_t                               rspseq_place_req,
    input  logic           [    TICKET_W-1:0]            place_rspseq_known_ticket,
    output logic           [FAIL_ENTRIES-1:0]            rspseq_place_block_valid,
    output logic           [FAIL_ENTRIES-1:0][QPN_W-1:0] rspseq_place_block_qpn,
    input  logic                                         place_rspseq_fail_valid,
    input  logic           [    TICKET_W-1:0]            place_rspseq_fail_ticket,
    input  logic           [       QPN_W-1:0]            place_rspseq_fail_qpn,
    input  logic           [             7:0]            place_rspseq_fail_status,

    // ACK generator requests and timer credits
    output logic         rspseq_ackgen_req_valid,
    input  logic         rspseq_ackgen_req_ready,
    output gdr_ack_req_t rspseq_ackgen_req,
    input  logic         ackgen_rspseq_arm_credit,

    // Responder completions
    output logic         rspseq_cpl_req_valid,
    input  logic         rspseq_cpl_req_ready,
    output gdr_cpl_req_t rspseq_cpl_req,

    // Follow-up operations into pipeline A
    output logic       rspseq_ctx_advance_valid,
    input  logic       rspseq_ctx_advance_ready,
    output gdr_pa_op_t rspseq_ctx_advance,

    // Error events to pipeline B
    output logic       rspseq_ctx_err_valid,
    input  logic       rspseq_ctx_err_ready,
    output gdr_pb_op_t rspseq_ctx_err,

    // Receive queue
    output logic                                           recv_rq_fetch_valid,
    output rq_fetch_t                                      recv_rq_fetch,
    input  logic                                           rq_recv_fetch_room,
    input  logic                                           rq_recv_len_valid,
    input  logic      [  RQ_HANDLE_W-1:0]                  rq_recv_len_handle,
    input  logic      [       MLEN_W-1:0]                  rq_recv_len,
    output logic                                           recv_rq_read_valid,
    output logic      [  RQ_HANDLE_W-1:0]                  recv_rq_read_handle,
    input  rq_wqe_t                                        rq_recv_read_wqe,
    output logic      [RQ_FREE_LANES-1:0]                  recv_rq_free_valid,
    output logic      [RQ_FREE_LANES-1:0][RQ_HANDLE_W-1:0] recv_rq_free_handle,

    // Counter pulses
    output logic rspseq_regs_drop_window,
    output logic rspseq_regs_duplicate,
    output logic rspseq_regs_drop_qp_state,
    output logic rspseq_regs_drop_no_bitmap,
    output logic rspseq_regs_drop_resource,
    output logic rspseq_regs_drop_rnr,
    output logic rspseq_regs_access_err,
    output logic rspseq_regs_qp_error,
    output logic rspseq_regs_fail_access_err,

    // Pool levels
    output logic [        BMP_W:0] rspseq_regs_free_bitmaps,
    output logic [END_COUNT_W-1:0] rspseq_regs_free_msg_ends,

    // Replay records of the line
    input  gdr_rec_t ctx_rspseq_exec_rec,
    output gdr_rec_t rspseq_ctx_rec_next,

    // QP moved out of READY by a command
    input logic             ctx_rspseq_cmd_flush_valid,
    input logic [QPN_W-1:0] ctx_rspseq_cmd_flush_qpn,

    // READ and atomic responder
    output logic rspseq_rdat_req_valid,
    input logic rdat_rspseq_req_ready,
    output gdr_rdat_req_t rspseq_rdat_req,
    input logic [RDAT_COUNT_W-1:0] rdat_rspseq_free_count,
    output logic rspseq_rdat_release_valid,
    input logic rdat_rspseq_release_ready,
    output gdr_rdat_release_t rspseq_rdat_release,
    output logic rspseq_rdat_flush_valid,
    output logic [QPN_W-1:0] rspseq_rdat_flush_qpn,
    output logic rspseq_rdat_replay_valid,
    input logic rdat_rspseq_replay_ready,
    output gdr_tx_desc_t rspseq_rdat_replay,
    output logic [OUT_DEPTH-1:0] rspseq_rdat_handover_valid,
    output logic [OUT_DEPTH-1:0][QPN_W-1:0] rspseq_rdat_handover_qpn
);

  localparam int FREE_MIN = EXEC_SLACK + 1 + TRACK_STAGES;

  if (OUT_DEPTH < FREE_MIN) begin : g_bad_depth
    $error("gdr_rsp_seq: OUT_DEPTH must exceed EXEC_SLACK");
  end

  gdr_pa_exec_t exec;
  gdr_rsp_t     rsp;

  assign exec = ctx_rspseq_exec;
  assign rsp  = exec.rsp;

  // The execute stage reads the rest of the operation
  logic unused_fields;
  assign unused_fields = ^{exec, rsp};

  // Execute stage
  logic                             track_seq_handle_valid;
  logic           [      BMP_W-1:0] track_seq_handle;
  logic           [    BITMAPS-1:0] track_seq_dirty;
  logic                             track_seq_end_pool_room;
  logic                             track_seq_end_slot_room;
  logic                             head_borrow;
  logic                             mark;
  logic           [      BMP_W-1:0] tracked_handle;
  rsp_post_t                        post;
  logic           [PARK_LANE_W-1:0] park_lane;
  logic           [ PARK_PTR_W-1:0] park_head;
  logic           [ PARK_PTR_W-1:0] park_used;
  logic                             park_free_valid;
  logic           [PARK_LANE_W-1:0] park_free_lane;
  logic                             park_take;
  logic                             park_push;
  logic                             park_release;
  logic                             park_consume;
  logic                             park_rewind;
  logic                             rdat_room_epsn;
  logic                             rdat_room_ahead;
  logic                             rdat_room_held;
  logic                             rdat_done_found;
  logic                             rdat_ready;
  logic                             rdat_take;
  logic                             rdat_held;
  logic                             rdat_again;
  logic                             rdat_replay;
  logic                             rdat_release;
  logic                             rdat_flush;
  logic                             rdat_clear;
  logic                             recv_loaded;
  logic                             recv_stored;
  logic                             recv_fetching;
  logic                             recv_read_failed;
  logic                             recv_overflow;
  logic                             recv_room;
  logic                             recv_spare_room;
  logic                             recv_cpl_push;
  gdr_cpl_req_t                     recv_cpl;
  gdr_cpl_req_t                     recv_cpl_req;
  gdr_place_req_t                   recv_place_req;
  rq_state_t                        recv_state;
  logic                             rq_db_take;
  logic                             recv_release;
  logic                             recv_error_next;
  logic                             recv_invalid;
  logic                             recv_accept_ahead;
  logic                             recv_end_commit;
  logic                             recv_advance;
  logic           [      PSN_W-1:0] recv_advance_distance;
  logic                             cnp_push;
  gdr_ack_req_t                     cnp_req;
  logic                             err_push;
  rsp_err_entry_t                   err_entry_in;
  rsp_err_entry_t                   err_entry_out;
  // Copies of the execute stage's handshakes for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             arm;
  logic           [   CREDIT_W-1:0] arm_credits_q;
  logic                             place_push;
  logic                             ack_push;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             fail_room_q;
  logic                             ack_room;

  gdr_rsp_exec #(
      .ARM_CREDITS(ARM_CREDITS)
  ) u_exec (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctx_rspseq_exec_valid     (ctx_rspseq_exec_valid),
      .ctx_rspseq_exec           (ctx_rspseq_exec),
      .rspseq_ctx_rsp_next       (rspseq_ctx_rsp_next),
      .regs_ack_count            (regs_ack_count),
      .regs_cnp_interval         (regs_cnp_interval),
      .regs_tick_count           (regs_tick_count),
      .ackgen_rspseq_arm_credit  (ackgen_rspseq_arm_credit),
      .track_exec_handle_valid   (track_seq_handle_valid),
      .track_exec_handle         (track_seq_handle),
      .track_exec_dirty          (track_seq_dirty),
      .track_exec_end_pool_room  (track_seq_end_pool_room),
      .track_exec_end_slot_room  (track_seq_end_slot_room),
      .seq_exec_fail_room        (fail_room_q),
      .seq_exec_ack_room         (ack_room),
      .exec_track_borrow         (head_borrow),
      .exec_track_mark           (mark),
      .exec_track_handle         (tracked_handle),
      .exec_track_post           (post),
      .park_exec_head            (park_head),
      .park_exec_used            (park_used),
      .park_exec_free_valid      (park_free_valid),
      .park_exec_free_lane       (park_free_lane),
      .exec_park_lane            (park_lane),
      .exec_park_take            (park_take),
      .exec_park_push            (park_push),
      .exec_park_release         (park_release),
      .exec_park_consume         (park_consume),
      .exec_park_rewind          (park_rewind),
      .rdat_exec_room_epsn       (rdat_room_epsn),
      .rdat_exec_room_ahead      (rdat_room_ahead),
      .rdat_exec_room_held       (rdat_room_held),
      .rdat_exec_done_found      (rdat_done_found),
      .exec_rdat_take            (rdat_take),
      .exec_rdat_held            (rdat_held),
      .exec_rdat_again           (rdat_again),
      .exec_rdat_replay          (rdat_replay),
      .exec_rdat_release         (rdat_release),
      .exec_rdat_flush           (rdat_flush),
      .exec_rdat_clear           (rdat_clear),
      .recv_exec_loaded          (recv_loaded),
      .recv_exec_stored          (recv_stored),
      .recv_exec_fetching        (recv_fetching),
      .recv_exec_read_failed     (recv_read_failed),
      .recv_exec_overflow        (recv_overflow),
      .recv_exec_cpl             (recv_cpl),
      .recv_exec_state           (recv_state),
      .exec_recv_rq_db_take      (rq_db_take),
      .exec_recv_release         (recv_release),
      .exec_recv_error_next      (recv_error_next),
      .exec_recv_invalid         (recv_invalid),
      .exec_recv_accept_ahead    (recv_accept_ahead),
      .exec_recv_end_commit      (recv_end_commit),
      .exec_recv_advance         (recv_advance),
      .exec_recv_advance_distance(recv_advance_distance),
      .exec_out_cnp_push         (cnp_push),
      .exec_out_cnp_req          (cnp_req),
      .exec_out_err_push         (err_push),
      .exec_out_err_entry        (err_entry_in),
      .exec_seq_arm              (arm),
      .exec_seq_arm_credits      (arm_credits_q)
  );

  // The checker watches the pushes of the execute stage
  assign place_push = post.place;
  assign ack_push   = post.ack;

  // Bitmaps, follow-up operations and the SACK search
  logic                          track_seq_place_push;
  gdr_place_req_t                track_seq_place_req;
  logic                          track_seq_cpl_push;
  gdr_cpl_req_t                  track_seq_cpl_req;
  logic                          track_seq_cpl_marker;
  logic                          track_seq_cpl_busy;
  logic           [ COUNT_W-1:0] track_seq_cpl_fill;
  logic                          cpl_room;
  logic                          track_seq_duplicate;
  logic                          track_sack_work_valid;
  sack_work_t                    track_sack_work;
  logic                          sack_seq_ack_push;
  gdr_ack_req_t                  sack_seq_ack_req;
  logic                          sack_seq_ack_marker;
  logic           [TICKET_W-1:0] sack_seq_ack_bound;
  logic           [   PSN_W-1:0] track_seq_fail_psn;
  logic                          track_epsn_valid;
  logic           [   QPN_W-1:0] track_epsn_qpn;
  logic           [   PSN_W-1:0] track_epsn_psn;
  logic                          track_advance_valid;
  logic                          track_advance_ready;
  gdr_pa_op_t                    track_advance;

  gdr_rsp_track #(
      .CPL_DEPTH(OUT_DEPTH)
  ) u_track (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_track_read_valid     (ctx_rspseq_exec_valid && rsp.bitmap_valid),
      .seq_track_read_handle    (rsp.bitmap),
      .seq_track_borrow         (head_borrow),
      .seq_track_borrow_qpn     (exec.op.qpn),
      .track_seq_handle_valid   (track_seq_handle_valid),
      .track_seq_handle         (track_seq_handle),
      .seq_track_dirty_set      (mark),
      .seq_track_dirty_handle   (tracked_handle),
      .track_seq_dirty          (track_seq_dirty),
      .seq_track_post_valid     (ctx_rspseq_exec_valid),
      .seq_track_post           (post),
      .track_seq_end_pool_room  (track_seq_end_pool_room),
      .track_seq_end_slot_room  (track_seq_end_slot_room),
      .track_seq_place_push     (track_seq_place_push),
      .track_seq_place_req      (track_seq_place_req),
      .track_seq_duplicate      (track_seq_duplicate),
      .seq_track_fail_ticket    (place_rspseq_fail_ticket[TICKET_TABLE_W-1:0]),
      .track_seq_fail_psn       (track_seq_fail_psn),
      .seq_track_cpl_room       (cpl_room),
      .track_seq_cpl_push       (track_seq_cpl_push),
      .track_seq_cpl_req        (track_seq_cpl_req),
      .track_seq_cpl_marker     (track_seq_cpl_marker),
      .track_seq_cpl_busy       (track_seq_cpl_busy),
      .track_seq_cpl_fill       (track_seq_cpl_fill),
      .track_sack_work_valid    (track_sack_work_valid),
      .track_sack_work          (track_sack_work),
      .track_ctx_advance_valid  (track_advance_valid),
      .track_ctx_advance_ready  (track_advance_ready),
      .track_ctx_advance        (track_advance),
      .track_epsn_valid         (track_epsn_valid),
      .track_epsn_qpn           (track_epsn_qpn),
      .track_epsn_psn           (track_epsn_psn),
      .track_regs_drop_window   (rspseq_regs_drop_window),
      .track_regs_duplicate     (rspseq_regs_duplicate),
      .track_regs_drop_qp_state (rspseq_regs_drop_qp_state),
      .track_regs_drop_no_bitmap(rspseq_regs_drop_no_bitmap),
      .track_regs_drop_resource (rspseq_regs_drop_resource),
      .track_regs_drop_rnr      (rspseq_regs_drop_rnr),
      .track_regs_access_err    (rspseq_regs_access_err),
      .track_regs_qp_error      (rspseq_regs_qp_error),
      .track_regs_free_bitmaps  (rspseq_regs_free_bitmaps),
      .track_regs_free_msg_ends (rspseq_regs_free_msg_ends)
  );

  // Lanes of waiting packets
  park_entry_t park_entry;
  logic        park_replay_valid;
  logic        park_replay_ready;
  gdr_pa_op_t  park_replay;

  assign park_entry.qpn  = exec.op.qpn;
  assign park_entry.rx   = exec.op.rx;
  assign park_entry.prot = exec.op.prot;

  gdr_recv_park u_park (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_park_lane        (park_lane),
      .park_seq_head        (park_head),
      .park_seq_used        (park_used),
      .park_seq_free_valid  (park_free_valid),
      .park_seq_free_lane   (park_free_lane),
      .seq_park_take        (park_take),
      .seq_park_push        (park_push),
      .seq_park_entry       (park_entry),
      .seq_park_release     (park_release),
      .seq_park_consume     (park_consume),
      .seq_park_rewind      (park_rewind),
      .seq_park_unnamed     (ctx_rspseq_exec_valid && !rsp.park_valid),
      .park_ctx_replay_valid(park_replay_valid),
      .park_ctx_replay_ready(park_replay_ready),
      .park_ctx_replay      (park_replay)
  );

  // Follow-ups, replays and the error events of failed translations share
  // the client port of pipeline A
  logic       follow_valid;
  logic       follow_ready;
  gdr_pa_op_t follow_op;
  logic       fail_err_valid;
  logic       fail_err_ready;
  gdr_pa_op_t fail_err;

  gdr_merge2 #(
      .T(gdr_pa_op_t)
  ) u_advance_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .a_valid  (track_advance_valid),
      .a_ready  (track_advance_ready),
      .a_data   (track_advance),
      .b_valid  (park_replay_valid),
      .b_ready  (park_replay_ready),
      .b_data   (park_replay),
      .out_valid(follow_valid),
      .out_ready(follow_ready),
      .out_data (follow_op)
  );

  gdr_merge2 #(
      .T(gdr_pa_op_t)
  ) u_fail_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .a_valid  (fail_err_valid),
      .a_ready  (fail_err_ready),
      .a_data   (fail_err),
      .b_valid  (follow_valid),
      .b_ready  (follow_ready),
      .b_data   (follow_op),
      .out_valid(rspseq_ctx_advance_valid),
      .out_ready(rspseq_ctx_advance_ready),
      .out_data (rspseq_ctx_advance)
  );

  // Hand READs and atomics to the responder
  gdr_rsp_rdat #(
      .DEPTH   (OUT_DEPTH),
      .FREE_MIN(FREE_MIN)
  ) u_rdat (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctx_rspseq_exec_valid     (ctx_rspseq_exec_valid),
      .ctx_rspseq_exec           (ctx_rspseq_exec),
      .seq_rdat_take             (rdat_take),
      .seq_rdat_held             (rdat_held),
      .seq_rdat_again            (rdat_again),
      .seq_rdat_replay           (rdat_replay),
      .seq_rdat_release          (rdat_release),
      .seq_rdat_flush            (rdat_flush),
      .seq_rdat_clear            (rdat_clear),
      .rdat_seq_room_epsn        (rdat_room_epsn),
      .rdat_seq_room_ahead       (rdat_room_ahead),
      .rdat_seq_room_held        (rdat_room_held),
      .rdat_seq_done_found       (rdat_done_found),
      .rdat_seq_ready            (rdat_ready),
      .ctx_rspseq_exec_rec       (ctx_rspseq_exec_rec),
      .ctx_rspseq_cmd_flush_valid(ctx_rspseq_cmd_flush_valid),
      .ctx_rspseq_cmd_flush_qpn  (ctx_rspseq_cmd_flush_qpn),
      .rspseq_ctx_rec_next       (rspseq_ctx_rec_next),
      .track_seq_duplicate       (track_seq_duplicate),
      .track_seq_place_push      (track_seq_place_push),
      .track_seq_place_req       (track_seq_place_req),
      .rspseq_rdat_req_valid     (rspseq_rdat_req_valid),
      .rdat_rspseq_req_ready     (rdat_rspseq_req_ready),
      .rspseq_rdat_req           (rspseq_rdat_req),
      .rdat_rspseq_free_count    (rdat_rspseq_free_count),
      .rspseq_rdat_release_valid (rspseq_rdat_release_valid),
      .rdat_rspseq_release_ready (rdat_rspseq_release_ready),
      .rspseq_rdat_release       (rspseq_rdat_release),
      .rspseq_rdat_flush_valid   (rspseq_rdat_flush_valid),
      .rspseq_rdat_flush_qpn     (rspseq_rdat_flush_qpn),
      .rspseq_rdat_replay_valid  (rspseq_rdat_replay_valid),
      .rdat_rspseq_replay_ready  (rdat_rspseq_replay_ready),
      .rspseq_rdat_replay        (rspseq_rdat_replay),
      .rspseq_rdat_handover_valid(rspseq_rdat_handover_valid),
      .rspseq_rdat_handover_qpn  (rspseq_rdat_handover_qpn)
  );

  gdr_rsp_sack u_sack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .track_sack_work_valid(track_sack_work_valid),
      .track_sack_work      (track_sack_work),
      .sack_seq_ack_push    (sack_seq_ack_push),
      .sack_seq_ack_req     (sack_seq_ack_req),
      .sack_seq_ack_marker  (sack_seq_ack_marker),
      .sack_seq_ack_bound   (sack_seq_ack_bound)
  );

  // Output queues
  logic           [COUNT_W-1:0] place_fill;
  logic           [COUNT_W-1:0] ack_fill;
  logic           [COUNT_W-1:0] cnp_fill;
  logic           [COUNT_W-1:0] cpl_fill;
  logic           [COUNT_W-1:0] err_fill;
  logic           [COUNT_W-1:0] walk_fill;
  logic                         place_in_ready;
  logic                         unused_place_almost_full;
  logic                         ack_in_ready;
  logic                         unused_ack_almost_full;
  logic                         cnp_in_ready;
  logic                         unused_cnp_almost_full;
  logic                         cpl_in_ready;
  logic                         unused_cpl_almost_full;
  logic                         err_in_ready;
  logic                         unused_err_almost_full;
  logic                         ack_out_valid;
  logic                         ack_out_ready;
  gdr_ack_req_t                 ack_out;
  ack_entry_t                   ack_entry_in;
  cpl_entry_t                   cpl_entry_in;
  cpl_entry_t                   cpl_head;
  logic                         cpl_head_valid;
  logic                         cpl_head_pop;
  logic                         recv_cpl_marker;
  ack_entry_t                   ack_head;
  logic                         ack_head_valid;
  logic                         ack_head_pop;
  logic                         cnp_out_valid;
  logic                         cnp_out_ready;
  gdr_ack_req_t                 cnp_out;
  gdr_err_event_t               err_out;

  assign err_out   = err_entry_out.error;

  // The completion order queue sends one entry a cycle, each a cycle after
  // it leaves the queue, so it waits for two free places
  assign cpl_room  = cpl_fill < COUNT_W'(OUT_DEPTH - 1);

  // Flushed receive WQEs wait while completions queued before them are on
  // their way, so the entries of a QP keep their order
  assign walk_fill = track_seq_cpl_busy ? COUNT_W'(OUT_DEPTH) : cpl_fill;

  gdr_fifo #(
      .T    (gdr_place_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_place_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (track_seq_place_push),
      .in_ready   (place_in_ready),
      .in_data    (recv_place_req),
      .out_valid  (rspseq_place_req_valid),
      .out_ready  (rspseq_place_req_ready),
      .out_data   (rspseq_place_req),
      .count      (place_fill),
      .almost_full(unused_place_almost_full)
  );

  assign ack_entry_in.marker = sack_seq_ack_marker;
  assign ack_entry_in.bound  = sack_seq_ack_bound;
  assign ack_entry_in.req    = sack_seq_ack_req;

  gdr_fifo #(
      .T    (ack_entry_t),
      .DEPTH(OUT_DEPTH)
  ) u_ack_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (sack_seq_ack_push),
      .in_ready   (ack_in_ready),
      .in_data    (ack_entry_in),
      .out_valid  (ack_head_valid),
      .out_ready  (ack_head_pop),
      .out_data   (ack_head),
      .count      (ack_fill),
      .almost_full(unused_ack_almost_full)
  );

  // QPs whose translation failed. A failure of a QP already listed is its
  // later packet and changes nothing.
  logic [FAIL_ENTRIES-1:0]               fail_valid_q;
  logic [FAIL_ENTRIES-1:0]               fail_sent_q;
  logic [FAIL_ENTRIES-1:0][   QPN_W-1:0] fail_qpn_q;
  logic [FAIL_ENTRIES-1:0][   PSN_W-1:0] fail_psn_q;
  logic [FAIL_ENTRIES-1:0][TICKET_W-1:0] fail_ticket_q;
  logic [FAIL_ENTRIES-1:0][         7:0] fail_status_q;
  logic [FAIL_ENTRIES-1:0]               fail_take;
  logic [FAIL_ENTRIES-1:0]               fail_send;
  logic [FAIL_ENTRIES-1:0]               fail_ack_end;
  logic [FAIL_ENTRIES-1:0]               fail_cpl_end;
  logic [FAIL_ENTRIES-1:0]               fail_acked_q;
  logic [FAIL_ENTRIES-1:0]               fail_cpl_done_q;
  logic [FAIL_ENTRIES-1:0]               fail_covers;
  logic [FAIL_COUNT_W-1:0]               fail_count_q;
  logic                                  fail_listed;
  logic                                  fail_free;
  logic [FAIL_ENTRIES-1:0]               fail_wait;
  logic                                  fail_hold_q;
  logic [FAIL_ENTRIES-1:0]               fail_hold_pick_q;

  always_comb begin
    fail_listed = 1'b0;
    fail_free   = 1'b0;
    fail_take   = '0;
    fail_wait   = '0;
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      if (fail_valid_q[e] && (fail_qpn_q[e] == place_rspseq_fail_qpn)) fail_listed = 1'b1;
    end
    for (int e = FAIL_ENTRIES - 1; e >= 0; e--) begin
      if (!fail_valid_q[e]) begin
        fail_take = FAIL_ENTRIES'(1) << e;
        fail_free = 1'b1;
      end
      if (fail_valid_q[e] && !fail_sent_q[e]) fail_wait = FAIL_ENTRIES'(1) << e;
    end
    if (!place_rspseq_fail_valid || fail_listed || !fail_free) fail_take = '0;
  end

  // Placement writes nothing of a listed QP from its failed packet on
  assign rspseq_place_block_valid = fail_valid_q;
  assign rspseq_place_block_qpn = fail_qpn_q;

  // Keep the offered event until the port takes it
  assign fail_send = fail_hold_q ? fail_hold_pick_q : fail_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_hold_q <= 1'b0;
    end else begin
      fail_hold_q <= fail_err_valid && !fail_err_ready;
    end
  end

  always_ff @(posedge clk) begin
    fail_hold_pick_q <= fail_send;
  end

  // Send the error event of one listed failure at a time
  always_comb begin
    fail_err = '0;
    fail_err.kind = PA_ERROR;
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      if (fail_send[e]) begin
        fail_err.qpn = fail_qpn_q[e];
        fail_err.aux = AUX_W'(fail_status_q[e]) | (AUX_W'(1) << ERR_AUX_NAMES_PSN) |
            (AUX_W'(fail_psn_q[e]) << ERR_AUX_PSN_LSB);
      end
    end
  end

  assign fail_err_valid = fail_send != '0;

  // Count the access NAK of each listed failure once, as its error event is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rspseq_regs_fail_access_err <= 1'b0;
    end else begin
      rspseq_regs_fail_access_err <= fail_err_valid && fail_err_ready;
    end
  end

  // An ACK request waits until the translations of every ticket before its
  // bound are known. Then an ACK or NAK of a listed QP that came after the
  // failed packet is dropped, since it may cover the packet. The error
  // event's own NAK names the packet and ends the entry.
  logic                    head_known;
  logic                    head_silent;
  logic                    head_drop;
  logic                    live_covers;
  logic                    ack_locked;
  logic                    list_empty;
  logic                    ack_live_qpn;
  logic                    ack_live_before;
  logic                    ack_compared_q;
  logic [FAIL_ENTRIES-1:0] ack_qpn_match_q;
  logic [FAIL_ENTRIES-1:0] ack_before_q;

  // Compare the head with the list in the cycle before it is used, to keep
  // the 64-entry search off the pop. A new head waits one cycle while any
  // entry is listed, and an entry taken meanwhile is compared as it is
  // taken.
  assign list_empty = (fail_count_q == '0);
  assign ack_live_qpn = (place_rspseq_fail_qpn == ack_head.req.qpn);
  assign ack_live_before = !gdr_ticket_reached(place_rspseq_fail_ticket, ack_head.bound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_compared_q <= 1'b0;
    end else begin
      ack_compared_q <= ack_head_valid && !ack_head_pop;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      if (fail_take[e]) begin
        ack_qpn_match_q[e] <= ack_live_qpn;
        ack_before_q[e]    <= ack_live_before;
      end else if (!ack_compared_q) begin
        ack_qpn_match_q[e] <= (fail_qpn_q[e] == ack_head.req.qpn);
        ack_before_q[e]    <= !gdr_ticket_reached(fail_ticket_q[e], ack_head.bound);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      fail_covers[e] = fail_valid_q[e] && ack_qpn_match_q[e] && ack_before_q[e];
      fail_ack_end[e] = fail_valid_q[e] && fail_sent_q[e] && ack_qpn_match_q[e] &&
          ack_head_pop && ack_head.marker;
    end
  end

  // A failure reported in this cycle is listed one cycle later, and the
  // ticket it makes known is already counted, so it is compared here too
  assign live_covers = place_rspseq_fail_valid && ack_live_qpn && ack_live_before;

  assign head_known = ack_head_valid && (ack_compared_q || list_empty) && gdr_ticket_reached(
      place_rspseq_known_ticket, ack_head.bound
  );
  assign head_silent = ack_head.marker ? !ack_head.req.now :
      (ack_head.req.now && ((fail_covers != '0) || live_covers));
  // An ACK already shown to the port stays there until taken
  assign head_drop = head_known && head_silent && !ack_locked;
  assign ack_out_valid = head_known && (!head_silent || ack_locked);
  assign ack_out = ack_head.req;
  assign ack_head_pop = head_drop || (ack_out_valid && ack_out_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid_q    <= '0;
      fail_sent_q     <= '0;
      fail_acked_q    <= '0;
      fail_cpl_done_q <= '0;
    end else begin
      for (int e = 0; e < FAIL_ENTRIES; e++) begin
        if (fail_take[e]) begin
          fail_valid_q[e]    <= 1'b1;
          fail_sent_q[e]     <= 1'b0;
          fail_acked_q[e]    <= 1'b0;
          fail_cpl_done_q[e] <= 1'b0;
        end else begin
          if (fail_ack_end[e]) fail_acked_q[e] <= 1'b1;
          if (fail_cpl_end[e]) fail_cpl_done_q[e] <= 1'b1;
          if ((fail_acked_q[e] || fail_ack_end[e]) && (fail_cpl_done_q[e] || fail_cpl_end[e])) begin
            fail_valid_q[e] <= 1'b0;
          end
          if (fail_send[e] && fail_err_ready) fail_sent_q[e] <= 1'b1;
        end
      end
    end
  end

  // Count the listed entries. Each QP is listed once, so at most one entry
  // ends through the ACK queue and one through the completion queue.
  localparam int CLAIM_W = FAIL_COUNT_W + 2;

  logic                    fail_end_by_ack;
  logic                    fail_end_by_cpl;
  logic                    ticket_taken;
  logic [FAIL_COUNT_W-1:0] tickets_unknown;
  logic [     CLAIM_W-1:0] fail_claims;

  assign fail_end_by_ack = (fail_ack_end & (fail_cpl_done_q | fail_cpl_end)) != '0;
  assign fail_end_by_cpl = (fail_cpl_end & fail_acked_q & ~fail_ack_end) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_count_q <= '0;
    end else if ((fail_take != '0) || fail_end_by_ack || fail_end_by_cpl) begin
      fail_count_q <= fail_count_q + FAIL_COUNT_W'(fail_take != '0) -
          FAIL_COUNT_W'(fail_end_by_ack) - FAIL_COUNT_W'(fail_end_by_cpl);
    end
  end

  // Keep an entry for every ticket not yet known, for a failure on its way
  // and for the tickets the next HEAD and the one ahead of it take. The
  // difference of the ticket counts never exceeds the list, so its low bits
  // are exact.
  assign ticket_taken = track_seq_place_push && (track_seq_place_req.kind == PL_PLACE);
  assign tickets_unknown = FAIL_COUNT_W'(track_seq_place_req.ticket - place_rspseq_known_ticket);
  assign fail_claims = CLAIM_W'(fail_count_q) + CLAIM_W'(tickets_unknown) +
      CLAIM_W'(place_rspseq_fail_valid) + CLAIM_W'(ticket_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_room_q <= 1'b1;
    end else begin
      fail_room_q <= fail_claims <= CLAIM_W'(FAIL_ENTRIES - FAIL_SLACK);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      if (fail_take[e]) begin
        fail_qpn_q[e]    <= place_rspseq_fail_qpn;
        fail_psn_q[e]    <= track_seq_fail_psn;
        fail_ticket_q[e] <= place_rspseq_fail_ticket;
        fail_status_q[e] <= place_rspseq_fail_status;
      end
    end
  end

  gdr_fifo #(
      .T    (gdr_ack_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_cnp_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (cnp_push),
      .in_ready   (cnp_in_ready),
      .in_data    (cnp_req),
      .out_valid  (cnp_out_valid),
      .out_ready  (cnp_out_ready),
      .out_data   (cnp_out),
      .count      (cnp_fill),
      .almost_full(unused_cnp_almost_full)
  );

  assign cpl_entry_in.marker = recv_cpl_marker;
  assign cpl_entry_in.req    = recv_cpl_req;

  gdr_fifo #(
      .T    (cpl_entry_t),
      .DEPTH(OUT_DEPTH)
  ) u_cpl_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (recv_cpl_push),
      .in_ready   (cpl_in_ready),
      .in_data    (cpl_entry_in),
      .out_valid  (cpl_head_valid),
      .out_ready  (cpl_head_pop),
      .out_data   (cpl_head),
      .count      (cpl_fill),
      .almost_full(unused_cpl_almost_full)
  );

  // A completion committed with its packets waits until their translations
  // are known. One of a listed QP that came after the failed packet leaves
  // with the failure's status, so no message whose bytes were not all
  // written completes OK. The error event's marker ends the entry.
  logic [       QPN_W-1:0] cpl_head_qpn;
  logic                    cpl_head_known;
  logic [FAIL_ENTRIES-1:0] cpl_covers;
  logic                    cpl_live_covers;
  logic [             7:0] cpl_status;
  logic                    cpl_live_qpn;
  logic                    cpl_live_before;
  logic                    cpl_compared_q;
  logic [FAIL_ENTRIES-1:0] cpl_qpn_match_q;
  logic [FAIL_ENTRIES-1:0] cpl_before_q;

  assign cpl_head_qpn = cpl_head.req.cqe.qpn[QPN_W-1:0];
  assign cpl_live_qpn = (place_rspseq_fail_qpn == cpl_head_qpn);
  assign cpl_live_before = !gdr_ticket_reached(place_rspseq_fail_ticket, cpl_head.req.ticket);

  // Compare the head with the list a cycle ahead, as for the ACK queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_compared_q <= 1'b0;
    end else begin
      cpl_compared_q <= cpl_head_valid && !cpl_head_pop;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      if (fail_take[e]) begin
        cpl_qpn_match_q[e] <= cpl_live_qpn;
        cpl_before_q[e]    <= cpl_live_before;
      end else if (!cpl_compared_q) begin
        cpl_qpn_match_q[e] <= (fail_qpn_q[e] == cpl_head_qpn);
        cpl_before_q[e]    <= !gdr_ticket_reached(fail_ticket_q[e], cpl_head.req.ticket);
      end
    end
  end

  assign cpl_head_known = cpl_head_valid && (cpl_compared_q || list_empty) &&
      (!cpl_head.req.fenced || gdr_ticket_reached(
      place_rspseq_known_ticket, cpl_head.req.ticket
  ));
  assign cpl_live_covers = place_rspseq_fail_valid && cpl_live_qpn && cpl_live_before;

  always_comb begin
    cpl_status = place_rspseq_fail_status;
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      cpl_covers[e] = fail_valid_q[e] && cpl_qpn_match_q[e] && cpl_before_q[e];
      if (cpl_covers[e]) cpl_status = fail_status_q[e];
      fail_cpl_end[e] = fail_valid_q[e] && fail_sent_q[e] && cpl_qpn_match_q[e] &&
          cpl_head_pop && cpl_head.marker;
    end
  end

  assign rspseq_cpl_req_valid = cpl_head_known && !cpl_head.marker;
  assign cpl_head_pop = (cpl_head_known && cpl_head.marker) ||
      (rspseq_cpl_req_valid && rspseq_cpl_req_ready);

  always_comb begin
    rspseq_cpl_req = cpl_head.req;
    if (cpl_head.req.fenced && ((cpl_covers != '0) || cpl_live_covers)) begin
      rspseq_cpl_req.cqe.status    = cpl_status;
      rspseq_cpl_req.cqe.byte_len  = '0;
      rspseq_cpl_req.cqe.imm_valid = 1'b0;
      rspseq_cpl_req.cqe.imm       = '0;
    end
  end

  gdr_fifo #(
      .T    (rsp_err_entry_t),
      .DEPTH(OUT_DEPTH)
  ) u_err_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (err_push),
      .in_ready   (err_in_ready),
      .in_data    (err_entry_in),
      .out_valid  (rspseq_ctx_err_valid),
      .out_ready  (rspseq_ctx_err_ready),
      .out_data   (err_entry_out),
      .count      (err_fill),
      .almost_full(unused_err_almost_full)
  );

  // Receive-queue state and requests
  gdr_recv_exec #(
      .SLACK         (FREE_MIN),
      .CPL_COUNT_W   (COUNT_W),
      .CPL_WALK_LIMIT(OUT_DEPTH - FREE_MIN - 1)
  ) u_recv_exec (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_recv_exec_valid      (ctx_rspseq_exec_valid),
      .seq_recv_exec            (ctx_rspseq_exec),
      .seq_recv_rq_db_take      (rq_db_take),
      .seq_recv_release         (recv_release),
      .seq_recv_error_next      (recv_error_next),
      .seq_recv_invalid         (recv_invalid),
      .seq_recv_accept_ahead    (recv_accept_ahead),
      .seq_recv_end_commit      (recv_end_commit),
      .seq_recv_advance         (recv_advance),
      .seq_recv_advance_distance(recv_advance_distance),
      .recv_seq_loaded          (recv_loaded),
      .recv_seq_stored          (recv_stored),
      .recv_seq_fetching        (recv_fetching),
      .recv_seq_read_failed     (recv_read_failed),
      .recv_seq_overflow        (recv_overflow),
      .recv_seq_cpl             (recv_cpl),
      .recv_seq_state           (recv_state),
      .recv_seq_room            (recv_room),
      .recv_seq_spare_room      (recv_spare_room),
      .track_recv_place_req     (track_seq_place_req),
      .recv_seq_place_req       (recv_place_req),
      .track_recv_cpl_push      (track_seq_cpl_push),
      .track_recv_cpl_req       (track_seq_cpl_req),
      .track_recv_cpl_marker    (track_seq_cpl_marker),
      .seq_recv_cpl_fill        (walk_fill),
      .recv_seq_cpl_push        (recv_cpl_push),
      .recv_seq_cpl_req         (recv_cpl_req),
      .recv_seq_cpl_marker      (recv_cpl_marker),
      .recv_rq_fetch_valid      (recv_rq_fetch_valid),
      .recv_rq_fetch            (recv_rq_fetch),
      .rq_recv_fetch_room       (rq_recv_fetch_room),
      .rq_recv_len_valid        (rq_recv_len_valid),
      .rq_recv_len_handle       (rq_recv_len_handle),
      .rq_recv_len              (rq_recv_len),
      .recv_rq_read_valid       (recv_rq_read_valid),
      .recv_rq_read_handle      (recv_rq_read_handle),
      .rq_recv_read_wqe         (rq_recv_read_wqe),
      .recv_rq_free_valid       (recv_rq_free_valid),
      .recv_rq_free_handle      (recv_rq_free_handle)
  );

  // Take new operations only while every queue can absorb the ones in flight. The placement
  // queue is apart because only packet events write it, and placement's errors, which it
  // drains behind, must pass while it is full.
  assign rspseq_ctx_place_ready = place_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN);
  assign ack_room = ack_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN);
  assign rspseq_ctx_exec_ready = ack_room &&
      (cnp_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN)) &&
      (cpl_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN)) &&
      (track_seq_cpl_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN)) &&
      (err_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN)) && rdat_ready && recv_room;

  // Let placement's write errors and atomic-done events pass while the ACK and completion
  // queues are full. Those queues wait for placement's tickets, and placement retires its writes
  // only while its own error events get through. The READ and atomic hand-over drains without
  // pipeline A, and the flush queue keeps a reserve for these two kinds.
  assign rspseq_ctx_spare_ready = (err_fill <= COUNT_W'(OUT_DEPTH - FREE_MIN)) && rdat_ready &&
      recv_spare_room;

  // Exec ready keeps room in every queue, and the checker asserts it
  logic unused_in_ready;
  assign unused_in_ready = place_in_ready & ack_in_ready & cnp_in_ready & cpl_in_ready &
      err_in_ready;

  // Error op for pipeline B
  logic [AUX_W-1:0] err_out_aux;

  assign err_out_aux = AUX_W'(err_out.status) |
      (AUX_W'(err_entry_out.send_side) << ERR_AUX_SEND_SIDE);

  always_comb begin
    rspseq_ctx_err      = '0;
    rspseq_ctx_err.kind = err_entry_out.release_req ? PB_RELEASE : PB_ERROR;
    rspseq_ctx_err.qpn  = err_out.qpn;
    rspseq_ctx_err.aux  = err_out_aux;
  end

  // Merge ACKs and CNPs, alternating when both wait. A request shown and not
  // taken keeps its source so the port holds its payload.
  logic hold_q;
  logic hold_cnp_q;
  logic last_cnp_q;
  logic select_cnp;
  logic ackgen_transfer;

  assign select_cnp = hold_q ? hold_cnp_q : (cnp_out_valid && (!ack_out_valid || !last_cnp_q));
  assign rspseq_ackgen_req_valid = ack_out_valid || cnp_out_valid;
  assign rspseq_ackgen_req = select_cnp ? cnp_out : ack_out;
  assign ackgen_transfer = rspseq_ackgen_req_valid && rspseq_ackgen_req_ready;
  assign ack_out_ready = rspseq_ackgen_req_ready && !select_cnp;
  assign cnp_out_ready = rspseq_ackgen_req_ready && select_cnp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q     <= 1'b0;
      hold_cnp_q <= 1'b0;
      last_cnp_q <= 1'b0;
    end else begin
      hold_q     <= rspseq_ackgen_req_valid && !rspseq_ackgen_req_ready;
      hold_cnp_q <= select_cnp;
      if (ackgen_transfer) last_cnp_q <= select_cnp;
    end
  end

  assign ack_locked = hold_q && !hold_cnp_q;

  // ePSN moves are shown to the checker
  logic unused_epsn;
  assign unused_epsn = ^{track_epsn_valid, track_epsn_qpn, track_epsn_psn};

endmodule
