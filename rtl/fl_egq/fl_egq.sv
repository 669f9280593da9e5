// ============================================================================
// fl_egq.sv : egress buffer, packet queues and output scheduler
// ============================================================================

module fl_egq #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type tx_t = fl_pkg::fl_line_beat_t,
    parameter type wr_t = fl_pkg::fl_egq_wr_t,
    parameter type ev_t = fl_pkg::fl_egq_ev_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  fl_pkg::fl_regs_t           regs,
    // cell writes from fl_reseq, page returned in the transfer cycle
    input  logic                       cw_valid,
    output logic                       cw_ready,
    input  wr_t                        cw,
    output fl_pkg::egq_page_t          cw_page,
    // reassembly steps from fl_reseq, in flow order
    input  logic                       ev_valid,
    output logic                       ev_ready,
    input  ev_t                        ev,
    // line transmit
    output logic                       tx_valid,
    input  logic                       tx_ready,
    output tx_t                        tx,
    input  logic                 [7:0] tx_port_ready,
    output fl_pkg::fl_egq_occ_t        occ,
    output fl_pkg::fl_egq_stat_t       stat
);

  import fl_pkg::*;

  localparam int SrcW = $clog2(CFG.cards);
  localparam int FlowW = SrcW + PortW + ClassW;

  logic                                         take_ev;
  logic                                         drop_ready;
  logic                                         walk_ready;
  logic         [         1:0]                  rd_valid;
  egq_page_t    [         1:0]                  rd_page;
  logic         [         1:0][PayloadBits-1:0] rd_data;
  logic                                         free_valid;
  egq_page_t                                    free_page;
  logic         [         1:0]                  rel_valid;
  logic                                         rel_ready;
  egq_page_t    [         1:0]                  rel_page;
  logic         [         1:0][   EgqRefsW-1:0] rel_count;
  logic                                         job_valid;
  logic                                         job_ready;
  fl_egq_job_t                                  job;
  logic         [NumPorts-1:0]                  port_busy;
  fl_tx_event_t [         1:0]                  tx_events;
  logic         [         1:0]                  sent_valid;
  port_t        [         1:0]                  sent_port;
  logic         [         1:0][            6:0] sent_bytes;
  logic         [   FlowW-1:0]                  ev_flow;

  // ==========================================================================
  // Buffer and free lists
  // ==========================================================================

  fl_egq_buf #(
      .CFG(CFG)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (cw_valid),
      .wr_ready  (cw_ready),
      .wr_data   (cw.payload),
      .wr_page   (cw_page),
      .rd_valid  (rd_valid),
      .rd_page   (rd_page),
      .rd_data   (rd_data),
      .free_valid(free_valid),
      .free_page (free_page)
  );

  // ==========================================================================
  // Intake of reassembly steps
  // ==========================================================================

  assign ev_ready = drop_ready && walk_ready;
  assign take_ev  = ev_valid && ev_ready;
  assign ev_flow  = {ev.src[SrcW-1:0], ev.port, ev.cls};

  fl_egq_free #(
      .CFG(CFG)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_valid (take_ev && ev.page_valid && ev.refs != '0),
      .init_page  (ev.page),
      .init_refs  (ev.refs),
      .drop_valid (take_ev && ev.page_valid && ev.refs == '0),
      .drop_ready (drop_ready),
      .drop_page  (ev.page),
      .walk_valid (take_ev && ev.discard_valid),
      .walk_ready (walk_ready),
      .walk_page  (ev.discard_page),
      .walk_pages (ev.discard_pages),
      .link_valid (take_ev && ev.link_valid),
      .link_prev  (ev.link_prev),
      .link_page  (ev.page),
      .rel_valid  (rel_valid),
      .rel_ready  (rel_ready),
      .rel_page   (rel_page),
      .rel_count  (rel_count),
      .alloc_valid(cw_valid && cw_ready),
      .alloc_page (cw_page),
      .alloc_port (cw.port),
      .free_valid (free_valid),
      .free_page  (free_page),
      .occ        (occ)
  );

  // ==========================================================================
  // Flow queues and scheduling
  // ==========================================================================

  fl_egq_queue #(
      .CFG  (CFG),
      .job_t(fl_egq_job_t)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .enq_valid    (take_ev && ev.count != '0),
      .enq_flow     (ev_flow),
      .enq_batch    (ev.page),
      .enq_count    (ev.count),
      .enq_pkts     (ev.pkts),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .tx_port_ready(tx_port_ready),
      .port_busy    (port_busy),
      .sent_valid   (sent_valid),
      .sent_port    (sent_port),
      .sent_bytes   (sent_bytes)
  );

  // ==========================================================================
  // Transmit
  // ==========================================================================

  fl_egq_tx #(
      .CFG  (CFG),
      .job_t(fl_egq_job_t),
      .tx_t (tx_t)
  ) u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .port_busy    (port_busy),
      .link_valid   (take_ev && ev.link_valid),
      .link_prev    (ev.link_prev),
      .link_page    (ev.page),
      .rd_valid     (rd_valid),
      .rd_page      (rd_page),
      .rd_data      (rd_data),
      .rel_valid    (rel_valid),
      .rel_ready    (rel_ready),
      .rel_page     (rel_page),
      .rel_count    (rel_count),
      .tx_valid     (tx_valid),
      .tx_ready     (tx_ready),
      .tx           (tx),
      .tx_port_ready(tx_port_ready),
      .tx_events    (tx_events),
      .sent_valid   (sent_valid),
      .sent_port    (sent_port),
      .sent_bytes   (sent_bytes)
  );

  assign stat.tx         = tx_events;
  assign stat.pages_used = occ.total_pages;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_cw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cw_valid && !cw_ready |=> cw_valid && $stable(
      cw
  ))
  else $error("cell write withdrawn or changed while waiting");

  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev
  ))
  else $error("reassembly step withdrawn or changed while waiting");

  a_batch_has_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && ev.count != '0 |-> ev.page_valid && ev.refs != '0)
  else $error("packets without a page that holds them");

  a_link_has_page :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid && ev.link_valid |-> ev.page_valid)
  else $error("link without a page");

`endif

endmodule
