// Atomic engine checker

module gdr_rdat_atomic_chk
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
#(
    parameter int ORDER_COUNT_W = 3
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [ ATOMIC_SLOTS-1:0][       3:0] state,
    input logic [ ATOMIC_SLOTS-1:0][ADDR_W-1:0] paddr,
    input logic                                 xlate_atomic_rsp_valid,
    input logic [ORDER_COUNT_W-1:0]             xlate_order_count,
    input logic                                 dma_atomic_rd_data_valid,
    input logic [ORDER_COUNT_W-1:0]             data_order_count,
    input logic                                 dma_atomic_wr_done_valid,
    input logic [ORDER_COUNT_W-1:0]             done_order_count,
    input logic                                 event_push,
    input logic                                 event_in_ready
);

  // Slot states that own their address: READ to WAIT_B
  localparam logic [3:0] FIRST_OWNING = 4'd4;
  localparam logic [3:0] LAST_OWNING = 4'd7;

  logic checks_off;
  logic exclusive;

  assign checks_off = !rst_n;

  // Answers come back only for requests in flight
  xlate_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      xlate_atomic_rsp_valid |-> xlate_order_count != '0);

  data_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_atomic_rd_data_valid |-> data_order_count != '0);

  done_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_atomic_wr_done_valid |-> done_order_count != '0);

  // Every event holds a table entry, so the event queue never refuses one
  event_room :
  assert property (@(posedge clk) disable iff (checks_off) event_push |-> event_in_ready);

  // At most one atomic owns an 8-byte word between its read and its write response
  always_comb begin
    exclusive = 1'b1;
    for (int s = 0; s < ATOMIC_SLOTS; s++) begin
      for (int t = s + 1; t < ATOMIC_SLOTS; t++) begin
        if (state[s] >= FIRST_OWNING && state[s] <= LAST_OWNING && state[t] >= FIRST_OWNING &&
            state[t] <= LAST_OWNING && paddr[s][ADDR_W-1:3] == paddr[t][ADDR_W-1:3]) begin
          exclusive = 1'b0;
        end
      end
    end
  end

  one_owner_per_word :
  assert property (@(posedge clk) disable iff (checks_off) exclusive);

endmodule

bind gdr_rdat_atomic gdr_rdat_atomic_chk #(
    .ORDER_COUNT_W(ORDER_COUNT_W)
) u_gdr_rdat_atomic_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .state                   (state),
    .paddr                   (paddr),
    .xlate_atomic_rsp_valid  (xlate_atomic_rsp_valid),
    .xlate_order_count       (xlate_order_count),
    .dma_atomic_rd_data_valid(dma_atomic_rd_data_valid),
    .data_order_count        (data_order_count),
    .dma_atomic_wr_done_valid(dma_atomic_wr_done_valid),
    .done_order_count        (done_order_count),
    .event_push              (event_push),
    .event_in_ready          (queue_status[6])
);
