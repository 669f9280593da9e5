fl_pkg.sv
fl_ram_1r1w.sv
fl_ram_1p.sv
fl_fifo.sv
fl_skid.sv
fl_rr_arb.sv
fl_deq_pkg.sv
fl_deq_first.sv
fl_deq_commit.sv
fl_deq_pick.sv
fl_deq_alloc.sv
fl_deq_slot_merge.sv
fl_deq_slot.sv
fl_deq_seal.sv
fl_deq_status.sv
fl_deq_scan.sv
fl_deq_table.sv
fl_deq_flags.sv
fl_deq_arb.sv
fl_deq_slots.sv
fl_deq_grants.sv
fl_deq.sv
fl_deq_credit_formal.sv
