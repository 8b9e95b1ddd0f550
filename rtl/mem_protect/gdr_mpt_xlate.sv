// Address translation for DMA clients

module gdr_mpt_xlate
  import gdr_pkg::*;
#(
    parameter int CLIENTS = 3,
    parameter int PARK_CLIENT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Client requests and in-order responses
    input  logic           [CLIENTS-1:0] client_mpt_xlate_req_valid,
    output logic           [CLIENTS-1:0] client_mpt_xlate_req_ready,
    input  gdr_xlate_req_t               client_mpt_xlate_req      [CLIENTS],
    output logic           [CLIENTS-1:0] mpt_client_xlate_rsp_valid,
    output gdr_xlate_rsp_t               mpt_client_xlate_rsp      [CLIENTS],

    // Region table read port, shared with register reads and answered two cycles after the
    // request. A region write is seen by the reads of its own cycle and later.
    input  logic                   region_port_free_next,
    output logic                   region_rd_en,
    output logic        [MR_W-1:0] region_rd_index,
    input  gdr_region_t            region_rd_data,
    input  logic        [ADDR_W:0] region_rd_limit,
    input  logic                   region_wr,

    // Page-table reads on the DMA
    output logic           mpt_dma_rd_req_valid,
    input  logic           mpt_dma_rd_req_ready,
    output gdr_dma_req_t   mpt_dma_rd_req,
    input  logic           dma_mpt_rd_data_valid,
    input  gdr_dma_rdata_t dma_mpt_rd_data
);

  // Handshake in to response out on a hit with nothing older waiting, in cycles. It is
  // stated for the checker and the testbench.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned XLATE_HIT_LATENCY = 5;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam int unsigned CACHE_SETS = 128;
  localparam int unsigned CACHE_WAYS = 4;
  localparam int unsigned SET_BITS = $clog2(CACHE_SETS);
  localparam int unsigned MISS_ENTRIES = 16;
  localparam int unsigned PTE_READS = 8;
  localparam int unsigned ENTRY_W = $clog2(MISS_ENTRIES);
  localparam int unsigned MISS_COUNT_W = $clog2(MISS_ENTRIES + 1);
  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned SHIFT_4K = 12;
  localparam int unsigned SHIFT_2M = 21;
  localparam int unsigned VPN_W = ADDR_W - SHIFT_4K;
  localparam int unsigned HALF_W = ADDR_W / 2;
  localparam int unsigned VPN_HIGH_W = VPN_W - HALF_W;
  localparam int unsigned FRAME_W = ADDR_W - SHIFT_4K;
  localparam int unsigned FRAME_2M_W = ADDR_W - SHIFT_2M;
  localparam int unsigned PTE_SHIFT = 3;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned PTE_SLOT_W = BEAT_SHIFT - PTE_SHIFT;
  localparam int unsigned HELD_BEATS = 4;

  // A lookup that misses the cache on this entry of its beat or a later one
  // reads the next beat ahead, if the region reaches nine pages past it
  localparam int unsigned AHEAD_SLOT = 2;
  localparam int unsigned AHEAD_PAGES = 9;

  // Cache way layout
  typedef struct packed {
    logic                      page_2m;
    logic [MR_W-1:0]           region;
    logic [VPN_W-SET_BITS-1:0] vpn_high;
  } tag_t;

  localparam int unsigned CACHE_TAG_W = $bits(tag_t);
  localparam int unsigned FRAME_PAD_W = CACHE_TAG_W - FRAME_W;

  typedef struct packed {
    tag_t                   tag;
    logic [FRAME_PAD_W-1:0] pad;
    logic [FRAME_W-1:0]     frame;
  } way_t;

  localparam int unsigned CACHE_WAY_W = $bits(way_t);

  typedef struct packed {
    logic               miss;
    logic [ENTRY_W-1:0] entry;
    logic               page_2m;
    gdr_xlate_status_e  status;
    logic [ADDR_W-1:0]  addr;     // translated address, or the virtual address of a miss
  } order_t;

  // Physical address from a frame and the page offset
  function automatic logic [ADDR_W-1:0] compose(logic [FRAME_W-1:0] frame,
                                                logic [SHIFT_2M-1:0] offset, logic page_2m);
    if (page_2m) begin
      return {frame[FRAME_W-1-:FRAME_2M_W], offset};
    end
    return {frame, offset[SHIFT_4K-1:0]};
  endfunction

  // ---------------------------------------------------------------------
  // Stage 0: admit and request the region
  // ---------------------------------------------------------------------

  logic x0_valid;
  logic x1_valid;
  logic x2_valid;
  logic x3_valid;
  logic [CLIENT_W-1:0] x0_client;
  logic [CLIENT_W-1:0] x1_client;
  logic [CLIENT_W-1:0] x2_client;
  logic [CLIENT_W-1:0] x3_client;

  logic [MISS_COUNT_W-1:0] miss_free_count;
  logic [2:0] pipe_count;
  logic [MISS_COUNT_W-1:0] miss_claims;
  logic miss_room_next;
  logic [CLIENTS-1:0][ORDER_COUNT_W-1:0] order_count;
  logic [CLIENTS-1:0] order_room_next;
  logic [CLIENTS-1:0] offer_request;
  logic offer_valid;
  logic [CLIENTS-1:0] offer_grant;
  logic [CLIENT_W-1:0] offer_index;
  logic [CLIENTS-1:0] ready_q;
  logic [CLIENT_W-1:0] ready_index_q;
  logic accept;
  gdr_xlate_req_t req_in;

  assign pipe_count = 3'(x0_valid) + 3'(x1_valid) + 3'(x2_valid) + 3'(x3_valid);

  // Count every request that may still take a miss entry, the offered one included
  assign miss_claims = MISS_COUNT_W'(pipe_count) + MISS_COUNT_W'(ready_q != '0);
  assign miss_room_next = miss_free_count > miss_claims;

  // Room in each order queue for one more request
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      logic [2:0] in_flight;
      in_flight = 3'(x0_valid && (x0_client == CLIENT_W'(c))) +
          3'(x1_valid && (x1_client == CLIENT_W'(c))) +
          3'(x2_valid && (x2_client == CLIENT_W'(c))) +
          3'(x3_valid && (x3_client == CLIENT_W'(c))) + 3'(ready_q[c]);
      order_room_next[c] =
          (order_count[c] + ORDER_COUNT_W'(in_flight)) < ORDER_COUNT_W'(ORDER_DEPTH);
    end
  end

  // Offer the next cycle to one client. The offer is a register, so the ready of a client never
  // waits for the valid of another. An offer counts as taken for the room of the next one.
  assign offer_request = client_mpt_xlate_req_valid & order_room_next &
      {CLIENTS{enable && region_port_free_next && miss_room_next}};

  gdr_rr_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (offer_request),
      .grant_en   (1'b1),
      .grant_valid(offer_valid),
      .grant      (offer_grant),
      .grant_index(offer_index)
  );

  // Park the offer on PARK_CLIENT while no client asks, so that its request is taken in the
  // cycle its valid rises
  logic [CLIENTS-1:0] ready_next;
  logic [CLIENT_W-1:0] ready_index_next;

  always_comb begin
    ready_next = offer_grant;
    ready_index_next = offer_index;
    if (!offer_valid) begin
      ready_next = '0;
      ready_next[PARK_CLIENT] = order_room_next[PARK_CLIENT] && enable &&
          region_port_free_next && miss_room_next;
      ready_index_next = CLIENT_W'(PARK_CLIENT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q       <= '0;
      ready_index_q <= '0;
    end else begin
      ready_q       <= ready_next;
      ready_index_q <= ready_index_next;
    end
  end

  assign client_mpt_xlate_req_ready = ready_q;
  assign accept = (client_mpt_xlate_req_valid & ready_q) != '0;
  assign req_in = client_mpt_xlate_req[ready_index_q];

  assign region_rd_en = accept;
  assign region_rd_index = req_in.key[MR_W-1:0];

  // ---------------------------------------------------------------------
  // Stage 0: region read, end of the access
  // ---------------------------------------------------------------------

  gdr_xlate_req_t req_x0;

  always_ff @(posedge clk) begin
    if (accept) begin
      x0_client <= ready_index_q;
      req_x0    <= req_in;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 1: check the region, read the cache set
  // ---------------------------------------------------------------------

  gdr_xlate_req_t req_x1;
  logic stale_x1;
  logic key_ok_x1;
  logic rights_ok_x1;
  logic pd_ok_x1;
  logic [VPN_W-1:0] vpn_x1;
  logic [VPN_W-1:0] base_vpn_x1;
  logic [SET_BITS-1:0] set_x1;
  tag_t tag_x1;
  logic [HALF_W:0] index_low_x1;

  logic [CACHE_WAYS-1:0] line_valid[CACHE_SETS];
  logic [CACHE_WAYS-1:0] line_valid_x1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x0_valid <= 1'b0;
      x1_valid <= 1'b0;
      x2_valid <= 1'b0;
      x3_valid <= 1'b0;
    end else begin
      x0_valid <= accept;
      x1_valid <= x0_valid;
      x2_valid <= x1_valid;
      x3_valid <= x2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (x0_valid) begin
      x1_client <= x0_client;
      req_x1    <= req_x0;
      stale_x1  <= region_wr;
    end
  end

  assign key_ok_x1 = region_rd_data.valid && (region_rd_data.key_tag == req_x1.key[KEY_W-1:MR_W]);
  assign pd_ok_x1  = (region_rd_data.pd == req_x1.pd);

  always_comb begin
    unique case (req_x1.access)
      ACC_LOCAL_READ:  rights_ok_x1 = 1'b1;
      ACC_LOCAL_WRITE: rights_ok_x1 = region_rd_data.local_write;
      ACC_REMOTE_READ: rights_ok_x1 = region_rd_data.remote_read;
      default:         rights_ok_x1 = region_rd_data.remote_atomic;
    endcase
  end

  // Page numbers, hashed set and tag
  always_comb begin
    if (region_rd_data.page_2m) begin
      vpn_x1      = VPN_W'(req_x1.vaddr[ADDR_W-1:SHIFT_2M]);
      base_vpn_x1 = VPN_W'(region_rd_data.base[ADDR_W-1:SHIFT_2M]);
    end else begin
      vpn_x1      = req_x1.vaddr[ADDR_W-1:SHIFT_4K];
      base_vpn_x1 = region_rd_data.base[ADDR_W-1:SHIFT_4K];
    end
    set_x1          = vpn_x1[SET_BITS-1:0] ^ req_x1.key[SET_BITS-1:0];
    tag_x1.page_2m  = region_rd_data.page_2m;
    tag_x1.region   = req_x1.key[MR_W-1:0];
    tag_x1.vpn_high = vpn_x1[VPN_W-1:SET_BITS];
  end

  // Page-table index, low half
  assign index_low_x1  = {1'b0, vpn_x1[HALF_W-1:0]} - {1'b0, base_vpn_x1[HALF_W-1:0]};

  // Sample the valid bits with the set, so both show the cache before any fill of this cycle
  assign line_valid_x1 = line_valid[set_x1];

  // ---------------------------------------------------------------------
  // Stage 2: compare tags
  // ---------------------------------------------------------------------

  logic stale_x2;
  logic key_ok_x2;
  logic rights_ok_x2;
  logic pd_ok_x2;
  logic inside_x2;
  logic ahead_inside_x2;
  logic [SET_BITS-1:0] set_x2;
  tag_t tag_x2;
  logic page_2m_x2;
  logic [SHIFT_2M-1:0] offset_x2;
  logic [CACHE_WAYS-1:0] line_valid_x2;
  logic [HALF_W-1:0] index_low_x2;
  logic index_borrow_x2;
  logic [VPN_HIGH_W-1:0] vpn_high_x2;
  logic [VPN_HIGH_W-1:0] base_vpn_high_x2;
  logic [ADDR_W-1:0] pt_base_x2;
  way_t [CACHE_WAYS-1:0] ways_x2;
  logic [CACHE_WAYS-1:0] hit_x2;
  logic [HALF_W:0] pte_low_x2;
  logic [HALF_W-1:0] pte_high_plain_x2;
  logic [HALF_W-1:0] pte_high_carry_x2;
  gdr_xlate_status_e status_x2;

  logic inside_x1;
  logic ahead_inside_4k_x1;
  logic ahead_inside_2m_x1;

  gdr_mpt_bounds u_bounds (
      .clk     (clk),
      .en      (x0_valid),
      .start   (req_x0.vaddr),
      .len     (32'(req_x0.len)),
      .base    (region_rd_data.base),
      .limit   (region_rd_limit),
      .in_range(inside_x1)
  );

  // Room in the region for a read ahead, for either page size
  gdr_mpt_bounds u_ahead_4k (
      .clk     (clk),
      .en      (x0_valid),
      .start   (req_x0.vaddr),
      .len     (32'(AHEAD_PAGES) << SHIFT_4K),
      .base    (region_rd_data.base),
      .limit   (region_rd_limit),
      .in_range(ahead_inside_4k_x1)
  );

  gdr_mpt_bounds u_ahead_2m (
      .clk     (clk),
      .en      (x0_valid),
      .start   (req_x0.vaddr),
      .len     (32'(AHEAD_PAGES) << SHIFT_2M),
      .base    (region_rd_data.base),
      .limit   (region_rd_limit),
      .in_range(ahead_inside_2m_x1)
  );

  always_ff @(posedge clk) begin
    if (x1_valid) begin
      x2_client        <= x1_client;
      stale_x2         <= stale_x1 || region_wr;
      key_ok_x2        <= key_ok_x1;
      rights_ok_x2     <= rights_ok_x1;
      pd_ok_x2         <= pd_ok_x1;
      inside_x2        <= inside_x1;
      ahead_inside_x2  <= region_rd_data.page_2m ? ahead_inside_2m_x1 : ahead_inside_4k_x1;
      set_x2           <= set_x1;
      tag_x2           <= tag_x1;
      page_2m_x2       <= region_rd_data.page_2m;
      offset_x2        <= req_x1.vaddr[SHIFT_2M-1:0];
      line_valid_x2    <= line_valid_x1;
      index_low_x2     <= index_low_x1[HALF_W-1:0];
      index_borrow_x2  <= index_low_x1[HALF_W];
      vpn_high_x2      <= vpn_x1[VPN_W-1:HALF_W];
      base_vpn_high_x2 <= base_vpn_x1[VPN_W-1:HALF_W];
      pt_base_x2       <= region_rd_data.pt_base;
    end
  end

  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      hit_x2[w] = line_valid_x2[w] && (ways_x2[w].tag == tag_x2);
    end
  end

  // Page-table entry address, low half
  assign pte_low_x2 = {1'b0, pt_base_x2[HALF_W-1:0]} +
      {1'b0, index_low_x2[HALF_W-PTE_SHIFT-1:0], PTE_SHIFT'(0)};

  // High half for both carries of the low half, as a carry-save sum of the table base, the
  // page number and the region's first page. The page number is at or above the first page
  // whenever the entry is used, so the high index needs no wrap at its own width.
  logic [HALF_W-1:0] high_base_x2;
  logic [HALF_W-1:0] high_page_x2;
  logic [HALF_W-1:0] high_first_x2;
  logic [HALF_W-1:0] high_borrow_x2;
  logic [HALF_W-1:0] high_sum_x2;
  logic [HALF_W-1:0] high_carry_x2;
  logic [HALF_W-1:0] high_sum2_x2;
  logic [HALF_W-1:0] high_carry2_x2;
  logic [HALF_W:0] high_plus_one_x2;

  assign high_base_x2 = pt_base_x2[ADDR_W-1:HALF_W];
  assign high_page_x2 = HALF_W'({vpn_high_x2, index_low_x2[HALF_W-1-:PTE_SHIFT]});
  assign high_first_x2 = ~HALF_W'({base_vpn_high_x2, PTE_SHIFT'(0)});
  assign high_borrow_x2 = index_borrow_x2 ? ~HALF_W'(1 << PTE_SHIFT) : '0;

  // Two levels of full adders. The plus one of each complement fills the free low bit of
  // its level's carries.
  assign high_sum_x2 = high_base_x2 ^ high_page_x2 ^ high_first_x2;
  assign high_carry_x2 = {
    (high_base_x2[HALF_W-2:0] & high_page_x2[HALF_W-2:0]) |
        (high_base_x2[HALF_W-2:0] & high_first_x2[HALF_W-2:0]) |
        (high_page_x2[HALF_W-2:0] & high_first_x2[HALF_W-2:0]),
    1'b1
  };
  assign high_sum2_x2 = high_sum_x2 ^ high_carry_x2 ^ high_borrow_x2;
  assign high_carry2_x2 = {
    (high_sum_x2[HALF_W-2:0] & high_carry_x2[HALF_W-2:0]) |
        (high_sum_x2[HALF_W-2:0] & high_borrow_x2[HALF_W-2:0]) |
        (high_carry_x2[HALF_W-2:0] & high_borrow_x2[HALF_W-2:0]),
    index_borrow_x2
  };

  // Both carry-propagate sums, the second with a carry in
  assign pte_high_plain_x2 = high_sum2_x2 + high_carry2_x2;
  assign high_plus_one_x2 = {high_sum2_x2, 1'b1} + {high_carry2_x2, 1'b1};
  assign pte_high_carry_x2 = high_plus_one_x2[HALF_W:1];

  always_comb begin
    if (!key_ok_x2) begin
      status_x2 = XS_KEY;
    end else if (!inside_x2) begin
      status_x2 = XS_BOUNDS;
    end else if (!rights_ok_x2) begin
      status_x2 = XS_RIGHTS;
    end else if (!pd_ok_x2) begin
      status_x2 = XS_PD;
    end else begin
      status_x2 = XS_OK;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 3: resolve hit, miss or failure
  // ---------------------------------------------------------------------

  logic stale_x3;
  logic ahead_inside_x3;
  gdr_xlate_status_e status_x3;
  logic [CACHE_WAYS-1:0] hit_x3;
  logic [CACHE_WAYS-1:0][FRAME_W-1:0] frames_x3;
  logic [SET_BITS-1:0] set_x3;
  tag_t tag_x3;
  logic page_2m_x3;
  logic [SHIFT_2M-1:0] offset_x3;
  logic [HALF_W:0] pte_low_x3;
  logic [HALF_W-1:0] pte_high_plain_x3;
  logic [HALF_W-1:0] pte_high_carry_x3;

  logic [FRAME_W-1:0] frame_x3;
  logic [HALF_W-1:0] pte_high_x3;
  logic [ADDR_W-1:0] pte_addr_x3;
  logic cold_x3;
  logic held_hit_x3;
  logic held_err_x3;
  logic held_pte_valid_x3;
  logic [FRAME_W-1:0] held_frame_x3;
  gdr_xlate_status_e held_status_x3;
  logic miss_x3;
  logic match_valid;
  logic [ENTRY_W-1:0] match_entry;
  logic attach_x3;
  logic alloc_x3;
  logic [ENTRY_W-1:0] alloc_entry;
  order_t order_x3;

  always_ff @(posedge clk) begin
    if (x2_valid) begin
      x3_client       <= x2_client;
      stale_x3        <= stale_x2 || region_wr;
      ahead_inside_x3 <= ahead_inside_x2;
      status_x3       <= status_x2;
      hit_x3          <= hit_x2;
      set_x3          <= set_x2;
      tag_x3          <= tag_x2;
      page_2m_x3      <= page_2m_x2;
      offset_x3       <= offset_x2;
      pte_low_x3        <= pte_low_x2;
      pte_high_plain_x3 <= pte_high_plain_x2;
      pte_high_carry_x3 <= pte_high_carry_x2;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        frames_x3[w] <= ways_x2[w].frame;
      end
    end
  end

  always_comb begin
    frame_x3 = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (hit_x3[w]) frame_x3 |= frames_x3[w];
    end
  end

  // Page-table entry address, high half
  assign pte_high_x3 = pte_low_x3[HALF_W] ? pte_high_carry_x3 : pte_high_plain_x3;

  assign pte_addr_x3 = {pte_high_x3, pte_low_x3[HALF_W-1:0]};

  // A lookup that misses the cache takes its entry from a held beat if it can
  assign cold_x3 = x3_valid && (status_x3 == XS_OK) && (hit_x3 == '0);
  assign miss_x3 = cold_x3 && !held_hit_x3;

  always_comb begin
    if (held_err_x3) begin
      held_status_x3 = XS_DMA;
    end else if (!held_pte_valid_x3) begin
      held_status_x3 = XS_PTE;
    end else begin
      held_status_x3 = XS_OK;
    end
  end

  // Share a matching entry. A request that read the region before a write never finds a
  // newer one here, because those come from requests behind it.
  assign attach_x3 = miss_x3 && match_valid;
  assign alloc_x3  = miss_x3 && !attach_x3;

  always_comb begin
    order_x3.miss    = miss_x3;
    order_x3.entry   = attach_x3 ? match_entry : alloc_entry;
    order_x3.page_2m = page_2m_x3;
    order_x3.status  = status_x3;
    order_x3.addr    = '0;
    if (miss_x3) begin
      order_x3.addr = ADDR_W'(offset_x3);
    end else if (cold_x3) begin
      order_x3.status = held_status_x3;
      if (held_status_x3 == XS_OK) begin
        order_x3.addr = compose(held_frame_x3, offset_x3, page_2m_x3);
      end
    end else if (status_x3 == XS_OK) begin
      order_x3.addr = compose(frame_x3, offset_x3, page_2m_x3);
    end
  end

  // ---------------------------------------------------------------------
  // Miss entries and cache fills
  // ---------------------------------------------------------------------

  logic [MISS_ENTRIES-1:0] entry_done;
  gdr_xlate_status_e entry_status[MISS_ENTRIES];
  logic [MISS_ENTRIES-1:0][FRAME_W-1:0] entry_frame;
  logic [CLIENTS-1:0] release_valid;
  logic [CLIENTS-1:0][ENTRY_W-1:0] release_entry;
  logic fill_valid;
  logic [SET_BITS-1:0] fill_set;
  logic [CACHE_TAG_W-1:0] fill_tag;
  logic [FRAME_W-1:0] fill_frame;
  logic beat_valid;
  logic [ADDR_W-1:BEAT_SHIFT] beat_addr;
  logic beat_err;
  logic [DATA_W-1:0] beat_data;
  logic ahead_valid_q;
  logic [ADDR_W-1:BEAT_SHIFT] ahead_beat_q;
  logic ahead_held;
  logic ahead_room;

  // Read the next beat of the page table ahead of a lookup that missed the
  // cache late in its beat, so that a walk through a region finds its pages
  // known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_valid_q <= 1'b0;
    end else begin
      ahead_valid_q <= cold_x3 && !stale_x3 && ahead_inside_x3 &&
          (pte_addr_x3[BEAT_SHIFT-1:PTE_SHIFT] >= PTE_SLOT_W'(AHEAD_SLOT));
    end
  end

  always_ff @(posedge clk) begin
    if (cold_x3) ahead_beat_q <= pte_addr_x3[ADDR_W-1:BEAT_SHIFT] + 1'b1;
  end

  // Leave a miss entry for every request in flight and the next one, so
  // admission never finds the entries short
  assign ahead_room = miss_free_count > miss_claims + MISS_COUNT_W'(2);

  gdr_mpt_beats #(
      .BEATS  (HELD_BEATS),
      .FRAME_W(FRAME_W)
  ) u_beats (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (region_wr),
      .write_valid     (beat_valid),
      .write_addr      (beat_addr),
      .write_err       (beat_err),
      .write_data      (beat_data),
      .lookup_addr     (pte_addr_x3[ADDR_W-1:BEAT_SHIFT]),
      .lookup_slot     (pte_addr_x3[BEAT_SHIFT-1:PTE_SHIFT]),
      .lookup_hit      (held_hit_x3),
      .lookup_err      (held_err_x3),
      .lookup_pte_valid(held_pte_valid_x3),
      .lookup_frame    (held_frame_x3),
      .ahead_addr      (ahead_beat_q),
      .ahead_held      (ahead_held)
  );

  gdr_mpt_miss #(
      .ENTRIES(MISS_ENTRIES),
      .READS(PTE_READS),
      .CLIENTS(CLIENTS),
      .SET_BITS(SET_BITS),
      .LINE_TAG_W(CACHE_TAG_W),
      .FRAME_W(FRAME_W)
  ) u_miss (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (region_wr),
      .lookup_set           (set_x3),
      .lookup_tag           (tag_x3),
      .match_valid          (match_valid),
      .match_entry          (match_entry),
      .alloc_valid          (alloc_x3),
      .alloc_set            (set_x3),
      .alloc_tag            (tag_x3),
      .alloc_pte_addr       (pte_addr_x3),
      .alloc_stale          (stale_x3),
      .alloc_entry          (alloc_entry),
      .free_count           (miss_free_count),
      .attach_valid         (attach_x3),
      .attach_entry         (match_entry),
      .ahead_valid          (ahead_valid_q && !ahead_held),
      .ahead_beat           (ahead_beat_q),
      .ahead_room           (ahead_room),
      .release_valid        (release_valid),
      .release_entry        (release_entry),
      .entry_done           (entry_done),
      .entry_status         (entry_status),
      .entry_frame          (entry_frame),
      .mpt_dma_rd_req_valid (mpt_dma_rd_req_valid),
      .mpt_dma_rd_req_ready (mpt_dma_rd_req_ready),
      .mpt_dma_rd_req       (mpt_dma_rd_req),
      .dma_mpt_rd_data_valid(dma_mpt_rd_data_valid),
      .dma_mpt_rd_data      (dma_mpt_rd_data),
      .fill_valid           (fill_valid),
      .fill_set             (fill_set),
      .fill_tag             (fill_tag),
      .fill_frame           (fill_frame),
      .beat_valid           (beat_valid),
      .beat_addr            (beat_addr),
      .beat_err             (beat_err),
      .beat_data            (beat_data)
  );

  // Choose a victim: the lowest empty way, else the set's round-robin pointer
  logic [$clog2(CACHE_WAYS)-1:0] victim_pointer[CACHE_SETS];
  logic [CACHE_WAYS-1:0] fill_line_valid;
  logic [$clog2(CACHE_WAYS)-1:0] fill_way;
  logic fill_write;
  way_t fill_entry;

  assign fill_write = fill_valid && !region_wr;
  assign fill_line_valid = line_valid[fill_set];

  always_comb begin
    fill_way = victim_pointer[fill_set];
    for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
      if (!fill_line_valid[w]) fill_way = $clog2(CACHE_WAYS)'(w);
    end
    fill_entry.tag   = tag_t'(fill_tag);
    fill_entry.pad   = '0;
    fill_entry.frame = fill_frame;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        line_valid[s]     <= '0;
        victim_pointer[s] <= '0;
      end
    end else if (region_wr) begin
      // Flush on any region write
      for (int s = 0; s < CACHE_SETS; s++) begin
        line_valid[s] <= '0;
      end
    end else if (fill_write) begin
      line_valid[fill_set][fill_way] <= 1'b1;
      if (fill_line_valid == '1) victim_pointer[fill_set] <= victim_pointer[fill_set] + 1'b1;
    end
  end

  // One array per way, so a fill writes a whole word
  for (genvar w = 0; w < CACHE_WAYS; w++) begin : g_way
    gdr_ram_1r1w #(
        .DEPTH(CACHE_SETS),
        .WIDTH(CACHE_WAY_W)
    ) u_cache (
        .clk    (clk),
        .wr_en  (fill_write && (fill_way == $clog2(CACHE_WAYS)'(w))),
        .wr_addr(fill_set),
        .wr_data(fill_entry),
        .wr_strb(1'b1),
        .rd_en  (x1_valid),
        .rd_addr(set_x1),
        .rd_data(ways_x2[w])
    );
  end

  // ---------------------------------------------------------------------
  // Per-client order and responses
  // ---------------------------------------------------------------------

  logic [CLIENTS-1:0] order_arrive;
  logic [CLIENTS-1:0] order_bypass;
  logic [CLIENTS-1:0] order_push;
  logic [CLIENTS-1:0] order_valid;
  logic [CLIENTS-1:0] order_pop;
  logic [CLIENTS-1:0] order_in_ready;
  logic [CLIENTS-1:0] order_almost_full;
  order_t order_head[CLIENTS];
  gdr_xlate_rsp_t rsp_next[CLIENTS];
  gdr_xlate_rsp_t rsp_bypass;
  logic unused_order;

  // Result of the resolve stage, for a client with nothing older waiting
  assign rsp_bypass.status = order_x3.status;
  assign rsp_bypass.paddr  = order_x3.addr;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    // Answer a known result straight from the resolve stage while the client's queue is empty,
    // which saves the queue's cycle on the hit latency
    assign order_arrive[c] = x3_valid && (x3_client == CLIENT_W'(c));
    assign order_bypass[c] = order_arrive[c] && !miss_x3 && (order_count[c] == '0);
    assign order_push[c] = order_arrive[c] && !order_bypass[c];

    gdr_fifo #(
        .T    (order_t),
        .DEPTH(ORDER_DEPTH)
    ) u_order (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (order_push[c]),
        .in_ready   (order_in_ready[c]),
        .in_data    (order_x3),
        .out_valid  (order_valid[c]),
        .out_ready  (order_pop[c]),
        .out_data   (order_head[c]),
        .count      (order_count[c]),
        .almost_full(order_almost_full[c])
    );

    // Answer the oldest request once its result is known
    assign order_pop[c] = order_valid[c] &&
        (!order_head[c].miss || entry_done[order_head[c].entry]);
    assign release_valid[c] = order_pop[c] && order_head[c].miss;
    assign release_entry[c] = order_head[c].entry;

    always_comb begin
      rsp_next[c].status = order_head[c].status;
      rsp_next[c].paddr  = order_head[c].addr;
      if (order_head[c].miss) begin
        rsp_next[c].status = entry_status[order_head[c].entry];
        rsp_next[c].paddr = (entry_status[order_head[c].entry] == XS_OK) ?
            compose(entry_frame[order_head[c].entry], order_head[c].addr[SHIFT_2M-1:0],
                    order_head[c].page_2m) : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mpt_client_xlate_rsp_valid[c] <= 1'b0;
      end else begin
        mpt_client_xlate_rsp_valid[c] <= order_pop[c] || order_bypass[c];
      end
    end

    always_ff @(posedge clk) begin
      if (order_pop[c] || order_bypass[c]) begin
        mpt_client_xlate_rsp[c] <= order_bypass[c] ? rsp_bypass : rsp_next[c];
      end
    end
  end

  // Remote write rights are checked at the receive side only, the limit stands for the length,
  // the length of a request is used up by stage 0, and the carry in of a sum has no bit of its
  // own
  assign unused_order = ^{
          order_in_ready,
          order_almost_full,
          region_rd_data.remote_write,
          region_rd_data.length,
          req_x1.len,
          high_plus_one_x2[0]
      };

endmodule
