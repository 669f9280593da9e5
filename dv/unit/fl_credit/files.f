dv/unit/fl_credit/tb_fl_credit.sv
