// Context cache internal definitions

package gdr_ctx_pkg;

  // Each submodule uses a subset of these constants
  /* verilator lint_off UNUSEDPARAM */

  import gdr_pkg::*;

  localparam int unsigned MISS_ENTRIES = 16;
  localparam int unsigned MISS_W = 4;
  localparam int unsigned POOL_ENTRIES = 256;
  localparam int unsigned POOL_W = 8;
  localparam int unsigned POOL_CNT_W = 9;
  localparam int unsigned MISS_CNT_W = 5;
  localparam int unsigned CTX_TAG_W = QPN_W - SET_W;
  localparam int unsigned WAY_TAG_W = CTX_TAG_W + 1;
  localparam int unsigned SET_TAGS_W = WAYS * WAY_TAG_W;
  localparam int unsigned PA_CLIENTS = 7;
  localparam int unsigned PB_CLIENTS = 5;

  // Client ports of the two pipelines
  localparam int unsigned PA_CL_ACKGEN = 0;
  localparam int unsigned PA_CL_RETX = 1;
  localparam int unsigned PA_CL_PLACE = 2;
  localparam int unsigned PA_CL_DB = 3;
  localparam int unsigned PA_CL_RSPSEQ = 4;
  localparam int unsigned PB_CL_SCHED = 0;
  localparam int unsigned PB_CL_TIMER = 1;
  localparam int unsigned PB_CL_RSPSEQ = 2;
  localparam int unsigned PB_CL_RDREQ = 3;
  localparam int unsigned PB_CL_SCHED_DB = 4;

  // What an operation does in its pipeline
  typedef enum logic [2:0] {
    ACT_LOOKUP   = 3'd0,  // look up the tag, then execute
    ACT_REPLAY   = 3'd1,  // parked operation, slot known, execute
    ACT_FILL     = 3'd2,  // write CFG and the dynamic bank from the fill buffer
    ACT_FILL_CFG = 3'd3,  // write CFG only, QP command MODIFY
    ACT_WB_READ  = 3'd4,  // copy the dynamic bank to the write-back buffer
    ACT_CMD      = 3'd5,  // look up for the command engine only
    ACT_RELEASE  = 3'd6   // execute a release of the line's pool entries, QP command DESTROY
  } ctx_action_e;

  // Source class of a looked-up operation
  typedef enum logic [1:0] {
    SRC_PARSER   = 2'd0,
    SRC_CLIENT   = 2'd1,
    SRC_INTERNAL = 2'd2
  } ctx_source_e;

  // Control part of an operation in a pipeline
  typedef struct packed {
    ctx_action_e       action;
    ctx_source_e       source;
    logic [QPN_W-1:0]  qpn;
    logic [SLOT_W-1:0] slot;
    logic [MISS_W-1:0] miss;
    gdr_rx_kind_e      rx_kind;
    logic [CELL_W-1:0] head_cell;
    logic [1:0]        cmd;
  } ctx_ctl_t;

  // Lookup result of one pipeline at stage 1
  typedef struct packed {
    logic              valid;
    ctx_ctl_t          ctl;
    logic              hit;
    logic [SLOT_W-1:0] slot;
  } ctx_lookup_t;

  // Verdict of the miss unit on a lookup
  typedef enum logic [1:0] {
    CMD_RES_DONE  = 2'd0,
    CMD_RES_RETRY = 2'd1,
    CMD_RES_WAIT  = 2'd2,
    CMD_RES_ERROR = 2'd3
  } ctx_cmd_result_e;

  // Internal operation offered to a pipeline
  typedef struct packed {
    ctx_action_e       action;
    logic [QPN_W-1:0]  qpn;
    logic [SLOT_W-1:0] slot;
    logic [MISS_W-1:0] miss;
  } ctx_internal_t;

  // Victim engine requests and results
  typedef enum logic [1:0] {
    VIC_SEARCH = 2'd0,  // choose a way of the set for a fill
    VIC_EVICT  = 2'd1   // give up one slot, QP command DESTROY
  } ctx_victim_kind_e;

  typedef struct packed {
    logic [MISS_W-1:0] miss;
    logic [SLOT_W-1:0] slot;
    logic              old_valid;
    logic              writeback;
    logic [QPN_W-1:0]  old_qpn;
  } ctx_victim_result_t;

  function automatic logic ctx_to_exec(ctx_action_e action);
    return (action == ACT_LOOKUP) || (action == ACT_REPLAY) || (action == ACT_RELEASE);
  endfunction

  function automatic logic ctx_writes_dyn(ctx_action_e action);
    return (action == ACT_LOOKUP) || (action == ACT_REPLAY) || (action == ACT_FILL) ||
        (action == ACT_RELEASE);
  endfunction

  function automatic logic ctx_writes_cfg(ctx_action_e action);
    return (action == ACT_FILL) || (action == ACT_FILL_CFG);
  endfunction

  function automatic logic ctx_needs_lookup(ctx_action_e action);
    return (action == ACT_LOOKUP) || (action == ACT_CMD);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // each takes its own part of the QPN
  function automatic logic [SET_W-1:0] ctx_set(logic [QPN_W-1:0] qpn);
    return qpn[SET_W-1:0];
  endfunction

  function automatic logic [CTX_TAG_W-1:0] ctx_tag(logic [QPN_W-1:0] qpn);
    return qpn[QPN_W-1:SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SLOT_W-1:0] ctx_slot(logic [SET_W-1:0] set, logic [WAY_W-1:0] way);
    return {set, way};
  endfunction

  // Atomic results and errors of the READ and atomic responder
  localparam int unsigned PA_CL_RDAT = 5;

  // Fetched receive WQEs and completed SEND messages
  localparam int unsigned PA_CL_RWQE = 6;

  // What a new miss entry does
  typedef enum logic [1:0] {
    ALLOC_FILL    = 2'd0,
    ALLOC_MODIFY  = 2'd1,
    ALLOC_DESTROY = 2'd2
  } ctx_alloc_e;

  // Marks in the aux field of the releases the cache issues. Releases from other units carry
  // neither, so the top bits are chosen clear of every aux layout that shares the kinds.
  localparam int unsigned CTX_AUX_KEEP_LIVE = AUX_W - 1;
  localparam int unsigned CTX_AUX_FROM_CMD = AUX_W - 2;

  /* verilator lint_on UNUSEDPARAM */

endpackage
