// Packet lane checker

module gdr_recv_park_chk
  import gdr_pkg::*;
  import gdr_recv_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [PARK_LANE_W-1:0]                seq_park_lane,
    input logic [ PARK_PTR_W-1:0]                park_seq_used,
    input logic                                  park_seq_free_valid,
    input logic                                  seq_park_take,
    input logic                                  seq_park_push,
    input logic                                  seq_park_release,
    input logic                                  seq_park_consume,
    input logic                                  seq_park_rewind,
    input logic [ PARK_LANES-1:0]                taken_q,
    input logic [ PARK_LANES-1:0]                go_q,
    input logic [ PARK_LANES-1:0]                drain_q,
    input logic [ PARK_LANES-1:0][PARK_PTR_W-1:0] write_q,
    input logic [ PARK_LANES-1:0][PARK_PTR_W-1:0] head_q,
    input logic [ PARK_LANES-1:0][PARK_PTR_W-1:0] read_q,
    input logic                                  read_q_valid,
    input logic                                  replay_in_ready
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Lane updates
  take_needs_free_lane :
  assert property (@(posedge clk) disable iff (checks_off) seq_park_take |-> park_seq_free_valid);

  take_comes_with_push :
  assert property (@(posedge clk) disable iff (checks_off) seq_park_take |-> seq_park_push);

  push_has_room :
  assert property (@(posedge clk) disable iff (checks_off)
      seq_park_push |-> park_seq_used < PARK_PTR_W'(PARK_DEPTH));

  push_to_taken_lane :
  assert property (@(posedge clk) disable iff (checks_off)
      seq_park_push && !seq_park_take |-> taken_q[seq_park_lane]);

  consume_of_held_entry :
  assert property (@(posedge clk) disable iff (checks_off)
      seq_park_consume |-> taken_q[seq_park_lane] && (park_seq_used != '0));

  one_update_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      $onehot0({seq_park_push, seq_park_consume, seq_park_rewind}));

  release_of_taken_lane :
  assert property (@(posedge clk) disable iff (checks_off)
      seq_park_release |-> taken_q[seq_park_lane]);

  // Pointers of every lane
  for (genvar l = 0; l < PARK_LANES; l++) begin : g_lane
    replay_between_head_and_tail :
    assert property (@(posedge clk) disable iff (checks_off)
        (PARK_PTR_W'(read_q[l] - head_q[l]) <= PARK_PTR_W'(write_q[l] - head_q[l])) &&
        (PARK_PTR_W'(write_q[l] - head_q[l]) <= PARK_PTR_W'(PARK_DEPTH)));

    drain_of_taken_lane :
    assert property (@(posedge clk) disable iff (checks_off) drain_q[l] |-> taken_q[l]);

    drain_not_released :
    assert property (@(posedge clk) disable iff (checks_off) drain_q[l] |-> !go_q[l]);

    free_lane_is_empty :
    assert property (@(posedge clk) disable iff (checks_off)
        !taken_q[l] |-> (write_q[l] == head_q[l]) && (read_q[l] == head_q[l]));
  end

  // Replay queue
  replay_queue_has_room :
  assert property (@(posedge clk) disable iff (checks_off) read_q_valid |-> replay_in_ready);

  cover property (@(posedge clk) disable iff (checks_off) seq_park_take);
  cover property (@(posedge clk) disable iff (checks_off) seq_park_rewind);
  cover property (@(posedge clk) disable iff (checks_off) seq_park_push && !seq_park_take);
  cover property (@(posedge clk) disable iff (checks_off) drain_q != '0);

endmodule

bind gdr_recv_park gdr_recv_park_chk u_gdr_recv_park_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_park_lane      (seq_park_lane),
    .park_seq_used      (park_seq_used),
    .park_seq_free_valid(park_seq_free_valid),
    .seq_park_take      (seq_park_take),
    .seq_park_push      (seq_park_push),
    .seq_park_release   (seq_park_release),
    .seq_park_consume   (seq_park_consume),
    .seq_park_rewind    (seq_park_rewind),
    .taken_q            (taken_q),
    .go_q               (go_q),
    .drain_q            (drain_q),
    .write_q            (write_q),
    .head_q             (head_q),
    .read_q             (read_q),
    .read_q_valid       (read_q_valid),
    .replay_in_ready    (unused_replay_in_ready)
);
