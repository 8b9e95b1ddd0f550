// Context pipeline: lookup, bank read, forwarding, execute, write

module gdr_ctx_pipe
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
#(
    parameter type OP_T  = gdr_pa_op_t,
    parameter int  DYN_W = RSP_W
) (
    input logic clk,
    input logic rst_n,

    // Issue slot
    input logic     s0_valid,
    input ctx_ctl_t s0_ctl,
    input OP_T      s0_op,

    // Tag copy of this pipeline, written by the victim engine
    input logic                  tag_wr_en,
    input logic [     SET_W-1:0] tag_wr_set,
    input logic [SET_TAGS_W-1:0] tag_wr_data,

    // Lookup verdict at stage 1
    output ctx_lookup_t s1_lookup,
    output OP_T         s1_op,
    input  logic        s1_proceed,

    // Stage 2 access, for the LRU
    output logic              s2_valid,
    output logic [SLOT_W-1:0] s2_slot,

    // Fill buffer read, data one cycle later
    output logic              fill_rd_en,
    output logic [MISS_W-1:0] fill_rd_miss,
    input  logic [ CFG_W-1:0] fill_cfg,
    input  logic [ DYN_W-1:0] fill_dyn,

    // Write-back buffer capture
    output logic              wb_buf_wr_en,
    output logic [MISS_W-1:0] wb_buf_wr_miss,
    output logic [ DYN_W-1:0] wb_buf_wr_data,

    // Execute stage
    output logic              exec_valid,
    output logic [SLOT_W-1:0] exec_slot,
    output OP_T               exec_op,
    output logic [ CFG_W-1:0] exec_cfg,
    output logic [ DYN_W-1:0] exec_dyn,
    input  logic [ DYN_W-1:0] exec_next,
    input  logic              exec_keep,
    output logic              exec_held,

    // Write stage
    output logic [ QPN_W-1:0] wr_qpn,
    output logic [SLOT_W-1:0] wr_slot,
    output logic              wr_dyn_en,
    output logic              wr_cfg_en,
    output logic [ DYN_W-1:0] wr_dyn,
    output logic              wr_exec,

    // Configuration written by a QP command, at the execute stage
    output logic              cfg_fill_valid,
    output logic [ QPN_W-1:0] cfg_fill_qpn,

    // Occupancy for pins
    output logic [4:0]             pin_valid,
    output logic [4:0][SLOT_W-1:0] pin_slot
);

  // Stage registers
  logic v_s1, v_s2, v_s3, v_ex, v_wr, v_wr2;
  ctx_ctl_t ctl_s1, ctl_s2, ctl_s3;
  /* verilator lint_off UNUSEDSIGNAL */  // lookup fields end here, synthesis trims them
  ctx_ctl_t ctl_ex;
  /* verilator lint_on UNUSEDSIGNAL */
  OP_T op_s2, op_s3;
  logic [SLOT_W-1:0] slot_s2, slot_s3, slot_ex, slot_wr2;

  logic [SET_TAGS_W-1:0] tags_s1;
  logic [WAYS-1:0] way_hit_s1;
  logic [WAY_W-1:0] hit_way_s1;
  logic go_s2;
  logic [SLOT_W-1:0] slot_s1;

  // Forwarding selects, decided one stage early
  logic fwd_ex_dyn_s3, fwd_wr_dyn_s3, fwd_wr2_dyn_s3;
  logic fwd_ex_cfg_s3, fwd_wr_cfg_s3, fwd_wr2_cfg_s3;

  logic [CFG_W-1:0] bank_cfg_s3;
  logic [DYN_W-1:0] bank_dyn_s3;
  logic [CFG_W-1:0] cfg_ex_d;
  logic [DYN_W-1:0] dyn_ex_d;
  logic [CFG_W-1:0] cfg_ex;
  logic [DYN_W-1:0] dyn_ex;
  logic [CFG_W-1:0] cfg_next_ex;
  logic [DYN_W-1:0] dyn_next_ex;

  logic keep_ex, keep_wr;

  logic [CFG_W-1:0] cfg_wr, cfg_wr2;
  logic [DYN_W-1:0] dyn_wr2;
  ctx_action_e action_wr;
  logic [QPN_W-1:0] qpn_wr;
  logic [SLOT_W-1:0] slot_wr;

  // Read the tags of the set at issue
  gdr_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(SET_TAGS_W)
  ) u_tags (
      .clk    (clk),
      .wr_en  (tag_wr_en),
      .wr_addr(tag_wr_set),
      .wr_data(tag_wr_data),
      .wr_strb(1'b1),
      .rd_en  (s0_valid && ctx_needs_lookup(s0_ctl.action)),
      .rd_addr(ctx_set(s0_ctl.qpn)),
      .rd_data(tags_s1)
  );

  // Compare the tags
  always_comb begin
    hit_way_s1 = '0;
    for (int way = 0; way < WAYS; way++) begin
      way_hit_s1[way] = tags_s1[way*WAY_TAG_W+CTX_TAG_W] &&
          (tags_s1[way*WAY_TAG_W+:CTX_TAG_W] == ctx_tag(ctl_s1.qpn));
      if (way_hit_s1[way]) hit_way_s1 = WAY_W'(way);
    end
  end

  assign slot_s1 = ctx_needs_lookup(
      ctl_s1.action
  ) ? ctx_slot(
      ctx_set(ctl_s1.qpn), hit_way_s1
  ) : ctl_s1.slot;

  assign s1_lookup.valid = v_s1 && ctx_needs_lookup(ctl_s1.action);
  assign s1_lookup.ctl = ctl_s1;
  assign s1_lookup.hit = |way_hit_s1;
  assign s1_lookup.slot = slot_s1;

  assign go_s2 = v_s1 && (ctx_needs_lookup(ctl_s1.action) ? s1_proceed : 1'b1);

  // Valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s1  <= 1'b0;
      v_s2  <= 1'b0;
      v_s3  <= 1'b0;
      v_ex  <= 1'b0;
      v_wr  <= 1'b0;
      v_wr2 <= 1'b0;
    end else begin
      v_s1  <= s0_valid;
      v_s2  <= go_s2;
      v_s3  <= v_s2;
      v_ex  <= v_s3;
      v_wr  <= v_ex;
      v_wr2 <= v_wr;
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    if (s0_valid) begin
      ctl_s1 <= s0_ctl;
      s1_op  <= s0_op;
    end
  end

  // Stage 2 and the forwarding selects for stage 3
  always_ff @(posedge clk) begin
    if (go_s2) begin
      ctl_s2  <= ctl_s1;
      op_s2   <= s1_op;
      slot_s2 <= slot_s1;
    end
    if (v_s2) begin
      ctl_s3 <= ctl_s2;
      op_s3 <= op_s2;
      slot_s3 <= slot_s2;
      fwd_ex_dyn_s3 <= v_s3 && (slot_s3 == slot_s2) && ctx_writes_dyn(ctl_s3.action);
      fwd_wr_dyn_s3 <= v_ex && (slot_ex == slot_s2) && ctx_writes_dyn(ctl_ex.action);
      fwd_wr2_dyn_s3 <= v_wr && (slot_wr == slot_s2) && wr_dyn_en;
      fwd_ex_cfg_s3 <= v_s3 && (slot_s3 == slot_s2) && ctx_writes_cfg(ctl_s3.action);
      fwd_wr_cfg_s3 <= v_ex && (slot_ex == slot_s2) && ctx_writes_cfg(ctl_ex.action);
      fwd_wr2_cfg_s3 <= v_wr && (slot_wr == slot_s2) && wr_cfg_en;
    end
  end

  assign s2_valid = v_s2;
  assign s2_slot  = slot_s2;

  // Read both banks at stage 2
  gdr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(CFG_W)
  ) u_cfg_bank (
      .clk    (clk),
      .wr_en  (wr_cfg_en),
      .wr_addr(slot_wr),
      .wr_data(cfg_wr),
      .wr_strb(1'b1),
      .rd_en  (v_s2),
      .rd_addr(slot_s2),
      .rd_data(bank_cfg_s3)
  );

  gdr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(DYN_W)
  ) u_dyn_bank (
      .clk    (clk),
      .wr_en  (wr_dyn_en),
      .wr_addr(slot_wr),
      .wr_data(wr_dyn),
      .wr_strb(1'b1),
      .rd_en  (v_s2),
      .rd_addr(slot_s2),
      .rd_data(bank_dyn_s3)
  );

  // Fetch fill data so it meets the operation at the execute stage
  assign fill_rd_en   = v_s3 && ctx_writes_cfg(ctl_s3.action);
  assign fill_rd_miss = ctl_s3.miss;

  // Next state of the operation at the execute stage
  always_comb begin
    cfg_next_ex = ctx_writes_cfg(ctl_ex.action) ? fill_cfg : cfg_ex;
    unique case (ctl_ex.action)
      ACT_FILL:                            dyn_next_ex = fill_dyn;
      ACT_LOOKUP, ACT_REPLAY, ACT_RELEASE: dyn_next_ex = keep_ex ? dyn_ex : exec_next;
      default:                             dyn_next_ex = dyn_ex;
    endcase
  end

  // Forward the newest value; the execute stage sits last so its loop stays short
  always_comb begin
    cfg_ex_d = bank_cfg_s3;
    if (fwd_wr2_cfg_s3) cfg_ex_d = cfg_wr2;
    if (fwd_wr_cfg_s3) cfg_ex_d = cfg_wr;
    if (fwd_ex_cfg_s3) cfg_ex_d = cfg_next_ex;

    dyn_ex_d = bank_dyn_s3;
    if (fwd_wr2_dyn_s3) dyn_ex_d = dyn_wr2;
    if (fwd_wr_dyn_s3) dyn_ex_d = wr_dyn;
    if (fwd_ex_dyn_s3) dyn_ex_d = dyn_next_ex;
  end

  // Execute stage
  always_ff @(posedge clk) begin
    if (v_s3) begin
      ctl_ex  <= ctl_s3;
      exec_op <= op_s3;
      slot_ex <= slot_s3;
      cfg_ex  <= cfg_ex_d;
      dyn_ex  <= dyn_ex_d;
    end
  end

  // Keep the pool entries of a QP released in READY, so that its bitmaps still hold the marks
  // the peer was told of when the line is read again
  assign keep_ex = ctx_to_exec(ctl_ex.action) && exec_keep;

  assign exec_held = v_ex && ctx_to_exec(ctl_ex.action);
  assign exec_valid = exec_held && !keep_ex;
  assign cfg_fill_valid = v_ex && (ctl_ex.action == ACT_FILL_CFG);
  assign cfg_fill_qpn = ctl_ex.qpn;
  assign exec_slot = slot_ex;
  assign exec_cfg = cfg_ex;
  assign exec_dyn = dyn_ex;

  // Capture the line for a write-back
  assign wb_buf_wr_en = v_ex && (ctl_ex.action == ACT_WB_READ);
  assign wb_buf_wr_miss = ctl_ex.miss;
  assign wb_buf_wr_data = dyn_ex;

  // Write stage
  always_ff @(posedge clk) begin
    if (v_ex) begin
      action_wr <= ctl_ex.action;
      keep_wr <= keep_ex;
      qpn_wr <= ctl_ex.qpn;
      slot_wr <= slot_ex;
      cfg_wr <= cfg_next_ex;
      wr_dyn <= dyn_next_ex;
    end
  end

  assign wr_qpn    = qpn_wr;
  assign wr_slot   = slot_wr;
  assign wr_dyn_en = v_wr && ctx_writes_dyn(action_wr);
  assign wr_cfg_en = v_wr && ctx_writes_cfg(action_wr);
  assign wr_exec   = v_wr && ctx_to_exec(action_wr) && !keep_wr;

  // Second write stage, kept for the read that passed the write
  always_ff @(posedge clk) begin
    if (v_wr) begin
      slot_wr2 <= slot_wr;
      cfg_wr2  <= cfg_wr;
      dyn_wr2  <= wr_dyn;
    end
  end

  // Slots held by operations past the lookup
  assign pin_valid = {v_wr2, v_wr, v_ex, v_s3, v_s2};
  assign pin_slot  = {slot_wr2, slot_wr, slot_ex, slot_s3, slot_s2};

endmodule
