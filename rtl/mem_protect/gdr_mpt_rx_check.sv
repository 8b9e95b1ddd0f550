// Receive rkey check

module gdr_mpt_rx_check
  import gdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    input  logic          parser_mpt_event_valid,
    output logic          parser_mpt_event_ready,
    input  gdr_rx_event_t parser_mpt_event,

    // Region read, answered two cycles after the request
    output logic                   region_rd_en,
    output logic        [MR_W-1:0] region_rd_index,
    input  gdr_region_t            region_rd_data,
    input  logic        [ADDR_W:0] region_rd_limit,

    output logic            rx_ctx_event_valid,
    input  logic            rx_ctx_event_ready,
    output gdr_rx_checked_t rx_ctx_event
);

  // Handshake in to event out, in cycles, stated for the checker and the testbench
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned RX_CHECK_LATENCY = 3;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ATOMIC_BYTES = 8;

  typedef enum logic [1:0] {
    NEED_NONE   = 2'd0,
    NEED_WRITE  = 2'd1,
    NEED_READ   = 2'd2,
    NEED_ATOMIC = 2'd3
  } need_e;

  logic accept;
  need_e need_s0;
  logic [31:0] len_s0;

  logic s1_valid;
  gdr_rx_event_t event_s1;
  need_e need_s1;
  logic [31:0] len_s1;

  logic s2_valid;
  gdr_rx_event_t event_s2;
  need_e need_s2;
  logic aligned_s2;
  logic key_ok_s2;
  logic rights_ok_s2;
  logic inside_s2;
  gdr_rx_checked_t checked_event_s2;

  logic [OUT_COUNT_W-1:0] out_count;
  logic out_in_ready;
  logic out_almost_full;
  logic unused_out;

  // Hold the parser off until the output FIFO has room for every event in flight
  assign parser_mpt_event_ready = enable &&
      (out_count + OUT_COUNT_W'(s1_valid) + OUT_COUNT_W'(s2_valid) < OUT_COUNT_W'(OUT_DEPTH));
  assign accept = parser_mpt_event_valid && parser_mpt_event_ready;

  // Classify the access and its length
  always_comb begin
    need_s0 = NEED_NONE;
    len_s0  = 32'(parser_mpt_event.pay_len);
    if (parser_mpt_event.kind != RXE_TAIL) begin
      if (gdr_op_is_write(parser_mpt_event.opcode)) begin
        need_s0 = NEED_WRITE;
      end else if (parser_mpt_event.opcode == OP_READ_REQ) begin
        need_s0 = NEED_READ;
        len_s0  = parser_mpt_event.ext.read_req.len;
      end else if ((parser_mpt_event.opcode == OP_CMP_SWAP) ||
                   (parser_mpt_event.opcode == OP_FETCH_ADD)) begin
        need_s0 = NEED_ATOMIC;
        len_s0  = 32'(ATOMIC_BYTES);
      end
    end
  end

  // Read the region of the rkey; WRITE, READ and atomic extensions share its place
  assign region_rd_en = accept;
  assign region_rd_index = parser_mpt_event.ext.write.rkey[MR_W-1:0];

  // Stage 1: the region is read, and the end of the access formed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= accept;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      event_s1 <= parser_mpt_event;
      need_s1  <= need_s0;
      len_s1   <= len_s0;
    end
  end

  gdr_mpt_bounds u_bounds (
      .clk     (clk),
      .en      (s1_valid),
      .start   (event_s1.ext.write.raddr),
      .len     (len_s1),
      .base    (region_rd_data.base),
      .limit   (region_rd_limit),
      .in_range(inside_s2)
  );

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      event_s2   <= event_s1;
      need_s2    <= need_s1;
      aligned_s2 <= (need_s1 != NEED_ATOMIC) || (event_s1.ext.write.raddr[2:0] == 3'd0);
    end
  end

  // Stage 2: check the region as it arrives
  assign key_ok_s2 = region_rd_data.valid &&
      (region_rd_data.key_tag == event_s2.ext.write.rkey[KEY_W-1:MR_W]);

  always_comb begin
    unique case (need_s2)
      NEED_WRITE:  rights_ok_s2 = region_rd_data.remote_write;
      NEED_READ:   rights_ok_s2 = region_rd_data.remote_read;
      NEED_ATOMIC: rights_ok_s2 = region_rd_data.remote_atomic;
      default:     rights_ok_s2 = 1'b0;
    endcase
  end

  always_comb begin
    checked_event_s2.ev   = event_s2;
    checked_event_s2.prot = '0;
    if (need_s2 != NEED_NONE) begin
      checked_event_s2.prot.checked   = 1'b1;
      checked_event_s2.prot.key_ok    = key_ok_s2;
      checked_event_s2.prot.bounds_ok = inside_s2 && aligned_s2;
      checked_event_s2.prot.rights_ok = rights_ok_s2;
      checked_event_s2.prot.pd        = region_rd_data.pd;
    end
  end

  gdr_fifo #(
      .T    (gdr_rx_checked_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (s2_valid),
      .in_ready   (out_in_ready),
      .in_data    (checked_event_s2),
      .out_valid  (rx_ctx_event_valid),
      .out_ready  (rx_ctx_event_ready),
      .out_data   (rx_ctx_event),
      .count      (out_count),
      .almost_full(out_almost_full)
  );

  // Page-table fields serve translation only, and the limit stands for the length
  assign unused_out = ^{
          out_in_ready,
          out_almost_full,
          region_rd_data.pt_base,
          region_rd_data.length,
          region_rd_data.page_2m,
          region_rd_data.local_write
      };

endmodule
