-f rtl/fl_reseq/fl_reseq.f
-f rtl/fl_egq/fl_egq.f
dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_egress/fl_egress_tb_pkg.sv
dv/unit/fl_reseq_spec/tb_fl_reseq_spec.sv
