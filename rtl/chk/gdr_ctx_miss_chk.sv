// Context cache miss unit checker

module gdr_ctx_miss_chk
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // the slot is not checked here
    input ctx_lookup_t                    a_lookup,
    input ctx_lookup_t                    b_lookup,
    input gdr_pb_op_t                     b_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           a_cam_hit,
    input logic                           b_cam_hit,
    input logic        [MISS_ENTRIES-1:0] a_cam,
    input logic        [MISS_ENTRIES-1:0] b_cam,
    input logic                           a_take,
    input logic                           b_take,
    input logic        [             1:0] a_units,
    input logic        [             1:0] b_units,
    input logic                           a_drop,
    input logic                           b_drop,
    input logic                           a_alloc,
    input logic                           b_alloc,
    input logic        [      MISS_W-1:0] a_new_miss,
    input logic        [      MISS_W-1:0] b_new_miss,
    input logic        [MISS_ENTRIES-1:0] e_valid,
    input logic        [MISS_ENTRIES-1:0] e_destroy,
    input logic                           a_append,
    input logic                           b_append,
    input logic        [MISS_ENTRIES-1:0] e_slot_valid,
    input logic        [  POOL_CNT_W-1:0] pool_free,
    input logic        [             1:0] count_take,
    input logic                           open_valid,
    input logic                           open_dropped
);

  logic checks_off;
  logic a_parser, b_parser;

  assign checks_off = !rst_n;
  assign a_parser   = a_lookup.valid && a_lookup.ctl.source == SRC_PARSER;
  assign b_parser   = b_lookup.valid && b_lookup.ctl.source == SRC_PARSER;

  // The pool count never goes below what is taken
  pool_covers_takes :
  assert property (@(posedge clk) disable iff (checks_off) POOL_CNT_W'(count_take) <= pool_free);

  pool_in_range :
  assert property (@(posedge clk) disable iff (checks_off) pool_free <= POOL_CNT_W'(POOL_ENTRIES));

  // One receive event reaches a lookup per cycle
  one_parser_lookup :
  assert property (@(posedge clk) disable iff (checks_off) !(a_parser && b_parser));

  // A TAIL whose HEAD was accepted finds its line or uses its reserved entry
  a_tail_finds_line :
  assert property (@(posedge clk) disable iff (checks_off)
      a_parser && a_lookup.ctl.rx_kind == RXE_TAIL && !(open_valid && open_dropped) |->
      a_lookup.hit || a_cam_hit);

  b_tail_finds_line :
  assert property (@(posedge clk) disable iff (checks_off)
      b_parser && b_lookup.ctl.rx_kind == RXE_TAIL && !(open_valid && open_dropped) |->
      b_lookup.hit || b_cam_hit);

  a_tail_reserved :
  assert property (@(posedge clk) disable iff (checks_off)
      a_take && a_parser && a_lookup.ctl.rx_kind == RXE_TAIL |-> a_units == '0);

  b_tail_reserved :
  assert property (@(posedge clk) disable iff (checks_off)
      b_take && b_parser && b_lookup.ctl.rx_kind == RXE_TAIL |-> b_units == '0);

  // A HEAD comes only after the previous packet's TAIL
  a_head_after_tail :
  assert property (@(posedge clk) disable iff (checks_off)
      a_parser && a_lookup.ctl.rx_kind == RXE_HEAD |-> !open_valid);

  b_head_after_tail :
  assert property (@(posedge clk) disable iff (checks_off)
      b_parser && b_lookup.ctl.rx_kind == RXE_HEAD |-> !open_valid);

  // Only receive HEAD and FULL events are dropped
  a_drop_parser_only :
  assert property (@(posedge clk) disable iff (checks_off)
      a_drop |-> a_parser && a_lookup.ctl.rx_kind != RXE_TAIL);

  b_drop_parser_only :
  assert property (@(posedge clk) disable iff (checks_off)
      b_drop |-> b_parser && b_lookup.ctl.rx_kind != RXE_TAIL);

  // A QP has at most one miss entry, and new entries are free ones
  a_cam_unique :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(a_cam));

  b_cam_unique :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(b_cam));

  a_alloc_free :
  assert property (@(posedge clk) disable iff (checks_off) a_alloc |-> !e_valid[a_new_miss]);

  b_alloc_free :
  assert property (@(posedge clk) disable iff (checks_off) b_alloc |-> !e_valid[b_new_miss]);

  allocs_differ :
  assert property (@(posedge clk) disable iff (checks_off)
      a_alloc && b_alloc |-> a_new_miss != b_new_miss);

  // An operation that hits a slot its DESTROY still holds passes the DESTROY
  a_hit_passes_destroy :
  assert property (@(posedge clk) disable iff (checks_off)
      a_lookup.valid && a_lookup.ctl.action != ACT_CMD && a_lookup.hit &&
      (a_cam & e_destroy) != '0 |-> !a_append);

  b_hit_passes_destroy :
  assert property (@(posedge clk) disable iff (checks_off)
      b_lookup.valid && b_lookup.hit && (b_cam & e_destroy) != '0 |-> !b_append);

  // A ready-set turn issues without miss-entry room, so it must never open a miss entry
  logic b_turn;

  assign b_turn = b_lookup.valid && (b_lookup.ctl.source == SRC_CLIENT) &&
      (b_lookup.ctl.action == ACT_LOOKUP) &&
      ((b_op.kind == PB_RETX) || gdr_sched_pkg::send_turn(b_op));

  b_turn_takes_no_entry :
  assert property (@(posedge clk) disable iff (checks_off) b_turn |-> !b_alloc);

  pin_needs_entry :
  assert property (@(posedge clk) disable iff (checks_off) (e_slot_valid & ~e_valid) == '0);

  pool_full_seen :
  cover property (@(posedge clk) disable iff (checks_off) a_drop || b_drop);

endmodule

bind gdr_ctx_miss gdr_ctx_miss_chk u_gdr_ctx_miss_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .a_lookup    (a_lookup),
    .b_lookup    (b_lookup),
    .b_op        (b_op),
    .a_cam_hit   (a_cam_hit),
    .b_cam_hit   (b_cam_hit),
    .a_cam       (a_cam),
    .b_cam       (b_cam),
    .a_take      (a_take),
    .b_take      (b_take),
    .a_units     (a_verdict.cost),
    .b_units     (b_verdict.cost),
    .a_drop      (a_verdict.drop_pool || a_verdict.drop_miss),
    .b_drop      (b_verdict.drop_pool || b_verdict.drop_miss),
    .a_alloc     (a_verdict.alloc),
    .b_alloc     (b_verdict.alloc && !b_shared),
    .a_new_miss  (a_new_miss),
    .b_new_miss  (b_new_miss),
    .e_valid     (e_valid),
    .e_destroy   (e_destroy),
    .a_append    (a_append),
    .b_append    (b_append),
    .e_slot_valid(miss_pin_valid),
    .pool_free   (pool_free),
    .count_take  (count_take),
    .open_valid  (open_valid),
    .open_dropped(open_dropped)
);
