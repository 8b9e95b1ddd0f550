-f rtl/gdr_engine.f
-f rtl/gdr_chk.f
dv/unit/rx_parser/tb_rx_parser.sv
