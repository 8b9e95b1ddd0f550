-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/common/tb_clock.sv
dv/unit/rate_pace/tb_rate_pace.sv
