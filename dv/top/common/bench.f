+incdir+dv/top/common
-LDFLAGS -lz
dv/common/tb_clock.sv
dv/top/common/tb_top_pkg.sv
dv/top/common/tb_axi_mem.sv
dv/top/common/tb_host_drv.sv
dv/top/common/tb_link_port.sv
dv/top/common/tb_bench.sv
dv/model/gdr_model.c
dv/model/gdr_model_ra.c
dv/top/common/tb_host.c
dv/top/common/tb_link.c
dv/top/common/tb_read.c
dv/model/gdr_model_send.c
dv/top/common/tb_send.c
