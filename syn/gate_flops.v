// ASAP7 flops for Verilator

`timescale 1ns / 10ps

// The platform's sequential models use UDP tables, which Verilator does not read
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) QN <= 1'b1;
    else if (!SETN) QN <= 1'b0;
    else QN <= ~D;
  end
endmodule

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule
