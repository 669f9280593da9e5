-LDFLAGS -lz
dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_spray/fl_tb_cell_pkg.sv
dv/unit/fl_spray/tb_fl_spray.sv
dv/unit/fl_spray/fl_cell_dpi.c
