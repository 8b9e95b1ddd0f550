// Atomic engine

module gdr_rdat_atomic
  import gdr_pkg::*;
  import gdr_rdat_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Jobs
    input  logic                                                          table_atomic_job_valid,
    output logic                                                          atomic_table_job_ready,
    input  gdr_rdat_job_t                                                 table_job,
    input  logic                            [    TICKET_W-1:0]            place_done_ticket,
    input  logic                            [RDAT_ENTRIES-1:0]            table_entry_dead,
    input  logic                                                          rspseq_rdat_flush_valid,
    input  logic                            [       QPN_W-1:0]            rspseq_rdat_flush_qpn,
    output logic                            [ATOMIC_SLOTS-1:0]            atomic_table_live,
    output logic                            [ATOMIC_SLOTS-1:0][QPN_W-1:0] atomic_table_qpn,
    output logic                                                          atomic_table_free_valid,
    output logic                            [RDAT_ENTRY_W-1:0]            atomic_table_free_entry,
    output gdr_place_pkg::gdr_place_guard_t                               atomic_guard,

    // Translation
    output logic           atomic_xlate_req_valid,
    input  logic           atomic_xlate_req_ready,
    output gdr_xlate_req_t atomic_xlate_req,
    input  logic           xlate_atomic_rsp_valid,
    input  gdr_xlate_rsp_t xlate_atomic_rsp,

    // DMA
    output logic           atomic_dma_rd_req_valid,
    input  logic           atomic_dma_rd_req_ready,
    output gdr_dma_req_t   atomic_dma_rd_req,
    input  logic           dma_atomic_rd_data_valid,
    input  gdr_dma_rdata_t dma_atomic_rd_data,
    output logic           atomic_dma_wr_req_valid,
    input  logic           atomic_dma_wr_req_ready,
    output gdr_dma_req_t   atomic_dma_wr_req,
    output logic           atomic_dma_wr_data_valid,
    input  logic           atomic_dma_wr_data_ready,
    output gdr_dma_wdata_t atomic_dma_wr_data,
    input  logic           dma_atomic_wr_done_valid,
    input  logic           dma_atomic_wr_done_err,

    // Responses, and results and errors for pipeline A
    output logic            atomic_desc_valid,
    input  logic            atomic_desc_ready,
    output gdr_tx_desc_t    atomic_desc,
    output logic            atomic_event_valid,
    input  logic            atomic_event_ready,
    output gdr_rdat_event_t atomic_event
);

  localparam int unsigned VALUE_W = 64;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned ATOMIC_BYTES = 8;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ORDER_COUNT_W = $clog2(ATOMIC_SLOTS + 1);

  typedef enum logic [3:0] {
    SLOT_FREE    = 4'd0,
    SLOT_TICKET  = 4'd1,  // waits for placement, then translates
    SLOT_XLATE   = 4'd2,
    SLOT_READY   = 4'd3,  // translated, waits for older atomics of its address
    SLOT_READ    = 4'd4,
    SLOT_COMPUTE = 4'd5,
    SLOT_WRITE   = 4'd6,
    SLOT_WAIT_B  = 4'd7,
    SLOT_DONE    = 4'd8,
    SLOT_FAIL    = 4'd9,
    SLOT_DROP    = 4'd10
  } slot_state_e;

  slot_state_e     [ ATOMIC_SLOTS-1:0]              state;
  gdr_rdat_job_t   [ ATOMIC_SLOTS-1:0]              job;
  logic            [ ATOMIC_SLOTS-1:0][ ADDR_W-1:0] paddr;
  logic            [ ATOMIC_SLOTS-1:0][VALUE_W-1:0] orig;
  logic            [ ATOMIC_SLOTS-1:0][VALUE_W-1:0] result;
  logic            [ ATOMIC_SLOTS-1:0][        7:0] status;
  logic            [ ATOMIC_SLOTS-1:0]              dead;

  logic            [ATOMIC_SLOT_W-1:0]              tail;
  logic            [ATOMIC_SLOT_W-1:0]              head;
  logic            [ATOMIC_SLOT_W-1:0]              xlate_ptr;
  logic                                             xlate_any;
  logic            [ATOMIC_SLOT_W-1:0]              read_ptr;
  logic                                             read_any;
  logic            [ATOMIC_SLOT_W-1:0]              write_ptr;
  logic                                             write_any;
  logic            [ATOMIC_SLOT_W-1:0]              write_data_slot;
  logic                                             write_data_pending;

  logic                                             take;
  logic                                             xlate_issue;
  logic                                             read_issue;
  logic                                             write_issue;
  logic                                             write_data_sent;
  logic                                             retire;
  logic                                             retire_ok;

  // In-order return of translations, read data and write responses
  logic                                             xlate_order_valid;
  logic            [ATOMIC_SLOT_W-1:0]              xlate_slot;
  logic                                             data_order_valid;
  logic            [ATOMIC_SLOT_W-1:0]              data_slot;
  logic                                             done_order_valid;
  logic            [ATOMIC_SLOT_W-1:0]              done_slot;
  logic            [ORDER_COUNT_W-1:0]              xlate_order_count;
  logic            [ORDER_COUNT_W-1:0]              data_order_count;
  logic            [ORDER_COUNT_W-1:0]              done_order_count;
  logic            [      VALUE_W-1:0]              data_value;

  // Outputs
  logic                                             desc_push;
  gdr_tx_desc_t                                     desc_in;
  logic            [  OUT_COUNT_W-1:0]              desc_count;
  logic                                             event_push;
  gdr_rdat_event_t                                  event_in;
  logic            [ RDAT_COUNT_W-1:0]              event_count;
  logic            [              7:0]              queue_status;
  logic                                             desc_drop_valid;
  gdr_tx_desc_t                                     desc_drop;
  logic                                             unused_bits;

  // Slots whose write has not completed hold their address
  function automatic logic holds_address(slot_state_e s);
    return (s == SLOT_READ) || (s == SLOT_COMPUTE) || (s == SLOT_WRITE) || (s == SLOT_WAIT_B);
  endfunction

  // Intake
  assign atomic_table_job_ready = (state[tail] == SLOT_FREE);
  assign take = table_atomic_job_valid && atomic_table_job_ready;

  always_comb begin
    for (int s = 0; s < ATOMIC_SLOTS; s++) begin
      atomic_table_live[s] = (state[s] != SLOT_FREE);
      atomic_table_qpn[s]  = job[s].req.qpn;
      dead[s]              = table_entry_dead[job[s].entry];
    end
  end

  // Slots whose write a later placement of their QP must wait for
  always_comb begin
    atomic_guard = '0;
    for (int s = 0; s < ATOMIC_SLOTS; s++) begin
      atomic_guard.slot_valid[s] = (state[s] == SLOT_TICKET) || (state[s] == SLOT_XLATE) ||
          (state[s] == SLOT_READY) || holds_address(state[s]);
      atomic_guard.slot_known[s] = (state[s] == SLOT_READY) || holds_address(state[s]);
      atomic_guard.slot_qpn[s] = job[s].req.qpn;
      atomic_guard.slot_ticket[s] = job[s].req.ticket;
      atomic_guard.slot_word[s] = paddr[s][ADDR_W-1:LANE_W];
    end
  end

  // Pick the oldest slot waiting for each step. A slot waits to read while
  // an older one of its address has not finished its write.
  always_comb begin
    logic [ATOMIC_SLOT_W-1:0] slot;
    logic blocked;
    xlate_ptr = '0;
    xlate_any = 1'b0;
    read_ptr  = '0;
    read_any  = 1'b0;
    write_ptr = '0;
    write_any = 1'b0;
    for (int i = ATOMIC_SLOTS - 1; i >= 0; i--) begin
      slot = head + ATOMIC_SLOT_W'(i);
      blocked = 1'b0;
      for (int j = 0; j < i; j++) begin
        if ((holds_address(
                state[head+ATOMIC_SLOT_W'(j)]
            ) || (state[head+ATOMIC_SLOT_W'(j)] == SLOT_READY)) &&
                (paddr[head+ATOMIC_SLOT_W'(j)][ADDR_W-1:LANE_W] ==
                 paddr[slot][ADDR_W-1:LANE_W])) begin
          blocked = 1'b1;
        end
      end
      if (state[slot] == SLOT_TICKET) begin
        xlate_ptr = slot;
        xlate_any = 1'b1;
      end
      if (state[slot] == SLOT_READY && !blocked) begin
        read_ptr = slot;
        read_any = 1'b1;
      end
      if (state[slot] == SLOT_WRITE) begin
        write_ptr = slot;
        write_any = 1'b1;
      end
    end
  end

  // Translate once earlier placements have their write responses
  assign atomic_xlate_req_valid = xlate_any && !dead[xlate_ptr] && gdr_ticket_reached(
      place_done_ticket, job[xlate_ptr].req.ticket
  ) && (xlate_order_count < ORDER_COUNT_W'(ATOMIC_SLOTS));
  assign xlate_issue = atomic_xlate_req_valid && atomic_xlate_req_ready;

  always_comb begin
    atomic_xlate_req.vaddr = job[xlate_ptr].req.vaddr;
    atomic_xlate_req.len = 13'(ATOMIC_BYTES);
    atomic_xlate_req.key = job[xlate_ptr].req.rkey;
    atomic_xlate_req.pd = job[xlate_ptr].req.pd;
    atomic_xlate_req.access = ACC_ATOMIC;
  end

  // Read the original value
  assign atomic_dma_rd_req_valid = read_any && !dead[read_ptr] &&
      (data_order_count < ORDER_COUNT_W'(ATOMIC_SLOTS));
  assign atomic_dma_rd_req.addr = paddr[read_ptr];
  assign atomic_dma_rd_req.len = DMA_LEN_W'(ATOMIC_BYTES);
  assign read_issue = atomic_dma_rd_req_valid && atomic_dma_rd_req_ready;

  // Pick the original value out of its beat
  assign data_value = dma_atomic_rd_data.data[paddr[data_slot][5:LANE_W]*VALUE_W+:VALUE_W];

  // Write the result; the data beat follows its address
  assign atomic_dma_wr_req_valid = write_any && !write_data_pending &&
      (done_order_count < ORDER_COUNT_W'(ATOMIC_SLOTS));
  assign atomic_dma_wr_req.addr = paddr[write_ptr];
  assign atomic_dma_wr_req.len = DMA_LEN_W'(ATOMIC_BYTES);
  assign write_issue = atomic_dma_wr_req_valid && atomic_dma_wr_req_ready;

  assign atomic_dma_wr_data_valid = write_data_pending;
  assign atomic_dma_wr_data.data = DATA_W'(result[write_data_slot]) <<
      (paddr[write_data_slot][5:LANE_W] * VALUE_W);
  assign atomic_dma_wr_data.strb = KEEP_W'({ATOMIC_BYTES{1'b1}}) <<
      (paddr[write_data_slot][5:LANE_W] * ATOMIC_BYTES);
  assign atomic_dma_wr_data.last = 1'b1;
  assign write_data_sent = write_data_pending && atomic_dma_wr_data_ready;

  // Retire in order. A result or error keeps its table entry until pipeline
  // A takes it, so the event queue has room for every entry and a slot never
  // waits for pipeline A, which may itself wait for placement.
  assign retire_ok = (desc_count < OUT_COUNT_W'(OUT_DEPTH));
  assign retire = retire_ok && ((state[head] == SLOT_DONE) || (state[head] == SLOT_FAIL) ||
                                (state[head] == SLOT_DROP));
  assign desc_push = retire && (state[head] == SLOT_DONE) && !dead[head];
  assign event_push = retire && (state[head] != SLOT_DROP) && !dead[head];
  assign atomic_table_free_valid = retire && !event_push;
  assign atomic_table_free_entry = job[head].entry;

  // Slot states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '{default: SLOT_FREE};
      tail <= '0;
      head <= '0;
      write_data_pending <= 1'b0;
      write_data_slot <= '0;
    end else begin
      if (take) begin
        state[tail] <= SLOT_TICKET;
        tail <= tail + 1'b1;
      end

      // Drop a flushed slot before its memory access
      for (int s = 0; s < ATOMIC_SLOTS; s++) begin
        if (dead[s] && (state[s] == SLOT_TICKET || state[s] == SLOT_READY)) state[s] <= SLOT_DROP;
        if (state[s] == SLOT_COMPUTE) state[s] <= SLOT_WRITE;
      end

      // Translation
      if (xlate_issue) state[xlate_ptr] <= SLOT_XLATE;
      if (xlate_atomic_rsp_valid) begin
        state[xlate_slot] <= (xlate_atomic_rsp.status == XS_OK) ? SLOT_READY : SLOT_FAIL;
      end

      // Read
      if (read_issue) state[read_ptr] <= SLOT_READ;
      if (dma_atomic_rd_data_valid) begin
        if (dma_atomic_rd_data.err) state[data_slot] <= SLOT_FAIL;
        else if (dead[data_slot]) state[data_slot] <= SLOT_DROP;
        else state[data_slot] <= SLOT_COMPUTE;
      end

      // Write
      if (write_issue) begin
        state[write_ptr] <= SLOT_WAIT_B;
        write_data_slot <= write_ptr;
        write_data_pending <= 1'b1;
      end else if (write_data_sent) begin
        write_data_pending <= 1'b0;
      end
      if (dma_atomic_wr_done_valid) begin
        state[done_slot] <= dma_atomic_wr_done_err ? SLOT_FAIL : SLOT_DONE;
      end

      // Free
      if (retire) begin
        state[head] <= SLOT_FREE;
        head <= head + 1'b1;
      end
    end
  end

  // Slot data
  always_ff @(posedge clk) begin
    if (take) job[tail] <= table_job;
    if (xlate_atomic_rsp_valid) begin
      paddr[xlate_slot]  <= xlate_atomic_rsp.paddr;
      status[xlate_slot] <= gdr_rdat_xlate_status(xlate_atomic_rsp.status);
    end
    if (dma_atomic_rd_data_valid) begin
      orig[data_slot] <= data_value;
      if (dma_atomic_rd_data.err) status[data_slot] <= 8'(CQS_DMA_ERROR);
    end
    if (dma_atomic_wr_done_valid && dma_atomic_wr_done_err) status[done_slot] <= 8'(CQS_DMA_ERROR);

    // Compute the value to write back
    for (int s = 0; s < ATOMIC_SLOTS; s++) begin
      if (state[s] == SLOT_COMPUTE) begin
        if (job[s].req.kind == RDAT_FETCH_ADD) begin
          result[s] <= orig[s] + job[s].req.swap_add;
        end else begin
          result[s] <= (orig[s] == job[s].req.compare) ? job[s].req.swap_add : orig[s];
        end
      end
    end
  end

  // Order of translations, reads and writes
  gdr_fifo #(
      .WIDTH(ATOMIC_SLOT_W),
      .DEPTH(ATOMIC_SLOTS)
  ) u_xlate_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (xlate_issue),
      .in_ready   (queue_status[0]),
      .in_data    (xlate_ptr),
      .out_valid  (xlate_order_valid),
      .out_ready  (xlate_atomic_rsp_valid),
      .out_data   (xlate_slot),
      .count      (xlate_order_count),
      .almost_full(queue_status[1])
  );

  gdr_fifo #(
      .WIDTH(ATOMIC_SLOT_W),
      .DEPTH(ATOMIC_SLOTS)
  ) u_data_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (read_issue),
      .in_ready   (queue_status[2]),
      .in_data    (read_ptr),
      .out_valid  (data_order_valid),
      .out_ready  (dma_atomic_rd_data_valid),
      .out_data   (data_slot),
      .count      (data_order_count),
      .almost_full(queue_status[3])
  );

  gdr_fifo #(
      .WIDTH(ATOMIC_SLOT_W),
      .DEPTH(ATOMIC_SLOTS)
  ) u_done_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (write_issue),
      .in_ready   (queue_status[4]),
      .in_data    (write_ptr),
      .out_valid  (done_order_valid),
      .out_ready  (dma_atomic_wr_done_valid),
      .out_data   (done_slot),
      .count      (done_order_count),
      .almost_full(queue_status[5])
  );

  // Response, atomic-done event and error
  always_comb begin
    desc_in = '0;
    desc_in.tx_class = TXC_RESP;
    desc_in.qpn = job[head].req.qpn;
    desc_in.opcode = OP_ATOMIC_RESP;
    desc_in.psn = job[head].req.psn;
    desc_in.peer = job[head].req.peer;
    desc_in.ext.atomic_resp.tag = job[head].req.tag;
    desc_in.ext.atomic_resp.orig = orig[head];

    event_in.failed = (state[head] == SLOT_FAIL);
    event_in.entry = job[head].entry;
    event_in.qpn = job[head].req.qpn;
    event_in.psn = job[head].req.psn;
    event_in.status = status[head];
    event_in.value = orig[head];
  end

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
      .out_valid  (atomic_desc_valid),
      .out_ready  (atomic_desc_ready),
      .out_desc   (atomic_desc),
      .drop_valid (desc_drop_valid),
      .drop_ready (1'b1),
      .drop_desc  (desc_drop)
  );

  gdr_fifo #(
      .T    (gdr_rdat_event_t),
      .DEPTH(RDAT_ENTRIES)
  ) u_event_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (event_push),
      .in_ready   (queue_status[6]),
      .in_data    (event_in),
      .out_valid  (atomic_event_valid),
      .out_ready  (atomic_event_ready),
      .out_data   (atomic_event),
      .count      (event_count),
      .almost_full(queue_status[7])
  );

  // Order queues never fill past the slots, and the checker asserts it
  // An atomic response of a flushed QP has no cells, so dropping it is all
  assign unused_bits = ^{queue_status, event_count, xlate_order_valid,
                         data_order_valid, done_order_valid, dma_atomic_rd_data.last,
                         desc_drop_valid, desc_drop};

endmodule
