rtl/chk/gdr_ctx_ram_chk.sv
rtl/chk/gdr_fifo_chk.sv
