rtl/fl_rx/fl_rx.sv
