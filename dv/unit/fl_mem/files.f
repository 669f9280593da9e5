dv/unit/fl_mem/tb_fl_mem_axi.sv
dv/unit/fl_mem/tb_fl_mem.sv
