dv/unit/fl_rx/tb_fl_rx.sv
