// Translation pipeline checker

module gdr_mpt_xlate_chk #(
    parameter int CLIENTS = 3,
    parameter int HIT_LATENCY = 5,
    parameter int WAYS = 4,
    parameter int MISS_COUNT_W = 4,
    parameter int ORDER_COUNT_W = 5
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       accept,
    input logic                                       x3_valid,
    input logic [        WAYS-1:0]                    hit_x3,
    input logic                                       miss_x3,
    input logic                                       alloc_x3,
    input logic                                       attach_x3,
    input logic [MISS_COUNT_W-1:0]                    miss_free_count,
    input logic [     CLIENTS-1:0]                    order_arrive,
    input logic [     CLIENTS-1:0]                    order_push,
    input logic [     CLIENTS-1:0]                    order_in_ready,
    input logic [     CLIENTS-1:0][ORDER_COUNT_W-1:0] order_count,
    input logic [     CLIENTS-1:0]                    mpt_client_xlate_rsp_valid,
    input logic                                       fill_valid,
    input logic                                       region_wr,
    input logic                                       fill_write
);

  localparam int unsigned STAGES = 4;

  logic checks_off;

  assign checks_off = !rst_n;

  // Fixed pipeline up to the resolve stage
  resolve_fixed :
  assert property (@(posedge clk) disable iff (checks_off) accept |-> ##STAGES x3_valid);

  // A page lives in at most one way of its set
  single_hit :
  assert property (@(posedge clk) disable iff (checks_off) x3_valid |-> $onehot0(hit_x3));

  // Admission keeps a miss entry for every request in flight
  miss_entry_available :
  assert property (@(posedge clk) disable iff (checks_off) alloc_x3 |-> miss_free_count != '0);

  alloc_or_attach :
  assert property (@(posedge clk) disable iff (checks_off) miss_x3 |-> alloc_x3 != attach_x3);

  // A region write wins over a fill in the same cycle
  flush_beats_fill :
  assert property (@(posedge clk) disable iff (checks_off) fill_valid && region_wr |-> !fill_write);

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    order_never_overflows :
    assert property (@(posedge clk) disable iff (checks_off) order_push[c] |-> order_in_ready[c]);

    // A hit or a failure with nothing older waiting answers at the stated latency
    hit_latency :
    assert property (@(posedge clk) disable iff (checks_off)
        order_arrive[c] && !miss_x3 && order_count[c] == '0 |->
        ##(HIT_LATENCY - STAGES) mpt_client_xlate_rsp_valid[c]);
  end

  miss_attach_seen :
  cover property (@(posedge clk) disable iff (checks_off) attach_x3);

  miss_entries_exhausted_seen :
  cover property (@(posedge clk) disable iff (checks_off) miss_free_count == '0);

endmodule

bind gdr_mpt_xlate gdr_mpt_xlate_chk #(
    .CLIENTS      (CLIENTS),
    .HIT_LATENCY  (XLATE_HIT_LATENCY),
    .WAYS         (CACHE_WAYS),
    .MISS_COUNT_W (MISS_COUNT_W),
    .ORDER_COUNT_W(ORDER_COUNT_W)
) u_gdr_mpt_xlate_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .accept                    (accept),
    .x3_valid                  (x3_valid),
    .hit_x3                    (hit_x3),
    .miss_x3                   (miss_x3),
    .alloc_x3                  (alloc_x3),
    .attach_x3                 (attach_x3),
    .miss_free_count           (miss_free_count),
    .order_arrive              (order_arrive),
    .order_push                (order_push),
    .order_in_ready            (order_in_ready),
    .order_count               (order_count),
    .mpt_client_xlate_rsp_valid(mpt_client_xlate_rsp_valid),
    .fill_valid                (fill_valid),
    .region_wr                 (region_wr),
    .fill_write                (fill_write)
);
