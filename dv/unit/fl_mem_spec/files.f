-f rtl/fl_mem/fl_mem.f
dv/unit/fl_mem_spec/tb_fl_mem_spec.sv
