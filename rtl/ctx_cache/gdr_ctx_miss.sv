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
    output logic room_turn,
    output logic room_send,
    output logic room_error,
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
    input  ctx_victim_result_t                                vic_res,
    input  logic               [       SLOTS-1:0]             slot_failed,
    input  logic               [       SLOTS-1:0]             slot_reset,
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
    input  logic          a_exec_room,
    input  logic          b_release_room,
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
  localparam int TURN_RESERVE = 2;
  localparam int ERROR_RESERVE = 1;
  localparam int DROP_DEPTH = 4;
  localparam int DROP_COUNT_W = $clog2(DROP_DEPTH + 1);

  // Entries seen by the lookups
  logic [MISS_ENTRIES-1:0] e_valid;
  logic [MISS_ENTRIES-1:0] e_active;
  logic [MISS_ENTRIES-1:0][QPN_W-1:0] e_qpn;
  logic [MISS_ENTRIES-1:0] e_destroy;

  // Open packet: HEAD seen, TAIL not yet
  logic open_dropped;
  logic open_reserved;
  logic [CELL_W-1:0] open_cell;

  // ------------------------------------------------------------ lookups

  logic [MISS_ENTRIES-1:0] a_cam, b_cam;
  logic a_cam_hit, b_cam_hit;
  logic [MISS_W-1:0] a_cam_miss, b_cam_miss;
  logic a_cam_destroy, b_cam_destroy;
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
  assign a_cam_destroy = (a_cam & e_destroy) != '0;
  assign b_cam_destroy = (b_cam & e_destroy) != '0;

  // Clients and commands never drop, so they issue only with room to spare
  assign a_client_s1 = a_lookup.valid && (a_lookup.ctl.source == SRC_CLIENT);
  assign b_client_s1 = b_lookup.valid && (b_lookup.ctl.source == SRC_CLIENT);
  assign guaranteed_s1 = 2'(a_client_s1) + 2'(b_client_s1);

  // Keep a reserve that only the scheduler's client 0 may use. Misses that wait for a way of a
  // pinned set can then hold every other entry, and the turns that end those pins still issue.
  assign room_guaranteed = (pool_free >= POOL_CNT_W'(guaranteed_s1) +
      POOL_CNT_W'(GUARD + TURN_RESERVE)) && (miss_free >= MISS_CNT_W'(guaranteed_s1) +
      MISS_CNT_W'(GUARD + TURN_RESERVE));
  assign room_turn = (pool_free >= POOL_CNT_W'(guaranteed_s1) + POOL_CNT_W'(GUARD)) &&
      (miss_free >= MISS_CNT_W'(guaranteed_s1) + MISS_CNT_W'(GUARD));

  // Ask no miss entry of a ready-set turn. Its QP's slot is pinned, so the turn hits or joins
  // the list of a command that holds the slot. Misses that wait for a pinned way can then
  // hold every entry, and the turns that end those pins still issue.
  assign room_send = pool_free >= POOL_CNT_W'(guaranteed_s1) + POOL_CNT_W'(GUARD);

  // Keep one entry of each above the guard that received packets cannot take, for the error
  // events of placement and of the other pipeline. Packets wait in their lists for room in
  // queues that drain only while those error events issue.
  assign room_error = (pool_free >= POOL_CNT_W'(guaranteed_s1) +
      POOL_CNT_W'(GUARD + ERROR_RESERVE)) && (miss_free >= MISS_CNT_W'(guaranteed_s1) +
      MISS_CNT_W'(GUARD + ERROR_RESERVE));

  // Verdict of one pipeline
  typedef struct packed {
    logic              proceed;
    logic              append;
    logic [MISS_W-1:0] append_miss;
    logic              alloc;
    logic              alloc_cmd;
    ctx_alloc_e        alloc_mode;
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

  /* verilator lint_off UNUSEDSIGNAL */  // the hit slot is taken straight from the lookup
  function automatic verdict_t decide(
      ctx_lookup_t lookup, logic cam_hit, logic cam_destroy, logic [MISS_W-1:0] cam_miss,
      logic [MISS_W-1:0] new_miss, logic other_client, logic shared_valid, logic shared_destroy,
      logic [MISS_W-1:0] shared_miss, logic set_failed, logic hit_failed);
    verdict_t v;
    logic list_open;
    logic in_list;
    logic [MISS_W-1:0] list_miss;
    logic is_tail;
    logic is_head;
    logic open_here;
    v = '0;
    v.cmd_res = CMD_RES_DONE;
    list_open = cam_hit || shared_valid;

    // Pass a DESTROY that still holds the slot. The DESTROY waits for the pins of these
    // operations, and a turn or packet held in its own list would keep the pin it waits for.
    in_list = list_open && !(lookup.hit && (cam_hit ? cam_destroy : shared_destroy));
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
          if (!list_open && !lookup.hit) begin
            v.alloc = 1'b1;
            v.alloc_cmd = 1'b1;
            v.alloc_mode = ALLOC_FILL;
            v.cmd_res = CMD_RES_WAIT;
          end else if (!list_open && hit_failed) begin
            v.cmd_res = CMD_RES_ERROR;
          end
        end
        default: begin
          if (list_open || open_here) begin
            v.cmd_res = CMD_RES_RETRY;
          end else if (lookup.hit) begin
            v.alloc = 1'b1;
            v.alloc_cmd = 1'b1;
            v.alloc_mode = (lookup.ctl.cmd == QPC_MODIFY) ? ALLOC_MODIFY : ALLOC_DESTROY;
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
          (POOL_CNT_W + 1)'(other_client) + (POOL_CNT_W + 1)'(GUARD + ERROR_RESERVE));
      entry_ok = in_list || ({1'b0, miss_free} >= (MISS_CNT_W + 1)'(1) +
          (MISS_CNT_W + 1)'(other_client) + (MISS_CNT_W + 1)'(GUARD + ERROR_RESERVE));
      if (parser && !is_tail && !pool_ok) begin
        v.drop_pool = 1'b1;
      end else if (parser && !is_tail && !entry_ok) begin
        v.drop_miss = 1'b1;
      end else if (parser && !is_tail && !lookup.hit && set_failed) begin
        v.drop_miss = 1'b1;
      end else begin
        v.append = 1'b1;
        v.take = 1'b1;
        v.append_miss = in_list ? list_miss : new_miss;
        v.alloc = !in_list;
        v.alloc_mode = ALLOC_FILL;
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

  // Drop received packets that miss in a set whose four ways hold failed lines, because no
  // way can be given to them until software answers, and waiting would fill the pending pool
  logic a_set_failed, b_set_failed;

  always_comb begin
    a_set_failed = 1'b1;
    b_set_failed = 1'b1;
    for (int way = 0; way < WAYS; way++) begin
      a_set_failed = a_set_failed && slot_failed[ctx_slot(ctx_set(a_lookup.ctl.qpn), WAY_W'(way))];
      b_set_failed = b_set_failed && slot_failed[ctx_slot(ctx_set(b_lookup.ctl.qpn), WAY_W'(way))];
    end
  end

  assign a_verdict = decide(
      a_lookup,
      a_cam_hit,
      a_cam_destroy,
      a_cam_miss,
      a_new_miss,
      b_client_s1,
      1'b0,
      1'b0,
      '0,
      a_set_failed,
      slot_failed[a_lookup.slot]
  );

  // B joins a list that A opens for the same QP in this cycle
  assign b_shared = a_verdict.alloc && (a_lookup.ctl.qpn == b_lookup.ctl.qpn);
  assign b_verdict = decide(
      b_lookup,
      b_cam_hit,
      b_cam_destroy,
      b_cam_miss,
      b_new_miss,
      a_client_s1,
      b_shared,
      a_verdict.alloc_mode == ALLOC_DESTROY,
      a_new_miss,
      b_set_failed,
      slot_failed[b_lookup.slot]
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

  logic [MISS_ENTRIES-1:0] appending;

  always_comb begin
    for (int entry = 0; entry < MISS_ENTRIES; entry++) begin
      appending[entry] = a_cam[entry] && a_lookup.valid || b_cam[entry] && b_lookup.valid ||
          (a_verdict.append && a_verdict.append_miss == MISS_W'(entry)) ||
          (b_verdict.append && b_verdict.append_miss == MISS_W'(entry));
    end
  end

  gdr_ctx_miss_entry u_entry (
      .clk              (clk),
      .rst_n            (rst_n),
      .a_alloc          (a_verdict.alloc),
      .a_alloc_miss     (a_new_miss),
      .a_alloc_cmd      (a_verdict.alloc_cmd),
      .a_alloc_mode     (a_verdict.alloc_mode),
      .a_alloc_qpn      (a_lookup.ctl.qpn),
      .a_alloc_slot     (a_lookup.slot),
      .b_alloc          (b_verdict.alloc && !b_shared),
      .b_alloc_miss     (b_new_miss),
      .b_alloc_cmd      (b_verdict.alloc_cmd),
      .b_alloc_mode     (b_verdict.alloc_mode),
      .b_alloc_qpn      (b_lookup.ctl.qpn),
      .b_alloc_slot     (b_lookup.slot),
      .appending        (appending),
      .e_valid          (e_valid),
      .e_active         (e_active),
      .e_qpn            (e_qpn),
      .e_destroy        (e_destroy),
      .list_drained     (list_drained),
      .replay_enable    (replay_enable),
      .replay_failed    (replay_failed),
      .entry_slot       (entry_slot),
      .vic_req_valid    (vic_req_valid),
      .vic_req_kind     (vic_req_kind),
      .vic_req_qpn      (vic_req_qpn),
      .vic_req_slot     (vic_req_slot),
      .vic_res_valid    (vic_res_valid),
      .vic_res          (vic_res),
      .slot_failed      (slot_failed),
      .slot_reset       (slot_reset),
      .fail_mark_valid  (fail_mark_valid),
      .fail_mark_slot   (fail_mark_slot),
      .fail_mark_set    (fail_mark_set),
      .rd_want          (rd_want),
      .rd_whole         (rd_whole),
      .rd_qpn           (rd_qpn),
      .rd_issue         (rd_issue),
      .rd_issue_miss    (rd_issue_miss),
      .rd_done          (rd_done),
      .rd_done_miss     (rd_done_miss),
      .rd_done_err      (rd_done_err),
      .wr_want          (wr_want),
      .wr_qpn           (wr_qpn),
      .wr_issue         (wr_issue),
      .wr_issue_miss    (wr_issue_miss),
      .wr_done          (wr_done),
      .wr_done_miss     (wr_done_miss),
      .wr_done_err      (wr_done_err),
      .a_wb_capture     (a_wb_capture),
      .a_wb_capture_miss(a_wb_capture_miss),
      .b_wb_capture     (b_wb_capture),
      .b_wb_capture_miss(b_wb_capture_miss),
      .a_exec_room      (a_exec_room),
      .b_release_room   (b_release_room),
      .a_internal_valid (a_internal_valid),
      .a_internal       (a_internal),
      .a_internal_ready (a_internal_ready),
      .b_internal_valid (b_internal_valid),
      .b_internal       (b_internal),
      .b_internal_ready (b_internal_ready),
      .miss_pin_valid   (miss_pin_valid),
      .miss_pin_slot    (miss_pin_slot),
      .cmd_done         (cmd_done),
      .cmd_err          (cmd_err),
      .dma_err_pulse    (dma_err_pulse),
      .fill_err_valid   (fill_err_valid),
      .fill_err_qpn     (fill_err_qpn)
  );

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
