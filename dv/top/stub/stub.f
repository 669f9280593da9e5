rtl/pkg/fl_pkg.sv
dv/top/stub/fl_fic.sv
