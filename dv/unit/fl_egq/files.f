dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_egress/fl_egress_tb_pkg.sv
dv/unit/fl_egq/fl_egq_tx_bench.sv
dv/unit/fl_egq/tb_fl_egq.sv
