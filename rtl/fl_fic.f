rtl/pkg/fl_pkg.sv
rtl/common/fl_reset_sync.sv
rtl/common/fl_ram_1p.sv
rtl/common/fl_ram_1r1w.sv
rtl/common/fl_fifo.sv
rtl/common/fl_skid.sv
rtl/common/fl_rr_arb.sv
rtl/common/fl_crc32.sv
rtl/common/fl_hcs16.sv
rtl/common/fl_word_rotate.sv
-f rtl/fl_rx/fl_rx.f
-f rtl/fl_adm/fl_adm.f
-f rtl/fl_mem/fl_mem.f
-f rtl/fl_deq/fl_deq.f
-f rtl/fl_spray/fl_spray.f
-f rtl/fl_frx/fl_frx.f
-f rtl/fl_reseq/fl_reseq.f
-f rtl/fl_egq/fl_egq.f
-f rtl/fl_credit/fl_credit.f
-f rtl/fl_csr/fl_csr.f
rtl/top/fl_gate.sv
rtl/top/fl_fic.sv
