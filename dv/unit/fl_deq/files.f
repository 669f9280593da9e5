dv/unit/fl_deq/tb_fl_deq.sv
