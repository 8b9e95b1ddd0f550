// RAM wrapper testbench on the ASAP7 macro models

module tb_ram_macro;

  tb_ram #(.NAME("tb_ram_macro")) u_bench ();

endmodule
