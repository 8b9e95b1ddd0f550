// READ response retire and output

module gdr_rdat_read_out
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
#(
    localparam int OUT_DEPTH   = 4,
    localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Record leaving the ring, and its static part a cycle later
    input  logic                read_out_retire_valid,
    input  gdr_rdat_retire_t    read_out_retire,
    output logic                out_read_retire_ready,
    input  gdr_rdat_resp_info_t read_out_info,

    // Entries of flushed QPs, and flushes of queued responses
    input logic [RDAT_ENTRIES-1:0] table_entry_dead,
    input logic                    rspseq_rdat_flush_valid,
    input logic [       QPN_W-1:0] rspseq_rdat_flush_qpn,

    // Entry freed with its last record
    output logic                    read_table_free_valid,
    output logic [RDAT_ENTRY_W-1:0] read_table_free_entry,

    // Links written by the fill, and cells of dropped responses back to the buffer
    input  logic              read_txbuf_link_valid,
    input  logic [CELL_W-1:0] read_txbuf_link_cell,
    input  logic [CELL_W-1:0] read_txbuf_link_next,
    output logic              read_txbuf_free_valid,
    input  logic              txbuf_read_free_ready,
    output logic [CELL_W-1:0] read_txbuf_free_cell,

    // Responses, and errors for pipeline A
    output logic            read_desc_valid,
    input  logic            read_desc_ready,
    output gdr_tx_desc_t    read_desc,
    output logic            read_err_valid,
    input  logic            read_err_ready,
    output gdr_rdat_event_t read_err
);

  logic                                ret_valid;
  gdr_rdat_retire_t                    ret;
  logic                                ret_drop;
  logic                                ret_leave;
  logic                                ret_room;
  logic                                desc_push;
  gdr_tx_desc_t                        desc_in;
  logic             [ OUT_COUNT_W-1:0] desc_count;
  logic                                err_push;
  gdr_rdat_event_t                     err_in;
  logic             [RDAT_COUNT_W-1:0] err_count;
  logic                                read_failed_q;
  logic             [             7:0] read_status_q;
  logic                                read_failed;
  logic                                chain_push;
  logic                                desc_drop_valid;
  logic                                desc_drop_ready;
  gdr_tx_desc_t                        desc_drop;
  logic                                chain_free_push;
  logic             [      CELL_W-1:0] chain_free_head;
  logic             [RDAT_CELLS_W-1:0] chain_free_cells;
  logic             [ OUT_COUNT_W-1:0] chain_count;
  logic                                chain_free_ready;
  logic                                err_in_ready;
  logic                                err_almost_full;
  logic                                unused_bits;

  // Hold the retiring record
  assign out_read_retire_ready = !ret_valid || ret_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
    end else if (read_out_retire_valid) begin
      ret_valid <= 1'b1;
    end else if (ret_leave) begin
      ret_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_out_retire_valid) ret <= read_out_retire;
  end

  // Keep the static part, which the RAM gives only in the cycle after the
  // retire, for as long as the record waits here
  logic                info_fresh_q;
  gdr_rdat_resp_info_t info_q;
  gdr_rdat_resp_info_t info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_fresh_q <= 1'b0;
    end else begin
      info_fresh_q <= read_out_retire_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (info_fresh_q) info_q <= read_out_info;
  end

  assign info = info_fresh_q ? read_out_info : info_q;

  // Send a whole response, or free the cells of a failed or flushed one
  assign ret_drop = ret.failed || table_entry_dead[ret.entry] || ret.marker;
  assign ret_room = (desc_count < OUT_COUNT_W'(OUT_DEPTH)) &&
      (chain_count < OUT_COUNT_W'(OUT_DEPTH));
  assign ret_leave = ret_valid && ret_room;
  assign desc_push = ret_leave && !ret_drop;
  assign chain_push = ret_leave && ret_drop && (ret.written != '0);

  // Report a failed READ once, with its last record, and keep its table
  // entry until pipeline A takes the error. One error per entry leaves the
  // error queue room for every entry, so retiring never waits for pipeline
  // A, which may itself wait for placement.
  assign read_failed = ret.failed || read_failed_q;
  assign err_push = ret_leave && ret.last && read_failed && !table_entry_dead[ret.entry];
  assign read_table_free_valid = ret_leave && ret.last && !err_push;
  assign read_table_free_entry = ret.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_failed_q <= 1'b0;
    end else if (ret_leave) begin
      read_failed_q <= !ret.last && read_failed;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_leave && ret.failed && !read_failed_q) read_status_q <= ret.status;
  end

  always_comb begin
    desc_in = '0;
    desc_in.tx_class = TXC_RESP;
    desc_in.qpn = info.qpn;
    desc_in.opcode = OP_READ_RESP;
    desc_in.psn = info.psn;
    desc_in.peer = info.peer;
    desc_in.ext.read_resp.tag = info.tag;
    desc_in.ext.read_resp.offset = info.offset;
    desc_in.pay_len = info.pay_len;
    desc_in.head_cell = ret.head;
    err_in.failed = 1'b1;
    err_in.entry = ret.entry;
    err_in.qpn = info.qpn;
    err_in.psn = info.psn;
    err_in.status = read_failed_q ? read_status_q : ret.status;
    err_in.value = '0;
  end

  // Responses wait here, and those of a QP flushed meanwhile are dropped
  gdr_rdat_resp_q #(
      .DEPTH(OUT_DEPTH)
  ) u_desc_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (desc_push),
      .push_desc  (desc_in),
      .count      (desc_count),
      .flush_valid(rspseq_rdat_flush_valid),
      .flush_qpn  (rspseq_rdat_flush_qpn),
      .out_valid  (read_desc_valid),
      .out_ready  (read_desc_ready),
      .out_desc   (read_desc),
      .drop_valid (desc_drop_valid),
      .drop_ready (desc_drop_ready),
      .drop_desc  (desc_drop)
  );

  // Free the cells of a dropped response when the retire stage frees none
  assign desc_drop_ready = !chain_push && (chain_count < OUT_COUNT_W'(OUT_DEPTH));
  assign chain_free_push = chain_push || (desc_drop_valid && desc_drop_ready);
  assign chain_free_head = chain_push ? ret.head : desc_drop.head_cell;
  assign chain_free_cells = chain_push ? ret.written :
      RDAT_CELLS_W'((desc_drop.pay_len + PLEN_W'(BEAT_BYTES - 1)) >> 6);

  gdr_fifo #(
      .T    (gdr_rdat_event_t),
      .DEPTH(RDAT_ENTRIES)
  ) u_err_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (err_push),
      .in_ready   (err_in_ready),
      .in_data    (err_in),
      .out_valid  (read_err_valid),
      .out_ready  (read_err_ready),
      .out_data   (read_err),
      .count      (err_count),
      .almost_full(err_almost_full)
  );

  gdr_cell_chain_free #(
      .DEPTH  (OUT_DEPTH),
      .CELLS_W(RDAT_CELLS_W)
  ) u_chain_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .chain_push (chain_free_push),
      .chain_head (chain_free_head),
      .chain_cells(chain_free_cells),
      .chain_ready(chain_free_ready),
      .chain_count(chain_count),
      .link_valid (read_txbuf_link_valid),
      .link_cell  (read_txbuf_link_cell),
      .link_next  (read_txbuf_link_next),
      .free_valid (read_txbuf_free_valid),
      .free_ready (txbuf_read_free_ready),
      .free_cell  (read_txbuf_free_cell)
  );

  // Queue pushes are bounded by ret_room
  assign unused_bits = ^{chain_free_ready, desc_drop, err_in_ready, err_almost_full, err_count};

endmodule
