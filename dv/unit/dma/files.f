-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/common/tb_clock.sv
dv/unit/dma/tb_dma.sv
