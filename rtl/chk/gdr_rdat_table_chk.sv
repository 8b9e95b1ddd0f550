// Response entry table checker

module gdr_rdat_table_chk
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [RDAT_ENTRIES-1:0] busy,
    input logic [RDAT_ENTRIES-1:0] held,
    input logic [RDAT_ENTRIES-1:0] dead,
    input logic [RDAT_ENTRIES-1:0] free_mask,
    input logic                    alloc,
    input logic                    run_push,
    input logic [RDAT_COUNT_W-1:0] run_count,
    input logic                    read_table_free_valid,
    input logic [RDAT_ENTRY_W-1:0] read_table_free_entry,
    input logic                    atomic_table_free_valid,
    input logic [RDAT_ENTRY_W-1:0] atomic_table_free_entry
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Held and flushed entries are entries in use
  held_is_busy :
  assert property (@(posedge clk) disable iff (checks_off) (held & ~busy) == '0);

  dead_is_busy :
  assert property (@(posedge clk) disable iff (checks_off) (dead & ~busy) == '0);

  // Only entries in use are returned, and never twice in one cycle
  free_of_busy :
  assert property (@(posedge clk) disable iff (checks_off) (free_mask & ~busy) == '0);

  engines_free_distinct :
  assert property (@(posedge clk) disable iff (checks_off)
      read_table_free_valid && atomic_table_free_valid |->
      read_table_free_entry != atomic_table_free_entry);

  // The run queue holds each entry at most once
  run_queue_fits :
  assert property (@(posedge clk) disable iff (checks_off)
      run_push |-> run_count < RDAT_COUNT_W'(RDAT_ENTRIES));

  alloc_has_room :
  assert property (@(posedge clk) disable iff (checks_off) alloc |-> busy != '1);

endmodule

bind gdr_rdat_table gdr_rdat_table_chk u_gdr_rdat_table_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .busy                   (busy),
    .held                   (held),
    .dead                   (dead),
    .free_mask              (free_mask),
    .alloc                  (alloc),
    .run_push               (run_push),
    .run_count              (run_count),
    .read_table_free_valid  (read_table_free_valid),
    .read_table_free_entry  (read_table_free_entry),
    .atomic_table_free_valid(atomic_table_free_valid),
    .atomic_table_free_entry(atomic_table_free_entry)
);
