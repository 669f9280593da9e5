formal/free_list/free_list_sva.sv
dv/sim/fl_tb_digest_pkg.sv
dv/unit/fl_adm/tb_fl_adm.sv
