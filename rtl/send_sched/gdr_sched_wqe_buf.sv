// Shared WQE buffer of the scheduler

module gdr_sched_wqe_buf
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry for an inline doorbell
    output logic                        buf_intake_alloc_valid,
    output logic          [ENTRY_W-1:0] buf_intake_alloc_entry,
    input  logic                        intake_buf_alloc,
    output logic                        buf_intake_wr_ready,
    input  logic                        intake_buf_wr_valid,
    input  logic          [ENTRY_W-1:0] intake_buf_wr_entry,
    input  gdr_send_wqe_t               intake_buf_wr_wqe,

    // Landing of fetched WQEs into reserved entries
    output logic          [ENTRY_W-1:0] buf_fetch_alloc_entry,
    input  logic                        fetch_buf_wr_valid,
    input  gdr_send_wqe_t               fetch_buf_wr_wqe,

    // Reservations and releases of the send-queue table
    output logic         [     HELD_W-1:0] buf_table_avail,
    input  logic         [     HELD_W-1:0] table_buf_reserve,
    input  logic         [WQE_ENTRIES-1:0] table_buf_free_mask,
    input  logic         [            4:0] table_buf_free_count,
    input  logic                           table_buf_summary_en,
    input  logic         [    ENTRY_W-1:0] table_buf_summary_entry,
    output wqe_summary_t                   buf_table_summary,

    // Packet jobs from the execute stage, read with their WQE
    input  logic      exec_job_valid,
    input  exec_job_t exec_job,
    output logic      buf_tx_job_valid,
    output job_wqe_t  buf_tx_job
);

  localparam int COUNT_W = $clog2(WQE_ENTRIES + 1);
  localparam int WQE_W = $bits(gdr_send_wqe_t);
  localparam int SUMMARY_W = $bits(wqe_summary_t);

  logic          [WQE_ENTRIES-1:0] free_map;
  logic          [    COUNT_W-1:0] avail;
  logic          [    COUNT_W-1:0] avail_after_reserve;
  logic          [    ENTRY_W-1:0] lowest;
  logic          [    ENTRY_W-1:0] highest;
  logic          [WQE_ENTRIES-1:0] free_reversed;
  logic          [WQE_ENTRIES-1:0] lowest_hot;
  logic          [WQE_ENTRIES-1:0] highest_hot;
  logic                            wr_en;
  logic          [    ENTRY_W-1:0] wr_entry;
  gdr_send_wqe_t                   wr_wqe;
  wqe_summary_t                    wr_summary;
  logic                            release_s1;
  logic          [    ENTRY_W-1:0] release_entry_s1;
  gdr_tx_job_t                     job_s1;
  rd_fields_t                      rd_s1;
  gdr_send_wqe_t                   wqe_rd;
  logic          [WQE_ENTRIES-1:0] set_mask;
  logic          [WQE_ENTRIES-1:0] clear_mask;

  // Index of the one set bit of a one-hot map
  function automatic logic [ENTRY_W-1:0] entry_index(logic [WQE_ENTRIES-1:0] onehot);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int i = 0; i < WQE_ENTRIES; i++) begin
      if (onehot[i]) index = index | ENTRY_W'(i);
    end
    return index;
  endfunction

  // Find the lowest and highest free entries by isolating the lowest set bit of the free map
  // and of its reverse
  assign free_reversed = {<<{free_map}};
  assign lowest_hot = free_map & (~free_map + 1'b1);
  assign highest_hot = {<<{free_reversed& (~free_reversed+ 1'b1)}};
  assign lowest = entry_index(lowest_hot);
  assign highest = entry_index(highest_hot);

  // Inline doorbells take unreserved entries from the bottom, landings their reserved ones
  // from the top, so the two never pick the same entry
  assign avail_after_reserve = avail - COUNT_W'(table_buf_reserve);
  assign buf_intake_alloc_valid = (avail_after_reserve != '0);
  assign buf_intake_alloc_entry = lowest;
  assign buf_fetch_alloc_entry = highest;
  assign buf_table_avail = (avail >= COUNT_W'(SHARE)) ? HELD_W'(SHARE) : HELD_W'(avail);

  assign set_mask = table_buf_free_mask | entry_mask(release_entry_s1, release_s1);
  assign clear_mask = entry_mask(
      lowest, intake_buf_alloc
  ) | entry_mask(
      highest, fetch_buf_wr_valid
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map <= '1;
      avail <= COUNT_W'(WQE_ENTRIES);
    end else begin
      free_map <= (free_map & ~clear_mask) | set_mask;
      avail <= avail - COUNT_W'(table_buf_reserve) - COUNT_W'(intake_buf_alloc) +
          COUNT_W'(table_buf_free_count) + COUNT_W'(release_s1);
    end
  end

  // Write one WQE a cycle, landings first
  assign buf_intake_wr_ready = !fetch_buf_wr_valid;
  assign wr_en = fetch_buf_wr_valid || intake_buf_wr_valid;
  assign wr_entry = fetch_buf_wr_valid ? highest : intake_buf_wr_entry;
  assign wr_wqe = fetch_buf_wr_valid ? fetch_buf_wr_wqe : intake_buf_wr_wqe;

  // Inline WQEs carry at most 32 bytes
  always_comb begin
    wr_summary.opcode = {wr_wqe.fence, wr_wqe.opcode[WQE_OP_W-2:0]};
    wr_summary.len = wr_wqe.len;
    if (wr_wqe.inline_data && (wr_wqe.len > MLEN_W'(INLINE_BYTES))) begin
      wr_summary.len = MLEN_W'(INLINE_BYTES);
    end
  end

  gdr_ram_1r1w #(
      .DEPTH(WQE_ENTRIES),
      .WIDTH(WQE_W)
  ) u_data (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_entry),
      .wr_data(wr_wqe),
      .wr_strb(1'b1),
      .rd_en  (exec_job_valid),
      .rd_addr(exec_job.entry),
      .rd_data(wqe_rd)
  );

  gdr_ram_1r1w #(
      .DEPTH(WQE_ENTRIES),
      .WIDTH(SUMMARY_W)
  ) u_summary (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_entry),
      .wr_data(wr_summary),
      .wr_strb(1'b1),
      .rd_en  (table_buf_summary_en),
      .rd_addr(table_buf_summary_entry),
      .rd_data(buf_table_summary)
  );

  // Job with its WQE, entry released after the last packet's read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_tx_job_valid <= 1'b0;
      release_s1 <= 1'b0;
    end else begin
      buf_tx_job_valid <= exec_job_valid;
      release_s1 <= exec_job_valid && exec_job.release_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (exec_job_valid) begin
      job_s1 <= exec_job.job;
      rd_s1 <= exec_job.rd;
      release_entry_s1 <= exec_job.entry;
    end
  end


  always_comb begin
    buf_tx_job.job = job_s1;
    buf_tx_job.rd = rd_s1;
    buf_tx_job.job.solicited = wqe_solicited(wqe_rd.solicited, job_s1.opcode);
    buf_tx_job.wqe = wqe_rd;
    buf_tx_job.wqe_err = 1'b0;
  end

endmodule
