// Context cache miss entries and lookup verdicts

module gdr_ctx_miss
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage 1 lookups of both pipelines
    input  ctx_lookup_t a_lookup,
    /* verilator lint_off UNUSEDSIGNAL */  // only a dropped packet's event is read
    input  gdr_pa_op_t  a_op,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        a_proceed,
    input  ctx_lookup_t b_lookup,
    /* verilator lint_off UNUSEDSIGNAL */  // only a dropped packet's event is read
    input  gdr_pb_op_t  b_op,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        b_proceed,

    output logic room_guaranteed,
    output logic room_parser,

    // Pending pool
    input  logic [  POOL_CNT_W-1:0]             pool_free,
    output logic                                a_take,
    output logic                                b_take,
    output logic [             1:0]             count_take,
    output logic                                count_give,
    output logic                                a_append,
    output logic [      MISS_W-1:0]             a_append_miss,
    output logic                                b_append,
    output logic [      MISS_W-1:0]             b_append_miss,
    input  logic [MISS_ENTRIES-1:0]             list_drained,
    output logic [MISS_ENTRIES-1:0]             replay_enable,
    output logic [MISS_ENTRIES-1:0]             replay_failed,
    output logic [MISS_ENTRIES-1:0][SLOT_W-1:0] entry_slot,

    // Victim engine
    output logic               [MISS_ENTRIES-1:0]             vic_req_valid,
    output ctx_victim_kind_e   [MISS_ENTRIES-1:0]             vic_req_kind,
    output logic               [MISS_ENTRIES-1:0][ QPN_W-1:0] vic_req_qpn,
    output logic               [MISS_ENTRIES-1:0][SLOT_W-1:0] vic_req_slot,
    input  logic                                              vic_res_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // eviction counts are taken in the victim engine
    input  ctx_victim_result_t                                vic_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [       SLOTS-1:0]             slot_failed,
    output logic                                              fail_mark_valid,
    output logic               [      SLOT_W-1:0]             fail_mark_slot,
    output logic                                              fail_mark_set,

    // Fill and write-back engine
    output logic [MISS_ENTRIES-1:0]            rd_want,
    output logic [MISS_ENTRIES-1:0]            rd_whole,
    output logic [MISS_ENTRIES-1:0][QPN_W-1:0] rd_qpn,
    input  logic                               rd_issue,
    input  logic [      MISS_W-1:0]            rd_issue_miss,
    input  logic                               rd_done,
    input  logic [      MISS_W-1:0]            rd_done_miss,
    input  logic                               rd_done_err,
    output logic [MISS_ENTRIES-1:0]            wr_want,
    output logic [MISS_ENTRIES-1:0][QPN_W-1:0] wr_qpn,
    input  logic                               wr_issue,
    input  logic [      MISS_W-1:0]            wr_issue_miss,
    input  logic                               wr_done,
    input  logic [      MISS_W-1:0]            wr_done_miss,
    input  logic                               wr_done_err,
    input  logic                               a_wb_capture,
    input  logic [      MISS_W-1:0]            a_wb_capture_miss,
    input  logic                               b_wb_capture,
    input  logic [      MISS_W-1:0]            b_wb_capture_miss,

    // Internal operations for the pipelines
    output logic          a_internal_valid,
    output ctx_internal_t a_internal,
    input  logic          a_internal_ready,
    output logic          b_internal_valid,
    output ctx_internal_t b_internal,
    input  logic          b_internal_ready,

    // Pins
    output logic [MISS_ENTRIES-1:0]             miss_pin_valid,
    output logic [MISS_ENTRIES-1:0][SLOT_W-1:0] miss_pin_slot,
    output logic                                open_valid,
    output logic [       QPN_W-1:0]             open_qpn,

    // QP commands
    output logic            cmd_res_valid,
    output ctx_cmd_result_e cmd_res,
    output logic            cmd_done,
    output logic            cmd_err,

    // Packets dropped at their HEAD
    output logic           ctx_place_drop_valid,
    input  logic           ctx_place_drop_ready,
    output gdr_place_req_t ctx_place_drop,

    // Event counts
    output logic [1:0] hit_count,
    output logic [1:0] miss_count,
    output logic       drop_pool_pulse,
    output logic       drop_miss_pulse,
    output logic       dma_err_pulse,

    // Failed reads for the error registers
    output logic             fill_err_valid,
    output logic [QPN_W-1:0] fill_err_qpn
);

  localparam int GUARD = 2;
  localparam int DROP_DEPTH = 4;
  localparam int DROP_COUNT_W = $clog2(DROP_DEPTH + 1);

  // Entry state
  logic [MISS_ENTRIES-1:0] e_valid;
  logic [MISS_ENTRIES-1:0] e_active;
  logic [MISS_ENTRIES-1:0][QPN_W-1:0] e_qpn;
  logic [MISS_ENTRIES-1:0] e_cmd;
  logic [MISS_ENTRIES-1:0] e_cfg_only;
  logic [MISS_ENTRIES-1:0] e_destroy;
  logic [MISS_ENTRIES-1:0][SLOT_W-1:0] e_slot;
  logic [MISS_ENTRIES-1:0] e_slot_valid;
  logic [MISS_ENTRIES-1:0] e_placed;
  logic [MISS_ENTRIES-1:0] e_vic_want;
  ctx_victim_kind_e [MISS_ENTRIES-1:0] e_vic_kind;
  logic [MISS_ENTRIES-1:0] e_read_need;
  logic [MISS_ENTRIES-1:0] e_read_done;
  logic [MISS_ENTRIES-1:0] e_read_err;
  logic [MISS_ENTRIES-1:0] e_release_a_want;
  logic [MISS_ENTRIES-1:0] e_release_b_want;
  logic [MISS_ENTRIES-1:0] e_release_settle;
  logic [MISS_ENTRIES-1:0] e_wb_a_want;
  logic [MISS_ENTRIES-1:0] e_wb_b_want;
  logic [MISS_ENTRIES-1:0] e_wb_a_cap;
  logic [MISS_ENTRIES-1:0] e_wb_b_cap;
  logic [MISS_ENTRIES-1:0] e_wb_busy;
  logic [MISS_ENTRIES-1:0] e_wb_issued;
  logic [MISS_ENTRIES-1:0] e_wb_err;
  logic [MISS_ENTRIES-1:0][QPN_W-1:0] e_wb_qpn;
  logic [MISS_ENTRIES-1:0] e_fill_a_done;
  logic [MISS_ENTRIES-1:0] e_fill_b_done;

  // Open packet: HEAD seen, TAIL not yet
  logic open_dropped;
  logic open_reserved;
  logic [CELL_W-1:0] open_cell;

  // ------------------------------------------------------------ lookups

  logic [MISS_ENTRIES-1:0] a_cam, b_cam;
  logic a_cam_hit, b_cam_hit;
  logic [MISS_W-1:0] a_cam_miss, b_cam_miss;
  logic [MISS_W-1:0] a_new_miss, b_new_miss;
  logic [MISS_CNT_W-1:0] miss_free;
  logic a_client_s1, b_client_s1;
  logic [1:0] guaranteed_s1;

  always_comb begin
    a_cam_miss = '0;
    b_cam_miss = '0;
    a_new_miss = '0;
    b_new_miss = '0;
    miss_free  = '0;
    for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
      a_cam[entry] = e_active[entry] && (e_qpn[entry] == a_lookup.ctl.qpn);
      b_cam[entry] = e_active[entry] && (e_qpn[entry] == b_lookup.ctl.qpn);
      if (a_cam[entry]) a_cam_miss = MISS_W'(entry);
      if (b_cam[entry]) b_cam_miss = MISS_W'(entry);
      if (!e_valid[entry]) b_new_miss = MISS_W'(entry);
      miss_free = miss_free + MISS_CNT_W'(!e_valid[entry]);
    end
    for (int entry = MISS_ENTRIES - 1; entry >= 0; entry--) begin
      if (!e_valid[entry]) a_new_miss = MISS_W'(entry);
    end
  end

  assign a_cam_hit = a_cam != '0;
  assign b_cam_hit = b_cam != '0;

  // Clients and commands never drop, so they issue only with room to spare
  assign a_client_s1 = a_lookup.valid && (a_lookup.ctl.source == SRC_CLIENT);
  assign b_client_s1 = b_lookup.valid && (b_lookup.ctl.source == SRC_CLIENT);
  assign guaranteed_s1 = 2'(a_client_s1) + 2'(b_client_s1);

  assign room_guaranteed = (pool_free >= POOL_CNT_W'(guaranteed_s1) + POOL_CNT_W'(GUARD)) &&
      (miss_free >= MISS_CNT_W'(guaranteed_s1) + MISS_CNT_W'(GUARD));

  // Verdict of one pipeline
  typedef struct packed {
    logic              proceed;
    logic              append;
    logic [MISS_W-1:0] append_miss;
    logic              alloc;
    logic              alloc_cmd;
    logic [1:0]        alloc_mode;   // 0 fill, 1 modify, 2 destroy
    logic              take;
    logic [1:0]        cost;
    logic              drop_pool;
    logic              drop_miss;
    logic              tail_done;
    logic              give;
    logic              head_accept;
    logic              head_drop;
    logic              hit_seen;
    logic              miss_seen;
    logic              cmd_valid;
    ctx_cmd_result_e   cmd_res;
  } verdict_t;

  localparam logic [1:0] MODE_FILL = 2'd0;
  localparam logic [1:0] MODE_MODIFY = 2'd1;
  localparam logic [1:0] MODE_DESTROY = 2'd2;

  /* verilator lint_off UNUSEDSIGNAL */  // the hit slot is taken straight from the lookup
  function automatic verdict_t decide(
      ctx_lookup_t lookup, logic cam_hit, logic [MISS_W-1:0] cam_miss, logic [MISS_W-1:0] new_miss,
      logic other_client, logic shared_valid, logic [MISS_W-1:0] shared_miss);
    verdict_t v;
    logic in_list;
    logic [MISS_W-1:0] list_miss;
    logic is_tail;
    logic is_head;
    logic open_here;
    v = '0;
    v.cmd_res = CMD_RES_DONE;
    in_list = cam_hit || shared_valid;
    list_miss = cam_hit ? cam_miss : shared_miss;
    is_tail = lookup.ctl.rx_kind == RXE_TAIL;
    is_head = lookup.ctl.rx_kind == RXE_HEAD;
    open_here = open_valid && !open_dropped && (open_qpn == lookup.ctl.qpn);
    if (!lookup.valid) begin
      v.cmd_res = CMD_RES_DONE;
    end else if (lookup.ctl.action == ACT_CMD) begin
      v.cmd_valid = 1'b1;
      unique case (lookup.ctl.cmd)
        QPC_LOAD: begin
          if (!in_list && !lookup.hit) begin
            v.alloc = 1'b1;
            v.alloc_cmd = 1'b1;
            v.alloc_mode = MODE_FILL;
            v.cmd_res = CMD_RES_WAIT;
          end
        end
        default: begin
          if (in_list || open_here) begin
            v.cmd_res = CMD_RES_RETRY;
          end else if (lookup.hit) begin
            v.alloc = 1'b1;
            v.alloc_cmd = 1'b1;
            v.alloc_mode = (lookup.ctl.cmd == QPC_MODIFY) ? MODE_MODIFY : MODE_DESTROY;
            v.cmd_res = CMD_RES_WAIT;
          end
        end
      endcase
    end else if (lookup.ctl.source == SRC_PARSER && is_tail && open_valid && open_dropped &&
                 open_cell == lookup.ctl.head_cell) begin
      v.tail_done = 1'b1;
    end else if (!in_list && lookup.hit) begin
      v.proceed  = 1'b1;
      v.hit_seen = 1'b1;
      if (lookup.ctl.source == SRC_PARSER && is_tail) begin
        v.tail_done = 1'b1;
        v.give = open_valid && open_reserved;
      end
      if (lookup.ctl.source == SRC_PARSER && is_head) v.head_accept = 1'b1;
    end else begin
      logic parser;
      logic pool_ok;
      logic entry_ok;
      parser = lookup.ctl.source == SRC_PARSER;
      v.miss_seen = 1'b1;
      v.cost = (parser && is_head) ? 2'd2 : (parser && is_tail && open_reserved) ? 2'd0 : 2'd1;
      pool_ok = ({1'b0, pool_free} >= (POOL_CNT_W + 1)'(v.cost) +
          (POOL_CNT_W + 1)'(other_client) + (POOL_CNT_W + 1)'(GUARD));
      entry_ok = in_list || ({1'b0, miss_free} >= (MISS_CNT_W + 1)'(1) +
          (MISS_CNT_W + 1)'(other_client) + (MISS_CNT_W + 1)'(GUARD));
      if (parser && !is_tail && !pool_ok) begin
        v.drop_pool = 1'b1;
      end else if (parser && !is_tail && !entry_ok) begin
        v.drop_miss = 1'b1;
      end else begin
        v.append = 1'b1;
        v.take = 1'b1;
        v.append_miss = in_list ? list_miss : new_miss;
        v.alloc = !in_list;
        v.alloc_mode = MODE_FILL;
      end
      if (parser && is_tail) v.tail_done = 1'b1;
      if (parser && is_head) begin
        v.head_accept = v.append;
        v.head_drop   = !v.append;
      end
    end
    return v;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  verdict_t a_verdict;
  /* verilator lint_off UNUSEDSIGNAL */  // commands come through pipeline A only
  verdict_t b_verdict;
  /* verilator lint_on UNUSEDSIGNAL */
  logic b_shared;

  assign a_verdict = decide(a_lookup, a_cam_hit, a_cam_miss, a_new_miss, b_client_s1, 1'b0, '0);

  // B joins a list that A opens for the same QP in this cycle
  assign b_shared = a_verdict.alloc && (a_lookup.ctl.qpn == b_lookup.ctl.qpn);
  assign b_verdict = decide(
      b_lookup, b_cam_hit, b_cam_miss, b_new_miss, a_client_s1, b_shared, a_new_miss
  );

  assign a_proceed = a_verdict.proceed;
  assign b_proceed = b_verdict.proceed;
  assign a_take = a_verdict.take;
  assign b_take = b_verdict.take;
  assign count_take = (a_verdict.take ? a_verdict.cost : 2'd0) +
      (b_verdict.take ? b_verdict.cost : 2'd0);
  assign count_give = a_verdict.give || b_verdict.give;
  assign a_append = a_verdict.append;
  assign a_append_miss = a_verdict.append_miss;
  assign b_append = b_verdict.append;
  assign b_append_miss = b_verdict.append_miss;

  assign cmd_res_valid = a_verdict.cmd_valid;
  assign cmd_res = a_verdict.cmd_res;

  assign hit_count = 2'(a_verdict.hit_seen) + 2'(b_verdict.hit_seen);
  assign miss_count = 2'(a_verdict.miss_seen) + 2'(b_verdict.miss_seen);
  assign drop_pool_pulse = a_verdict.drop_pool || b_verdict.drop_pool;
  assign drop_miss_pulse = a_verdict.drop_miss || b_verdict.drop_miss;

  // Open packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_dropped <= 1'b0;
      open_reserved <= 1'b0;
      open_qpn <= '0;
      open_cell <= '0;
    end else if (a_verdict.head_accept || a_verdict.head_drop) begin
      open_valid <= 1'b1;
      open_dropped <= a_verdict.head_drop;
      open_reserved <= a_verdict.append;
      open_qpn <= a_lookup.ctl.qpn;
      open_cell <= a_lookup.ctl.head_cell;
    end else if (b_verdict.head_accept || b_verdict.head_drop) begin
      open_valid <= 1'b1;
      open_dropped <= b_verdict.head_drop;
      open_reserved <= b_verdict.append;
      open_qpn <= b_lookup.ctl.qpn;
      open_cell <= b_lookup.ctl.head_cell;
    end else if (a_verdict.tail_done || b_verdict.tail_done) begin
      open_valid <= 1'b0;
      open_dropped <= 1'b0;
      open_reserved <= 1'b0;
    end
  end

  // ------------------------------------------------------------ entries

  logic [MISS_ENTRIES-1:0] wb_reads_issued;
  logic [MISS_ENTRIES-1:0] fill_a_want, fill_b_want;
  logic [MISS_ENTRIES-1:0] hazard;
  logic [MISS_ENTRIES-1:0] appending;
  logic [MISS_ENTRIES-1:0] finish;
  logic [MISS_ENTRIES-1:0] destroy_done;
  logic [MISS_ENTRIES-1:0] a_int_req, b_int_req;
  logic [MISS_W-1:0] a_int_miss, b_int_miss;
  logic a_int_take, b_int_take;

  always_comb begin
    for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
      wb_reads_issued[entry] = !e_wb_a_want[entry] && !e_wb_b_want[entry];
      fill_a_want[entry] = e_valid[entry] && e_read_done[entry] && e_placed[entry] &&
          !e_vic_want[entry] && wb_reads_issued[entry] && !e_fill_a_done[entry] &&
          !e_destroy[entry];
      fill_b_want[entry] = e_fill_a_done[entry] && !e_fill_b_done[entry];
      hazard[entry] = 1'b0;
      for (int other = 0; other < MISS_ENTRIES; other++) begin
        if (e_wb_busy[other] && e_wb_qpn[other] == e_qpn[entry]) hazard[entry] = 1'b1;
      end
      appending[entry] = a_cam[entry] && a_lookup.valid || b_cam[entry] && b_lookup.valid ||
          (a_verdict.append && a_verdict.append_miss == MISS_W'(entry)) ||
          (b_verdict.append && b_verdict.append_miss == MISS_W'(entry));
      destroy_done[entry] = e_destroy[entry] && e_placed[entry] && wb_reads_issued[entry] &&
          !e_wb_busy[entry];
      finish[entry] = e_active[entry] && list_drained[entry] && !appending[entry] &&
          (e_fill_b_done[entry] || destroy_done[entry]);
      rd_want[entry] = e_read_need[entry] && !hazard[entry];
      rd_whole[entry] = !e_cfg_only[entry];
      rd_qpn[entry] = e_qpn[entry];
      wr_want[entry] = e_wb_busy[entry] && e_wb_a_cap[entry] && e_wb_b_cap[entry] &&
          !e_wb_issued[entry];
      wr_qpn[entry] = e_wb_qpn[entry];
      vic_req_valid[entry] = e_vic_want[entry] && !e_release_a_want[entry] &&
          !e_release_b_want[entry] && !e_release_settle[entry];
      vic_req_kind[entry] = e_vic_kind[entry];
      vic_req_qpn[entry] = e_qpn[entry];
      vic_req_slot[entry] = e_slot[entry];
      replay_enable[entry] = e_fill_b_done[entry];
      replay_failed[entry] = e_read_err[entry];
      entry_slot[entry] = e_slot[entry];
      miss_pin_valid[entry] = e_slot_valid[entry];
      miss_pin_slot[entry] = e_slot[entry];
      a_int_req[entry] = e_release_a_want[entry] || e_wb_a_want[entry] || fill_a_want[entry];
      b_int_req[entry] = e_release_b_want[entry] || e_wb_b_want[entry] || fill_b_want[entry];
    end
  end

  // Internal operations, write-back reads ahead of fills
  gdr_rr_arb #(
      .N(MISS_ENTRIES)
  ) u_a_int_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (a_int_req),
      .grant_en   (a_internal_ready),
      .grant_valid(a_internal_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // the index is enough
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(a_int_miss)
  );

  gdr_rr_arb #(
      .N(MISS_ENTRIES)
  ) u_b_int_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (b_int_req),
      .grant_en   (b_internal_ready),
      .grant_valid(b_internal_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // the index is enough
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(b_int_miss)
  );

  assign a_internal.action = e_release_a_want[a_int_miss] ? ACT_RELEASE :
      e_wb_a_want[a_int_miss] ? ACT_WB_READ : e_cfg_only[a_int_miss] ? ACT_FILL_CFG : ACT_FILL;
  assign a_internal.qpn = e_qpn[a_int_miss];
  assign a_internal.slot = e_slot[a_int_miss];
  assign a_internal.miss = a_int_miss;
  assign b_internal.action = e_release_b_want[b_int_miss] ? ACT_RELEASE :
      e_wb_b_want[b_int_miss] ? ACT_WB_READ : e_cfg_only[b_int_miss] ? ACT_FILL_CFG : ACT_FILL;
  assign b_internal.qpn = e_qpn[b_int_miss];
  assign b_internal.slot = e_slot[b_int_miss];
  assign b_internal.miss = b_int_miss;
  assign a_int_take = a_internal_valid && a_internal_ready;
  assign b_int_take = b_internal_valid && b_internal_ready;

  // Command completions
  logic [MISS_ENTRIES-1:0] cmd_done_vec;
  logic [MISS_ENTRIES-1:0] cmd_err_vec;

  always_comb begin
    for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
      cmd_err_vec[entry] = e_cmd[entry] && ((rd_done && rd_done_err &&
          rd_done_miss == MISS_W'(entry)) || (destroy_done[entry] && e_wb_err[entry]));
      cmd_done_vec[entry] = e_cmd[entry] && (cmd_err_vec[entry] || destroy_done[entry] ||
          (b_int_take && b_int_miss == MISS_W'(entry) && !e_wb_b_want[entry] &&
          !e_release_b_want[entry]));
    end
  end

  assign cmd_done = cmd_done_vec != '0;
  assign cmd_err = cmd_err_vec != '0;
  assign dma_err_pulse = (rd_done && rd_done_err) || (wr_done && wr_done_err);
  assign fill_err_valid = rd_done && rd_done_err;
  assign fill_err_qpn = e_qpn[rd_done_miss];

  // Mark the slot when pipeline B takes the fill, its last write of the line
  assign fail_mark_valid = b_int_take && !e_wb_b_want[b_int_miss] &&
      !e_release_b_want[b_int_miss];
  assign fail_mark_slot = e_slot[b_int_miss];
  assign fail_mark_set = e_read_err[b_int_miss];

  // Entry updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid <= '0;
      e_active <= '0;
      e_qpn <= '0;
      e_cmd <= '0;
      e_cfg_only <= '0;
      e_destroy <= '0;
      e_slot <= '0;
      e_slot_valid <= '0;
      e_placed <= '0;
      e_vic_want <= '0;
      e_vic_kind <= {MISS_ENTRIES{VIC_SEARCH}};
      e_read_need <= '0;
      e_read_done <= '0;
      e_read_err <= '0;
      e_release_a_want <= '0;
      e_release_b_want <= '0;
      e_release_settle <= '0;
      e_wb_a_want <= '0;
      e_wb_b_want <= '0;
      e_wb_a_cap <= '0;
      e_wb_b_cap <= '0;
      e_wb_busy <= '0;
      e_wb_issued <= '0;
      e_wb_err <= '0;
      e_wb_qpn <= '0;
      e_fill_a_done <= '0;
      e_fill_b_done <= '0;
    end else begin
      for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
        logic a_alloc_here;
        logic b_alloc_here;
        logic alloc_cmd;
        logic [1:0] alloc_mode;
        logic [SLOT_W-1:0] hit_slot;
        a_alloc_here = a_verdict.alloc && a_new_miss == MISS_W'(entry);
        b_alloc_here = b_verdict.alloc && !b_shared && b_new_miss == MISS_W'(entry);
        alloc_cmd = a_alloc_here ? a_verdict.alloc_cmd : b_verdict.alloc_cmd;
        alloc_mode = a_alloc_here ? a_verdict.alloc_mode : b_verdict.alloc_mode;
        hit_slot = a_alloc_here ? a_lookup.slot : b_lookup.slot;

        if (a_alloc_here || b_alloc_here) begin
          // Open a new entry
          e_valid[entry] <= 1'b1;
          e_active[entry] <= 1'b1;
          e_qpn[entry] <= a_alloc_here ? a_lookup.ctl.qpn : b_lookup.ctl.qpn;
          e_cmd[entry] <= alloc_cmd;
          e_cfg_only[entry] <= alloc_mode == MODE_MODIFY && !slot_failed[hit_slot];
          e_destroy[entry] <= alloc_mode == MODE_DESTROY;
          e_slot[entry] <= hit_slot;
          e_slot_valid[entry] <= alloc_mode != MODE_FILL;
          e_placed[entry] <= alloc_mode == MODE_MODIFY;
          e_vic_want[entry] <= alloc_mode != MODE_MODIFY;
          e_vic_kind[entry] <= (alloc_mode == MODE_DESTROY) ? VIC_EVICT : VIC_SEARCH;
          e_read_need[entry] <= alloc_mode != MODE_DESTROY;
          e_release_a_want[entry] <= alloc_mode == MODE_DESTROY;
          e_release_b_want[entry] <= alloc_mode == MODE_DESTROY;
          e_release_settle[entry] <= 1'b0;
          e_read_done[entry] <= 1'b0;
          e_read_err[entry] <= 1'b0;
          e_wb_a_cap[entry] <= 1'b0;
          e_wb_b_cap[entry] <= 1'b0;
          e_wb_issued[entry] <= 1'b0;
          e_wb_err[entry] <= 1'b0;
          e_fill_a_done[entry] <= 1'b0;
          e_fill_b_done[entry] <= 1'b0;
        end else begin
          // Victim decided
          if (vic_res_valid && vic_res.miss == MISS_W'(entry)) begin
            e_vic_want[entry] <= 1'b0;
            e_placed[entry] <= 1'b1;
            e_slot[entry] <= vic_res.slot;
            e_slot_valid[entry] <= 1'b1;
            if (vic_res.writeback) begin
              e_wb_a_want[entry] <= 1'b1;
              e_wb_b_want[entry] <= 1'b1;
              e_wb_busy[entry] <= 1'b1;
              e_wb_qpn[entry] <= vic_res.old_qpn;
            end
          end

          // Line read
          if (rd_issue && rd_issue_miss == MISS_W'(entry)) e_read_need[entry] <= 1'b0;
          if (rd_done && rd_done_miss == MISS_W'(entry)) begin
            e_read_done[entry] <= 1'b1;
            e_read_err[entry]  <= rd_done_err;
          end

          // Internal operations issued
          if (a_int_take && a_int_miss == MISS_W'(entry)) begin
            if (e_release_a_want[entry]) e_release_a_want[entry] <= 1'b0;
            else if (e_wb_a_want[entry]) e_wb_a_want[entry] <= 1'b0;
            else e_fill_a_done[entry] <= 1'b1;
          end
          if (b_int_take && b_int_miss == MISS_W'(entry)) begin
            if (e_release_b_want[entry]) e_release_b_want[entry] <= 1'b0;
            else if (e_wb_b_want[entry]) e_wb_b_want[entry] <= 1'b0;
            else e_fill_b_done[entry] <= 1'b1;
          end

          // Keep the victim request back for one more cycle, while a release
          // sits in stage 1 where no pin covers the slot yet
          e_release_settle[entry] <=
              (a_int_take && a_int_miss == MISS_W'(entry) && e_release_a_want[entry]) ||
              (b_int_take && b_int_miss == MISS_W'(entry) && e_release_b_want[entry]);

          // Write-back
          if (a_wb_capture && a_wb_capture_miss == MISS_W'(entry)) e_wb_a_cap[entry] <= 1'b1;
          if (b_wb_capture && b_wb_capture_miss == MISS_W'(entry)) e_wb_b_cap[entry] <= 1'b1;
          if (wr_issue && wr_issue_miss == MISS_W'(entry)) e_wb_issued[entry] <= 1'b1;
          if (wr_done && wr_done_miss == MISS_W'(entry)) begin
            e_wb_busy[entry] <= 1'b0;
            e_wb_a_cap[entry] <= 1'b0;
            e_wb_b_cap[entry] <= 1'b0;
            e_wb_issued[entry] <= 1'b0;
            e_wb_err[entry] <= wr_done_err;
          end

          // A destroyed slot is free once its write-back reads are issued
          if (e_destroy[entry] && e_placed[entry] && wb_reads_issued[entry]) begin
            e_slot_valid[entry] <= 1'b0;
          end

          if (cmd_done_vec[entry]) e_cmd[entry] <= 1'b0;

          // Leave the lookup path, or refill for events that came during a DESTROY
          if (finish[entry]) begin
            e_active[entry] <= 1'b0;
            e_slot_valid[entry] <= 1'b0;
            e_destroy[entry] <= 1'b0;
          end else if (destroy_done[entry]) begin
            e_destroy[entry] <= 1'b0;
            e_placed[entry] <= 1'b0;
            e_slot_valid[entry] <= 1'b0;
            e_vic_want[entry] <= 1'b1;
            e_vic_kind[entry] <= VIC_SEARCH;
            e_read_need[entry] <= 1'b1;
          end

          // Free the entry after its last write response
          if (e_valid[entry] && !e_active[entry] && !e_wb_busy[entry]) e_valid[entry] <= 1'b0;
        end
      end
    end
  end

  // ------------------------------------------------------------ drops

  gdr_place_req_t drop_in;
  logic drop_push;
  logic [DROP_COUNT_W-1:0] drop_count;
  logic drop_out_valid;
  gdr_place_req_t drop_out;
  logic merge_ready;

  /* verilator lint_off UNUSEDSIGNAL */  // placement needs the cells only
  function automatic gdr_place_req_t drop_request(gdr_rx_event_t rx, logic [QPN_W-1:0] qpn);
    gdr_place_req_t request;
    request = '0;
    request.kind = PL_DROP;
    request.qpn = qpn;
    request.head_cell = rx.head_cell;
    request.pay_offset = rx.pay_offset;
    request.pay_len = rx.pay_len;
    return request;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign drop_push = a_verdict.drop_pool || a_verdict.drop_miss || b_verdict.drop_pool ||
      b_verdict.drop_miss;
  assign drop_in = (a_verdict.drop_pool || a_verdict.drop_miss) ? drop_request(
      a_op.rx, a_op.qpn
  ) : drop_request(
      b_op.rx, b_op.qpn
  );

  // Parser drops never wait, so a parser event issues only with room for it
  assign room_parser = drop_count <= DROP_COUNT_W'(DROP_DEPTH - 2);

  gdr_fifo #(
      .T    (gdr_place_req_t),
      .DEPTH(DROP_DEPTH)
  ) u_drop_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (drop_push),
      /* verilator lint_off PINCONNECTEMPTY */  // room is counted before every push
      .in_ready   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data    (drop_in),
      .out_valid  (drop_out_valid),
      .out_ready  (merge_ready),
      .out_data   (drop_out),
      .count      (drop_count),
      /* verilator lint_off PINCONNECTEMPTY */  // no early warning needed
      .almost_full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gdr_skid #(
      .T(gdr_place_req_t)
  ) u_drop_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drop_out_valid),
      .in_ready (merge_ready),
      .in_data  (drop_out),
      .out_valid(ctx_place_drop_valid),
      .out_ready(ctx_place_drop_ready),
      .out_data (ctx_place_drop)
  );

endmodule
