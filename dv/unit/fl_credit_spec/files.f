-f rtl/fl_credit/fl_credit.f
dv/unit/fl_credit_spec/tb_fl_credit_spec.sv
