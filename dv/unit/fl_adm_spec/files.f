-f rtl/fl_adm/fl_adm.f
dv/unit/fl_adm_spec/tb_fl_adm_spec.sv
