-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/common/tb_clock.sv
dv/unit/mem_protect/tb_mem_protect.sv
