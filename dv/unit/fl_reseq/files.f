dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_egress/fl_egress_tb_pkg.sv
formal/reseq/reseq_sva.sv
dv/unit/fl_reseq/tb_fl_reseq.sv
