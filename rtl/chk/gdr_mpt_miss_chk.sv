// Translation miss entry checker

module gdr_mpt_miss_chk #(
    parameter  int ENTRIES = 8,
    parameter  int CLIENTS = 3,
    parameter  int REF_W   = 6,
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [ENTRIES-1:0]              busy,
    input logic [ENTRIES-1:0]              entry_done,
    input logic [ENTRIES-1:0][  REF_W-1:0] refs,
    input logic [ENTRIES-1:0]              retire,
    input logic                            alloc_valid,
    input logic [ENTRY_W-1:0]              alloc_entry,
    input logic                            attach_valid,
    input logic [ENTRY_W-1:0]              attach_entry,
    input logic [CLIENTS-1:0]              release_valid,
    input logic [CLIENTS-1:0][ENTRY_W-1:0] release_entry,
    input logic                            dma_mpt_rd_data_valid,
    input logic                            return_valid,
    input logic                            mpt_dma_rd_req_valid,
    input logic                            issue_valid
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Allocation takes a free entry, attachment a live one
  alloc_takes_free :
  assert property (@(posedge clk) disable iff (checks_off) alloc_valid |-> !busy[alloc_entry]);

  attach_takes_live :
  assert property (@(posedge clk) disable iff (checks_off) attach_valid |-> busy[attach_entry]);

  // Data returns only for a read in flight
  data_has_entry :
  assert property (@(posedge clk) disable iff (checks_off) dma_mpt_rd_data_valid |-> return_valid);

  issue_matches_queue :
  assert property (@(posedge clk) disable iff (checks_off) mpt_dma_rd_req_valid |-> issue_valid);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic [1:0] releases;

    always_comb begin
      releases = '0;
      for (int c = 0; c < CLIENTS; c++) begin
        releases += 2'(release_valid[c] && (release_entry[c] == ENTRY_W'(e)));
      end
    end

    // Waiters are counted without underflow and only on live entries
    releases_counted :
    assert property (@(posedge clk) disable iff (checks_off)
        releases != '0 |-> busy[e] && entry_done[e] && 32'(refs[e]) >= 32'(releases));

    retire_only_done :
    assert property (@(posedge clk) disable iff (checks_off)
        retire[e] |-> busy[e] && entry_done[e]);

    idle_has_no_waiters :
    assert property (@(posedge clk) disable iff (checks_off) !busy[e] |-> refs[e] == '0);
  end

endmodule

bind gdr_mpt_miss gdr_mpt_miss_chk #(
    .ENTRIES(ENTRIES),
    .CLIENTS(CLIENTS),
    .REF_W  (REF_W)
) u_gdr_mpt_miss_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .busy                 (busy),
    .entry_done           (entry_done),
    .refs                 (refs),
    .retire               (retire),
    .alloc_valid          (alloc_valid),
    .alloc_entry          (alloc_entry),
    .attach_valid         (attach_valid),
    .attach_entry         (attach_entry),
    .release_valid        (release_valid),
    .release_entry        (release_entry),
    .dma_mpt_rd_data_valid(dma_mpt_rd_data_valid),
    .return_valid         (return_valid),
    .mpt_dma_rd_req_valid (mpt_dma_rd_req_valid),
    .issue_valid          (issue_valid)
);
