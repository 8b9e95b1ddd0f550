// Recent page-table beats

module gdr_mpt_beats
  import gdr_pkg::*;
#(
    parameter int BEATS = 4,
    parameter int FRAME_W = 52,
    localparam int BEAT_SHIFT = $clog2(BEAT_BYTES),
    localparam int PTE_SLOTS = BEAT_BYTES / 8,
    localparam int PTE_SLOT_W = $clog2(PTE_SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Region write: forget every beat
    input logic flush,

    // Beat read from the page table
    input logic                       write_valid,
    input logic [ADDR_W-1:BEAT_SHIFT] write_addr,
    input logic                       write_err,
    input logic [         DATA_W-1:0] write_data,

    // Entry of a lookup
    input  logic [ADDR_W-1:BEAT_SHIFT] lookup_addr,
    input  logic [     PTE_SLOT_W-1:0] lookup_slot,
    output logic                       lookup_hit,
    output logic                       lookup_err,
    output logic                       lookup_pte_valid,
    output logic [        FRAME_W-1:0] lookup_frame,

    // Beat wanted ahead of use
    input  logic [ADDR_W-1:BEAT_SHIFT] ahead_addr,
    output logic                       ahead_held
);

  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned PTE_BITS = 64;

  typedef struct packed {
    logic                              err;
    logic [PTE_SLOTS-1:0]              pte_valid;
    logic [PTE_SLOTS-1:0][FRAME_W-1:0] frame;
    logic [ADDR_W-1:BEAT_SHIFT]        addr;
  } beat_t;

  if (BEATS != (1 << BEAT_W)) begin : g_bad_beats
    $error("gdr_mpt_beats: BEATS must be a power of two");
  end

  logic  [ BEATS-1:0] held;
  beat_t [ BEATS-1:0] beat;
  logic  [BEAT_W-1:0] next_q;
  beat_t              incoming;
  logic               unused_rsvd;
  logic  [DATA_W-1:0] rsvd_bits;

  // Split the beat into its entries
  always_comb begin
    incoming.err  = write_err;
    incoming.addr = write_addr;
    rsvd_bits     = '0;
    for (int s = 0; s < PTE_SLOTS; s++) begin
      gdr_pte_t pte;
      pte = gdr_pte_t'(write_data[s*PTE_BITS+:PTE_BITS]);
      incoming.pte_valid[s] = pte.valid;
      incoming.frame[s] = FRAME_W'(pte.frame);
      rsvd_bits[s*PTE_BITS+:PTE_BITS] = {52'h0, pte.rsvd, 1'b0};
    end
  end

  assign unused_rsvd = ^rsvd_bits;

  // Write a beat over its older copy, or else over the oldest beat
  logic              write_again;
  logic [BEAT_W-1:0] write_index;

  always_comb begin
    write_again = 1'b0;
    write_index = next_q;
    for (int b = 0; b < BEATS; b++) begin
      if (held[b] && (beat[b].addr == write_addr)) begin
        write_again = 1'b1;
        write_index = BEAT_W'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held   <= '0;
      next_q <= '0;
    end else if (flush) begin
      held <= '0;
    end else if (write_valid) begin
      held[write_index] <= 1'b1;
      if (!write_again) next_q <= next_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) beat[write_index] <= incoming;
  end

  // Look up both addresses
  always_comb begin
    lookup_hit = 1'b0;
    lookup_err = 1'b0;
    lookup_pte_valid = 1'b0;
    lookup_frame = '0;
    ahead_held = 1'b0;
    for (int b = 0; b < BEATS; b++) begin
      if (held[b] && (beat[b].addr == lookup_addr)) begin
        lookup_hit = 1'b1;
        lookup_err |= beat[b].err;
        lookup_pte_valid |= beat[b].pte_valid[lookup_slot];
        lookup_frame |= beat[b].frame[lookup_slot];
      end
      if (held[b] && (beat[b].addr == ahead_addr)) ahead_held = 1'b1;
    end
  end

endmodule
