-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/unit/rsp_seq/tb_rsp_seq.sv
