// Transmit job front end: translation and payload reads

module gdr_sched_tx_front
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_read_req_pkg::*;
#(
    parameter  int NEW_DEPTH   = 16,
    parameter  int WORK_DEPTH  = 4,
    parameter  int XLATE_DEPTH = 16,
    localparam int NEW_COUNT_W = $clog2(NEW_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // New jobs with their WQE, no ready: each has a place reserved when its send issued
    input  logic                       buf_tx_job_valid,
    input  job_wqe_t                   buf_tx_job,
    output logic     [NEW_COUNT_W-1:0] front_new_count,

    // Retransmission jobs with their re-read WQE
    input  logic     fetch_tx_job_valid,
    output logic     fetch_tx_job_ready,
    input  job_wqe_t fetch_tx_job,

    // Order of the jobs as they were made
    input  logic order_front_read_first,
    input  logic order_front_new_held,
    output logic front_order_new_take,
    output logic front_order_read_take,

    // Fast inline path into the fill stage
    output logic                 front_fill_fast_valid,
    input  logic                 fill_front_fast_ready,
    output gdr_tx_desc_t         front_fill_fast_desc,
    output logic         [255:0] front_fill_fast_payload,

    // Records in job order
    input  logic                      fill_front_rec_space,
    input  logic                      fill_front_empty,
    input  logic       [TX_REC_W-1:0] fill_front_rec_index,
    output logic                      front_fill_rec_valid,
    output tx_rec_t                   front_fill_rec,
    input  logic                      fill_front_inline_space,
    output logic                      front_fill_inline_valid,
    output tx_inline_t                front_fill_inline,

    // Local target of a new READ or atomic request, registered
    output logic        sched_rdreq_target_valid,
    output ort_target_t sched_rdreq_target,

    // Translation and reads
    input  logic      [        12:0] fill_front_cells_avail,
    output logic      [         6:0] front_fill_reserve,
    output logic                     front_fill_piece_err_valid,
    output logic      [TX_REC_W-1:0] front_fill_piece_err_index,
    input  logic                     fill_front_piece_space,
    output logic                     front_fill_piece_valid,
    output tx_piece_t                front_fill_piece,

    // Translation client
    output logic           sched_mpt_xlate_req_valid,
    input  logic           sched_mpt_xlate_req_ready,
    output gdr_xlate_req_t sched_mpt_xlate_req,
    input  logic           mpt_sched_xlate_rsp_valid,
    input  gdr_xlate_rsp_t mpt_sched_xlate_rsp,

    // Payload read client
    output logic         sched_dma_txpay_rd_req_valid,
    input  logic         sched_dma_txpay_rd_req_ready,
    output gdr_dma_req_t sched_dma_txpay_rd_req
);

  // FIFO status not needed here, the pushes are bounded by credits
  logic new_q_in_ready;
  logic new_q_almost_full;
  logic work_q_in_ready;
  logic work_q_almost_full;
  logic wait_q_in_ready;
  logic wait_q_almost_full;
  logic rsp_q_in_ready;
  logic rsp_q_almost_full;
  logic unused_fifo_status;

  localparam int WORK_COUNT_W = $clog2(WORK_DEPTH + 1);
  localparam int XLATE_COUNT_W = $clog2(XLATE_DEPTH + 1);
  localparam int PAGE = 4096;
  localparam int LOW_W = 32;

  // Translation work of one record
  typedef struct packed {
    logic [TX_REC_W-1:0] index;
    logic [ADDR_W-1:0]   vaddr;
    logic [PLEN_W-1:0]   len_first;
    logic [PLEN_W-1:0]   len_second;
    logic                two;
    logic [KEY_W-1:0]    key;
    logic [PD_W-1:0]     pd;
    logic [6:0]          cells;
  } work_t;

  // Translation in flight, one per piece
  typedef struct packed {
    logic [TX_REC_W-1:0] index;
    logic                first;
    logic                last;
    logic [PLEN_W-1:0]   len;
    logic [5:0]          shift;
    logic [5:0]          offset;  // first byte of the piece in its beat
    logic [6:0]          cells;
  } wait_t;

  // Input
  logic                               new_valid;
  logic                               new_ready;
  job_wqe_t                           new_job;
  logic                               pick_retx;
  logic                               new_go;
  logic                               l0_valid;
  job_wqe_t                           l0;
  logic                               l0_inline;
  logic                               l0_fast;
  logic                               l0_take;

  // Low halves of the address sums
  logic           [          LOW_W:0] vaddr_low_s0;
  logic           [          LOW_W:0] raddr_low_s0;
  logic                               l1_valid;
  job_wqe_t                           l1;
  logic           [          LOW_W:0] vaddr_low_s1;
  logic           [          LOW_W:0] raddr_low_s1;
  logic                               l1_advance;
  logic           [       ADDR_W-1:0] vaddr_s1;
  logic           [       ADDR_W-1:0] raddr_s1;
  logic                               l1_inline;
  logic           [       PLEN_W-1:0] page_room_s1;
  logic                               two_s1;
  logic           [              1:0] pieces_s1;
  logic           [              6:0] cells_s1;
  tx_rec_t                            rec_s1;
  work_t                              work_in;

  // Translation
  logic                               work_valid;
  logic                               work_pop;
  work_t                              work;
  logic           [ WORK_COUNT_W-1:0] work_count;
  logic                               second_piece;
  logic                               xlate_load;
  wait_t                              wait_in;
  logic                               wait_valid;
  logic                               wait_pop;
  wait_t                              wait_head;
  logic           [XLATE_COUNT_W-1:0] wait_count;
  logic                               rsp_valid;
  gdr_xlate_rsp_t                     rsp_head;
  logic           [XLATE_COUNT_W-1:0] rsp_count;
  logic                               record_failed;
  logic                               piece_ok;
  logic                               reserve_ok;
  logic                               read_load;
  logic           [              6:0] beats;
  logic                               unused_bits;

  gdr_fifo #(
      .T    (job_wqe_t),
      .DEPTH(NEW_DEPTH)
  ) u_new_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (buf_tx_job_valid),
      .in_ready   (new_q_in_ready),
      .in_data    (buf_tx_job),
      .out_valid  (new_valid),
      .out_ready  (new_ready),
      .out_data   (new_job),
      .count      (front_new_count),
      .almost_full(new_q_almost_full)
  );

  // Take jobs of a QP in the order they were made. A re-read job goes first when it is older
  // than every new packet still on its way or the new packet at the head is held, and a new
  // packet waits behind an older re-read job or held place of its QP.
  assign pick_retx = fetch_tx_job_valid && order_front_read_first;
  assign new_go = new_valid && !order_front_new_held;
  assign l0_valid = pick_retx || new_go;
  assign l0 = pick_retx ? fetch_tx_job : new_job;
  assign l0_inline = l0.wqe.inline_data && !l0.wqe_err && (l0.job.pay_len != '0);

  // An inline packet with nothing ahead of it skips the read pipeline
  assign l0_fast = l0_valid && !pick_retx && l0_inline && !l1_valid && fill_front_empty &&
      !work_valid && !wait_valid;
  assign front_fill_fast_valid = l0_fast;
  assign l0_take = (l0_fast && fill_front_fast_ready) || (l0_valid && (!l1_valid || l1_advance));
  assign fetch_tx_job_ready = l0_take && pick_retx;
  assign new_ready = l0_take && !pick_retx;
  assign front_order_new_take = new_ready;
  assign front_order_read_take = fetch_tx_job_ready;

  assign vaddr_low_s0 = {1'b0, l0.wqe.laddr[LOW_W-1:0]} + {1'b0, l0.job.msg_offset};
  assign raddr_low_s0 = {1'b0, l0.wqe.raddr[LOW_W-1:0]} + {1'b0, l0.job.msg_offset};

  // Descriptor of a job, payload address still to come
  /* verilator lint_off UNUSEDSIGNAL */  // the WQE error flag and the local fields stay behind
  function automatic gdr_tx_desc_t build_desc(job_wqe_t j, logic [ADDR_W-1:0] raddr);
    gdr_tx_desc_t d;
    d = '0;
    d.tx_class = (j.job.retx || j.rd.rereq) ? TXC_RETX : TXC_NEW;
    d.qpn = j.job.qpn;
    d.opcode = j.job.opcode;
    d.ack_req = j.job.ack_req;
    d.solicited = j.job.solicited;
    d.psn = j.job.psn;
    d.oldest_psn = j.job.oldest_psn;
    d.peer = j.job.peer;
    d.ext.write.raddr = raddr;
    d.ext.write.rkey = j.wqe.rkey;
    d.ext.write.msg_len = j.wqe.len;
    d.ext.write.imm = j.wqe.imm;
    if (gdr_op_is_send(j.job.opcode)) begin
      d.ext = '0;
      d.ext.send.ssn = j.wqe.ssn;
      d.ext.send.offset = j.job.msg_offset;
      d.ext.send.imm = j.wqe.imm;
    end
    d.pay_len = j.job.pay_len;
    if (j.rd.valid && (j.job.opcode == OP_READ_REQ)) begin
      d.ext = '0;
      d.ext.read_req.raddr = raddr;
      d.ext.read_req.rkey = j.wqe.rkey;
      d.ext.read_req.len = j.rd.len;
      d.ext.read_req.tag = j.rd.tag;
      d.ext.read_req.offset = j.rd.offset;
    end else if (j.rd.valid) begin
      d.ext.atomic.raddr = j.wqe.raddr;
      d.ext.atomic.rkey = j.wqe.rkey;
      d.ext.atomic.tag = j.rd.tag;
      d.ext.atomic.swap_add = j.wqe.swap_add;
      d.ext.atomic.compare = j.wqe.compare;
    end
    return d;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The fast path is a whole inline message, so its remote address needs no offset
  assign front_fill_fast_desc = build_desc(l0, l0.wqe.raddr);
  assign front_fill_fast_payload = l0.wqe[DATA_W-1:DATA_W-INLINE_BYTES*8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid <= 1'b0;
    end else if (!l1_valid || l1_advance) begin
      l1_valid <= l0_valid && !(l0_fast && fill_front_fast_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (l0_take && !(l0_fast && fill_front_fast_ready)) begin
      l1 <= l0;
      vaddr_low_s1 <= vaddr_low_s0;
      raddr_low_s1 <= raddr_low_s0;
    end
  end

  // Finish the sums and split the payload at the 4 KB page
  assign vaddr_s1 = {
    l1.wqe.laddr[ADDR_W-1:LOW_W] + LOW_W'(vaddr_low_s1[LOW_W]), vaddr_low_s1[LOW_W-1:0]
  };
  assign raddr_s1 = {
    l1.wqe.raddr[ADDR_W-1:LOW_W] + LOW_W'(raddr_low_s1[LOW_W]), raddr_low_s1[LOW_W-1:0]
  };
  assign l1_inline = l1.wqe.inline_data && !l1.wqe_err && (l1.job.pay_len != '0);
  assign page_room_s1 = PLEN_W'(PAGE) - PLEN_W'(vaddr_s1[11:0]);
  assign two_s1 = (l1.job.pay_len > page_room_s1);
  assign cells_s1 = 7'((l1.job.pay_len + PLEN_W'(BEAT_BYTES - 1)) >> 6);
  assign pieces_s1 = (l1_inline || l1.wqe_err || (l1.job.pay_len == '0)) ? 2'd0 :
      two_s1 ? 2'd2 : 2'd1;

  always_comb begin
    rec_s1.desc = build_desc(l1, raddr_s1);
    rec_s1.retx = l1.job.retx;
    rec_s1.inline_data = l1_inline;
    rec_s1.pieces = pieces_s1;
    rec_s1.cells = cells_s1;
    rec_s1.wqe_err = l1.wqe_err;

    work_in.index = fill_front_rec_index;
    work_in.vaddr = vaddr_s1;
    work_in.len_first = two_s1 ? page_room_s1 : l1.job.pay_len;
    work_in.len_second = l1.job.pay_len - page_room_s1;
    work_in.two = two_s1;
    work_in.key = l1.wqe.lkey;
    work_in.pd = l1.job.pd;
    work_in.cells = cells_s1;
  end

  assign l1_advance = l1_valid && fill_front_rec_space &&
      (!l1_inline || fill_front_inline_space) &&
      ((pieces_s1 == 2'd0) || (work_count < WORK_COUNT_W'(WORK_DEPTH)));
  assign front_fill_rec_valid = l1_advance;
  assign front_fill_rec = rec_s1;
  assign front_fill_inline_valid = l1_advance && l1_inline;
  assign front_fill_inline.index = fill_front_rec_index;
  assign front_fill_inline.payload = l1.wqe[DATA_W-1:DATA_W-INLINE_BYTES*8];

  // Give the request table the local target of a new request before the request leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_rdreq_target_valid <= 1'b0;
    end else begin
      sched_rdreq_target_valid <= l1_advance && l1.rd.valid && !l1.rd.rereq;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_advance) begin
      sched_rdreq_target.entry <= l1.rd.tag[ORT_W-1:0];
      sched_rdreq_target.vaddr <= vaddr_s1;
      sched_rdreq_target.lkey <= l1.wqe.lkey;
      sched_rdreq_target.pd <= l1.job.pd;
    end
  end

  gdr_fifo #(
      .T    (work_t),
      .DEPTH(WORK_DEPTH)
  ) u_work_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (l1_advance && (pieces_s1 != 2'd0)),
      .in_ready   (work_q_in_ready),
      .in_data    (work_in),
      .out_valid  (work_valid),
      .out_ready  (work_pop),
      .out_data   (work),
      .count      (work_count),
      .almost_full(work_q_almost_full)
  );

  // Issue one translation a cycle, each piece inside one 4 KB page
  assign xlate_load = work_valid && (wait_count < XLATE_COUNT_W'(XLATE_DEPTH)) &&
      (!sched_mpt_xlate_req_valid || sched_mpt_xlate_req_ready);
  assign work_pop = xlate_load && (!work.two || second_piece);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_piece <= 1'b0;
      sched_mpt_xlate_req_valid <= 1'b0;
    end else begin
      if (xlate_load) second_piece <= work.two && !second_piece;
      if (xlate_load) begin
        sched_mpt_xlate_req_valid <= 1'b1;
      end else if (sched_mpt_xlate_req_ready) begin
        sched_mpt_xlate_req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (xlate_load) begin
      sched_mpt_xlate_req.vaddr <= second_piece ? {work.vaddr[ADDR_W-1:12] + 1'b1, 12'h000} :
          work.vaddr;
      sched_mpt_xlate_req.len <= second_piece ? work.len_second : work.len_first;
      sched_mpt_xlate_req.key <= work.key;
      sched_mpt_xlate_req.pd <= work.pd;
      sched_mpt_xlate_req.access <= ACC_LOCAL_READ;
    end
  end

  always_comb begin
    wait_in.index = work.index;
    wait_in.first = !second_piece;
    wait_in.last = !work.two || second_piece;
    wait_in.len = second_piece ? work.len_second : work.len_first;
    wait_in.shift = work.vaddr[5:0];
    wait_in.offset = second_piece ? 6'd0 : work.vaddr[5:0];
    wait_in.cells = work.cells;
  end

  gdr_fifo #(
      .T    (wait_t),
      .DEPTH(XLATE_DEPTH)
  ) u_wait_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (xlate_load),
      .in_ready   (wait_q_in_ready),
      .in_data    (wait_in),
      .out_valid  (wait_valid),
      .out_ready  (wait_pop),
      .out_data   (wait_head),
      .count      (wait_count),
      .almost_full(wait_q_almost_full)
  );

  // Responses arrive in order with no ready, so they queue beside their requests
  gdr_fifo #(
      .T    (gdr_xlate_rsp_t),
      .DEPTH(XLATE_DEPTH)
  ) u_rsp_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mpt_sched_xlate_rsp_valid),
      .in_ready   (rsp_q_in_ready),
      .in_data    (mpt_sched_xlate_rsp),
      .out_valid  (rsp_valid),
      .out_ready  (wait_pop),
      .out_data   (rsp_head),
      .count      (rsp_count),
      .almost_full(rsp_q_almost_full)
  );

  // Read each translated piece; the first piece reserves every cell of its record
  assign piece_ok = (rsp_head.status == XS_OK) && !(record_failed && !wait_head.first);
  assign reserve_ok = !wait_head.first || (fill_front_cells_avail >= 13'(wait_head.cells));
  assign read_load = wait_valid && rsp_valid && piece_ok && reserve_ok &&
      fill_front_piece_space &&
      (!sched_dma_txpay_rd_req_valid || sched_dma_txpay_rd_req_ready);
  assign wait_pop = (wait_valid && rsp_valid && !piece_ok) || read_load;
  assign beats = 7'((PLEN_W'(wait_head.offset) + wait_head.len + PLEN_W'(BEAT_BYTES - 1)) >> 6);

  assign front_fill_reserve = (read_load && wait_head.first) ? wait_head.cells : '0;
  assign front_fill_piece_err_valid = wait_valid && rsp_valid && !piece_ok;
  assign front_fill_piece_err_index = wait_head.index;
  assign front_fill_piece_valid = read_load;
  assign front_fill_piece.index = wait_head.index;
  assign front_fill_piece.beats = beats;
  assign front_fill_piece.first = wait_head.first;
  assign front_fill_piece.last = wait_head.last;
  assign front_fill_piece.shift = wait_head.shift;
  assign front_fill_piece.cells = wait_head.cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_failed <= 1'b0;
    end else if (wait_pop) begin
      record_failed <= !piece_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dma_txpay_rd_req_valid <= 1'b0;
    end else if (read_load) begin
      sched_dma_txpay_rd_req_valid <= 1'b1;
    end else if (sched_dma_txpay_rd_req_ready) begin
      sched_dma_txpay_rd_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_load) begin
      sched_dma_txpay_rd_req.addr <= rsp_head.paddr;
      sched_dma_txpay_rd_req.len  <= wait_head.len;
    end
  end

  assign unused_bits = ^{rsp_count};



  assign unused_fifo_status = ^{new_q_in_ready, new_q_almost_full, work_q_in_ready, work_q_almost_full, wait_q_in_ready, wait_q_almost_full, rsp_q_in_ready, rsp_q_almost_full};

endmodule
