// READ response output checker

module gdr_rdat_read_out_chk (
    input logic clk,
    input logic rst_n,
    input logic err_push,
    input logic err_in_ready,
    input logic ret_leave,
    input logic ret_last,
    input logic read_table_free_valid
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Every error holds its READ's table entry, so the error queue never refuses one
  error_room :
  assert property (@(posedge clk) disable iff (checks_off) err_push |-> err_in_ready);

  // An error comes only with the READ's last record, which then keeps its entry
  error_at_last :
  assert property (@(posedge clk) disable iff (checks_off) err_push |-> ret_leave && ret_last);

  entry_kept_for_error :
  assert property (@(posedge clk) disable iff (checks_off) err_push |-> !read_table_free_valid);

endmodule

bind gdr_rdat_read_out gdr_rdat_read_out_chk u_gdr_rdat_read_out_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .err_push             (err_push),
    .err_in_ready         (err_in_ready),
    .ret_leave            (ret_leave),
    .ret_last             (ret.last),
    .read_table_free_valid(read_table_free_valid)
);
