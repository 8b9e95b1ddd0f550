-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/common/tb_clock.sv
dv/common/tb_stream_check.sv
dv/common/tb_stream_sequence.sv
dv/unit/fifo/tb_fifo_lane.sv
dv/unit/fifo/tb_fifo.sv
