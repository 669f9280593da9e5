-f rtl/fl_credit/fl_credit.f
dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_credit_spec/tb_fl_credit_spec.sv
