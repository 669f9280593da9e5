dv/top/fl_tb_pkg.sv
dv/top/fl_tb_cover.sv
dv/top/fl_tb_fabric.sv
dv/top/fl_tb_axi_mem.sv
dv/top/fl_tb_source.sv
dv/top/fl_tb_sink.sv
dv/top/fl_tb_fic_shell.sv
dv/top/tb_fic.sv
dv/model/fl_model.c
-LDFLAGS -lz
