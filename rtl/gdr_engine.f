rtl/common/gdr_pkg.sv
rtl/common/gdr_crc32_512.sv
rtl/common/gdr_ctx_ram.sv
rtl/common/gdr_fifo.sv
rtl/common/gdr_ram_1p.sv
rtl/common/gdr_ram_1r1w.sv
rtl/common/gdr_reset_sync.sv
rtl/common/gdr_rr_arb.sv
rtl/common/gdr_skid.sv
