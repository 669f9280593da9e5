formal/credit/credit_sva.sv
dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_credit/tb_fl_credit.sv
