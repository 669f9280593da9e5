[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 14
timeout 280

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top fl_credit_formal \
    fl_pkg.sv fl_ram_1r1w.sv fl_ram_1p.sv fl_fifo.sv fl_credit_pkg.sv fl_credit_issue.sv \
    fl_credit_merge.sv fl_credit_decide.sv fl_credit_flow.sv fl_credit_totals.sv \
    fl_credit_formal.sv
prep -top fl_credit_formal
memory_map
opt_clean
setundef -zero -init

[files]
../../rtl/pkg/fl_pkg.sv
../../rtl/common/fl_ram_1r1w.sv
../../rtl/common/fl_ram_1p.sv
../../rtl/common/fl_fifo.sv
../../rtl/fl_credit/fl_credit_pkg.sv
../../rtl/fl_credit/fl_credit_issue.sv
../../rtl/fl_credit/fl_credit_merge.sv
../../rtl/fl_credit/fl_credit_decide.sv
../../rtl/fl_credit/fl_credit_flow.sv
../../rtl/fl_credit/fl_credit_totals.sv
fl_credit_formal.sv
