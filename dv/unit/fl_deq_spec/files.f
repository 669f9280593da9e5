-f rtl/fl_deq/fl_deq.f
dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_deq_spec/tb_fl_deq_spec.sv
