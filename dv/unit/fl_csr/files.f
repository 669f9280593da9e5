dv/unit/fl_csr/tb_fl_csr.sv
