rtl/fl_egq/fl_egq_buf.sv
rtl/fl_egq/fl_egq_free.sv
rtl/fl_egq/fl_egq_lists.sv
rtl/fl_egq/fl_egq_sched.sv
rtl/fl_egq/fl_egq_queue.sv
rtl/fl_egq/fl_egq_fetch.sv
rtl/fl_egq/fl_egq_pack.sv
rtl/fl_egq/fl_egq_tx.sv
rtl/fl_egq/fl_egq.sv
