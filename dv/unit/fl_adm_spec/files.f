-f rtl/fl_adm/fl_adm.f
dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_adm_spec/tb_fl_adm_spec.sv
