// Register file checker

module gdr_regs_chk
  import gdr_pkg::*;
  import gdr_regs_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            reg_axil_awvalid,
    input logic                            reg_axil_awready,
    input logic           [REG_ADDR_W-1:0] reg_axil_awaddr,
    input logic                            reg_axil_wvalid,
    input logic                            reg_axil_wready,
    input logic           [REG_DATA_W-1:0] reg_axil_wdata,
    input logic           [           3:0] reg_axil_wstrb,
    input logic                            reg_axil_bvalid,
    input logic                            reg_axil_bready,
    input logic           [           1:0] reg_axil_bresp,
    input logic                            reg_axil_arvalid,
    input logic                            reg_axil_arready,
    input logic           [REG_ADDR_W-1:0] reg_axil_araddr,
    input logic                            reg_axil_rvalid,
    input logic                            reg_axil_rready,
    input logic           [REG_DATA_W-1:0] reg_axil_rdata,
    input logic           [           1:0] reg_axil_rresp,
    input logic                            regs_init_done,
    input logic                            regs_ctx_cmd_valid,
    input logic                            regs_ctx_cmd_ready,
    input gdr_qp_cmd_e                     regs_ctx_cmd,
    input logic           [     QPN_W-1:0] regs_ctx_cmd_qpn,
    input logic                            regs_cpl_cq_wr_valid,
    input logic                            regs_cpl_cq_wr_ready,
    input logic           [     CQN_W-1:0] regs_cpl_cq_wr_index,
    input gdr_tbl_words_t                  regs_cpl_cq_wr_data,
    input logic                            regs_cpl_cq_rd_valid,
    input logic                            regs_cpl_cq_rd_ready,
    input logic           [     CQN_W-1:0] regs_cpl_cq_rd_index,
    input logic                            regs_cpl_msi_wr_valid,
    input logic                            regs_cpl_msi_wr_ready,
    input logic           [     VEC_W-1:0] regs_cpl_msi_wr_index,
    input gdr_tbl_words_t                  regs_cpl_msi_wr_data,
    input logic                            regs_cpl_msi_rd_valid,
    input logic                            regs_cpl_msi_rd_ready,
    input logic           [     VEC_W-1:0] regs_cpl_msi_rd_index,
    input logic                            regs_mpt_region_wr_valid,
    input logic                            regs_mpt_region_rd_valid,
    input logic                            aw_held_q,
    input logic                            w_held_q
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Requests from the bus master hold until taken
  aw_held :
  assert property (@(posedge clk) disable iff (checks_off)
      reg_axil_awvalid && !reg_axil_awready |=> reg_axil_awvalid && $stable(
      reg_axil_awaddr
  ));

  w_held :
  assert property (@(posedge clk) disable iff (checks_off)
      reg_axil_wvalid && !reg_axil_wready |=> reg_axil_wvalid && $stable(
      reg_axil_wdata
  ) && $stable(
      reg_axil_wstrb
  ));

  ar_held :
  assert property (@(posedge clk) disable iff (checks_off)
      reg_axil_arvalid && !reg_axil_arready |=> reg_axil_arvalid && $stable(
      reg_axil_araddr
  ));

  // Responses hold until taken and are always OKAY
  b_held :
  assert property (@(posedge clk) disable iff (checks_off)
      reg_axil_bvalid && !reg_axil_bready |=> reg_axil_bvalid && $stable(
      reg_axil_bresp
  ));

  r_held :
  assert property (@(posedge clk) disable iff (checks_off)
      reg_axil_rvalid && !reg_axil_rready |=> reg_axil_rvalid && $stable(
      reg_axil_rdata
  ) && $stable(
      reg_axil_rresp
  ));

  b_okay :
  assert property (@(posedge clk) disable iff (checks_off)
      reg_axil_bvalid |-> reg_axil_bresp == 2'b00);

  r_okay :
  assert property (@(posedge clk) disable iff (checks_off)
      reg_axil_rvalid |-> reg_axil_rresp == 2'b00);

  // Nothing is taken before initialization ends
  quiet_before_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !regs_init_done |-> !reg_axil_awready && !reg_axil_wready && !reg_axil_arready &&
      !reg_axil_bvalid && !reg_axil_rvalid && !regs_ctx_cmd_valid);

  // One write and one read at a time
  one_write :
  assert property (@(posedge clk) disable iff (checks_off)
      reg_axil_bvalid |-> !reg_axil_awready && !reg_axil_wready);

  one_read :
  assert property (@(posedge clk) disable iff (checks_off) reg_axil_rvalid |-> !reg_axil_arready);

  no_second_aw :
  assert property (@(posedge clk) disable iff (checks_off) aw_held_q |-> !reg_axil_awready);

  no_second_w :
  assert property (@(posedge clk) disable iff (checks_off) w_held_q |-> !reg_axil_wready);

  // Requests to other units hold until taken
  cmd_held :
  assert property (@(posedge clk) disable iff (checks_off)
      regs_ctx_cmd_valid && !regs_ctx_cmd_ready |=> regs_ctx_cmd_valid && $stable(
      regs_ctx_cmd
  ) && $stable(
      regs_ctx_cmd_qpn
  ));

  cq_wr_held :
  assert property (@(posedge clk) disable iff (checks_off)
      regs_cpl_cq_wr_valid && !regs_cpl_cq_wr_ready |=> regs_cpl_cq_wr_valid && $stable(
      regs_cpl_cq_wr_index
  ) && $stable(
      regs_cpl_cq_wr_data
  ));

  cq_rd_held :
  assert property (@(posedge clk) disable iff (checks_off)
      regs_cpl_cq_rd_valid && !regs_cpl_cq_rd_ready |=> regs_cpl_cq_rd_valid && $stable(
      regs_cpl_cq_rd_index
  ));

  msi_wr_held :
  assert property (@(posedge clk) disable iff (checks_off)
      regs_cpl_msi_wr_valid && !regs_cpl_msi_wr_ready |=> regs_cpl_msi_wr_valid && $stable(
      regs_cpl_msi_wr_index
  ) && $stable(
      regs_cpl_msi_wr_data
  ));

  msi_rd_held :
  assert property (@(posedge clk) disable iff (checks_off)
      regs_cpl_msi_rd_valid && !regs_cpl_msi_rd_ready |=> regs_cpl_msi_rd_valid && $stable(
      regs_cpl_msi_rd_index
  ));

  // At most one table request at a time
  one_table_request :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {
        regs_cpl_cq_wr_valid,
        regs_cpl_cq_rd_valid,
        regs_cpl_msi_wr_valid,
        regs_cpl_msi_rd_valid,
        regs_mpt_region_wr_valid,
        regs_mpt_region_rd_valid
      }
  ));

  // Both channels in one cycle
  write_and_read :
  cover property (@(posedge clk) disable iff (checks_off)
      reg_axil_awvalid && reg_axil_awready && reg_axil_arvalid && reg_axil_arready);

  w_before_aw :
  cover property (@(posedge clk) disable iff (checks_off) w_held_q && !aw_held_q);

