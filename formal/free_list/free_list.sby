[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 240

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top fl_free_list_formal \
    fl_pkg.sv fl_fifo.sv fl_ram_1r1w.sv fl_ram_1p.sv \
    fl_adm_pkg.sv fl_adm_wq.sv fl_adm_pages.sv fl_free_list_formal.sv
prep -top fl_free_list_formal

[files]
../../rtl/pkg/fl_pkg.sv
../../rtl/common/fl_fifo.sv
../../rtl/common/fl_ram_1r1w.sv
../../rtl/common/fl_ram_1p.sv
../../rtl/fl_adm/fl_adm_pkg.sv
../../rtl/fl_adm/fl_adm_wq.sv
../../rtl/fl_adm/fl_adm_pages.sv
fl_free_list_formal.sv
