// Placement request front end

module gdr_place_front
  import gdr_pkg::*;
  import gdr_place_pkg::*;
  import gdr_read_req_pkg::*;
#(
    parameter int XLATE_DEPTH = 16,
    parameter int WAIT_DEPTH  = 16
) (
    input logic clk,
    input logic rst_n,

    // Requests in pipeline A order, drops, and the request table's responses
    input  logic           rspseq_place_req_valid,
    output logic           rspseq_place_req_ready,
    input  gdr_place_req_t rspseq_place_req,
    input  logic           ctx_place_drop_valid,
    output logic           ctx_place_drop_ready,
    input  gdr_place_req_t ctx_place_drop,
    input  logic           retx_place_drop_valid,
    output logic           retx_place_drop_ready,
    input  gdr_place_req_t retx_place_drop,
    input  logic           rdreq_place_req_valid,
    output logic           rdreq_place_req_ready,
    input  ort_place_t     rdreq_place_req,
    input  logic           rdreq_place_req_cancel,

    // Translation requests, and each result taken from its queue
    output logic           place_mpt_xlate_req_valid,
    input  logic           place_mpt_xlate_req_ready,
    output gdr_xlate_req_t place_mpt_xlate_req,
    input  logic           result_pop,

    // Packets waiting for their translations
    output logic            wait_valid,
    input  logic            wait_ready,
    output gdr_place_wait_t wait_head
);

  localparam int CREDIT_W = $clog2(XLATE_DEPTH + 1);
  localparam int PAGE_BYTES = 1 << PAGE_W;

  // Page split of a request, worked out for every source before the pick
  // so that the compare runs beside the arbitration
  typedef struct packed {
    logic [PLEN_W-1:0] write_len;
    logic [PLEN_W-1:0] first_len;
    logic              translate;
    logic              two;
  } split_t;

  typedef struct packed {
    gdr_place_req_t req;
    split_t         split;
  } drop_t;

  function automatic split_t page_split(gdr_place_kind_e kind, logic [PAGE_W-1:0] offset,
                                        logic [PLEN_W-1:0] pay_len, logic atomic);
    split_t            split;
    logic   [PAGE_W:0] room;
    room            = (PAGE_W + 1)'(PAGE_BYTES) - (PAGE_W + 1)'(offset);
    split.write_len = atomic ? PLEN_W'(RESULT_BYTES) : pay_len;
    split.translate = (kind == PL_PLACE) && (split.write_len != '0);
    split.two       = split.translate && (split.write_len > PLEN_W'(room));
    split.first_len = split.two ? PLEN_W'(room) : split.write_len;
    return split;
  endfunction

  // Segment register and the arbitration in front of it
  logic            seg_valid_q;
  gdr_place_req_t  seg_q;
  logic            seg_piece_q;
  logic            seg_done;
  logic            seg_load;
  logic            take_drop;
  logic            last_drop_q;
  logic            drop_valid;
  logic            last_rdreq_q;
  gdr_place_req_t  rdreq_req;
  gdr_place_side_t rdreq_side;
  gdr_place_req_t  drop_req;
  gdr_place_side_t seg_side_q;
  logic            cell_drop_valid;
  logic            cell_drop_ready;
  drop_t           cell_drop;
  logic            xlate_issue;
  logic            wait_in_ready;

  // Hold each request of the sequence tracker, the cache and the
  // retransmission unit that the segment register cannot take yet. Every
  // ready is then a flop, and a request that finds the register free still
  // loads it in the cycle it arrives.
  logic            rspseq_valid;
  logic            rspseq_take;
  logic            rspseq_held;
  gdr_place_req_t  rspseq_req;
  logic            retx_valid;
  logic            retx_take;
  logic            retx_held;
  gdr_place_req_t  retx_req;
  logic            ctx_valid;
  logic            ctx_take;
  logic            ctx_held;
  gdr_place_req_t  ctx_req;

  gdr_place_hold #(
      .T(gdr_place_req_t)
  ) u_rspseq_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rspseq_place_req_valid),
      .in_ready (rspseq_place_req_ready),
      .in_data  (rspseq_place_req),
      .out_valid(rspseq_valid),
      .out_ready(rspseq_take),
      .out_data (rspseq_req),
      .held     (rspseq_held)
  );

  gdr_place_hold #(
      .T(gdr_place_req_t)
  ) u_retx_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retx_place_drop_valid),
      .in_ready (retx_place_drop_ready),
      .in_data  (retx_place_drop),
      .out_valid(retx_valid),
      .out_ready(retx_take),
      .out_data (retx_req),
      .held     (retx_held)
  );

  gdr_place_hold #(
      .T(gdr_place_req_t)
  ) u_ctx_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_place_drop_valid),
      .in_ready (ctx_place_drop_ready),
      .in_data  (ctx_place_drop),
      .out_valid(ctx_valid),
      .out_ready(ctx_take),
      .out_data (ctx_req),
      .held     (ctx_held)
  );

  // READ responses and atomic results of the request table carry no ticket.
  // An atomic's pay_len stays that of its cells, and the 8 bytes come from
  // the side data. A cancelled request is taken as a drop, which frees its
  // cells and answers nothing.
  gdr_place_kind_e rdreq_kind;
  logic            rdreq_atomic;

  assign rdreq_kind   = rdreq_place_req_cancel ? PL_DROP : rdreq_place_req.kind;
  assign rdreq_atomic = rdreq_place_req.atomic && !rdreq_place_req_cancel;

  always_comb begin
    rdreq_req = '0;
    rdreq_req.kind = rdreq_kind;
    rdreq_req.qpn = rdreq_place_req.qpn;
    rdreq_req.head_cell = rdreq_place_req.head_cell;
    rdreq_req.pay_offset = rdreq_place_req.pay_offset;
    rdreq_req.pay_len = rdreq_place_req.pay_len;
    rdreq_req.vaddr = rdreq_place_req.vaddr;
    rdreq_req.key = rdreq_place_req.key;
    rdreq_req.pd = rdreq_place_req.pd;
    rdreq_req.local_write = (rdreq_kind == PL_PLACE);
    rdreq_side.rdreq = (rdreq_kind == PL_PLACE);
    rdreq_side.atomic = rdreq_atomic;
    rdreq_side.entry = rdreq_place_req.entry;
    rdreq_side.data = rdreq_place_req.data;
  end

  // Merge the drops of the cache and the retransmission unit
  drop_t retx_drop;
  drop_t ctx_drop;

  assign retx_drop.req = retx_req;
  assign retx_drop.split = page_split(
      retx_req.kind, retx_req.vaddr[PAGE_W-1:0], retx_req.pay_len, 1'b0
  );
  assign ctx_drop.req = ctx_req;
  assign ctx_drop.split = page_split(
      ctx_req.kind, ctx_req.vaddr[PAGE_W-1:0], ctx_req.pay_len, 1'b0
  );

  gdr_merge2 #(
      .T      (drop_t),
      .FIRST_A(1'b1)
  ) u_drop_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .a_valid  (retx_valid),
      .a_ready  (retx_take),
      .a_data   (retx_drop),
      .b_valid  (ctx_valid),
      .b_ready  (ctx_take),
      .b_data   (ctx_drop),
      .out_valid(cell_drop_valid),
      .out_ready(cell_drop_ready),
      .out_data (cell_drop)
  );

  // Alternate the drops and the table's requests. The table's request is
  // not held, because it may still be cancelled until it is taken, so its
  // turn is decided from the holds alone: it yields only to a held request
  // whose turn it is, and a request that arrives beside it waits a cycle.
  logic seg_two_q;
  logic seg_translate_q;
  logic seg_last_piece;
  logic rdreq_turn;
  logic take_rdreq;

  assign seg_last_piece = !seg_two_q || seg_piece_q;
  assign seg_done = seg_valid_q && wait_in_ready && (seg_translate_q ? xlate_issue && seg_last_piece :
      1'b1);
  assign seg_load = !seg_valid_q || seg_done;

  assign rdreq_turn = !(rspseq_held && last_drop_q) && !((retx_held || ctx_held) && last_rdreq_q);
  assign rdreq_place_req_ready = seg_load && rdreq_turn;
  assign take_rdreq = rdreq_place_req_valid && rdreq_turn;

  assign drop_valid = cell_drop_valid || take_rdreq;
  assign drop_req = take_rdreq ? rdreq_req : cell_drop.req;
  assign take_drop = take_rdreq || (cell_drop_valid && (!rspseq_valid || !last_drop_q));
  assign rspseq_take = seg_load && !take_drop;
  assign cell_drop_ready = seg_load && take_drop && !take_rdreq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q  <= 1'b0;
      last_drop_q  <= 1'b0;
      last_rdreq_q <= 1'b0;
    end else if (seg_load) begin
      seg_valid_q <= rspseq_valid || drop_valid;
      if (rspseq_valid || drop_valid) last_drop_q <= take_drop;
      if (take_drop) last_rdreq_q <= take_rdreq;
    end
  end

  // Split the payload at the 4 KB page boundary, decided as the request
  // loads so that the issue below reads flops
  gdr_place_req_t               seg_next;
  gdr_place_side_t              seg_side_next;
  split_t                       rspseq_split;
  split_t                       rdreq_split;
  split_t                       split_next;
  logic            [PLEN_W-1:0] seg_write_len_q;
  logic            [PLEN_W-1:0] seg_first_len_q;

  assign seg_next = take_drop ? drop_req : rspseq_req;
  assign seg_side_next = take_rdreq ? rdreq_side : '0;
  assign rspseq_split = page_split(
      rspseq_req.kind, rspseq_req.vaddr[PAGE_W-1:0], rspseq_req.pay_len, 1'b0
  );
  assign rdreq_split = page_split(
      rdreq_req.kind, rdreq_req.vaddr[PAGE_W-1:0], rdreq_req.pay_len, rdreq_atomic
  );
  assign split_next = !take_drop ? rspseq_split : (take_rdreq ? rdreq_split : cell_drop.split);

  always_ff @(posedge clk) begin
    if (seg_load) begin
      seg_q           <= seg_next;
      seg_side_q      <= seg_side_next;
      seg_write_len_q <= split_next.write_len;
      seg_first_len_q <= split_next.first_len;
      seg_translate_q <= split_next.translate;
      seg_two_q       <= split_next.two;
    end
  end

  // Issue one translation a cycle while result space is left
  logic           [CREDIT_W-1:0] xlate_credit_q;
  logic                          xlate_room;
  gdr_xlate_req_t                xlate_req;

  assign xlate_issue = seg_valid_q && seg_translate_q && xlate_room && (xlate_credit_q != '0) &&
      (!seg_last_piece || wait_in_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_piece_q <= 1'b0;
    end else if (seg_done) begin
      seg_piece_q <= 1'b0;
    end else if (xlate_issue) begin
      seg_piece_q <= 1'b1;
    end
  end

  // The remote-write right of an rkey was checked at HEAD, so a WRITE asks
  // for no right. A SEND and a response of the request table land under an
  // lkey, which must grant local_write.
  always_comb begin
    xlate_req.vaddr = seg_piece_q ? {seg_q.vaddr[ADDR_W-1:PAGE_W] + 1'b1, PAGE_W'(0)} : seg_q.vaddr;
    xlate_req.len = seg_piece_q ? seg_write_len_q - seg_first_len_q : seg_first_len_q;
    xlate_req.key = seg_q.key;
    xlate_req.pd = seg_q.pd;
    xlate_req.access = seg_q.local_write ? ACC_LOCAL_WRITE : ACC_LOCAL_READ;
  end

  // Register the request in a skid buffer, whose output register is the
  // request register, so the issue waits on a flop and not on the ready
  gdr_skid #(
      .T(gdr_xlate_req_t)
  ) u_xlate_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (xlate_issue),
      .in_ready (xlate_room),
      .in_data  (xlate_req),
      .out_valid(place_mpt_xlate_req_valid),
      .out_ready(place_mpt_xlate_req_ready),
      .out_data (place_mpt_xlate_req)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlate_credit_q <= CREDIT_W'(XLATE_DEPTH);
    end else if (xlate_issue != result_pop) begin
      xlate_credit_q <= xlate_issue ? xlate_credit_q - 1'b1 : xlate_credit_q + 1'b1;
    end
  end

  // Packets waiting for their translations
  gdr_place_wait_t                            wait_in;
  logic                                       unused_wait_almost_full;
  logic            [$clog2(WAIT_DEPTH+1)-1:0] unused_wait_count;

  assign wait_in.req = seg_q;
  assign wait_in.side = seg_side_q;
  assign wait_in.write_len = seg_write_len_q;
  assign wait_in.pieces = !seg_translate_q ? 2'd0 : (seg_two_q ? 2'd2 : 2'd1);
  assign wait_in.first_len = seg_first_len_q;

  gdr_fifo #(
      .T    (gdr_place_wait_t),
      .DEPTH(WAIT_DEPTH)
  ) u_wait_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (seg_done),
      .in_ready   (wait_in_ready),
      .in_data    (wait_in),
      .out_valid  (wait_valid),
      .out_ready  (wait_ready),
      .out_data   (wait_head),
      .count      (unused_wait_count),
      .almost_full(unused_wait_almost_full)
  );

endmodule
