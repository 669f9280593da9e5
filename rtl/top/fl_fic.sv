// =============================================================================
// fl_fic.sv  Flensburg-FIC top level
// =============================================================================

module fl_fic
  import fl_pkg::*;
#(
    parameter fl_cfg_t CFG = FL_CFG
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  card_t                                       card_id,
    output logic                                        irq,
    // Line receive and transmit
    input  logic                                        line_rx_valid,
    output logic                                        line_rx_ready,
    input  fl_line_beat_t                               line_rx,
    output logic                                        line_tx_valid,
    input  logic                                        line_tx_ready,
    output fl_line_beat_t                               line_tx,
    input  logic          [NumPorts-1:0]                tx_port_ready,
    // Fabric links
    input  logic          [NumLinks-1:0]                link_up,
    input  logic          [NumLinks-1:0]                link_rx_valid,
    output logic          [NumLinks-1:0]                link_rx_ready,
    input  logic          [NumLinks-1:0][ LinkBits-1:0] link_rx_data,
    output logic          [NumLinks-1:0]                link_tx_valid,
    input  logic          [NumLinks-1:0]                link_tx_ready,
    output logic          [NumLinks-1:0][ LinkBits-1:0] link_tx_data,
    // External memory, two AXI4 manager ports
    output logic          [MemPorts-1:0]                mem_awvalid,
    input  logic          [MemPorts-1:0]                mem_awready,
    output logic          [MemPorts-1:0][   AxiIdW-1:0] mem_awid,
    output logic          [MemPorts-1:0][ AxiAddrW-1:0] mem_awaddr,
    output logic          [MemPorts-1:0][  AxiLenW-1:0] mem_awlen,
    output logic          [MemPorts-1:0][ AxiSizeW-1:0] mem_awsize,
    output logic          [MemPorts-1:0][AxiBurstW-1:0] mem_awburst,
    output logic          [MemPorts-1:0]                mem_wvalid,
    input  logic          [MemPorts-1:0]                mem_wready,
    output logic          [MemPorts-1:0][  MemBits-1:0] mem_wdata,
    output logic          [MemPorts-1:0][ MemBytes-1:0] mem_wstrb,
    output logic          [MemPorts-1:0]                mem_wlast,
    input  logic          [MemPorts-1:0]                mem_bvalid,
    output logic          [MemPorts-1:0]                mem_bready,
    input  logic          [MemPorts-1:0][   AxiIdW-1:0] mem_bid,
    input  logic          [MemPorts-1:0][ AxiRespW-1:0] mem_bresp,
    output logic          [MemPorts-1:0]                mem_arvalid,
    input  logic          [MemPorts-1:0]                mem_arready,
    output logic          [MemPorts-1:0][   AxiIdW-1:0] mem_arid,
    output logic          [MemPorts-1:0][ AxiAddrW-1:0] mem_araddr,
    output logic          [MemPorts-1:0][  AxiLenW-1:0] mem_arlen,
    output logic          [MemPorts-1:0][ AxiSizeW-1:0] mem_arsize,
    output logic          [MemPorts-1:0][AxiBurstW-1:0] mem_arburst,
    input  logic          [MemPorts-1:0]                mem_rvalid,
    output logic          [MemPorts-1:0]                mem_rready,
    input  logic          [MemPorts-1:0][   AxiIdW-1:0] mem_rid,
    input  logic          [MemPorts-1:0][  MemBits-1:0] mem_rdata,
    input  logic          [MemPorts-1:0][ AxiRespW-1:0] mem_rresp,
    input  logic          [MemPorts-1:0]                mem_rlast,
    // Register port
    input  logic                                        psel,
    input  logic                                        penable,
    input  logic                                        pwrite,
    input  logic          [ApbAddrW-1:0]                paddr,
    input  logic          [ApbDataW-1:0]                pwdata,
    input  logic          [ApbStrbW-1:0]                pstrb,
    input  logic          [ApbProtW-1:0]                pprot,
    output logic                                        pready,
    output logic          [ApbDataW-1:0]                prdata,
    output logic                                        pslverr
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic                core_rst_n;
  logic                line_rx_valid_open;
  logic                line_tx_ready_open;
  logic [NumLinks-1:0] link_rx_valid_open;
  logic [NumLinks-1:0] link_tx_ready_open;
  logic [MemPorts-1:0] mem_awready_open;
  logic [MemPorts-1:0] mem_wready_open;
  logic [MemPorts-1:0] mem_bvalid_open;
  logic [MemPorts-1:0] mem_arready_open;
  logic [MemPorts-1:0] mem_rvalid_open;
  logic                psel_open;

  fl_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(core_rst_n)
  );

  // ===========================================================================
  // Inter-unit signals
  // ===========================================================================

  fl_regs_t                       regs;
  fl_peer_t                       peer;
  fl_egq_occ_t                    occ;
  logic            [MaxCards-1:0] dst_reachable;
  logic            [NumLinks-1:0] link_fc;

  fl_rx_stat_t                    rx_stat;
  fl_adm_stat_t                   adm_stat;
  fl_mem_stat_t                   mem_stat;
  fl_spray_stat_t                 spray_stat;
  fl_frx_stat_t                   frx_stat;
  fl_reseq_stat_t                 reseq_stat;
  fl_egq_stat_t                   egq_stat;
  fl_credit_stat_t                credit_stat;

  logic                           rx_valid;
  logic                           rx_ready;
  fl_rx_beat_t                    rx_beat;

  logic            [MemPorts-1:0] wr_req_valid;
  logic            [MemPorts-1:0] wr_req_ready;
  fl_wr_req_t      [MemPorts-1:0] wr_req;
  logic            [MemPorts-1:0] wr_rsp_valid;
  logic            [MemPorts-1:0] wr_rsp_ready;
  fl_wr_rsp_t      [MemPorts-1:0] wr_rsp;

  logic                           free_valid;
  logic                           free_ready;
  page_t                          free_page;

  logic                           commit_valid;
  fl_commit_t                     commit;
  logic                           meta_rd_valid;
  page_t                          meta_rd_page;
  fl_page_meta_t                  meta_rd_data;
  logic                           seal_req_valid;
  logic                           seal_req_ready;
  fl_seal_req_t                   seal_req;
  logic                           seal_rsp_valid;
  fl_seal_rsp_t                   seal_rsp;

  logic                           rd_req_valid;
  logic                           rd_req_ready;
  fl_rd_req_t                     rd_req;
  logic                           dcell_valid;
  logic                           dcell_ready;
  fl_dcell_t                      dcell;

  logic                           status_cell_valid;
  logic                           status_cell_ready;
  fl_ctrl_cell_t                  status_cell;
  logic                           credit_cell_valid;
  logic                           credit_cell_ready;
  fl_ctrl_cell_t                  credit_cell;

  logic                           reach_valid;
  fl_reach_t                      reach;
  logic                           grant_valid;
  logic                           grant_ready;
  fl_grant_t                      grant;
  logic                           status_valid;
  logic                           status_ready;
  fl_status_t                     status;
  logic                           restart_valid;
  logic                           restart_ready;
  fl_restart_t                    restart;
  logic                           seqinfo_valid;
  logic                           seqinfo_ready;
  fl_seqinfo_t                    seqinfo;
  logic                           rcell_valid;
  logic                           rcell_ready;
  fl_rcell_t                      rcell;

  logic                           retire_valid;
  fl_retire_t                     retire;
  logic                           open_valid;
  fl_open_t                       open_report;

  logic                           cell_write_valid;
  logic                           cell_write_ready;
  fl_egq_wr_t                     cell_write;
  egq_page_t                      cell_write_page;
  logic                           reasm_valid;
  logic                           reasm_ready;
  fl_egq_ev_t                     reasm;

  // Port-side handshakes of the units, gated while the core is in reset
  logic                           line_rx_ready_core;
  logic                           line_tx_valid_core;
  logic            [NumLinks-1:0] link_rx_ready_core;
  logic            [NumLinks-1:0] link_tx_valid_core;
  logic            [MemPorts-1:0] mem_awvalid_core;
  logic            [MemPorts-1:0] mem_wvalid_core;
  logic            [MemPorts-1:0] mem_bready_core;
  logic            [MemPorts-1:0] mem_arvalid_core;
  logic            [MemPorts-1:0] mem_rready_core;
  logic                           pready_core;
  logic                           irq_core;

  // ===========================================================================
  // Ingress
  // ===========================================================================

  fl_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .in_valid (line_rx_valid_open),
      .in_ready (line_rx_ready_core),
      .in       (line_rx),
      .out_valid(rx_valid),
      .out_ready(rx_ready),
      .out      (rx_beat),
      .stat     (rx_stat)
  );

  fl_adm #(
      .CFG(CFG)
  ) u_adm (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .regs          (regs),
      .rx_valid      (rx_valid),
      .rx_ready      (rx_ready),
      .rx            (rx_beat),
      .wr_req_valid  (wr_req_valid),
      .wr_req_ready  (wr_req_ready),
      .wr_req        (wr_req),
      .wr_rsp_valid  (wr_rsp_valid),
      .wr_rsp_ready  (wr_rsp_ready),
      .wr_rsp        (wr_rsp),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_page     (free_page),
      .commit_valid  (commit_valid),
      .commit        (commit),
      .meta_rd_valid (meta_rd_valid),
      .meta_rd_page  (meta_rd_page),
      .meta_rd_data  (meta_rd_data),
      .seal_req_valid(seal_req_valid),
      .seal_req_ready(seal_req_ready),
      .seal_req      (seal_req),
      .seal_rsp_valid(seal_rsp_valid),
      .seal_rsp      (seal_rsp),
      .stat          (adm_stat)
  );

  fl_mem #(
      .CFG(CFG)
  ) u_mem (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req      (wr_req),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp_ready(wr_rsp_ready),
      .wr_rsp      (wr_rsp),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .dcell_valid (dcell_valid),
      .dcell_ready (dcell_ready),
      .dcell       (dcell),
      .free_valid  (free_valid),
      .free_ready  (free_ready),
      .free_page   (free_page),
      .mem_awvalid (mem_awvalid_core),
      .mem_awready (mem_awready_open),
      .mem_awid    (mem_awid),
      .mem_awaddr  (mem_awaddr),
      .mem_awlen   (mem_awlen),
      .mem_awsize  (mem_awsize),
      .mem_awburst (mem_awburst),
      .mem_wvalid  (mem_wvalid_core),
      .mem_wready  (mem_wready_open),
      .mem_wdata   (mem_wdata),
      .mem_wstrb   (mem_wstrb),
      .mem_wlast   (mem_wlast),
      .mem_bvalid  (mem_bvalid_open),
      .mem_bready  (mem_bready_core),
      .mem_bid     (mem_bid),
      .mem_bresp   (mem_bresp),
      .mem_arvalid (mem_arvalid_core),
      .mem_arready (mem_arready_open),
      .mem_arid    (mem_arid),
      .mem_araddr  (mem_araddr),
      .mem_arlen   (mem_arlen),
      .mem_arsize  (mem_arsize),
      .mem_arburst (mem_arburst),
      .mem_rvalid  (mem_rvalid_open),
      .mem_rready  (mem_rready_core),
      .mem_rid     (mem_rid),
      .mem_rdata   (mem_rdata),
      .mem_rresp   (mem_rresp),
      .mem_rlast   (mem_rlast),
      .stat        (mem_stat)
  );

  fl_deq #(
      .CFG(CFG)
  ) u_deq (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .card_id          (card_id),
      .regs             (regs),
      .peer             (peer),
      .dst_reachable    (dst_reachable),
      .commit_valid     (commit_valid),
      .commit           (commit),
      .meta_rd_valid    (meta_rd_valid),
      .meta_rd_page     (meta_rd_page),
      .meta_rd_data     (meta_rd_data),
      .seal_req_valid   (seal_req_valid),
      .seal_req_ready   (seal_req_ready),
      .seal_req         (seal_req),
      .seal_rsp_valid   (seal_rsp_valid),
      .seal_rsp         (seal_rsp),
      .grant_valid      (grant_valid),
      .grant_ready      (grant_ready),
      .grant            (grant),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req           (rd_req),
      .status_cell_valid(status_cell_valid),
      .status_cell_ready(status_cell_ready),
      .status_cell      (status_cell)
  );

  // ===========================================================================
  // Fabric
  // ===========================================================================

  fl_spray #(
      .CFG(CFG)
  ) u_spray (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .card_id          (card_id),
      .regs             (regs),
      .peer             (peer),
      .link_up          (link_up),
      .dcell_valid      (dcell_valid),
      .dcell_ready      (dcell_ready),
      .dcell            (dcell),
      .status_cell_valid(status_cell_valid),
      .status_cell_ready(status_cell_ready),
      .status_cell      (status_cell),
      .credit_cell_valid(credit_cell_valid),
      .credit_cell_ready(credit_cell_ready),
      .credit_cell      (credit_cell),
      .link_fc          (link_fc),
      .reach_valid      (reach_valid),
      .reach            (reach),
      .dst_reachable    (dst_reachable),
      .link_tx_valid    (link_tx_valid_core),
      .link_tx_ready    (link_tx_ready_open),
      .link_tx_data     (link_tx_data),
      .stat             (spray_stat)
  );

  fl_frx #(
      .CFG(CFG)
  ) u_frx (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .card_id      (card_id),
      .link_up      (link_up),
      .link_rx_valid(link_rx_valid_open),
      .link_rx_ready(link_rx_ready_core),
      .link_rx_data (link_rx_data),
      .link_fc      (link_fc),
      .reach_valid  (reach_valid),
      .reach        (reach),
      .grant_valid  (grant_valid),
      .grant_ready  (grant_ready),
      .grant        (grant),
      .status_valid (status_valid),
      .status_ready (status_ready),
      .status       (status),
      .restart_valid(restart_valid),
      .restart_ready(restart_ready),
      .restart      (restart),
      .seqinfo_valid(seqinfo_valid),
      .seqinfo_ready(seqinfo_ready),
      .seqinfo      (seqinfo),
      .rcell_valid  (rcell_valid),
      .rcell_ready  (rcell_ready),
      .rcell        (rcell),
      .stat         (frx_stat)
  );

  // ===========================================================================
  // Egress
  // ===========================================================================

  fl_reseq #(
      .CFG(CFG)
  ) u_reseq (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .regs         (regs),
      .peer         (peer),
      .rcell_valid  (rcell_valid),
      .rcell_ready  (rcell_ready),
      .rcell        (rcell),
      .seqinfo_valid(seqinfo_valid),
      .seqinfo_ready(seqinfo_ready),
      .seqinfo      (seqinfo),
      .retire_valid (retire_valid),
      .retire       (retire),
      .open_valid   (open_valid),
      .open         (open_report),
      .cw_valid     (cell_write_valid),
      .cw_ready     (cell_write_ready),
      .cw           (cell_write),
      .cw_page      (cell_write_page),
      .ev_valid     (reasm_valid),
      .ev_ready     (reasm_ready),
      .ev           (reasm),
      .stat         (reseq_stat)
  );

  fl_egq #(
      .CFG(CFG)
  ) u_egq (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .regs         (regs),
      .cw_valid     (cell_write_valid),
      .cw_ready     (cell_write_ready),
      .cw           (cell_write),
      .cw_page      (cell_write_page),
      .ev_valid     (reasm_valid),
      .ev_ready     (reasm_ready),
      .ev           (reasm),
      .tx_valid     (line_tx_valid_core),
      .tx_ready     (line_tx_ready_open),
      .tx           (line_tx),
      .tx_port_ready(tx_port_ready),
      .occ          (occ),
      .stat         (egq_stat)
  );

  fl_credit #(
      .CFG(CFG)
  ) u_credit (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .card_id          (card_id),
      .regs             (regs),
      .status_valid     (status_valid),
      .status_ready     (status_ready),
      .status           (status),
      .restart_valid    (restart_valid),
      .restart_ready    (restart_ready),
      .restart          (restart),
      .retire_valid     (retire_valid),
      .retire           (retire),
      .open_valid       (open_valid),
      .open             (open_report),
      .occ              (occ),
      .card_reachable   (dst_reachable),
      .credit_cell_valid(credit_cell_valid),
      .credit_cell_ready(credit_cell_ready),
      .credit_cell      (credit_cell),
      .peer             (peer),
      .stat             (credit_stat)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  fl_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .card_id    (card_id),
      .psel       (psel_open),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .pready     (pready_core),
      .prdata     (prdata),
      .pslverr    (pslverr),
      .regs       (regs),
      .rx_stat    (rx_stat),
      .adm_stat   (adm_stat),
      .mem_stat   (mem_stat),
      .spray_stat (spray_stat),
      .frx_stat   (frx_stat),
      .reseq_stat (reseq_stat),
      .egq_stat   (egq_stat),
      .credit_stat(credit_stat),
      .irq        (irq_core)
  );

  // ===========================================================================
  // Port gating in reset
  // ===========================================================================

  fl_gate u_gate (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .line_rx_valid     (line_rx_valid),
      .line_tx_ready     (line_tx_ready),
      .link_rx_valid     (link_rx_valid),
      .link_tx_ready     (link_tx_ready),
      .mem_awready       (mem_awready),
      .mem_wready        (mem_wready),
      .mem_bvalid        (mem_bvalid),
      .mem_arready       (mem_arready),
      .mem_rvalid        (mem_rvalid),
      .psel              (psel),
      .line_rx_valid_open(line_rx_valid_open),
      .line_tx_ready_open(line_tx_ready_open),
      .link_rx_valid_open(link_rx_valid_open),
      .link_tx_ready_open(link_tx_ready_open),
      .mem_awready_open  (mem_awready_open),
      .mem_wready_open   (mem_wready_open),
      .mem_bvalid_open   (mem_bvalid_open),
      .mem_arready_open  (mem_arready_open),
      .mem_rvalid_open   (mem_rvalid_open),
      .psel_open         (psel_open),
      .line_rx_ready_core(line_rx_ready_core),
      .line_tx_valid_core(line_tx_valid_core),
      .link_rx_ready_core(link_rx_ready_core),
      .link_tx_valid_core(link_tx_valid_core),
      .mem_awvalid_core  (mem_awvalid_core),
      .mem_wvalid_core   (mem_wvalid_core),
      .mem_bready_core   (mem_bready_core),
      .mem_arvalid_core  (mem_arvalid_core),
      .mem_rready_core   (mem_rready_core),
      .pready_core       (pready_core),
      .irq_core          (irq_core),
      .line_rx_ready     (line_rx_ready),
      .line_tx_valid     (line_tx_valid),
      .link_rx_ready     (link_rx_ready),
      .link_tx_valid     (link_tx_valid),
      .mem_awvalid       (mem_awvalid),
      .mem_wvalid        (mem_wvalid),
      .mem_bready        (mem_bready),
      .mem_arvalid       (mem_arvalid),
      .mem_rready        (mem_rready),
      .pready            (pready),
      .irq               (irq)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_line_tx_hold :
  assert property (@(posedge clk) disable iff (!core_rst_n)
                   line_tx_valid && !line_tx_ready |=> line_tx_valid && $stable(
      line_tx
  ))
  else $error("line transmit dropped before accepted");

  a_line_rx_no_x :
  assert property (@(posedge clk) disable iff (!core_rst_n) !$isunknown(line_rx_ready))
  else $error("line receive ready unknown");
`endif

endmodule
