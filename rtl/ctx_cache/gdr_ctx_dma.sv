// Context fill and write-back engine

module gdr_ctx_dma
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ADDR_W-1:0] regs_ctx_qpc_base,

    // Line reads wanted by the miss entries
    input  logic [MISS_ENTRIES-1:0]            rd_want,
    input  logic [MISS_ENTRIES-1:0]            rd_whole,
    input  logic [MISS_ENTRIES-1:0][QPN_W-1:0] rd_qpn,
    output logic                               rd_issue,
    output logic [      MISS_W-1:0]            rd_issue_miss,
    output logic                               rd_done,
    output logic [      MISS_W-1:0]            rd_done_miss,
    output logic                               rd_done_err,

    // Line writes wanted by the miss entries
    input  logic [MISS_ENTRIES-1:0]            wr_want,
    input  logic [MISS_ENTRIES-1:0][QPN_W-1:0] wr_qpn,
    output logic                               wr_issue,
    output logic [      MISS_W-1:0]            wr_issue_miss,
    output logic                               wr_done,
    output logic [      MISS_W-1:0]            wr_done_miss,
    output logic                               wr_done_err,

    // Fill buffers, read by the pipelines
    input  logic              a_fill_rd_en,
    input  logic [MISS_W-1:0] a_fill_rd_miss,
    output logic [ CFG_W-1:0] a_fill_cfg,
    output logic [ RSP_W-1:0] a_fill_rsp,
    output logic [ REC_W-1:0] a_fill_rec,
    input  logic              b_fill_rd_en,
    input  logic [MISS_W-1:0] b_fill_rd_miss,
    output logic [ CFG_W-1:0] b_fill_cfg,
    output logic [ REQ_W-1:0] b_fill_req,

    // Write-back buffers, written by the pipelines
    input logic              a_wb_wr_en,
    input logic [MISS_W-1:0] a_wb_wr_miss,
    input logic [ RSP_W-1:0] a_wb_wr_data,
    input logic [ REC_W-1:0] a_wb_wr_rec,
    input logic              b_wb_wr_en,
    input logic [MISS_W-1:0] b_wb_wr_miss,
    input logic [ REQ_W-1:0] b_wb_wr_data,

    // DMA client
    output logic           ctx_dma_rd_req_valid,
    input  logic           ctx_dma_rd_req_ready,
    output gdr_dma_req_t   ctx_dma_rd_req,
    input  logic           dma_ctx_rd_data_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // beats are counted, so last is not needed
    input  gdr_dma_rdata_t dma_ctx_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           ctx_dma_wr_req_valid,
    input  logic           ctx_dma_wr_req_ready,
    output gdr_dma_req_t   ctx_dma_wr_req,
    output logic           ctx_dma_wr_data_valid,
    input  logic           ctx_dma_wr_data_ready,
    output gdr_dma_wdata_t ctx_dma_wr_data,
    input  logic           dma_ctx_wr_done_valid,
    input  logic           dma_ctx_wr_done_err
);

  localparam int LINE_SHIFT = $clog2(LINE_BYTES);
  localparam int BEAT_W = 3;
  localparam int REQ_LANES = REQ_W / 8;
  localparam int DATA_FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(DATA_FIFO_DEPTH + 1);
  localparam int SEQ_DEPTH = 4;
  localparam int SEQ_COUNT_W = $clog2(SEQ_DEPTH + 1);
  // A fill reads CFG, RSP, REQ and REC, and a write-back writes all but CFG
  localparam int FILL_BEATS = 5;
  localparam int WRITEBACK_BEATS = 4;
  localparam logic [DMA_LEN_W-1:0] LINE_LEN = DMA_LEN_W'(FILL_BEATS * BEAT_BYTES);
  localparam logic [DMA_LEN_W-1:0] CFG_LEN = DMA_LEN_W'(BEAT_BYTES);
  localparam logic [DMA_LEN_W-1:0] WRITEBACK_LEN = DMA_LEN_W'(WRITEBACK_BEATS * BEAT_BYTES);
  localparam logic [ADDR_W-1:0] RSP_OFFSET = ADDR_W'(BEAT_BYTES);

  typedef struct packed {
    logic [MISS_W-1:0] miss;
    logic              whole;
  } read_tag_t;

  function automatic logic [ADDR_W-1:0] line_addr(logic [ADDR_W-1:0] base, logic [QPN_W-1:0] qpn);
    return base + (ADDR_W'(qpn) << LINE_SHIFT);
  endfunction

  // ---------------------------------------------------------------- reads

  logic rd_slot_free;
  logic rd_pick_valid;
  logic [MISS_W-1:0] rd_pick;
  logic rd_tags_ready;
  read_tag_t rd_tag_in;
  read_tag_t rd_tag_head;
  logic [BEAT_W-1:0] rd_beat;
  logic rd_err_acc;
  logic rd_last_beat;

  assign rd_slot_free = !ctx_dma_rd_req_valid || ctx_dma_rd_req_ready;
  assign rd_issue = rd_slot_free && rd_pick_valid && rd_tags_ready;
  assign rd_issue_miss = rd_pick;

  gdr_rr_arb #(
      .N(MISS_ENTRIES)
  ) u_rd_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rd_want),
      .grant_en   (rd_issue),
      .grant_valid(rd_pick_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // the index is enough
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(rd_pick)
  );

  // Read request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_dma_rd_req_valid <= 1'b0;
    end else if (rd_slot_free) begin
      ctx_dma_rd_req_valid <= rd_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      ctx_dma_rd_req.addr <= line_addr(regs_ctx_qpc_base, rd_qpn[rd_pick]);
      ctx_dma_rd_req.len  <= rd_whole[rd_pick] ? LINE_LEN : CFG_LEN;
    end
  end

  // Owners of the reads in flight, in request order
  assign rd_tag_in.miss  = rd_pick;
  assign rd_tag_in.whole = rd_whole[rd_pick];

  gdr_fifo #(
      .T    (read_tag_t),
      .DEPTH(MISS_ENTRIES)
  ) u_rd_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (rd_issue),
      .in_ready   (rd_tags_ready),
      .in_data    (rd_tag_in),
      /* verilator lint_off PINCONNECTEMPTY */  // data arrives only for requests made
      .out_valid  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_ready  (dma_ctx_rd_data_valid && rd_last_beat),
      .out_data   (rd_tag_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count      (),
      .almost_full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rd_last_beat = !rd_tag_head.whole || (rd_beat == BEAT_W'(FILL_BEATS - 1));

  // Beat counter and error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat <= '0;
      rd_err_acc <= 1'b0;
    end else if (dma_ctx_rd_data_valid) begin
      rd_beat <= rd_last_beat ? '0 : rd_beat + 1'b1;
      rd_err_acc <= rd_last_beat ? 1'b0 : (rd_err_acc || dma_ctx_rd_data.err);
    end
  end

  assign rd_done = dma_ctx_rd_data_valid && rd_last_beat;
  assign rd_done_miss = rd_tag_head.miss;
  assign rd_done_err = rd_err_acc || dma_ctx_rd_data.err;

  // Fill buffers, one line per miss entry
  logic [CFG_W-1:0] a_fill_cfg_raw;
  logic [CFG_W-1:0] b_fill_cfg_raw;
  logic [RSP_W-1:0] a_fill_rsp_raw;
  logic [REC_W-1:0] a_fill_rec_raw;
  logic [REQ_W-1:0] b_fill_req_raw;
  logic [MISS_ENTRIES-1:0] fill_failed;
  logic a_fill_zero;
  logic b_fill_zero;
  logic fill_cfg_wr;
  logic fill_rsp_wr;
  logic fill_req_wr;
  logic fill_rec_wr;
  logic [REQ_LANES-1:0] fill_req_strb;

  assign fill_cfg_wr = dma_ctx_rd_data_valid && (rd_beat == BEAT_W'(0));
  assign fill_rsp_wr = dma_ctx_rd_data_valid && (rd_beat == BEAT_W'(1));
  assign fill_req_wr = dma_ctx_rd_data_valid &&
      ((rd_beat == BEAT_W'(2)) || (rd_beat == BEAT_W'(3)));
  assign fill_rec_wr = dma_ctx_rd_data_valid && (rd_beat == BEAT_W'(4));
  assign fill_req_strb = rd_beat[0] ? {{(REQ_LANES / 2) {1'b1}}, {(REQ_LANES / 2) {1'b0}}} :
      {{(REQ_LANES / 2) {1'b0}}, {(REQ_LANES / 2) {1'b1}}};

  gdr_ram_1r1w #(
      .DEPTH(MISS_ENTRIES),
      .WIDTH(CFG_W)
  ) u_fill_cfg_a (
      .clk    (clk),
      .wr_en  (fill_cfg_wr),
      .wr_addr(rd_tag_head.miss),
      .wr_data(dma_ctx_rd_data.data),
      .wr_strb(1'b1),
      .rd_en  (a_fill_rd_en),
      .rd_addr(a_fill_rd_miss),
      .rd_data(a_fill_cfg_raw)
  );

  gdr_ram_1r1w #(
      .DEPTH(MISS_ENTRIES),
      .WIDTH(CFG_W)
  ) u_fill_cfg_b (
      .clk    (clk),
      .wr_en  (fill_cfg_wr),
      .wr_addr(rd_tag_head.miss),
      .wr_data(dma_ctx_rd_data.data),
      .wr_strb(1'b1),
      .rd_en  (b_fill_rd_en),
      .rd_addr(b_fill_rd_miss),
      .rd_data(b_fill_cfg_raw)
  );

  gdr_ram_1r1w #(
      .DEPTH(MISS_ENTRIES),
      .WIDTH(RSP_W)
  ) u_fill_rsp (
      .clk    (clk),
      .wr_en  (fill_rsp_wr),
      .wr_addr(rd_tag_head.miss),
      .wr_data(dma_ctx_rd_data.data),
      .wr_strb(1'b1),
      .rd_en  (a_fill_rd_en),
      .rd_addr(a_fill_rd_miss),
      .rd_data(a_fill_rsp_raw)
  );

  gdr_ram_1r1w #(
      .DEPTH(MISS_ENTRIES),
      .WIDTH(REC_W)
  ) u_fill_rec (
      .clk    (clk),
      .wr_en  (fill_rec_wr),
      .wr_addr(rd_tag_head.miss),
      .wr_data(dma_ctx_rd_data.data),
      .wr_strb(1'b1),
      .rd_en  (a_fill_rd_en),
      .rd_addr(a_fill_rd_miss),
      .rd_data(a_fill_rec_raw)
  );

  gdr_ram_1r1w #(
      .DEPTH  (MISS_ENTRIES),
      .WIDTH  (REQ_W),
      .BYTE_EN(1'b1)
  ) u_fill_req (
      .clk    (clk),
      .wr_en  (fill_req_wr),
      .wr_addr(rd_tag_head.miss),
      .wr_data({dma_ctx_rd_data.data, dma_ctx_rd_data.data}),
      .wr_strb(fill_req_strb),
      .rd_en  (b_fill_rd_en),
      .rd_addr(b_fill_rd_miss),
      .rd_data(b_fill_req_raw)
  );

  // Give a failed read's line as zeros, so its CFG reads RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_failed <= '0;
      a_fill_zero <= 1'b0;
      b_fill_zero <= 1'b0;
    end else begin
      if (rd_done) fill_failed[rd_done_miss] <= rd_done_err;
      if (a_fill_rd_en) a_fill_zero <= fill_failed[a_fill_rd_miss];
      if (b_fill_rd_en) b_fill_zero <= fill_failed[b_fill_rd_miss];
    end
  end

  assign a_fill_cfg = a_fill_zero ? '0 : a_fill_cfg_raw;
  assign a_fill_rsp = a_fill_zero ? '0 : a_fill_rsp_raw;
  assign a_fill_rec = a_fill_zero ? '0 : a_fill_rec_raw;
  assign b_fill_cfg = b_fill_zero ? '0 : b_fill_cfg_raw;
  assign b_fill_req = b_fill_zero ? '0 : b_fill_req_raw;

  // --------------------------------------------------------------- writes

  logic wr_slot_free;
  logic wr_pick_valid;
  logic [MISS_W-1:0] wr_pick;
  logic wr_seq_room;
  logic [SEQ_COUNT_W-1:0] wr_seq_count;
  logic [MISS_W-1:0] wr_req_miss;
  logic wr_done_ready;
  logic seq_valid;
  logic [MISS_W-1:0] seq_miss;
  logic [BEAT_W-1:0] seq_beat;
  logic seq_read;
  logic seq_last;
  logic seq_read_q;
  logic seq_last_q;
  logic [BEAT_W-1:0] seq_beat_q;
  logic [RSP_W-1:0] wb_rsp_rd;
  logic [REQ_W-1:0] wb_req_rd;
  logic [REC_W-1:0] wb_rec_rd;
  gdr_dma_wdata_t wdata_in;
  logic [FIFO_COUNT_W-1:0] wdata_count;
  logic [MISS_W-1:0] done_miss_head;

  assign wr_slot_free = !ctx_dma_wr_req_valid || ctx_dma_wr_req_ready;
  assign wr_seq_room = wr_seq_count <= SEQ_COUNT_W'(SEQ_DEPTH - 2);
  assign wr_issue = wr_slot_free && wr_pick_valid && wr_seq_room && wr_done_ready;
  assign wr_issue_miss = wr_pick;

  gdr_rr_arb #(
      .N(MISS_ENTRIES)
  ) u_wr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (wr_want),
      .grant_en   (wr_issue),
      .grant_valid(wr_pick_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // the index is enough
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(wr_pick)
  );

  // Write request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_dma_wr_req_valid <= 1'b0;
    end else if (wr_slot_free) begin
      ctx_dma_wr_req_valid <= wr_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_issue) begin
      ctx_dma_wr_req.addr <= line_addr(regs_ctx_qpc_base, wr_qpn[wr_pick]) + RSP_OFFSET;
      ctx_dma_wr_req.len <= WRITEBACK_LEN;
      wr_req_miss <= wr_pick;
    end
  end

  // Lines whose request was taken and whose data beats are still to be sent
  gdr_fifo #(
      .WIDTH(MISS_W),
      .DEPTH(SEQ_DEPTH)
  ) u_wr_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (ctx_dma_wr_req_valid && ctx_dma_wr_req_ready),
      /* verilator lint_off PINCONNECTEMPTY */  // room is counted before every request
      .in_ready   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data    (wr_req_miss),
      .out_valid  (seq_valid),
      .out_ready  (seq_read && seq_last),
      .out_data   (seq_miss),
      .count      (wr_seq_count),
      /* verilator lint_off PINCONNECTEMPTY */  // no early warning needed
      .almost_full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Lines waiting for their write response
  gdr_fifo #(
      .WIDTH(MISS_W),
      .DEPTH(MISS_ENTRIES)
  ) u_wr_done (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (wr_issue),
      .in_ready   (wr_done_ready),
      .in_data    (wr_pick),
      /* verilator lint_off PINCONNECTEMPTY */  // responses come only for writes made
      .out_valid  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_ready  (dma_ctx_wr_done_valid),
      .out_data   (done_miss_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count      (),
      .almost_full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign wr_done = dma_ctx_wr_done_valid;
  assign wr_done_miss = done_miss_head;
  assign wr_done_err = dma_ctx_wr_done_err;

  // Read the buffered beats while the data FIFO has room for them
  assign seq_last = (seq_beat == BEAT_W'(WRITEBACK_BEATS - 1));
  assign seq_read = seq_valid &&
      ({1'b0, wdata_count} + (FIFO_COUNT_W + 1)'(seq_read_q) < (FIFO_COUNT_W + 1)'(DATA_FIFO_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_beat   <= '0;
      seq_read_q <= 1'b0;
      seq_last_q <= 1'b0;
      seq_beat_q <= '0;
    end else begin
      if (seq_read) seq_beat <= seq_last ? '0 : seq_beat + 1'b1;
      seq_read_q <= seq_read;
      seq_last_q <= seq_last;
      seq_beat_q <= seq_beat;
    end
  end

  gdr_ram_1r1w #(
      .DEPTH(MISS_ENTRIES),
      .WIDTH(RSP_W)
  ) u_wb_rsp (
      .clk    (clk),
      .wr_en  (a_wb_wr_en),
      .wr_addr(a_wb_wr_miss),
      .wr_data(a_wb_wr_data),
      .wr_strb(1'b1),
      .rd_en  (seq_read && (seq_beat == BEAT_W'(0))),
      .rd_addr(seq_miss),
      .rd_data(wb_rsp_rd)
  );

  gdr_ram_1r1w #(
      .DEPTH(MISS_ENTRIES),
      .WIDTH(REC_W)
  ) u_wb_rec (
      .clk    (clk),
      .wr_en  (a_wb_wr_en),
      .wr_addr(a_wb_wr_miss),
      .wr_data(a_wb_wr_rec),
      .wr_strb(1'b1),
      .rd_en  (seq_read && (seq_beat == BEAT_W'(3))),
      .rd_addr(seq_miss),
      .rd_data(wb_rec_rd)
  );

  gdr_ram_1r1w #(
      .DEPTH(MISS_ENTRIES),
      .WIDTH(REQ_W)
  ) u_wb_req (
      .clk    (clk),
      .wr_en  (b_wb_wr_en),
      .wr_addr(b_wb_wr_miss),
      .wr_data(b_wb_wr_data),
      .wr_strb(1'b1),
      .rd_en  (seq_read && ((seq_beat == BEAT_W'(1)) || (seq_beat == BEAT_W'(2)))),
      .rd_addr(seq_miss),
      .rd_data(wb_req_rd)
  );

  // Beats 1 to 4 of the line
  always_comb begin
    unique case (seq_beat_q)
      BEAT_W'(0): wdata_in.data = wb_rsp_rd;
      BEAT_W'(1): wdata_in.data = wb_req_rd[DATA_W-1:0];
      BEAT_W'(2): wdata_in.data = wb_req_rd[REQ_W-1:DATA_W];
      default:    wdata_in.data = wb_rec_rd;
    endcase
    wdata_in.strb = '1;
    wdata_in.last = seq_last_q;
  end

  gdr_fifo #(
      .T    (gdr_dma_wdata_t),
      .DEPTH(DATA_FIFO_DEPTH)
  ) u_wdata (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (seq_read_q),
      /* verilator lint_off PINCONNECTEMPTY */  // room is counted before every push
      .in_ready   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data    (wdata_in),
      .out_valid  (ctx_dma_wr_data_valid),
      .out_ready  (ctx_dma_wr_data_ready),
      .out_data   (ctx_dma_wr_data),
      .count      (wdata_count),
      /* verilator lint_off PINCONNECTEMPTY */  // no early warning needed
      .almost_full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
