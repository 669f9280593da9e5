// ============================================================================
// fl_tb_fic_shell.sv : FIC at its default configuration
// ============================================================================

// The simulator compiles a hierarchy block once for all its instances only
// when the block has no parameters, so the FIC sits in this shell.
module fl_tb_fic_shell
  import fl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  card_t                        card_id,
    output logic                         irq,
    input  logic                         line_rx_valid,
    output logic                         line_rx_ready,
    input  fl_line_beat_t                line_rx,
    output logic                         line_tx_valid,
    input  logic                         line_tx_ready,
    output fl_line_beat_t                line_tx,
    input  logic          [ 7:0]         tx_port_ready,
    input  logic          [ 7:0]         link_up,
    input  logic          [ 7:0]         link_rx_valid,
    output logic          [ 7:0]         link_rx_ready,
    input  logic          [ 7:0][ 255:0] link_rx_data,
    output logic          [ 7:0]         link_tx_valid,
    input  logic          [ 7:0]         link_tx_ready,
    output logic          [ 7:0][ 255:0] link_tx_data,
    output logic          [ 1:0]         mem_awvalid,
    input  logic          [ 1:0]         mem_awready,
    output logic          [ 1:0][   6:0] mem_awid,
    output logic          [ 1:0][  31:0] mem_awaddr,
    output logic          [ 1:0][   7:0] mem_awlen,
    output logic          [ 1:0][   2:0] mem_awsize,
    output logic          [ 1:0][   1:0] mem_awburst,
    output logic          [ 1:0]         mem_wvalid,
    input  logic          [ 1:0]         mem_wready,
    output logic          [ 1:0][1023:0] mem_wdata,
    output logic          [ 1:0][ 127:0] mem_wstrb,
    output logic          [ 1:0]         mem_wlast,
    input  logic          [ 1:0]         mem_bvalid,
    output logic          [ 1:0]         mem_bready,
    input  logic          [ 1:0][   6:0] mem_bid,
    input  logic          [ 1:0][   1:0] mem_bresp,
    output logic          [ 1:0]         mem_arvalid,
    input  logic          [ 1:0]         mem_arready,
    output logic          [ 1:0][   6:0] mem_arid,
    output logic          [ 1:0][  31:0] mem_araddr,
    output logic          [ 1:0][   7:0] mem_arlen,
    output logic          [ 1:0][   2:0] mem_arsize,
    output logic          [ 1:0][   1:0] mem_arburst,
    input  logic          [ 1:0]         mem_rvalid,
    output logic          [ 1:0]         mem_rready,
    input  logic          [ 1:0][   6:0] mem_rid,
    input  logic          [ 1:0][1023:0] mem_rdata,
    input  logic          [ 1:0][   1:0] mem_rresp,
    input  logic          [ 1:0]         mem_rlast,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic          [15:0]         paddr,
    input  logic          [31:0]         pwdata,
    input  logic          [ 3:0]         pstrb,
    input  logic          [ 2:0]         pprot,
    output logic                         pready,
    output logic          [31:0]         prdata,
    output logic                         pslverr
);

  fl_fic u_fic (
      .clk          (clk),
      .rst_n        (rst_n),
      .card_id      (card_id),
      .irq          (irq),
      .line_rx_valid(line_rx_valid),
      .line_rx_ready(line_rx_ready),
      .line_rx      (line_rx),
      .line_tx_valid(line_tx_valid),
      .line_tx_ready(line_tx_ready),
      .line_tx      (line_tx),
      .tx_port_ready(tx_port_ready),
      .link_up      (link_up),
      .link_rx_valid(link_rx_valid),
      .link_rx_ready(link_rx_ready),
      .link_rx_data (link_rx_data),
      .link_tx_valid(link_tx_valid),
      .link_tx_ready(link_tx_ready),
      .link_tx_data (link_tx_data),
      .mem_awvalid  (mem_awvalid),
      .mem_awready  (mem_awready),
      .mem_awid     (mem_awid),
      .mem_awaddr   (mem_awaddr),
      .mem_awlen    (mem_awlen),
      .mem_awsize   (mem_awsize),
      .mem_awburst  (mem_awburst),
      .mem_wvalid   (mem_wvalid),
      .mem_wready   (mem_wready),
      .mem_wdata    (mem_wdata),
      .mem_wstrb    (mem_wstrb),
      .mem_wlast    (mem_wlast),
      .mem_bvalid   (mem_bvalid),
      .mem_bready   (mem_bready),
      .mem_bid      (mem_bid),
      .mem_bresp    (mem_bresp),
      .mem_arvalid  (mem_arvalid),
      .mem_arready  (mem_arready),
      .mem_arid     (mem_arid),
      .mem_araddr   (mem_araddr),
      .mem_arlen    (mem_arlen),
      .mem_arsize   (mem_arsize),
      .mem_arburst  (mem_arburst),
      .mem_rvalid   (mem_rvalid),
      .mem_rready   (mem_rready),
      .mem_rid      (mem_rid),
      .mem_rdata    (mem_rdata),
      .mem_rresp    (mem_rresp),
      .mem_rlast    (mem_rlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr)
  );

  // ==========================================================================
  // Egress accounting
  // ==========================================================================

  // The accounting reads the FIC's internal nets, which a gate-level netlist
  // does not keep, so a gate-level run leaves it out.
