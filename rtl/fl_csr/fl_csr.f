rtl/fl_csr/fl_csr_count.sv
rtl/fl_csr/fl_csr.sv
