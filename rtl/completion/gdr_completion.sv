// Completion writer

module gdr_completion
  import gdr_pkg::*;
  import gdr_cpl_pkg::*;
#(
    parameter int WRITE_DEPTH = 8,
    parameter int EVENT_DEPTH = 16,
    parameter int WRITES_OUT  = 32
) (
    input logic clk,
    input logic rst_n,

    output logic cpl_init_done,

    // Completion requests
    input  logic         rspseq_cpl_req_valid,
    output logic         rspseq_cpl_req_ready,
    input  gdr_cpl_req_t rspseq_cpl_req,
    input  logic         retx_cpl_req_valid,
    output logic         retx_cpl_req_ready,
    input  gdr_cpl_req_t retx_cpl_req,

    // Placement tickets retired
    input logic [TICKET_W-1:0] place_done_ticket,

    // CQ doorbells
    input  logic       db_cpl_cq_valid,
    output logic       db_cpl_cq_ready,
    input  gdr_cq_db_t db_cpl_cq,

    // CQ table access
    input  logic                   regs_cpl_cq_wr_valid,
    output logic                   regs_cpl_cq_wr_ready,
    input  logic       [CQN_W-1:0] regs_cpl_cq_wr_index,
    input  cpl_words_t             regs_cpl_cq_wr_data,
    input  logic                   regs_cpl_cq_rd_valid,
    output logic                   regs_cpl_cq_rd_ready,
    input  logic       [CQN_W-1:0] regs_cpl_cq_rd_index,
    output logic                   cpl_regs_cq_rd_data_valid,
    output cpl_words_t             cpl_regs_cq_rd_data,

    // MSI vector table access
    input  logic                   regs_cpl_msi_wr_valid,
    output logic                   regs_cpl_msi_wr_ready,
    input  logic       [VEC_W-1:0] regs_cpl_msi_wr_index,
    input  cpl_words_t             regs_cpl_msi_wr_data,
    input  logic                   regs_cpl_msi_rd_valid,
    output logic                   regs_cpl_msi_rd_ready,
    input  logic       [VEC_W-1:0] regs_cpl_msi_rd_index,
    output logic                   cpl_regs_msi_rd_data_valid,
    output cpl_words_t             cpl_regs_msi_rd_data,

    // Vector raise of a failed context fill
    input  logic             regs_cpl_err_valid,
    output logic             regs_cpl_err_ready,
    input  logic [VEC_W-1:0] regs_cpl_err_vector,

    // DMA write client DMA_CPL
    output logic           cpl_dma_wr_req_valid,
    input  logic           cpl_dma_wr_req_ready,
    output gdr_dma_req_t   cpl_dma_wr_req,
    output logic           cpl_dma_wr_data_valid,
    input  logic           cpl_dma_wr_data_ready,
    output gdr_dma_wdata_t cpl_dma_wr_data,
    input  logic           dma_cpl_wr_done_valid,
    input  logic           dma_cpl_wr_done_err,

    // Status and counter pulses
    output logic cpl_regs_dma_err,
    output logic cpl_regs_cq_overflow
);

  localparam int ENTRY_W = $bits(cq_entry_t);
  localparam int WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int OUT_COUNT_W = $clog2(WRITES_OUT + 1);
  localparam int SEQ_HALF = SEQ_W - 1;

  typedef enum logic [2:0] {
    COP_SWEEP = 3'd0,
    COP_WRITE = 3'd1,
    COP_READ  = 3'd2,
    COP_DB    = 3'd3,
    COP_CPL   = 3'd4
  } cq_op_e;

  // ---------------------------------------------------------------------
  // Initialization sweep: both tables return to zeros
  // ---------------------------------------------------------------------

  logic             sweep_valid;
  logic [CQN_W-1:0] sweep_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid   <= 1'b1;
      sweep_index   <= '0;
      cpl_init_done <= 1'b0;
    end else if (sweep_valid) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == CQN_W'(CQS - 1)) begin
        sweep_valid   <= 1'b0;
        cpl_init_done <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Request holds
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic        valid;
    logic [3:0]  log_size;
    logic [7:0]  vector;
    logic [57:0] base;
  } cq_config_t;

  typedef struct packed {
    logic [CQN_W-1:0] index;
    cq_config_t       settings;
  } cq_write_t;

  logic                     rsp_valid;
  logic                     rsp_take;
  gdr_cpl_req_t             rsp_req;
  logic                     retx_valid;
  logic                     retx_take;
  gdr_cpl_req_t             retx_req;
  logic                     db_valid;
  logic                     db_take;
  gdr_cq_db_t               db_req;
  logic                     table_wr_valid;
  logic                     table_wr_take;
  cq_write_t                table_wr_in;
  cq_write_t                table_wr;
  logic                     table_rd_valid;
  logic                     table_rd_take;
  logic         [CQN_W-1:0] table_rd_index;
  logic                     err_valid;
  logic                     err_take;
  logic         [VEC_W-1:0] err_vector;

  // Configuration of a table write; the write clears the counts, arm and overflow flag
  assign table_wr_in.index = regs_cpl_cq_wr_index;
  assign table_wr_in.settings.valid = regs_cpl_cq_wr_data[0][0];
  assign table_wr_in.settings.log_size = regs_cpl_cq_wr_data[0][11:8];
  assign table_wr_in.settings.vector = regs_cpl_cq_wr_data[0][23:16];
  assign table_wr_in.settings.base = {regs_cpl_cq_wr_data[2], regs_cpl_cq_wr_data[1][31:6]};

  gdr_cpl_hold #(
      .T(gdr_cpl_req_t)
  ) u_rsp_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .open     (cpl_init_done),
      .in_valid (rspseq_cpl_req_valid),
      .in_ready (rspseq_cpl_req_ready),
      .in_data  (rspseq_cpl_req),
      .out_valid(rsp_valid),
      .out_ready(rsp_take),
      .out_data (rsp_req)
  );

  gdr_cpl_hold #(
      .T(gdr_cpl_req_t)
  ) u_retx_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .open     (cpl_init_done),
      .in_valid (retx_cpl_req_valid),
      .in_ready (retx_cpl_req_ready),
      .in_data  (retx_cpl_req),
      .out_valid(retx_valid),
      .out_ready(retx_take),
      .out_data (retx_req)
  );

  gdr_cpl_hold #(
      .T(gdr_cq_db_t)
  ) u_db_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .open     (cpl_init_done),
      .in_valid (db_cpl_cq_valid),
      .in_ready (db_cpl_cq_ready),
      .in_data  (db_cpl_cq),
      .out_valid(db_valid),
      .out_ready(db_take),
      .out_data (db_req)
  );

  gdr_cpl_hold #(
      .T(cq_write_t)
  ) u_table_wr_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .open     (cpl_init_done),
      .in_valid (regs_cpl_cq_wr_valid),
      .in_ready (regs_cpl_cq_wr_ready),
      .in_data  (table_wr_in),
      .out_valid(table_wr_valid),
      .out_ready(table_wr_take),
      .out_data (table_wr)
  );

  gdr_cpl_hold #(
      .WIDTH(CQN_W)
  ) u_table_rd_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .open     (cpl_init_done),
      .in_valid (regs_cpl_cq_rd_valid),
      .in_ready (regs_cpl_cq_rd_ready),
      .in_data  (regs_cpl_cq_rd_index),
      .out_valid(table_rd_valid),
      .out_ready(table_rd_take),
      .out_data (table_rd_index)
  );

  gdr_cpl_hold #(
      .WIDTH(VEC_W)
  ) u_err_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .open     (cpl_init_done),
      .in_valid (regs_cpl_err_valid),
      .in_ready (regs_cpl_err_ready),
      .in_data  (regs_cpl_err_vector),
      .out_valid(err_valid),
      .out_ready(err_take),
      .out_data (err_vector)
  );

  // ---------------------------------------------------------------------
  // Completion intake: a fenced request waits until every ticket below its own is retired
  // ---------------------------------------------------------------------

  // The request carries the count of tickets handed out before it, so it is
  // free once place_done_ticket has reached that count
  logic                        rsp_eligible;
  logic                        retx_eligible;
  logic                        rsp_reached;
  logic                        retx_reached;
  logic         [TICKET_W-1:0] rsp_ticket_q;
  logic         [TICKET_W-1:0] retx_ticket_q;
  logic                        prefer_retx;
  logic                        take_retx;
  gdr_cpl_req_t                cpl_pick;

  // Copy the ticket of every accepted request, which is the held one while a
  // hold is full, so that neither compare waits for the hold's output mux
  always_ff @(posedge clk) begin
    if (rspseq_cpl_req_valid && rspseq_cpl_req_ready) rsp_ticket_q <= rspseq_cpl_req.ticket;
    if (retx_cpl_req_valid && retx_cpl_req_ready) retx_ticket_q <= retx_cpl_req.ticket;
  end

  assign rsp_reached = rspseq_cpl_req_ready ? gdr_ticket_reached(
      place_done_ticket, rspseq_cpl_req.ticket
  ) : gdr_ticket_reached(
      place_done_ticket, rsp_ticket_q
  );
  assign retx_reached = retx_cpl_req_ready ? gdr_ticket_reached(
      place_done_ticket, retx_cpl_req.ticket
  ) : gdr_ticket_reached(
      place_done_ticket, retx_ticket_q
  );
  assign rsp_eligible = rsp_valid && (!rsp_req.fenced || rsp_reached);
  assign retx_eligible = retx_valid && (!retx_req.fenced || retx_reached);
  assign take_retx = retx_eligible && (prefer_retx || !rsp_eligible);
  assign cpl_pick = take_retx ? retx_req : rsp_req;

  // ---------------------------------------------------------------------
  // CQ pipeline, one operation a cycle: pick and read, execute and write, address
  // ---------------------------------------------------------------------

  logic                          room;
  logic                          issue;
  cq_op_e                        op_s0;
  logic      [        CQN_W-1:0] index_s0;
  logic                          valid_s1;
  cq_op_e                        op_s1;
  cq_entry_t                     config_s0;
  cq_entry_t                     config_s1;
  logic      [             15:0] consumer_s1;
  logic                          arm_s1;
  gdr_cqe_t                      cqe_s1;
  logic                          valid_s2;
  logic      [WRITE_COUNT_W-1:0] write_count;
  logic      [EVENT_COUNT_W-1:0] event_count;

  assign room = (32'(write_count) + 32'(valid_s1) + 32'(valid_s2) < WRITE_DEPTH) &&
      (32'(event_count) + 32'(valid_s1) + 32'(valid_s2) < EVENT_DEPTH);

  assign table_wr_take = !sweep_valid && room;
  assign table_rd_take = !sweep_valid && room && !table_wr_valid;
  assign db_take = !sweep_valid && room && !table_wr_valid && !table_rd_valid;
  assign rsp_take = !sweep_valid && room && !table_wr_valid && !table_rd_valid && !db_valid &&
      rsp_eligible && !take_retx;
  assign retx_take = !sweep_valid && room && !table_wr_valid && !table_rd_valid && !db_valid &&
      take_retx;
  assign issue = sweep_valid || (room && (table_wr_valid || table_rd_valid || db_valid ||
      rsp_eligible || retx_eligible));

  logic             other_op;
  logic [CQN_W-1:0] other_index;
  logic [CQN_W-1:0] index_if_retx;
  logic [CQN_W-1:0] index_if_rsp;
  logic             index_retx;

  always_comb begin
    other_op = 1'b1;
    if (sweep_valid) begin
      op_s0 = COP_SWEEP;
      other_index = sweep_index;
    end else if (table_wr_valid) begin
      op_s0 = COP_WRITE;
      other_index = table_wr.index;
    end else if (table_rd_valid) begin
      op_s0 = COP_READ;
      other_index = table_rd_index;
    end else if (db_valid) begin
      op_s0 = COP_DB;
      other_index = db_req.cqn;
    end else begin
      op_s0 = COP_CPL;
      other_index = db_req.cqn;
      other_op = 1'b0;
    end
  end

  // Select the table address by the fence checks last, because they come
  // from the request ports through a ticket compare and must still reach
  // the table's read port in the same cycle
  assign index_if_retx = other_op ? other_index : retx_req.cqn;
  assign index_if_rsp = other_op ? other_index : rsp_req.cqn;
  assign index_retx = prefer_retx ? retx_eligible : !rsp_eligible;
  assign index_s0 = index_retx ? index_if_retx : index_if_rsp;

  always_comb begin
    config_s0 = '0;
    config_s0.valid = table_wr.settings.valid;
    config_s0.log_size = table_wr.settings.log_size;
    config_s0.vector = table_wr.settings.vector;
    config_s0.base = table_wr.settings.base;
  end

  // Alternate the two completion sources
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prefer_retx <= 1'b0;
    else if (rsp_take && rsp_valid) prefer_retx <= 1'b1;
    else if (retx_take && retx_valid) prefer_retx <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op_s1 <= op_s0;
      config_s1 <= config_s0;
      consumer_s1 <= db_req.consumer;
      arm_s1 <= db_req.arm;
      cqe_s1 <= cpl_pick.cqe;
    end
  end

  // Table, with the entry written in the last cycle forwarded
  logic      [ENTRY_W-1:0] table_rd_data;
  logic                    wr_en;
  cq_entry_t               entry_s1;
  cq_entry_t               entry_next;

  gdr_cpl_table #(
      .DEPTH(CQS),
      .WIDTH(ENTRY_W)
  ) u_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (issue),
      .rd_addr(index_s0),
      .rd_data(table_rd_data),
      .wr_en  (wr_en),
      .wr_data(entry_next)
  );

  assign entry_s1 = cq_entry_t'(table_rd_data);
  assign wr_en = valid_s1 && (op_s1 != COP_READ);

  // Execute one operation on its CQ
  logic [15:0] size_s1;
  logic [15:0] mask_s1;
  logic        full_s1;
  logic        write_s1;
  logic        raise_s1;
  logic        drop_s1;

  assign size_s1 = 16'd1 << entry_s1.log_size;
  assign mask_s1 = size_s1 - 1'b1;
  assign full_s1 = (entry_s1.written - entry_s1.consumer) == size_s1;

  // Take a consumer index only when it is ahead of the held one
  logic [15:0] consumer_new_s1;

  assign consumer_new_s1 = gdr_sched_pkg::producer_newer(consumer_s1, entry_s1.consumer) ?
      consumer_s1 : entry_s1.consumer;

  always_comb begin
    entry_next = entry_s1;
    write_s1 = 1'b0;
    raise_s1 = 1'b0;
    drop_s1 = 1'b0;
    unique case (op_s1)
      COP_SWEEP: entry_next = '0;
      COP_WRITE: entry_next = config_s1;
      COP_DB: begin
        // An arm with entries not yet consumed raises at once, so every arm gives one MSI
        if (entry_s1.valid) begin
          entry_next.consumer = consumer_new_s1;
          if (arm_s1) begin
            raise_s1 = (entry_s1.written != consumer_new_s1);
            entry_next.armed = (entry_s1.written == consumer_new_s1);
          end
        end
      end
      COP_CPL: begin
        if (!entry_s1.valid) begin
          drop_s1 = 1'b1;
        end else if (full_s1) begin
          drop_s1 = 1'b1;
          entry_next.overflow = 1'b1;
          raise_s1 = !entry_s1.overflow;
        end else begin
          write_s1 = 1'b1;
          entry_next.written = entry_s1.written + 1'b1;
          entry_next.armed = 1'b0;
          raise_s1 = entry_s1.armed;
        end
      end
      default:   ;
    endcase
  end

  // Register read-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cpl_regs_cq_rd_data_valid <= 1'b0;
    else cpl_regs_cq_rd_data_valid <= valid_s1 && (op_s1 == COP_READ);
  end

  always_ff @(posedge clk) begin
    if (valid_s1 && (op_s1 == COP_READ)) begin
      cpl_regs_cq_rd_data <= '0;
      cpl_regs_cq_rd_data[0] <= {
        8'd0, entry_s1.vector, 4'd0, entry_s1.log_size, 7'd0, entry_s1.valid
      };
      cpl_regs_cq_rd_data[1] <= {entry_s1.base[25:0], 6'd0};
      cpl_regs_cq_rd_data[2] <= entry_s1.base[57:26];
      cpl_regs_cq_rd_data[3] <= {14'd0, entry_s1.overflow, entry_s1.armed, entry_s1.written};
      cpl_regs_cq_rd_data[4] <= {16'd0, entry_s1.consumer};
    end
  end

  // Stage 2: entry address and phase
  logic                 write_s2;
  logic                 raise_s2;
  logic     [     57:0] base_s2;
  logic     [     15:0] slot_s2;
  logic     [VEC_W-1:0] vector_s2;
  gdr_cqe_t             cqe_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      write_s2 <= 1'b0;
      raise_s2 <= 1'b0;
      cpl_regs_cq_overflow <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && (write_s1 || raise_s1);
      write_s2 <= valid_s1 && write_s1;
      raise_s2 <= valid_s1 && raise_s1;
      cpl_regs_cq_overflow <= valid_s1 && drop_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1 && (write_s1 || raise_s1)) begin
      base_s2 <= entry_s1.base;
      slot_s2 <= entry_s1.written & mask_s1;
      vector_s2 <= entry_s1.vector;
      cqe_s2 <= cqe_s1;
      cqe_s2.phase <= !entry_s1.written[entry_s1.log_size];
    end
  end

  cpl_write_t write_in;

  always_comb begin
    write_in.addr = {base_s2 + 58'(slot_s2), 6'd0};
    write_in.len  = DMA_LEN_W'(BEAT_BYTES);
    write_in.data = DATA_W'(cqe_s2);
    write_in.strb = '1;
  end

  // ---------------------------------------------------------------------
  // Entry writes and vector raises
  // ---------------------------------------------------------------------

  logic       [SEQ_W-1:0] entries_pushed;
  logic       [SEQ_W-1:0] entries_done;
  logic                   cqe_valid;
  logic                   cqe_pop;
  cpl_write_t             cqe_write;
  logic                   write_in_ready;
  logic                   write_almost_full;
  msi_event_t             event_in;
  logic                   event_valid;
  logic                   event_due;
  msi_event_t             event_head;
  logic                   event_pop;
  logic                   msi_event_ready;
  logic                   event_in_ready;
  logic                   event_almost_full;

  gdr_fifo #(
      .T    (cpl_write_t),
      .DEPTH(WRITE_DEPTH)
  ) u_write_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (write_s2),
      .in_ready   (write_in_ready),
      .in_data    (write_in),
      .out_valid  (cqe_valid),
      .out_ready  (cqe_pop),
      .out_data   (cqe_write),
      .count      (write_count),
      .almost_full(write_almost_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entries_pushed <= '0;
    else if (write_s2) entries_pushed <= entries_pushed + 1'b1;
  end

  // A raise waits for every entry write queued up to and including its own
  assign event_in.vector = vector_s2;
  assign event_in.after  = entries_pushed + SEQ_W'(write_s2);

  gdr_fifo #(
      .T    (msi_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (raise_s2),
      .in_ready   (event_in_ready),
      .in_data    (event_in),
      .out_valid  (event_valid),
      .out_ready  (event_pop),
      .out_data   (event_head),
      .count      (event_count),
      .almost_full(event_almost_full)
  );

  always_comb begin
    logic [SEQ_W-1:0] d;
    d = entries_done - event_head.after;
    event_due = event_valid && !d[SEQ_HALF];
  end

  // Pop only a due head, since the MSI table's ready ignores valid; the
  // context error raise waits for no entry and takes the idle turns
  assign event_pop = event_due && msi_event_ready;
  assign err_take  = !event_due && msi_event_ready;

  // MSI table
  logic       msi_write_valid;
  logic       msi_write_ready;
  cpl_write_t msi_write;

  gdr_cpl_msi u_msi (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sweep_valid               (sweep_valid),
      .sweep_index               (sweep_index),
      .regs_cpl_msi_wr_valid     (regs_cpl_msi_wr_valid),
      .regs_cpl_msi_wr_ready     (regs_cpl_msi_wr_ready),
      .regs_cpl_msi_wr_index     (regs_cpl_msi_wr_index),
      .regs_cpl_msi_wr_data      (regs_cpl_msi_wr_data),
      .regs_cpl_msi_rd_valid     (regs_cpl_msi_rd_valid),
      .regs_cpl_msi_rd_ready     (regs_cpl_msi_rd_ready),
      .regs_cpl_msi_rd_index     (regs_cpl_msi_rd_index),
      .cpl_regs_msi_rd_data_valid(cpl_regs_msi_rd_data_valid),
      .cpl_regs_msi_rd_data      (cpl_regs_msi_rd_data),
      .msi_event_valid           (event_due || err_valid),
      .msi_event_ready           (msi_event_ready),
      .msi_event_vector          (event_due ? event_head.vector : err_vector),
      .msi_write_valid           (msi_write_valid),
      .msi_write_ready           (msi_write_ready),
      .msi_write                 (msi_write)
  );

  // ---------------------------------------------------------------------
  // DMA writes: request and data of one beat each, entries before MSIs
  // ---------------------------------------------------------------------

  logic                         busy_q;
  logic                         sel_msi_q;
  logic                         req_done_q;
  logic                         data_done_q;
  logic                         cur_sel_msi;
  logic                         cur_valid;
  cpl_write_t                   cur;
  logic                         req_fire;
  logic                         data_fire;
  logic                         finish;
  logic                         out_room;
  logic                         kind_in_ready;
  logic                         kind_valid;
  logic                         kind_is_entry;
  logic       [OUT_COUNT_W-1:0] kind_count;
  logic                         kind_almost_full;
  logic                         unused_status;
  logic                         unused_fields;

  assign cur_sel_msi = busy_q ? sel_msi_q : !cqe_valid;
  assign cur_valid = busy_q || cqe_valid || msi_write_valid;
  assign cur = cur_sel_msi ? msi_write : cqe_write;
  assign out_room = (kind_count < OUT_COUNT_W'(WRITES_OUT));

  assign cpl_dma_wr_req_valid = cur_valid && !req_done_q && out_room;
  assign cpl_dma_wr_req.addr = cur.addr;
  assign cpl_dma_wr_req.len = cur.len;
  assign cpl_dma_wr_data_valid = cur_valid && !data_done_q && (req_done_q || out_room);
  assign cpl_dma_wr_data.data = cur.data;
  assign cpl_dma_wr_data.strb = cur.strb;
  assign cpl_dma_wr_data.last = 1'b1;

  assign req_fire = cpl_dma_wr_req_valid && cpl_dma_wr_req_ready;
  assign data_fire = cpl_dma_wr_data_valid && cpl_dma_wr_data_ready;
  assign finish = cur_valid && (req_done_q || req_fire) && (data_done_q || data_fire);
  assign cqe_pop = finish && !cur_sel_msi;
  assign msi_write_ready = finish && cur_sel_msi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      sel_msi_q <= 1'b0;
      req_done_q <= 1'b0;
      data_done_q <= 1'b0;
    end else begin
      busy_q <= cur_valid && !finish;
      sel_msi_q <= cur_sel_msi;
      req_done_q <= !finish && (req_done_q || req_fire);
      data_done_q <= !finish && (data_done_q || data_fire);
    end
  end

  // Responses come in request order: count those of entries, report errors
  gdr_fifo #(
      .WIDTH(1),
      .DEPTH(WRITES_OUT)
  ) u_kind_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (req_fire),
      .in_ready   (kind_in_ready),
      .in_data    (!cur_sel_msi),
      .out_valid  (kind_valid),
      .out_ready  (dma_cpl_wr_done_valid),
      .out_data   (kind_is_entry),
      .count      (kind_count),
      .almost_full(kind_almost_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_done <= '0;
      cpl_regs_dma_err <= 1'b0;
    end else begin
      if (dma_cpl_wr_done_valid && kind_valid && kind_is_entry) entries_done <= entries_done + 1'b1;
      cpl_regs_dma_err <= dma_cpl_wr_done_valid && dma_cpl_wr_done_err;
    end
  end

  assign unused_fields = ^{
    regs_cpl_cq_wr_data[TABLE_WORDS-1:3], cpl_pick.cqn, cpl_pick.ticket, cpl_pick.fenced
  };
  assign unused_status = ^{
    write_in_ready, write_almost_full, event_in_ready, event_almost_full, kind_in_ready,
    kind_almost_full
  };

endmodule
