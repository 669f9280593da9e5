dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_common/tb_stream_check.sv
dv/unit/fl_common/tb_ram_1p_check.sv
dv/unit/fl_common/tb_ram_1r1w_check.sv
dv/unit/fl_common/tb_rotate_check.sv
dv/unit/fl_common/tb_fl_common.sv
dv/unit/fl_common/tb_fl_common.c
-LDFLAGS -lz
