dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_mem/tb_fl_mem_axi.sv
dv/unit/fl_mem/tb_fl_mem.sv
