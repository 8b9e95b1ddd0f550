// Responder message-end records checker

module gdr_rsp_msgend_chk
  import gdr_pkg::*;
  import gdr_rsp_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               active,
    input logic                               taken,
    input logic     [                POS_W:0] alloc,
    input end_row_t                           row_s1,
    input logic     [          END_SLOTS-1:0] passed,
    input logic     [          END_SLOTS-1:0] passing,
    input logic     [          END_SLOTS-1:0] match,
    input logic                               fill,
    input logic     [        END_RECORDS-1:0] free_q,
    input logic     [        END_COUNT_W-1:0] free_count_q,
    input logic                               job_push,
    input logic                               job_in_ready,
    input logic                               early_pass,
    input logic                               emit_read,
    input logic     [        END_INDEX_W-1:0] emit_index,
    input logic                               refused_head,
    input logic                               wqe_end,
    input logic     [$clog2(END_SLOTS+1)-1:0] slot_count
);

  logic checks_off;
  logic [END_SLOTS-1:0] wqe;
  logic [END_SLOTS-1:0] valid;
  logic unused_row;

  assign checks_off = !rst_n;
  assign unused_row = ^row_s1;

  always_comb begin
    for (int k = 0; k < END_SLOTS; k++) begin
      wqe[k]   = row_s1.slot[k].wqe;
      valid[k] = row_s1.slot[k].valid;
    end
  end

  // An advance passes at most one held SEND end. Outside an operation the slot row and the
  // advance flag are stale register contents, so only an operation is checked.
  one_wqe_passed :
  assert property (@(posedge clk) disable iff (checks_off) active |-> $onehot0(passed & wqe));

  // A PSN holds at most one record
  one_match :
  assert property (@(posedge clk) disable iff (checks_off) active |-> $onehot0(match));

  // A record is taken only from the free ones, and the count follows them
  take_free :
  assert property (@(posedge clk) disable iff (checks_off) taken |-> alloc[POS_W]);

  count_matches :
  assert property (@(posedge clk) disable iff (checks_off) free_count_q == END_COUNT_W'($countones(
      free_q
  )));

  // The execute stage refuses every SEND end that would find no record, so
  // this stage never refuses one after RSP was written
  send_end_not_refused :
  assert property (@(posedge clk) disable iff (checks_off) refused_head |-> !wqe_end);

  // The slot count of a bitmap follows its row
  slot_count_matches :
  assert property (@(posedge clk) disable iff (checks_off) active |-> 32'(slot_count) == $countones(
      valid
  ));

  // A record is filled and passed in different operations
  fill_or_pass :
  assert property (@(posedge clk) disable iff (checks_off) !(fill && (passing != '0)));

  // The order queue never overflows, since the execute stage waits for it
  job_room :
  assert property (@(posedge clk) disable iff (checks_off) job_push |-> job_in_ready);

  // A record is read out while it is still held
  read_held :
  assert property (@(posedge clk) disable iff (checks_off) emit_read |-> !free_q[emit_index]);

  // Interesting cases reached
  pool_kept :
  cover property (@(posedge clk) disable iff (checks_off) free_count_q == END_COUNT_W'(1));

  records_passed :
  cover property (@(posedge clk) disable iff (checks_off) $countones(passing) > 1);

  early_passed :
  cover property (@(posedge clk) disable iff (checks_off) early_pass && (passing != '0));

  eight_passed :
  cover property (@(posedge clk) disable iff (checks_off) passing == '1);

endmodule

bind gdr_rsp_msgend gdr_rsp_msgend_chk u_gdr_rsp_msgend_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .active      (active),
    .taken       (taken),
    .alloc       (alloc),
    .row_s1      (row_s1),
    .passed      (passed),
    .passing     (passing),
    .match       (match),
    .fill        (fill),
    .free_q      (free_q),
    .free_count_q(free_count_q),
    .job_push    (job_push),
    .job_in_ready(job_in_ready),
    .early_pass  (early_pass),
    .emit_read   (emit_read),
    .emit_index  (emit_index),
    .refused_head(refused_head),
    .wqe_end     (track_end_wqe_s1),
    .slot_count  (slot_count_q[track_end_handle_s1])
);
