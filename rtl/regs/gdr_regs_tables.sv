// Indirect table access

module gdr_regs_tables
  import gdr_pkg::*;
  import gdr_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic                  select_wr,
    input logic                  index_wr,
    input logic                  cmd_wr,
    input logic [ TBL_WORDS-1:0] data_wr,
    input logic [REG_DATA_W-1:0] write_data,

    // Register contents
    output logic           [            1:0] tbl_select,
    output logic           [TBL_INDEX_W-1:0] tbl_index,
    output logic                             tbl_busy,
    output logic                             tbl_error,
    output gdr_tbl_words_t                   tbl_data,

    // Region table
    output logic                   regs_mpt_region_wr_valid,
    output logic        [MR_W-1:0] regs_mpt_region_wr_index,
    output gdr_region_t            regs_mpt_region_wr_data,
    output logic                   regs_mpt_region_rd_valid,
    output logic        [MR_W-1:0] regs_mpt_region_rd_index,
    input  logic                   mpt_regs_region_rd_data_valid,
    input  gdr_region_t            mpt_regs_region_rd_data,

    // CQ table
    output logic                       regs_cpl_cq_wr_valid,
    input  logic                       regs_cpl_cq_wr_ready,
    output logic           [CQN_W-1:0] regs_cpl_cq_wr_index,
    output gdr_tbl_words_t             regs_cpl_cq_wr_data,
    output logic                       regs_cpl_cq_rd_valid,
    input  logic                       regs_cpl_cq_rd_ready,
    output logic           [CQN_W-1:0] regs_cpl_cq_rd_index,
    input  logic                       cpl_regs_cq_rd_data_valid,
    input  gdr_tbl_words_t             cpl_regs_cq_rd_data,

    // MSI vector table
    output logic                       regs_cpl_msi_wr_valid,
    input  logic                       regs_cpl_msi_wr_ready,
    output logic           [VEC_W-1:0] regs_cpl_msi_wr_index,
    output gdr_tbl_words_t             regs_cpl_msi_wr_data,
    output logic                       regs_cpl_msi_rd_valid,
    input  logic                       regs_cpl_msi_rd_ready,
    output logic           [VEC_W-1:0] regs_cpl_msi_rd_index,
    input  logic                       cpl_regs_msi_rd_data_valid,
    input  gdr_tbl_words_t             cpl_regs_msi_rd_data
);

  localparam int unsigned REGION_TABLE = 2 ** MR_W;
  localparam int unsigned CQ_TABLE = 2 ** CQN_W;
  localparam int unsigned MSI_TABLE = 2 ** VEC_W;

  typedef enum logic [1:0] {
    TBL_IDLE = 2'd0,
    TBL_REQ  = 2'd1,  // request waits for the table
    TBL_WAIT = 2'd2   // read data awaited
  } tbl_state_e;

  tbl_state_e                        tbl_state_q;
  logic            [            1:0] tbl_select_q;
  logic            [TBL_INDEX_W-1:0] tbl_index_q;
  gdr_tbl_select_e                   tbl_run_select_q;
  logic            [TBL_INDEX_W-1:0] tbl_run_index_q;
  logic                              tbl_run_write_q;
  logic                              tbl_error_q;
  gdr_tbl_words_t                    tbl_data_q;
  logic                              tbl_cmd_write;
  logic                              tbl_cmd_known;
  logic                              tbl_index_ok;
  logic                              tbl_start;
  logic                              tbl_req_taken;
  logic                              tbl_rd_back;
  gdr_tbl_words_t                    tbl_rd_words;
  gdr_tbl_words_t                    region_words;
  gdr_region_t                       region_from_words;

  assign tbl_cmd_write = cmd_wr && (tbl_state_q == TBL_IDLE);
  assign tbl_cmd_known = (write_data[1:0] == TBL_CMD_READ) || (write_data[1:0] == TBL_CMD_WRITE);

  always_comb begin
    unique case (tbl_select_q)
      TBL_REGION: tbl_index_ok = 32'(tbl_index_q) < REGION_TABLE;
      TBL_CQ:     tbl_index_ok = 32'(tbl_index_q) < CQ_TABLE;
      TBL_MSI:    tbl_index_ok = 32'(tbl_index_q) < MSI_TABLE;
      default:    tbl_index_ok = 1'b0;
    endcase
  end

  assign tbl_start = tbl_cmd_write && tbl_cmd_known && tbl_index_ok;

  // Region entry in register words
  always_comb begin
    region_from_words.valid = tbl_data_q[0][0];
    region_from_words.local_write = tbl_data_q[0][1];
    region_from_words.remote_write = tbl_data_q[0][2];
    region_from_words.remote_read = tbl_data_q[0][3];
    region_from_words.remote_atomic = tbl_data_q[0][4];
    region_from_words.page_2m = tbl_data_q[0][5];
    region_from_words.pd = tbl_data_q[0][31:16];
    region_from_words.key_tag = tbl_data_q[1][31:10];
    region_from_words.base = {tbl_data_q[3], tbl_data_q[2]};
    region_from_words.length = {tbl_data_q[5], tbl_data_q[4]};
    region_from_words.pt_base = {tbl_data_q[7], tbl_data_q[6]};
  end

  always_comb begin
    region_words = '0;
    region_words[0][0] = mpt_regs_region_rd_data.valid;
    region_words[0][1] = mpt_regs_region_rd_data.local_write;
    region_words[0][2] = mpt_regs_region_rd_data.remote_write;
    region_words[0][3] = mpt_regs_region_rd_data.remote_read;
    region_words[0][4] = mpt_regs_region_rd_data.remote_atomic;
    region_words[0][5] = mpt_regs_region_rd_data.page_2m;
    region_words[0][31:16] = mpt_regs_region_rd_data.pd;
    region_words[1][31:10] = mpt_regs_region_rd_data.key_tag;
    {region_words[3], region_words[2]} = mpt_regs_region_rd_data.base;
    {region_words[5], region_words[4]} = mpt_regs_region_rd_data.length;
    {region_words[7], region_words[6]} = mpt_regs_region_rd_data.pt_base;
  end

  // The region table takes writes and reads at once, the others may wait
  always_comb begin
    tbl_req_taken = 1'b0;
    unique case (tbl_run_select_q)
      TBL_REGION: tbl_req_taken = 1'b1;
      TBL_CQ: tbl_req_taken = tbl_run_write_q ? regs_cpl_cq_wr_ready : regs_cpl_cq_rd_ready;
      default: tbl_req_taken = tbl_run_write_q ? regs_cpl_msi_wr_ready : regs_cpl_msi_rd_ready;
    endcase
  end

  always_comb begin
    tbl_rd_back  = 1'b0;
    tbl_rd_words = region_words;
    unique case (tbl_run_select_q)
      TBL_REGION: tbl_rd_back = mpt_regs_region_rd_data_valid;
      TBL_CQ: begin
        tbl_rd_back  = cpl_regs_cq_rd_data_valid;
        tbl_rd_words = cpl_regs_cq_rd_data;
      end
      default: begin
        tbl_rd_back  = cpl_regs_msi_rd_data_valid;
        tbl_rd_words = cpl_regs_msi_rd_data;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_state_q <= TBL_IDLE;
      tbl_select_q <= '0;
      tbl_index_q <= '0;
      tbl_run_select_q <= TBL_REGION;
      tbl_run_index_q <= '0;
      tbl_run_write_q <= 1'b0;
      tbl_error_q <= 1'b0;
      tbl_data_q <= '0;
    end else begin
      if (select_wr) tbl_select_q <= write_data[1:0];
      if (index_wr) tbl_index_q <= write_data[TBL_INDEX_W-1:0];
      for (int w = 0; w < TBL_WORDS; w++) begin
        if (data_wr[w]) tbl_data_q[w] <= write_data;
      end
      if (tbl_cmd_write && tbl_cmd_known) tbl_error_q <= !tbl_index_ok;
      unique case (tbl_state_q)
        TBL_IDLE: begin
          if (tbl_start) begin
            tbl_state_q <= TBL_REQ;
            tbl_run_select_q <= gdr_tbl_select_e'(tbl_select_q);
            tbl_run_index_q <= tbl_index_q;
            tbl_run_write_q <= (write_data[1:0] == TBL_CMD_WRITE);
          end
        end
        TBL_REQ: begin
          if (tbl_req_taken) tbl_state_q <= tbl_run_write_q ? TBL_IDLE : TBL_WAIT;
        end
        default: begin
          if (tbl_rd_back) begin
            tbl_state_q <= TBL_IDLE;
            tbl_data_q  <= tbl_rd_words;
          end
        end
      endcase
    end
  end

  // Table requests
  logic tbl_wr;
  logic tbl_rd;

  assign tbl_wr = (tbl_state_q == TBL_REQ) && tbl_run_write_q;
  assign tbl_rd = (tbl_state_q == TBL_REQ) && !tbl_run_write_q;

  assign regs_mpt_region_wr_valid = tbl_wr && (tbl_run_select_q == TBL_REGION);
  assign regs_mpt_region_rd_valid = tbl_rd && (tbl_run_select_q == TBL_REGION);
  assign regs_mpt_region_wr_index = tbl_run_index_q[MR_W-1:0];
  assign regs_mpt_region_rd_index = tbl_run_index_q[MR_W-1:0];
  assign regs_mpt_region_wr_data = region_from_words;

  assign regs_cpl_cq_wr_valid = tbl_wr && (tbl_run_select_q == TBL_CQ);
  assign regs_cpl_cq_rd_valid = tbl_rd && (tbl_run_select_q == TBL_CQ);
  assign regs_cpl_cq_wr_index = tbl_run_index_q[CQN_W-1:0];
  assign regs_cpl_cq_rd_index = tbl_run_index_q[CQN_W-1:0];
  assign regs_cpl_cq_wr_data = tbl_data_q;

  assign regs_cpl_msi_wr_valid = tbl_wr && (tbl_run_select_q == TBL_MSI);
  assign regs_cpl_msi_rd_valid = tbl_rd && (tbl_run_select_q == TBL_MSI);
  assign regs_cpl_msi_wr_index = tbl_run_index_q[VEC_W-1:0];
  assign regs_cpl_msi_rd_index = tbl_run_index_q[VEC_W-1:0];
  assign regs_cpl_msi_wr_data = tbl_data_q;

  assign tbl_select = tbl_select_q;
  assign tbl_index = tbl_index_q;
  assign tbl_busy = (tbl_state_q != TBL_IDLE);
  assign tbl_error = tbl_error_q;
  assign tbl_data = tbl_data_q;

endmodule
