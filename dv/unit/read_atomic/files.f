-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/unit/read_atomic/tb_read_atomic.sv
