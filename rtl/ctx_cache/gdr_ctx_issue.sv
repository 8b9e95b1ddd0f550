// Context pipeline issue slot

module gdr_ctx_issue
  import gdr_pkg::*;
  import gdr_ctx_pkg::*;
#(
    parameter type OP_T = gdr_pa_op_t,
    parameter int CLIENTS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic init_done,
    input logic room_guaranteed,
    input logic room_parser,

    // Execute-stage readies and miss room for each requester's operation
    input logic parser_exec_ready,
    input logic client_exec_ready[CLIENTS],
    input logic client_room      [CLIENTS],
    input logic cmd_exec_ready,
    input logic replay_exec_ready,

    // Set held still by the victim engine
    input logic             freeze_valid,
    input logic [SET_W-1:0] freeze_set,

    // Parser events of this pipeline
    input  logic parser_valid,
    output logic parser_ready,
    input  OP_T  parser_op,

    // Client ports, waiting instead of dropped
    input  logic client_valid[CLIENTS],
    output logic client_ready[CLIENTS],
    input  OP_T  client_op   [CLIENTS],

    // QP command lookups, or an operation of a command that executes
    input  logic cmd_valid,
    output logic cmd_ready,
    input  OP_T  cmd_op,
    input  logic cmd_exec,

    // Fills, write-back reads and CFG reloads
    input  logic          internal_valid,
    output logic          internal_ready,
    input  ctx_internal_t internal_op,
    input  OP_T           release_op,

    // Parked operations replayed after their fill
    input  logic              replay_valid,
    output logic              replay_ready,
    input  OP_T               replay_op,
    input  logic [SLOT_W-1:0] replay_slot,
    input  logic [MISS_W-1:0] replay_miss,

    output logic     s0_valid,
    output ctx_ctl_t s0_ctl,
    output OP_T      s0_op
);

  localparam int REQUESTERS = CLIENTS + 1;
  localparam logic [1:0] RESERVED_SLOT = 2'd3;
  localparam int RUN_W = 2;
  localparam logic [RUN_W-1:0] PARSER_RUN = 2'd3;  // parser slots between two client slots

  logic [1:0] slot_count;
  logic reserved;
  logic [RUN_W-1:0] parser_run;
  logic run_spent;
  logic client_turn;
  logic [REQUESTERS-1:0] guaranteed_req;
  logic guaranteed_any;
  logic clients_waiting;
  logic [REQUESTERS-1:0] guaranteed_grant;
  logic parser_ok;
  logic take_internal;
  logic take_replay;
  logic take_parser;
  logic take_guaranteed;
  OP_T guaranteed_op;

  function automatic logic frozen(logic [QPN_W-1:0] qpn);
    return freeze_valid && (ctx_set(qpn) == freeze_set);
  endfunction

  // Count the cycles, one in four reserved
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count <= '0;
    end else begin
      slot_count <= slot_count + 1'b1;
    end
  end

  assign reserved = (slot_count == RESERVED_SLOT);

  // Eligible requesters
  always_comb begin
    for (int i = 0; i < CLIENTS; i++) begin
      guaranteed_req[i] = client_valid[i] && client_exec_ready[i] && client_room[i] &&
          !frozen(client_op[i].qpn);
    end
    guaranteed_req[CLIENTS] = cmd_valid && (cmd_exec_ready || !cmd_exec) && room_guaranteed &&
        !frozen(cmd_op.qpn);
  end

  assign guaranteed_any = init_done && (guaranteed_req != '0);

  always_comb begin
    clients_waiting = cmd_valid;
    for (int i = 0; i < CLIENTS; i++) clients_waiting = clients_waiting || client_valid[i];
  end

  // Count the slots the parser takes from an eligible client. After three of them the next
  // contended slot goes to the clients, so they hold at least one contended slot in four
  // whatever the cycle. The run restarts spent whenever the parser stops waiting, so every
  // burst of parser events also begins with a client slot.
  assign run_spent   = (parser_run == PARSER_RUN);
  assign client_turn = guaranteed_any && run_spent && parser_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_run <= PARSER_RUN;
    end else if (!parser_valid) begin
      parser_run <= PARSER_RUN;
    end else if (take_guaranteed) begin
      parser_run <= '0;
    end else if (take_parser && guaranteed_any) begin
      parser_run <= parser_run + 1'b1;
    end
  end

  // Keep the reserved cycle idle while a client waits without room yet, so a parser flood
  // that holds the room cannot starve it. With no client waiting the parser takes the
  // cycle, and an idle pipeline never delays a parser event.
  assign parser_ok = init_done && parser_valid && parser_exec_ready && room_parser &&
      !(reserved && clients_waiting && !guaranteed_any) && !frozen(
      parser_op.qpn
  );

  gdr_rr_arb #(
      .N(REQUESTERS)
  ) u_client_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (guaranteed_req),
      .grant_en   (take_guaranteed),
      /* verilator lint_off PINCONNECTEMPTY */  // the one-hot grant is enough
      .grant_valid(),
      .grant      (guaranteed_grant),
      .grant_index()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Pick one operation
  always_comb begin
    take_internal   = 1'b0;
    take_replay     = 1'b0;
    take_parser     = 1'b0;
    take_guaranteed = 1'b0;
    if (client_turn) begin
      take_guaranteed = 1'b1;
    end else if (init_done && internal_valid) begin
      take_internal = 1'b1;
    end else if (init_done && replay_valid && replay_exec_ready) begin
      take_replay = 1'b1;
    end else if (parser_ok) begin
      take_parser = 1'b1;
    end else if (guaranteed_any) begin
      take_guaranteed = 1'b1;
    end
  end

  always_comb begin
    guaranteed_op = cmd_op;
    for (int i = 0; i < CLIENTS; i++) begin
      if (guaranteed_grant[i]) guaranteed_op = client_op[i];
    end
  end

  assign parser_ready = take_parser;
  assign internal_ready = take_internal;
  assign replay_ready = take_replay;
  assign cmd_ready = take_guaranteed && guaranteed_grant[CLIENTS];
  always_comb begin
    for (int i = 0; i < CLIENTS; i++) client_ready[i] = take_guaranteed && guaranteed_grant[i];
  end

  // Build the operation
  always_comb begin
    s0_valid = take_internal || take_replay || take_parser || take_guaranteed;
    s0_ctl = '0;
    s0_op = parser_op;
    if (take_internal) begin
      if (internal_op.action == ACT_RELEASE) s0_op = release_op;
      s0_ctl.action = internal_op.action;
      s0_ctl.source = SRC_INTERNAL;
      s0_ctl.qpn = internal_op.qpn;
      s0_ctl.slot = internal_op.slot;
      s0_ctl.miss = internal_op.miss;
    end else if (take_replay) begin
      s0_op = replay_op;
      s0_ctl.action = ACT_REPLAY;
      s0_ctl.source = SRC_INTERNAL;
      s0_ctl.qpn = replay_op.qpn;
      s0_ctl.slot = replay_slot;
      s0_ctl.miss = replay_miss;
    end else if (take_parser) begin
      s0_ctl.action = ACT_LOOKUP;
      s0_ctl.source = SRC_PARSER;
      s0_ctl.qpn = parser_op.qpn;
      s0_ctl.rx_kind = parser_op.rx.kind;
      s0_ctl.head_cell = parser_op.rx.head_cell;
    end else if (take_guaranteed) begin
      s0_op = guaranteed_op;
      s0_ctl.action = (guaranteed_grant[CLIENTS] && !cmd_exec) ? ACT_CMD : ACT_LOOKUP;
      s0_ctl.source = SRC_CLIENT;
      s0_ctl.qpn = guaranteed_op.qpn;
      s0_ctl.cmd = guaranteed_op.aux[1:0];
    end
  end

endmodule
