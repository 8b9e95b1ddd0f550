// MSI vector table

module gdr_cpl_msi
  import gdr_pkg::*;
  import gdr_cpl_pkg::*;
#(
    parameter int OUT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Initialization sweep, owns the table while it runs
    input logic             sweep_valid,
    input logic [VEC_W-1:0] sweep_index,

    // Register access
    input  logic                   regs_cpl_msi_wr_valid,
    output logic                   regs_cpl_msi_wr_ready,
    input  logic       [VEC_W-1:0] regs_cpl_msi_wr_index,
    input  cpl_words_t             regs_cpl_msi_wr_data,
    input  logic                   regs_cpl_msi_rd_valid,
    output logic                   regs_cpl_msi_rd_ready,
    input  logic       [VEC_W-1:0] regs_cpl_msi_rd_index,
    output logic                   cpl_regs_msi_rd_data_valid,
    output cpl_words_t             cpl_regs_msi_rd_data,

    // Vector raises whose entry writes have their responses
    input  logic             msi_event_valid,
    output logic             msi_event_ready,
    input  logic [VEC_W-1:0] msi_event_vector,

    // MSI writes
    output logic       msi_write_valid,
    input  logic       msi_write_ready,
    output cpl_write_t msi_write
);

  localparam int COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ENTRY_W = $bits(msi_entry_t);

  typedef enum logic [1:0] {
    MOP_SWEEP = 2'd0,
    MOP_WRITE = 2'd1,
    MOP_READ  = 2'd2,
    MOP_RAISE = 2'd3
  } msi_op_e;

  typedef struct packed {
    logic [VEC_W-1:0] index;
    msi_entry_t       settings;
  } msi_table_write_t;

  logic                         table_wr_valid;
  logic                         table_wr_take;
  msi_table_write_t             table_wr_in;
  msi_table_write_t             table_wr;
  logic                         table_rd_valid;
  logic                         table_rd_take;
  logic             [VEC_W-1:0] table_rd_index;

  // Entry of a table write, pending bit still to merge
  assign table_wr_in.index = regs_cpl_msi_wr_index;
  assign table_wr_in.settings.addr = {regs_cpl_msi_wr_data[1], regs_cpl_msi_wr_data[0][31:2]};
  assign table_wr_in.settings.data = regs_cpl_msi_wr_data[2];
  assign table_wr_in.settings.mask = regs_cpl_msi_wr_data[3][0];
  assign table_wr_in.settings.pending = 1'b0;

  // Hold register requests, so that no ready depends on a valid
  gdr_cpl_hold #(
      .T(msi_table_write_t)
  ) u_table_wr_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .open     (!sweep_valid),
      .in_valid (regs_cpl_msi_wr_valid),
      .in_ready (regs_cpl_msi_wr_ready),
      .in_data  (table_wr_in),
      .out_valid(table_wr_valid),
      .out_ready(table_wr_take),
      .out_data (table_wr)
  );

  gdr_cpl_hold #(
      .WIDTH(VEC_W)
  ) u_table_rd_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .open     (!sweep_valid),
      .in_valid (regs_cpl_msi_rd_valid),
      .in_ready (regs_cpl_msi_rd_ready),
      .in_data  (regs_cpl_msi_rd_index),
      .out_valid(table_rd_valid),
      .out_ready(table_rd_take),
      .out_data (table_rd_index)
  );

  // Pick one operation a cycle while the write queue has room for it
  logic                     room;
  logic                     issue;
  msi_op_e                  op_s0;
  logic       [  VEC_W-1:0] index_s0;
  logic                     valid_s1;
  msi_op_e                  op_s1;
  msi_entry_t               config_s0;
  msi_entry_t               config_s1;
  logic       [COUNT_W-1:0] out_count;

  assign room = (COUNT_W'(out_count) + COUNT_W'(valid_s1) < COUNT_W'(OUT_DEPTH));
  assign table_wr_take = !sweep_valid && room;
  assign table_rd_take = !sweep_valid && room && !table_wr_valid;
  assign msi_event_ready = !sweep_valid && room && !table_wr_valid && !table_rd_valid;
  assign issue = sweep_valid || (room && (table_wr_valid || table_rd_valid || msi_event_valid));

  always_comb begin
    if (sweep_valid) begin
      op_s0 = MOP_SWEEP;
      index_s0 = sweep_index;
    end else if (table_wr_valid) begin
      op_s0 = MOP_WRITE;
      index_s0 = table_wr.index;
    end else if (table_rd_valid) begin
      op_s0 = MOP_READ;
      index_s0 = table_rd_index;
    end else begin
      op_s0 = MOP_RAISE;
      index_s0 = msi_event_vector;
    end
  end

  assign config_s0 = table_wr.settings;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op_s1 <= op_s0;
      config_s1 <= config_s0;
    end
  end

  // Table, with the entry written in the last cycle forwarded
  logic       [ENTRY_W-1:0] table_rd_data;
  logic                     wr_en;
  msi_entry_t               entry_s1;
  msi_entry_t               entry_next;

  gdr_cpl_table #(
      .DEPTH(VECTORS),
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

  assign entry_s1 = msi_entry_t'(table_rd_data);
  assign wr_en = valid_s1 && (op_s1 != MOP_READ);

  // Execute: a masked vector keeps its event pending until it is unmasked
  logic send_s1;

  always_comb begin
    entry_next = entry_s1;
    send_s1 = 1'b0;
    unique case (op_s1)
      MOP_SWEEP: entry_next = '0;
      MOP_WRITE: begin
        entry_next = config_s1;
        entry_next.pending = entry_s1.pending && config_s1.mask;
        send_s1 = valid_s1 && entry_s1.pending && !config_s1.mask;
      end
      MOP_RAISE: begin
        entry_next.pending = entry_s1.pending || entry_s1.mask;
        send_s1 = valid_s1 && !entry_s1.mask;
      end
      default:   ;
    endcase
  end

  // Register read-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cpl_regs_msi_rd_data_valid <= 1'b0;
    else cpl_regs_msi_rd_data_valid <= valid_s1 && (op_s1 == MOP_READ);
  end

  always_ff @(posedge clk) begin
    if (valid_s1 && (op_s1 == MOP_READ)) begin
      cpl_regs_msi_rd_data <= '0;
      cpl_regs_msi_rd_data[0] <= {entry_s1.addr[29:0], 2'b00};
      cpl_regs_msi_rd_data[1] <= entry_s1.addr[61:30];
      cpl_regs_msi_rd_data[2] <= entry_s1.data;
      cpl_regs_msi_rd_data[3] <= {30'd0, entry_s1.pending, entry_s1.mask};
    end
  end

  // MSI write: four data bytes at the vector address, placed in their bus lanes
  cpl_write_t write_s1;
  logic       out_in_ready;
  logic       out_almost_full;
  logic       unused_out;

  always_comb begin
    write_s1.addr = {entry_next.addr, 2'b00};
    write_s1.len  = DMA_LEN_W'(MSI_BYTES);
    write_s1.data = DATA_W'(entry_next.data) << (32 * entry_next.addr[3:0]);
    write_s1.strb = KEEP_W'(4'hF) << (4 * entry_next.addr[3:0]);
  end

  gdr_fifo #(
      .T    (cpl_write_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (send_s1),
      .in_ready   (out_in_ready),
      .in_data    (write_s1),
      .out_valid  (msi_write_valid),
      .out_ready  (msi_write_ready),
      .out_data   (msi_write),
      .count      (out_count),
      .almost_full(out_almost_full)
  );

  assign unused_out = ^{out_in_ready, out_almost_full, regs_cpl_msi_wr_data[TABLE_WORDS-1:4]};

endmodule