`ifndef FL_GATE_LEVEL

  // With +acct=N every N cycles each FIC prints, per port, where its egress
  // pages wait (written but not yet reassembled, held by an open packet, held
  // by a complete packet), its credit coverage, the credit it was granted, the
  // token bucket time at cap, the grants its gates refused and its line share.
  localparam int AcctPages = 4096;
  localparam int AcctPorts = 8;

  typedef enum logic [1:0] {
    ACCT_FREE     = 2'd0,
    ACCT_WRITTEN  = 2'd1,
    ACCT_OPEN     = 2'd2,
    ACCT_COMPLETE = 2'd3
  } acct_state_e;

  int          acct_every;
  longint      acct_cycle;
  acct_state_e acct_state        [AcctPages];
  int          acct_port         [AcctPages];
  int          acct_link         [AcctPages];
  int          acct_packets      [AcctPorts];
  int          acct_cells        [AcctPorts];
  int          acct_grants       [AcctPorts];
  int          acct_at_cap       [AcctPorts];
  int          acct_refused_port [AcctPorts];
  int          acct_refused_total[AcctPorts];
  int          acct_refused_flows[AcctPorts];
  longint      acct_line_bytes   [AcctPorts];
  int          acct_tx_port;
  int          acct_peak_open;
  int          acct_rx_stall;
  int          acct_rx_packets;
  int          acct_w_beats;
  int          acct_w_stall;
  int          acct_aw_bursts;
  int          acct_link_beats;

  initial begin
    acct_every = 0;
    void'($value$plusargs("acct=%d", acct_every));
    acct_cycle     = 0;
    acct_tx_port   = 0;
    acct_peak_open = 0;
    acct_ingress_clear();
    for (int page = 0; page < AcctPages; page++) begin
      acct_state[page] = ACCT_FREE;
      acct_port[page]  = 0;
      acct_link[page]  = 0;
    end
    for (int p = 0; p < AcctPorts; p++) acct_clear(p);
  end

  function automatic void acct_clear(int p);
    acct_packets[p]       = 0;
    acct_cells[p]         = 0;
    acct_grants[p]        = 0;
    acct_at_cap[p]        = 0;
    acct_refused_port[p]  = 0;
    acct_refused_total[p] = 0;
    acct_refused_flows[p] = 0;
    acct_line_bytes[p]    = 0;
  endfunction

  function automatic void acct_ingress_clear();
    acct_rx_stall   = 0;
    acct_rx_packets = 0;
    acct_w_beats    = 0;
    acct_w_stall    = 0;
    acct_aw_bursts  = 0;
    acct_link_beats = 0;
  endfunction

  function automatic void acct_complete(fl_egq_pkt_t pkt);
    int page = int'(pkt.page);
    for (int k = 0; k < int'(pkt.pages) && k < 40; k++) begin
      if (acct_state[page] != ACCT_FREE) acct_state[page] = ACCT_COMPLETE;
      page = (k == 0) ? int'(pkt.next) : acct_link[page];
    end
  endfunction

  function automatic void acct_print();
    int    written[AcctPorts];
    int    open[AcctPorts];
    int    complete[AcctPorts];
    int    open_total = 0;
    string line;
    for (int p = 0; p < AcctPorts; p++) begin
      written[p]  = 0;
      open[p]     = 0;
      complete[p] = 0;
    end
    for (int page = 0; page < AcctPages; page++)
      case (acct_state[page])
        ACCT_WRITTEN:  written[acct_port[page]]++;
        ACCT_OPEN:     open[acct_port[page]]++;
        ACCT_COMPLETE: complete[acct_port[page]]++;
        default: ;
      endcase
    for (int p = 0; p < AcctPorts; p++) open_total += open[p];
    if (open_total > acct_peak_open) acct_peak_open = open_total;
    $display("acct %0d card %0d pages %0d free %0d open %0d (peak %0d) reserved %0d adm %0d", acct_cycle,
             card_id, u_fic.occ.total_pages, AcctPages - int'(u_fic.occ.total_pages), open_total,
             acct_peak_open, u_fic.u_credit.total, u_fic.u_adm.u_tail.pages_in_use);
    $display("acct %0d card %0d rx packets %0d stalled %0d, memory bursts %0d beats %0d stalled %0d, link beats %0d",
             acct_cycle, card_id, acct_rx_packets, acct_rx_stall, acct_aw_bursts, acct_w_beats, acct_w_stall,
             acct_link_beats);
    acct_ingress_clear();
    for (int p = 0; p < AcctPorts; p++) begin
      line = $sformatf(
          "acct %0d card %0d p%0d line %6.2f%% occ %4d written %3d open %4d complete %4d cover %4d",
          acct_cycle, card_id, p, 100.0 * real'(acct_line_bytes[p]) / (10.41666 * real'(acct_every)),
          u_fic.occ.port_pages[p], written[p], open[p], complete[p], u_fic.u_credit.port_cover[p]);
      line = {line, $sformatf(" granted %5d cells %5d packets %6d cap %5d refused port %0d total %0d flows %0d",
                              acct_grants[p], acct_cells[p], acct_packets[p], acct_at_cap[p],
                              acct_refused_port[p], acct_refused_total[p], acct_refused_flows[p])};
      $display("%s", line);
      acct_clear(p);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && acct_every > 0) begin
      acct_cycle++;

      // buffer pages
      if (u_fic.cell_write_valid && u_fic.cell_write_ready) begin
        acct_state[int'(u_fic.cell_write_page)] = ACCT_WRITTEN;
        acct_port[int'(u_fic.cell_write_page)]  = int'(u_fic.cell_write.port);
        acct_cells[int'(u_fic.cell_write.port)]++;
      end
      if (u_fic.reasm_valid && u_fic.reasm_ready) begin
        if (u_fic.reasm.link_valid) acct_link[int'(u_fic.reasm.link_prev)] = int'(u_fic.reasm.page);
        if (u_fic.reasm.page_valid && u_fic.reasm.refs != '0 &&
            acct_state[int'(u_fic.reasm.page)] == ACCT_WRITTEN)
          acct_state[int'(u_fic.reasm.page)] = ACCT_OPEN;
        for (int i = 0; i < EgqBatchPkts; i++)
          if (i < int'(u_fic.reasm.count)) begin
            acct_complete(u_fic.reasm.pkts[i]);
            acct_packets[int'(u_fic.reasm.port)]++;
          end
      end
      if (u_fic.u_egq.free_valid) acct_state[int'(u_fic.u_egq.free_page)] = ACCT_FREE;

      // credit
      if (u_fic.u_credit.u_flow.grant_commit)
        acct_grants[int'(u_fic.u_credit.u_flow.d2_port)] += int'(u_fic.u_credit.u_flow.u_decide.grant_cells);
      if (u_fic.u_credit.u_flow.d2_q.valid && u_fic.u_credit.u_flow.d2_q.op == fl_credit_pkg::OP_GRANT &&
          !u_fic.u_credit.u_flow.grant_commit) begin
        automatic int p = int'(u_fic.u_credit.u_flow.d2_port);
        if (!u_fic.u_credit.u_flow.u_decide.gate_port) acct_refused_port[p]++;
        if (!u_fic.u_credit.u_flow.u_decide.gate_global) acct_refused_total[p]++;
        if (!u_fic.u_credit.u_flow.u_decide.gate_active) acct_refused_flows[p]++;
      end
      for (int p = 0; p < AcctPorts; p++)
        if (u_fic.u_credit.u_pick.tokens_q[p] == u_fic.u_credit.u_pick.TokenCap) acct_at_cap[p]++;

      // ingress
      if (line_rx_valid && !line_rx_ready) acct_rx_stall++;
      if (line_rx_valid && line_rx_ready)
        for (int s = 0; s < 2; s++) if (line_rx.seg[s].valid && line_rx.seg[s].sop) acct_rx_packets++;
      for (int m = 0; m < 2; m++) begin
        if (mem_awvalid[m] && mem_awready[m]) acct_aw_bursts++;
        if (mem_wvalid[m] && mem_wready[m]) acct_w_beats++;
        if (mem_wvalid[m] && !mem_wready[m]) acct_w_stall++;
      end
      for (int l = 0; l < 8; l++) if (link_tx_valid[l] && link_tx_ready[l]) acct_link_beats++;

      // line transmit
      if (line_tx_valid && line_tx_ready)
        for (int s = 0; s < 2; s++)
          if (line_tx.seg[s].valid) begin
            if (line_tx.seg[s].sop) begin
              acct_tx_port = int'(line_tx.seg[s].user.port);
              acct_line_bytes[acct_tx_port] += 20;
            end
            acct_line_bytes[acct_tx_port] += line_tx.seg[s].eop ? 64 - int'(line_tx.seg[s].empty) : 64;
          end

      if (acct_cycle % acct_every == 0) acct_print();
    end
  end
`endif

endmodule
