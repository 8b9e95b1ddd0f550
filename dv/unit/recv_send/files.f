-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/common/tb_clock.sv
dv/unit/recv_send/tb_recv_send.sv