endmodule

bind gdr_regs gdr_regs_chk u_gdr_regs_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .reg_axil_awvalid        (reg_axil_awvalid),
    .reg_axil_awready        (reg_axil_awready),
    .reg_axil_awaddr         (reg_axil_awaddr),
    .reg_axil_wvalid         (reg_axil_wvalid),
    .reg_axil_wready         (reg_axil_wready),
    .reg_axil_wdata          (reg_axil_wdata),
    .reg_axil_wstrb          (reg_axil_wstrb),
    .reg_axil_bvalid         (reg_axil_bvalid),
    .reg_axil_bready         (reg_axil_bready),
    .reg_axil_bresp          (reg_axil_bresp),
    .reg_axil_arvalid        (reg_axil_arvalid),
    .reg_axil_arready        (reg_axil_arready),
    .reg_axil_araddr         (reg_axil_araddr),
    .reg_axil_rvalid         (reg_axil_rvalid),
    .reg_axil_rready         (reg_axil_rready),
    .reg_axil_rdata          (reg_axil_rdata),
    .reg_axil_rresp          (reg_axil_rresp),
    .regs_init_done          (regs_init_done),
    .regs_ctx_cmd_valid      (regs_ctx_cmd_valid),
    .regs_ctx_cmd_ready      (regs_ctx_cmd_ready),
    .regs_ctx_cmd            (regs_ctx_cmd),
    .regs_ctx_cmd_qpn        (regs_ctx_cmd_qpn),
    .regs_cpl_cq_wr_valid    (regs_cpl_cq_wr_valid),
    .regs_cpl_cq_wr_ready    (regs_cpl_cq_wr_ready),
    .regs_cpl_cq_wr_index    (regs_cpl_cq_wr_index),
    .regs_cpl_cq_wr_data     (regs_cpl_cq_wr_data),
    .regs_cpl_cq_rd_valid    (regs_cpl_cq_rd_valid),
    .regs_cpl_cq_rd_ready    (regs_cpl_cq_rd_ready),
    .regs_cpl_cq_rd_index    (regs_cpl_cq_rd_index),
    .regs_cpl_msi_wr_valid   (regs_cpl_msi_wr_valid),
    .regs_cpl_msi_wr_ready   (regs_cpl_msi_wr_ready),
    .regs_cpl_msi_wr_index   (regs_cpl_msi_wr_index),
    .regs_cpl_msi_wr_data    (regs_cpl_msi_wr_data),
    .regs_cpl_msi_rd_valid   (regs_cpl_msi_rd_valid),
    .regs_cpl_msi_rd_ready   (regs_cpl_msi_rd_ready),
    .regs_cpl_msi_rd_index   (regs_cpl_msi_rd_index),
    .regs_mpt_region_wr_valid(regs_mpt_region_wr_valid),
    .regs_mpt_region_rd_valid(regs_mpt_region_rd_valid),
    .aw_held_q               (aw_held_q),
    .w_held_q                (w_held_q)
);
