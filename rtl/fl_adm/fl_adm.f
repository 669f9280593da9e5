rtl/fl_adm/fl_adm_pkg.sv
rtl/fl_adm/fl_adm_wq.sv
rtl/fl_adm/fl_adm_write.sv
rtl/fl_adm/fl_adm_pages.sv
rtl/fl_adm/fl_adm_commit.sv
rtl/fl_adm/fl_adm_lane.sv
rtl/fl_adm/fl_adm_lanes.sv
rtl/fl_adm/fl_adm_tail.sv
rtl/fl_adm/fl_adm.sv
