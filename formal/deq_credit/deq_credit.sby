[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 19
timeout 290

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top fl_deq_credit_formal \
    fl_pkg.sv fl_ram_1r1w.sv fl_ram_1p.sv fl_fifo.sv fl_skid.sv fl_rr_arb.sv \
    fl_deq_pkg.sv fl_deq_first.sv fl_deq_commit.sv fl_deq_pick.sv fl_deq_slot_merge.sv fl_deq_slot.sv \
    fl_deq_seal.sv fl_deq_status.sv fl_deq_scan.sv fl_deq_table.sv fl_deq_flags.sv \
    fl_deq_arb.sv fl_deq_grants.sv fl_deq.sv fl_deq_credit_formal.sv
prep -top fl_deq_credit_formal

[files]
../../rtl/pkg/fl_pkg.sv
../../rtl/common/fl_ram_1r1w.sv
../../rtl/common/fl_ram_1p.sv
../../rtl/common/fl_fifo.sv
../../rtl/common/fl_skid.sv
../../rtl/common/fl_rr_arb.sv
../../rtl/fl_deq/fl_deq_pkg.sv
../../rtl/fl_deq/fl_deq_first.sv
../../rtl/fl_deq/fl_deq_commit.sv
../../rtl/fl_deq/fl_deq_pick.sv
../../rtl/fl_deq/fl_deq_slot_merge.sv
../../rtl/fl_deq/fl_deq_slot.sv
../../rtl/fl_deq/fl_deq_seal.sv
../../rtl/fl_deq/fl_deq_status.sv
../../rtl/fl_deq/fl_deq_scan.sv
../../rtl/fl_deq/fl_deq_table.sv
../../rtl/fl_deq/fl_deq_flags.sv
../../rtl/fl_deq/fl_deq_arb.sv
../../rtl/fl_deq/fl_deq_grants.sv
../../rtl/fl_deq/fl_deq.sv
fl_deq_credit_formal.sv
