dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_csr/tb_fl_csr.sv
