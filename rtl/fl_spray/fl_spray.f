rtl/fl_spray/fl_spray_reach.sv
rtl/fl_spray/fl_spray_link.sv
rtl/fl_spray/fl_spray.sv
