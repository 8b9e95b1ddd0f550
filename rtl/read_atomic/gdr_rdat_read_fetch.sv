// READ response translation and reads

module gdr_rdat_read_fetch
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
#(
    localparam int QUEUE_DEPTH = RDAT_QUEUE_DEPTH,
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int PLAN_DEPTH = RDAT_RECORDS * 2,
    localparam int PLAN_COUNT_W = $clog2(PLAN_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Responses cut by the segmenter
    input  logic                               seg_fetch_work_valid,
    input  gdr_rdat_work_t                     seg_fetch_work,
    output logic           [QUEUE_COUNT_W-1:0] fetch_seg_work_count,

    // Translation
    output logic           read_xlate_req_valid,
    input  logic           read_xlate_req_ready,
    output gdr_xlate_req_t read_xlate_req,
    input  logic           xlate_read_rsp_valid,
    input  gdr_xlate_rsp_t xlate_read_rsp,

    // Failed translation and its record
    output logic                     fetch_record_fail,
    output logic [RDAT_RECORD_W-1:0] fetch_record_fail_index,

    // DMA reads
    output logic         read_dma_rd_req_valid,
    input  logic         read_dma_rd_req_ready,
    output gdr_dma_req_t read_dma_rd_req,

    // Beats of each read, popped at its last beat
    output logic           fetch_fill_plan_valid,
    output gdr_rdat_plan_t fetch_fill_plan,
    input  logic           fill_fetch_plan_end
);

  typedef struct packed {
    logic [RDAT_RECORD_W-1:0] record;
    logic [RDAT_PIECE_W-1:0]  len;
    logic                     first;
  } xlate_wait_t;

  typedef struct packed {
    logic [RDAT_RECORD_W-1:0] record;
    logic [ADDR_W-1:0]        paddr;
    logic [RDAT_PIECE_W-1:0]  len;
    logic                     first;
  } read_work_t;

  logic                               work_valid;
  logic                               work_pop;
  gdr_rdat_work_t                     work;
  logic           [QUEUE_COUNT_W-1:0] work_count;
  logic                               piece_second;
  logic                               xlate_issue;
  xlate_wait_t                        wait_in;
  logic                               wait_valid;
  xlate_wait_t                        wait_head;
  logic           [QUEUE_COUNT_W-1:0] wait_count;
  logic                               xlate_ok;
  logic                               xlate_fail;
  logic           [       ADDR_W-1:0] second_vaddr;
  read_work_t                         read_in;
  logic                               read_valid;
  read_work_t                         read_head;
  logic           [QUEUE_COUNT_W-1:0] read_count;
  logic                               read_issue;
  gdr_rdat_plan_t                     plan_in;
  logic           [ PLAN_COUNT_W-1:0] plan_count;
  logic           [              3:0] queue_in_ready;
  logic           [              3:0] queue_almost_full;
  logic                               unused_bits;

  // Translate each piece, the second one from the next page
  gdr_fifo #(
      .T    (gdr_rdat_work_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_work_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (seg_fetch_work_valid),
      .in_ready   (queue_in_ready[0]),
      .in_data    (seg_fetch_work),
      .out_valid  (work_valid),
      .out_ready  (work_pop),
      .out_data   (work),
      .count      (work_count),
      .almost_full(queue_almost_full[0])
  );

  assign fetch_seg_work_count = work_count;
  assign second_vaddr = {work.vaddr[ADDR_W-1:PAGE_SHIFT] + 1'b1, PAGE_SHIFT'(0)};

  // Every translation in flight has room in the read queue
  assign read_xlate_req_valid = work_valid &&
      ((wait_count + read_count) < QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign xlate_issue = read_xlate_req_valid && read_xlate_req_ready;
  assign work_pop = xlate_issue && (piece_second || !work.two_pieces);

  always_comb begin
    read_xlate_req.vaddr = piece_second ? second_vaddr : work.vaddr;
    read_xlate_req.len = piece_second ? RDAT_PIECE_W'(work.pay_len) - work.first_len :
        work.first_len;
    read_xlate_req.key = work.rkey;
    read_xlate_req.pd = work.pd;
    read_xlate_req.access = ACC_REMOTE_READ;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_second <= 1'b0;
    end else if (xlate_issue) begin
      piece_second <= !piece_second && work.two_pieces;
    end
  end

  always_comb begin
    wait_in.record = work.record;
    wait_in.len = read_xlate_req.len;
    wait_in.first = !piece_second;
  end

  gdr_fifo #(
      .T    (xlate_wait_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_wait_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (xlate_issue),
      .in_ready   (queue_in_ready[1]),
      .in_data    (wait_in),
      .out_valid  (wait_valid),
      .out_ready  (xlate_read_rsp_valid),
      .out_data   (wait_head),
      .count      (wait_count),
      .almost_full(queue_almost_full[1])
  );

  // The read queue has room for every piece waiting on translation
  assign xlate_ok = xlate_read_rsp_valid && (xlate_read_rsp.status == XS_OK);
  assign xlate_fail = xlate_read_rsp_valid && (xlate_read_rsp.status != XS_OK);
  assign fetch_record_fail = xlate_fail;
  assign fetch_record_fail_index = wait_head.record;

  always_comb begin
    read_in.record = wait_head.record;
    read_in.paddr = xlate_read_rsp.paddr;
    read_in.len = wait_head.len;
    read_in.first = wait_head.first;
  end

  gdr_fifo #(
      .T    (read_work_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_read_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (xlate_ok),
      .in_ready   (queue_in_ready[2]),
      .in_data    (read_in),
      .out_valid  (read_valid),
      .out_ready  (read_issue),
      .out_data   (read_head),
      .count      (read_count),
      .almost_full(queue_almost_full[2])
  );

  // Issue each read and note the beats it returns
  assign read_dma_rd_req_valid = read_valid;
  assign read_dma_rd_req.addr = read_head.paddr;
  assign read_dma_rd_req.len = DMA_LEN_W'(read_head.len);
  assign read_issue = read_valid && read_dma_rd_req_ready;

  always_comb begin
    plan_in.record = read_head.record;
    plan_in.beats = RDAT_CELLS_W'((RDAT_PIECE_W'(read_head.paddr[5:0]) + read_head.len +
                                  RDAT_PIECE_W'(BEAT_BYTES - 1)) >> 6);
    plan_in.first = read_head.first;
    plan_in.shift = read_head.paddr[5:0];
  end

  gdr_fifo #(
      .T    (gdr_rdat_plan_t),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (read_issue),
      .in_ready   (queue_in_ready[3]),
      .in_data    (plan_in),
      .out_valid  (fetch_fill_plan_valid),
      .out_ready  (fill_fetch_plan_end),
      .out_data   (fetch_fill_plan),
      .count      (plan_count),
      .almost_full(queue_almost_full[3])
  );

  // Queue pushes are bounded by the checks above, and the checker asserts it
  assign unused_bits = ^{wait_valid, plan_count, queue_in_ready, queue_almost_full};

endmodule
