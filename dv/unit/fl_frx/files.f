-LDFLAGS -lz
-f rtl/fl_spray/fl_spray.f
dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_spray/fl_tb_cell_pkg.sv
dv/unit/fl_frx/tb_fl_frx.sv
dv/unit/fl_spray/fl_cell_dpi.c
