-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/common/tb_clock.sv
dv/unit/ram/tb_ram_1r1w_lane.sv
dv/unit/ram/tb_ram.sv
