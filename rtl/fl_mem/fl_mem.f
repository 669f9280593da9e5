rtl/fl_mem/fl_mem_wr.sv
rtl/fl_mem/fl_mem_rel.sv
rtl/fl_mem/fl_mem_rd.sv
rtl/fl_mem/fl_mem.sv
