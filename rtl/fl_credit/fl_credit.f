rtl/fl_credit/fl_credit_pkg.sv
rtl/fl_credit/fl_credit_arb.sv
rtl/fl_credit/fl_credit_pick.sv
rtl/fl_credit/fl_credit_issue.sv
rtl/fl_credit/fl_credit_intake.sv
rtl/fl_credit/fl_credit_merge.sv
rtl/fl_credit/fl_credit_decide.sv
rtl/fl_credit/fl_credit_flow.sv
rtl/fl_credit/fl_credit_totals.sv
rtl/fl_credit/fl_credit_sweep.sv
rtl/fl_credit/fl_credit_peer.sv
rtl/fl_credit/fl_credit_cells.sv
rtl/fl_credit/fl_credit.sv
