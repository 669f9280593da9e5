dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_rx/tb_fl_rx.sv
