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
rtl/fl_rx/fl_rx.sv
rtl/fl_adm/fl_adm_pkg.sv
rtl/fl_adm/fl_adm_wq.sv
rtl/fl_adm/fl_adm_write.sv
rtl/fl_adm/fl_adm_pages.sv
rtl/fl_adm/fl_adm_commit.sv
rtl/fl_adm/fl_adm_tail.sv
rtl/fl_adm/fl_adm.sv
rtl/fl_mem/fl_mem_wr.sv
rtl/fl_mem/fl_mem_rd.sv
rtl/fl_mem/fl_mem.sv
rtl/fl_deq/fl_deq_pkg.sv
rtl/fl_deq/fl_deq_commit.sv
rtl/fl_deq/fl_deq_pick.sv
rtl/fl_deq/fl_deq_slot.sv
rtl/fl_deq/fl_deq_seal.sv
rtl/fl_deq/fl_deq_status.sv
rtl/fl_deq/fl_deq_scan.sv
rtl/fl_deq/fl_deq_table.sv
rtl/fl_deq/fl_deq.sv
rtl/fl_spray/fl_spray_reach.sv
rtl/fl_spray/fl_spray_link.sv
rtl/fl_spray/fl_spray.sv
rtl/fl_frx/fl_frx_link.sv
rtl/fl_frx/fl_frx_parse.sv
rtl/fl_frx/fl_frx_ctrl.sv
rtl/fl_frx/fl_frx.sv
rtl/fl_reseq/fl_reseq_expo.sv
rtl/fl_reseq/fl_reseq_win.sv
rtl/fl_reseq/fl_reseq_flow.sv
rtl/fl_reseq/fl_reseq.sv
rtl/fl_egq/fl_egq_buf.sv
rtl/fl_egq/fl_egq_free.sv
rtl/fl_egq/fl_egq_queue.sv
rtl/fl_egq/fl_egq_tx.sv
rtl/fl_egq/fl_egq.sv
rtl/fl_credit/fl_credit_pick.sv
rtl/fl_credit/fl_credit_flow.sv
rtl/fl_credit/fl_credit_sweep.sv
rtl/fl_credit/fl_credit_peer.sv
rtl/fl_credit/fl_credit_cells.sv
rtl/fl_credit/fl_credit.sv
rtl/fl_csr/fl_csr.sv
rtl/top/fl_fic.sv
