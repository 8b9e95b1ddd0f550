-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/common/tb_clock.sv
dv/unit/crc32_512/tb_crc32_512.sv
dv/unit/crc32_512/zlib_crc.c
-LDFLAGS -lz
