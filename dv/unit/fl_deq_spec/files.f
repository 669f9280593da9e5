-f rtl/fl_deq/fl_deq.f
dv/unit/fl_deq_spec/tb_fl_deq_spec.sv
