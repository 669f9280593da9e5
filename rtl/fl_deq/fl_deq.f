rtl/fl_deq/fl_deq_pkg.sv
rtl/fl_deq/fl_deq_first.sv
rtl/fl_deq/fl_deq_commit.sv
rtl/fl_deq/fl_deq_pick.sv
rtl/fl_deq/fl_deq_alloc.sv
rtl/fl_deq/fl_deq_slot_merge.sv
rtl/fl_deq/fl_deq_slot.sv
rtl/fl_deq/fl_deq_seal.sv
rtl/fl_deq/fl_deq_status.sv
rtl/fl_deq/fl_deq_scan.sv
rtl/fl_deq/fl_deq_table.sv
rtl/fl_deq/fl_deq_flags.sv
rtl/fl_deq/fl_deq_arb.sv
rtl/fl_deq/fl_deq_slots.sv
rtl/fl_deq/fl_deq_grants.sv
rtl/fl_deq/fl_deq.sv
