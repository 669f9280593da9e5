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
