dv/unit/fl_adm/tb_fl_adm.sv
