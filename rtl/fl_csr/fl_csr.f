rtl/fl_csr/fl_csr.sv
