// Translation miss entries and page-table reads

module gdr_mpt_miss
  import gdr_pkg::*;
#(
    parameter int ENTRIES = 16,
    parameter int READS = 8,
    parameter int CLIENTS = 3,
    parameter int SET_BITS = 7,
    parameter int LINE_TAG_W = 56,
    parameter int FRAME_W = 52,
    localparam int ENTRY_W = $clog2(ENTRIES),
    localparam int COUNT_W = $clog2(ENTRIES + 1),
    localparam int READ_COUNT_W = $clog2(READS + 1),
    localparam int BEAT_SHIFT = $clog2(BEAT_BYTES)
) (
    input logic clk,
    input logic rst_n,

    // Region write: entries in flight no longer fill the cache
    input logic flush,

    // Look up a page among the entries
    input  logic [  SET_BITS-1:0] lookup_set,
    input  logic [LINE_TAG_W-1:0] lookup_tag,
    output logic                  match_valid,
    output logic [   ENTRY_W-1:0] match_entry,

    // Allocate a new entry or attach to a matching one
    input  logic                  alloc_valid,
    input  logic [  SET_BITS-1:0] alloc_set,
    input  logic [LINE_TAG_W-1:0] alloc_tag,
    input  logic [    ADDR_W-1:0] alloc_pte_addr,
    input  logic                  alloc_stale,
    output logic [   ENTRY_W-1:0] alloc_entry,
    output logic [   COUNT_W-1:0] free_count,
    input  logic                  attach_valid,
    input  logic [   ENTRY_W-1:0] attach_entry,

    // Read of a beat ahead of use, taken while the lookup leaves the
    // allocation idle and no entry reads the same beat
    input logic                       ahead_valid,
    input logic [ADDR_W-1:BEAT_SHIFT] ahead_beat,
    input logic                       ahead_room,

    // Waiters served, one per client and cycle
    input logic [CLIENTS-1:0]              release_valid,
    input logic [CLIENTS-1:0][ENTRY_W-1:0] release_entry,

    // Results
    output logic              [ENTRIES-1:0]              entry_done,
    output gdr_xlate_status_e                            entry_status[ENTRIES],
    output logic              [ENTRIES-1:0][FRAME_W-1:0] entry_frame,

    // Page-table reads on the DMA
    output logic           mpt_dma_rd_req_valid,
    input  logic           mpt_dma_rd_req_ready,
    output gdr_dma_req_t   mpt_dma_rd_req,
    input  logic           dma_mpt_rd_data_valid,
    input  gdr_dma_rdata_t dma_mpt_rd_data,

    // Cache fill
    output logic                  fill_valid,
    output logic [  SET_BITS-1:0] fill_set,
    output logic [LINE_TAG_W-1:0] fill_tag,
    output logic [   FRAME_W-1:0] fill_frame,

    // Every beat read for the current region view
    output logic                       beat_valid,
    output logic [ADDR_W-1:BEAT_SHIFT] beat_addr,
    output logic                       beat_err,
    output logic [         DATA_W-1:0] beat_data
);

  localparam int unsigned REF_W = 6;
  localparam int unsigned AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_FREE = '1;
  localparam int unsigned PTE_BYTES = 8;
  localparam int unsigned PTE_BITS = PTE_BYTES * 8;
  localparam int unsigned PTE_SLOT_W = $clog2(BEAT_BYTES / PTE_BYTES);
  localparam int unsigned PTE_SHIFT = $clog2(PTE_BYTES);

  logic [ENTRIES-1:0] busy;
  logic [ENTRIES-1:0] ahead;
  logic [ENTRIES-1:0] stale;
  logic [ENTRIES-1:0][AGE_W-1:0] age;
  logic [ENTRIES-1:0][REF_W-1:0] refs;
  logic [ENTRIES-1:0][SET_BITS-1:0] set_q;
  logic [ENTRIES-1:0][LINE_TAG_W-1:0] tag_q;
  logic [ENTRIES-1:0][ADDR_W-1:0] pte_addr_q;

  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] beat_match;
  logic ahead_take;
  logic take_valid;
  logic [ADDR_W-1:0] take_pte_addr;
  logic [ENTRIES-1:0] alloc_onehot;
  logic [ENTRIES-1:0] ref_add;
  logic [ENTRIES-1:0][REF_W-1:0] ref_next;
  logic [ENTRIES-1:0] retire;

  logic issue_valid;
  logic [ENTRY_W-1:0] issue_entry;
  logic issue_take;
  logic [READ_COUNT_W-1:0] reads;
  logic read_room;
  logic issue_in_ready;
  logic [COUNT_W-1:0] issue_count;
  logic issue_almost_full;
  logic return_valid;
  logic [ENTRY_W-1:0] return_entry;
  logic return_in_ready;
  logic [READ_COUNT_W-1:0] return_count;
  logic return_almost_full;
  logic unused_fifo;

  logic [PTE_SLOT_W-1:0] pte_slot;
  gdr_pte_t pte;
  gdr_xlate_status_e return_status;

  // Match live entries of the current region view. An entry that reads
  // ahead serves no lookup, and only keeps a second read of its beat away.
  always_comb begin
    match_valid = 1'b0;
    match_entry = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      match[e] = busy[e] && !stale[e] && !ahead[e] && (set_q[e] == lookup_set) &&
          (tag_q[e] == lookup_tag);
      beat_match[e] = busy[e] && !stale[e] && (pte_addr_q[e][ADDR_W-1:BEAT_SHIFT] == ahead_beat);
      if (match[e]) begin
        match_valid = 1'b1;
        match_entry |= ENTRY_W'(e);
      end
    end
  end

  // Pick the lowest free entry
  always_comb begin
    alloc_entry = '0;
    free_count  = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!busy[e]) alloc_entry = ENTRY_W'(e);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      free_count += COUNT_W'(!busy[e]);
    end
    alloc_onehot = take_valid ? (ENTRIES'(1) << alloc_entry) : '0;
  end

  assign ahead_take = ahead_valid && ahead_room && !alloc_valid && (beat_match == '0) &&
      (free_count != '0);
  assign take_valid = alloc_valid || ahead_take;
  assign take_pte_addr = alloc_valid ? alloc_pte_addr : {ahead_beat, BEAT_SHIFT'(0)};

  // Count waiters of each entry
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ref_add[e]  = (alloc_valid && alloc_onehot[e]) ||
          (attach_valid && (attach_entry == ENTRY_W'(e)));
      ref_next[e] = refs[e] + REF_W'(ref_add[e]);
      for (int c = 0; c < CLIENTS; c++) begin
        if (release_valid[c] && (release_entry[c] == ENTRY_W'(e))) ref_next[e] -= REF_W'(1);
      end
      // Keep a filled entry for a few cycles, so lookups that read the cache before the
      // fill still find it here
      retire[e] = busy[e] && entry_done[e] && (age[e] == AGE_FREE) && (ref_next[e] == '0);
    end
  end

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= '0;
      ahead      <= '0;
      stale      <= '0;
      entry_done <= '0;
      age        <= '0;
      refs       <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        refs[e] <= ref_next[e];
        if (alloc_onehot[e]) begin
          busy[e]       <= 1'b1;
          ahead[e]      <= !alloc_valid;
          stale[e]      <= alloc_stale || flush;
          entry_done[e] <= 1'b0;
          age[e]        <= '0;
        end else begin
          if (retire[e]) busy[e] <= 1'b0;
          if (flush) stale[e] <= 1'b1;
          if (return_valid && dma_mpt_rd_data_valid && (return_entry == ENTRY_W'(e))) begin
            entry_done[e] <= 1'b1;
          end
          if (entry_done[e] && (age[e] != AGE_FREE)) age[e] <= age[e] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (alloc_onehot[e]) begin
        set_q[e]      <= alloc_set;
        tag_q[e]      <= alloc_tag;
        pte_addr_q[e] <= take_pte_addr;
      end
      if (dma_mpt_rd_data_valid && (return_entry == ENTRY_W'(e))) begin
        entry_status[e] <= return_status;
        entry_frame[e]  <= pte.frame;
      end
    end
  end

  // Issue reads in allocation order
  gdr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (take_valid),
      .in_ready   (issue_in_ready),
      .in_data    (alloc_entry),
      .out_valid  (issue_valid),
      .out_ready  (issue_take),
      .out_data   (issue_entry),
      .count      (issue_count),
      .almost_full(issue_almost_full)
  );

  // Entries past the read limit wait here for a slot. A read takes the whole
  // aligned beat, so the neighbours of the entry are known too.
  assign read_room = reads < READ_COUNT_W'(READS);
  assign mpt_dma_rd_req_valid = issue_valid && read_room;
  assign mpt_dma_rd_req.addr = {pte_addr_q[issue_entry][ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)};
  assign mpt_dma_rd_req.len = DMA_LEN_W'(BEAT_BYTES);
  assign issue_take = mpt_dma_rd_req_valid && mpt_dma_rd_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads <= '0;
    end else if (issue_take != dma_mpt_rd_data_valid) begin
      reads <= issue_take ? reads + 1'b1 : reads - 1'b1;
    end
  end

  // Match returning data to reads, which come back in issue order
  gdr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(READS)
  ) u_return (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue_take),
      .in_ready   (return_in_ready),
      .in_data    (issue_entry),
      .out_valid  (return_valid),
      .out_ready  (dma_mpt_rd_data_valid),
      .out_data   (return_entry),
      .count      (return_count),
      .almost_full(return_almost_full)
  );

  assign unused_fifo = ^{
          issue_in_ready,
          issue_count,
          issue_almost_full,
          return_in_ready,
          return_count,
          return_almost_full,
          dma_mpt_rd_data.last,
          pte.rsvd
      };

  // Pick the entry out of the beat
  assign pte_slot = pte_addr_q[return_entry][PTE_SHIFT+:PTE_SLOT_W];
  assign pte = gdr_pte_t'(dma_mpt_rd_data.data[pte_slot*PTE_BITS+:PTE_BITS]);

  always_comb begin
    if (dma_mpt_rd_data.err) begin
      return_status = XS_DMA;
    end else if (!pte.valid) begin
      return_status = XS_PTE;
    end else begin
      return_status = XS_OK;
    end
  end

  // Pass on the beat as it arrives
  assign beat_valid = dma_mpt_rd_data_valid && !stale[return_entry] && !flush;
  assign beat_addr  = pte_addr_q[return_entry][ADDR_W-1:BEAT_SHIFT];
  assign beat_err   = dma_mpt_rd_data.err;
  assign beat_data  = dma_mpt_rd_data.data;

  // Fill the cache one cycle after the data, with the page of a lookup only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= dma_mpt_rd_data_valid && (return_status == XS_OK) && !ahead[return_entry] &&
          !stale[return_entry] && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_mpt_rd_data_valid) begin
      fill_set   <= set_q[return_entry];
      fill_tag   <= tag_q[return_entry];
      fill_frame <= pte.frame;
    end
  end

endmodule
