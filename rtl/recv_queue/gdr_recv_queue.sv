// Receive WQE prefetch buffer

module gdr_recv_queue
  import gdr_pkg::*;
  import gdr_recv_pkg::*;
#(
    parameter int FETCH_DEPTH = 32,
    parameter int FLUSH_DEPTH = 4,
    parameter int RECLAIM_GAP = 64,
    localparam int FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1),
    localparam int RETURN_COUNT_W = $clog2(RQ_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Fetch requests from the execute stage
    input  logic      seq_rq_fetch_valid,
    input  rq_fetch_t seq_rq_fetch,
    output logic      rq_seq_fetch_room,

    // QPs that a command took out of READY
    input  logic             ctx_rq_flush_valid,
    input  logic [QPN_W-1:0] ctx_rq_flush_qpn,
    output logic             rq_ctx_flush_room,

    // Buffer length of each stored WQE, for the execute stage's copy
    output logic                   rq_seq_len_valid,
    output logic [RQ_HANDLE_W-1:0] rq_seq_len_handle,
    output logic [     MLEN_W-1:0] rq_seq_len,

    // Buffer read, data in the next cycle
    input  logic                      seq_rq_read_valid,
    input  logic    [RQ_HANDLE_W-1:0] seq_rq_read_handle,
    output rq_wqe_t                   rq_seq_read_wqe,

    // Handles given back, up to one per slot of a QP
    input logic [RQ_FREE_LANES-1:0]                  seq_rq_free_valid,
    input logic [RQ_FREE_LANES-1:0][RQ_HANDLE_W-1:0] seq_rq_free_handle,

    // Receive WQE reads
    output logic           rq_dma_rd_req_valid,
    input  logic           rq_dma_rd_req_ready,
    output gdr_dma_req_t   rq_dma_rd_req,
    input  logic           dma_rq_rd_data_valid,
    input  gdr_dma_rdata_t dma_rq_rd_data,

    // Fetched WQEs into pipeline A
    output logic       rq_ctx_rwqe_valid,
    input  logic       rq_ctx_rwqe_ready,
    output gdr_pa_op_t rq_ctx_rwqe,

    // Free handles for the register read
    output logic [RETURN_COUNT_W-1:0] rq_regs_free_count
);

  localparam int GAP_W = $clog2(RECLAIM_GAP + 1);

  // Lowest handle of a set
  function automatic logic [RQ_HANDLE_W-1:0] lowest_set(logic [RQ_ENTRIES-1:0] set);
    logic [RQ_HANDLE_W-1:0] found;
    found = '0;
    for (int h = RQ_ENTRIES - 1; h >= 0; h--) begin
      if (set[h]) found = RQ_HANDLE_W'(h);
    end
    return found;
  endfunction

  // Queue the fetch requests
  logic                          fetch_valid;
  logic                          fetch_pop;
  rq_fetch_t                     fetch;
  logic      [FETCH_COUNT_W-1:0] fetch_fill;
  logic                          unused_fetch_in_ready;
  logic                          unused_fetch_almost_full;

  gdr_fifo #(
      .T    (rq_fetch_t),
      .DEPTH(FETCH_DEPTH)
  ) u_fetch_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (seq_rq_fetch_valid),
      .in_ready   (unused_fetch_in_ready),
      .in_data    (seq_rq_fetch),
      .out_valid  (fetch_valid),
      .out_ready  (fetch_pop),
      .out_data   (fetch),
      .count      (fetch_fill),
      .almost_full(unused_fetch_almost_full)
  );

  // Queue the QPs to flush. Commands run one at a time and each pushes at most one flush
  // before it is done, so a command starts only while a place is free.
  rq_return_t                             flush_in;
  rq_return_t                             flush;
  logic                                   flush_valid;
  logic                                   flush_pop;
  logic                                   unused_flush_in_ready;
  logic                                   unused_flush_almost_full;
  logic       [$clog2(FLUSH_DEPTH+1)-1:0] flush_count;

  assign flush_in.qpn = ctx_rq_flush_qpn;
  assign flush_in.index = '0;
  assign flush_in.handle = '0;
  assign flush_in.err = 1'b0;

  gdr_fifo #(
      .T    (rq_return_t),
      .DEPTH(FLUSH_DEPTH)
  ) u_flush_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (ctx_rq_flush_valid),
      .in_ready   (unused_flush_in_ready),
      .in_data    (flush_in),
      .out_valid  (flush_valid),
      .out_ready  (flush_pop),
      .out_data   (flush),
      .count      (flush_count),
      .almost_full(unused_flush_almost_full)
  );

  assign rq_ctx_flush_room = flush_count < ($clog2(FLUSH_DEPTH + 1))'(FLUSH_DEPTH);

  // Keep one place for the request that the execute stage has already decided
  assign rq_seq_fetch_room = fetch_fill < FETCH_COUNT_W'(FETCH_DEPTH - 1);

  // Free handles, one bit each
  logic [ RQ_ENTRIES-1:0] free_q;
  logic [ RQ_ENTRIES-1:0] freed;
  logic [ RQ_ENTRIES-1:0] taken;
  logic                   any_free;
  logic [RQ_HANDLE_W-1:0] alloc_handle;
  logic                   error_free;
  logic [RQ_HANDLE_W-1:0] error_handle;

  assign any_free = free_q != '0;
  assign alloc_handle = lowest_set(free_q);

  always_comb begin
    freed = '0;
    for (int k = 0; k < RQ_FREE_LANES; k++) begin
      if (seq_rq_free_valid[k]) freed[seq_rq_free_handle[k]] = 1'b1;
    end
    if (error_free) freed[error_handle] = 1'b1;
  end

  // Issue one WQE read a cycle while a handle is free
  logic                  req_load;
  logic                  issue;
  logic [RQ_COUNT_W-1:0] step_q;
  logic                  step_last;
  logic [ WQE_IDX_W-1:0] issue_index;
  logic [ WQE_IDX_W-1:0] ring_mask;
  logic [ WQE_IDX_W-1:0] ring_slot;

  assign req_load = !rq_dma_rd_req_valid || rq_dma_rd_req_ready;
  assign issue = fetch_valid && any_free && req_load;
  assign step_last = (step_q + 1'b1) >= fetch.count;
  assign fetch_pop = issue && step_last;
  assign issue_index = fetch.first + WQE_IDX_W'(step_q);
  assign ring_mask = ~(WQE_IDX_W'('1) << fetch.log_size);
  assign ring_slot = issue_index & ring_mask;
  assign taken = issue ? (RQ_ENTRIES'(1) << alloc_handle) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
      step_q <= '0;
      rq_dma_rd_req_valid <= 1'b0;
    end else begin
      free_q <= (free_q & ~taken) | freed;
      if (issue) step_q <= step_last ? '0 : step_q + 1'b1;
      if (req_load) rq_dma_rd_req_valid <= issue;
    end
  end

  // Count the free handles a cycle behind, off the allocation path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_regs_free_count <= RETURN_COUNT_W'(RQ_ENTRIES);
    end else begin
      rq_regs_free_count <= RETURN_COUNT_W'($countones(free_q));
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      rq_dma_rd_req.addr <= fetch.base + (ADDR_W'(ring_slot) << RWQE_SHIFT);
      rq_dma_rd_req.len  <= DMA_LEN_W'(RWQE_BYTES);
    end
  end

  // Reads in flight, answered in issue order on the one AXI ID
  rq_return_t                      flight_in;
  rq_return_t                      flight;
  logic                            flight_valid;
  logic                            unused_flight_in_ready;
  logic                            unused_flight_almost_full;
  logic       [RETURN_COUNT_W-1:0] unused_flight_count;

  assign flight_in.qpn = fetch.qpn;
  assign flight_in.index = issue_index;
  assign flight_in.handle = alloc_handle;
  assign flight_in.err = 1'b0;

  gdr_fifo #(
      .T    (rq_return_t),
      .DEPTH(RQ_ENTRIES)
  ) u_flight_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue),
      .in_ready   (unused_flight_in_ready),
      .in_data    (flight_in),
      .out_valid  (flight_valid),
      .out_ready  (dma_rq_rd_data_valid),
      .out_data   (flight),
      .count      (unused_flight_count),
      .almost_full(unused_flight_almost_full)
  );

  // Store the returned WQE; a failed read gives its handle back at once
  gdr_recv_wqe_t wire_wqe;
  rq_wqe_t       store_wqe;
  logic          store;

  assign wire_wqe = gdr_recv_wqe_t'(dma_rq_rd_data.data);
  assign store = dma_rq_rd_data_valid && !dma_rq_rd_data.err;
  assign error_free = dma_rq_rd_data_valid && dma_rq_rd_data.err;
  assign error_handle = flight.handle;
  assign store_wqe.addr = wire_wqe.addr;
  assign store_wqe.lkey = wire_wqe.lkey;
  assign store_wqe.len = wire_wqe.len;

  gdr_ram_1r1w #(
      .DEPTH(RQ_ENTRIES),
      .WIDTH($bits(rq_wqe_t))
  ) u_wqe_ram (
      .clk    (clk),
      .wr_en  (store),
      .wr_addr(flight.handle),
      .wr_data(store_wqe),
      .wr_strb(1'b1),
      .rd_en  (seq_rq_read_valid),
      .rd_addr(seq_rq_read_handle),
      .rd_data(rq_seq_read_wqe)
  );

  // Send each stored length to the execute stage, which keeps its own copy in flops to check
  // the bound. The copy is written two cycles after the return, long before the WQE's
  // operation reaches the execute stage through pipeline A.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_seq_len_valid <= 1'b0;
    end else begin
      rq_seq_len_valid <= store;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      rq_seq_len_handle <= flight.handle;
      rq_seq_len        <= wire_wqe.len;
    end
  end

  // Track the owner of every taken handle, and whether a SEND has read it
  logic [     QPN_W-1:0] owner_q  [RQ_ENTRIES];
  logic [RQ_ENTRIES-1:0] stored_q;
  logic [RQ_ENTRIES-1:0] used_q;
  logic [RQ_ENTRIES-1:0] idle;

  always_ff @(posedge clk) begin
    if (issue) owner_q[alloc_handle] <= fetch.qpn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
      used_q   <= '0;
    end else begin
      for (int h = 0; h < RQ_ENTRIES; h++) begin
        if (freed[h] || taken[h]) begin
          stored_q[h] <= 1'b0;
          used_q[h]   <= 1'b0;
        end else begin
          if (store && (flight.handle == RQ_HANDLE_W'(h))) stored_q[h] <= 1'b1;
          if (seq_rq_read_valid && (seq_rq_read_handle == RQ_HANDLE_W'(h))) used_q[h] <= 1'b1;
        end
      end
    end
  end

  assign idle = stored_q & ~used_q & ~free_q;

  // Ask the owner of an idle entry to give entries back while the head
  // fetch finds none free. Owners are asked in turn, one per RECLAIM_GAP
  // cycles, because a QP that is receiving refuses and its turn must pass.
  logic                   starved;
  logic [ RQ_ENTRIES-1:0] idle_ahead;
  logic [RQ_HANDLE_W-1:0] pick;
  logic                   pick_start;
  logic [RQ_HANDLE_W-1:0] pointer_q;
  logic                   pick_valid_q;
  logic [RQ_HANDLE_W-1:0] pick_q;
  logic                   reclaim_valid_q;
  logic [      QPN_W-1:0] reclaim_qpn_q;
  logic [      GAP_W-1:0] gap_q;
  logic                   reclaim_pop;

  assign starved = fetch_valid && !any_free;
  assign idle_ahead = idle & (RQ_ENTRIES'('1) << pointer_q);
  assign pick = (idle_ahead != '0) ? lowest_set(idle_ahead) : lowest_set(idle);
  assign pick_start = starved && (idle != '0) && !pick_valid_q && !reclaim_valid_q && (gap_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
      pick_valid_q <= 1'b0;
      reclaim_valid_q <= 1'b0;
      gap_q <= '0;
    end else begin
      pick_valid_q <= pick_start;
      if (pick_start) pointer_q <= pick + 1'b1;
      if (pick_valid_q && starved && (owner_q[pick_q] != fetch.qpn) && !free_q[pick_q]) begin
        reclaim_valid_q <= 1'b1;
      end else if (reclaim_pop) begin
        reclaim_valid_q <= 1'b0;
      end
      if (reclaim_pop) gap_q <= GAP_W'(RECLAIM_GAP);
      else if (gap_q != '0) gap_q <= gap_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_start) pick_q <= pick;
    if (pick_valid_q) reclaim_qpn_q <= owner_q[pick_q];
  end

  // Hand every return to pipeline A in arrival order
  rq_return_t                      back_in;
  rq_return_t                      back;
  logic                            back_valid;
  logic                            back_pop;
  logic                            unused_back_in_ready;
  logic                            unused_back_almost_full;
  logic       [RETURN_COUNT_W-1:0] unused_back_count;

  always_comb begin
    back_in = flight;
    back_in.err = dma_rq_rd_data.err;
  end

  gdr_fifo #(
      .T    (rq_return_t),
      .DEPTH(RQ_ENTRIES)
  ) u_back_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (dma_rq_rd_data_valid),
      .in_ready   (unused_back_in_ready),
      .in_data    (back_in),
      .out_valid  (back_valid),
      .out_ready  (back_pop),
      .out_data   (back),
      .count      (unused_back_count),
      .almost_full(unused_back_almost_full)
  );

  // Send flushes first, because they free buffer entries, and reclaims last
  typedef enum logic [1:0] {
    RWQE_FROM_FLUSH,
    RWQE_FROM_BACK,
    RWQE_FROM_RECLAIM
  } rwqe_source_e;

  rq_return_t   out;
  rq_return_t   reclaim;
  logic         reclaim_turn;
  rwqe_source_e source_pick;
  rwqe_source_e source;
  rwqe_source_e source_q;
  logic         offer_held_q;

  assign reclaim.qpn = reclaim_qpn_q;
  assign reclaim.index = '0;
  assign reclaim.handle = '0;
  assign reclaim.err = 1'b0;

  assign source_pick = flush_valid ? RWQE_FROM_FLUSH :
      (back_valid ? RWQE_FROM_BACK : RWQE_FROM_RECLAIM);

  // Keep offering the same source until it is taken, because a flush or a returned WQE that
  // arrives meanwhile must not change an offered operation
  assign source = offer_held_q ? source_q : source_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held_q <= 1'b0;
      source_q <= RWQE_FROM_FLUSH;
    end else begin
      offer_held_q <= rq_ctx_rwqe_valid && !rq_ctx_rwqe_ready;
      source_q <= source;
    end
  end

  always_comb begin
    unique case (source)
      RWQE_FROM_FLUSH: rq_ctx_rwqe_valid = flush_valid;
      RWQE_FROM_BACK:  rq_ctx_rwqe_valid = back_valid;
      default:         rq_ctx_rwqe_valid = reclaim_valid_q;
    endcase
  end

  assign reclaim_turn = (source == RWQE_FROM_RECLAIM);
  assign flush_pop = (source == RWQE_FROM_FLUSH) && flush_valid && rq_ctx_rwqe_ready;
  assign back_pop = (source == RWQE_FROM_BACK) && back_valid && rq_ctx_rwqe_ready;
  assign reclaim_pop = reclaim_turn && reclaim_valid_q && rq_ctx_rwqe_ready;
  assign out = (source == RWQE_FROM_FLUSH) ? flush : ((source == RWQE_FROM_BACK) ? back : reclaim);

  always_comb begin
    rq_ctx_rwqe = '0;
    rq_ctx_rwqe.kind = PA_RWQE;
    rq_ctx_rwqe.qpn = out.qpn;
    rq_ctx_rwqe.aux[RWQE_AUX_INDEX_LSB+:WQE_IDX_W] = out.index;
    rq_ctx_rwqe.aux[RWQE_AUX_HANDLE_LSB+:RQ_HANDLE_W] = out.handle;
    rq_ctx_rwqe.aux[RWQE_AUX_ERR] = out.err;
    rq_ctx_rwqe.aux[RWQE_AUX_FLUSH] = (source == RWQE_FROM_FLUSH);
    rq_ctx_rwqe.aux[RWQE_AUX_RECLAIM] = reclaim_turn;
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    flight_valid, dma_rq_rd_data.last, wire_wqe.rsvd_24, wire_wqe.rsvd_18, wire_wqe.index
  };

endmodule
