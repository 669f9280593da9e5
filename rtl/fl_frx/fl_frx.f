rtl/fl_frx/fl_frx_link.sv
rtl/fl_frx/fl_frx_parse.sv
rtl/fl_frx/fl_frx_ctrl.sv
rtl/fl_frx/fl_frx.sv
