// Failed context fill registers

module gdr_regs_ctx_err
  import gdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Failed reads from the context cache
    input logic             ctx_regs_fill_err_valid,
    input logic [QPN_W-1:0] ctx_regs_fill_err_qpn,

    // Register writes
    input logic             status_clear,
    input logic             vector_write,
    input logic [VEC_W-1:0] vector_write_index,
    input logic             vector_write_enable,

    // Register values
    output logic [QPN_W-1:0] err_qpn,
    output logic             err_valid,
    output logic             err_more,
    output logic [VEC_W-1:0] err_vector,
    output logic             err_vector_enable,

    // Vector raise for the MSI table
    output logic             regs_cpl_err_valid,
    input  logic             regs_cpl_err_ready,
    output logic [VEC_W-1:0] regs_cpl_err_vector
);

  logic first;

  // Keep the first QP until VALID is cleared; a failure in the clear's cycle stays
  assign first = ctx_regs_fill_err_valid && (!err_valid || status_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_qpn   <= '0;
      err_valid <= 1'b0;
      err_more  <= 1'b0;
    end else if (first) begin
      err_qpn   <= ctx_regs_fill_err_qpn;
      err_valid <= 1'b1;
      err_more  <= 1'b0;
    end else if (status_clear) begin
      err_valid <= 1'b0;
      err_more  <= 1'b0;
    end else if (ctx_regs_fill_err_valid) begin
      err_more <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_vector <= '0;
      err_vector_enable <= 1'b0;
    end else if (vector_write) begin
      err_vector <= vector_write_index;
      err_vector_enable <= vector_write_enable;
    end
  end

  // Raise once per rise of VALID, held until the MSI table takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cpl_err_valid  <= 1'b0;
      regs_cpl_err_vector <= '0;
    end else if (first && err_vector_enable && !regs_cpl_err_valid) begin
      regs_cpl_err_valid  <= 1'b1;
      regs_cpl_err_vector <= err_vector;
    end else if (regs_cpl_err_ready) begin
      regs_cpl_err_valid <= 1'b0;
    end
  end

endmodule
