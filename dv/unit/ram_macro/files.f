+define+GDR_ASAP7_MACROS
-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/models/tb_fakeram_model.sv
dv/models/tb_fakeregfile_model.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/common/tb_clock.sv
dv/unit/ram/tb_ram_1r1w_lane.sv
dv/unit/ram/tb_ram.sv
dv/unit/ram_macro/tb_ram_macro.sv
