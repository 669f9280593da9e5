formal/deq_credit/deq_credit_sva.sv
dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_deq/tb_fl_deq.sv
