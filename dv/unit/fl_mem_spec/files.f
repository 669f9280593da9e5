-f rtl/fl_mem/fl_mem.f
dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_mem_spec/tb_fl_mem_spec.sv
