rtl/chk/gdr_ack_gen_chk.sv
rtl/chk/gdr_ctx_ram_chk.sv
rtl/chk/gdr_fifo_chk.sv
rtl/chk/gdr_place_mover_chk.sv
rtl/chk/gdr_placement_chk.sv
rtl/chk/gdr_rsp_seq_chk.sv
