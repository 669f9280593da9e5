// ============================================================================
// fl_gls_check.sv : known control outputs of a FIC netlist
// ============================================================================

module fl_gls_check
  import fl_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        irq,
    input logic                                        line_rx_ready,
    input logic                                        line_tx_valid,
    input fl_line_beat_t                               line_tx,
    input logic          [NumLinks-1:0]                link_rx_ready,
    input logic          [NumLinks-1:0]                link_tx_valid,
    input logic          [MemPorts-1:0]                mem_awvalid,
    input logic          [MemPorts-1:0][   AxiIdW-1:0] mem_awid,
    input logic          [MemPorts-1:0][ AxiAddrW-1:0] mem_awaddr,
    input logic          [MemPorts-1:0][  AxiLenW-1:0] mem_awlen,
    input logic          [MemPorts-1:0][ AxiSizeW-1:0] mem_awsize,
    input logic          [MemPorts-1:0][AxiBurstW-1:0] mem_awburst,
    input logic          [MemPorts-1:0]                mem_wvalid,
    input logic          [MemPorts-1:0][ MemBytes-1:0] mem_wstrb,
    input logic          [MemPorts-1:0]                mem_wlast,
    input logic          [MemPorts-1:0]                mem_bready,
    input logic          [MemPorts-1:0]                mem_arvalid,
    input logic          [MemPorts-1:0][   AxiIdW-1:0] mem_arid,
    input logic          [MemPorts-1:0][ AxiAddrW-1:0] mem_araddr,
    input logic          [MemPorts-1:0][  AxiLenW-1:0] mem_arlen,
    input logic          [MemPorts-1:0][ AxiSizeW-1:0] mem_arsize,
    input logic          [MemPorts-1:0][AxiBurstW-1:0] mem_arburst,
    input logic          [MemPorts-1:0]                mem_rready,
    input logic                                        psel,
    input logic                                        penable,
    input logic                                        pready,
    input logic                                        pslverr
);

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  logic                strobes_known;
  logic                line_known;
  logic [MemPorts-1:0] write_known;
  logic [MemPorts-1:0] address_known;
  logic [MemPorts-1:0] read_known;

  assign strobes_known = !$isunknown(
      {
        irq,
        line_rx_ready,
        line_tx_valid,
        link_rx_ready,
        link_tx_valid,
        mem_awvalid,
        mem_wvalid,
        mem_bready,
        mem_arvalid,
        mem_rready,
        pready
      }
  );

  // Segment fields count only in a beat that is offered, and only for the
  // segments it marks valid
  always_comb begin
    line_known = 1'b1;
    if (line_tx_valid === 1'b1) begin
      for (int s = 0; s < 2; s++) begin
        if ($isunknown(line_tx.seg[s].valid)) begin
          line_known = 1'b0;
        end else if (line_tx.seg[s].valid) begin
          line_known &= !$isunknown({line_tx.seg[s].sop, line_tx.seg[s].eop, line_tx.seg[s].empty,
                                     line_tx.seg[s].user});
        end
      end
    end
  end

  for (genvar p = 0; p < MemPorts; p++) begin : g_port
    assign address_known[p] = (mem_awvalid[p] !== 1'b1) || !$isunknown(
        {mem_awid[p], mem_awaddr[p], mem_awlen[p], mem_awsize[p], mem_awburst[p]}
    );
    assign write_known[p] = (mem_wvalid[p] !== 1'b1) || !$isunknown({mem_wstrb[p], mem_wlast[p]});
    assign read_known[p] = (mem_arvalid[p] !== 1'b1) || !$isunknown(
        {mem_arid[p], mem_araddr[p], mem_arlen[p], mem_arsize[p], mem_arburst[p]}
    );
  end

  // ==========================================================================
  // Checks and count
  // ==========================================================================

  // The count is printed at the end so that a run whose clock never toggled
  // cannot pass
  int edges_in_reset = 0;
  int edges_after_reset = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      edges_in_reset <= edges_in_reset + 1;
    end else if (rst_n === 1'b1) begin
      edges_after_reset <= edges_after_reset + 1;
    end

    if ($isunknown(rst_n)) begin
      $error("rst_n unknown at a clock edge");
    end
    if (!strobes_known) begin
      $error("unknown valid, ready or irq (rst_n %b)", rst_n);
    end
    if (!line_known) begin
      $error("unknown control field of an offered line_tx beat");
    end
    if (address_known != '1 || write_known != '1 || read_known != '1) begin
      $error("unknown AXI control field (aw %b w %b ar %b)", address_known, write_known,
             read_known);
    end
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && $isunknown(pslverr)) begin
      $error("unknown pslverr");
    end
  end

  final begin
    $display("netlist control outputs checked at %0d edges in reset and %0d after it",
             edges_in_reset, edges_after_reset);
  end

endmodule

bind fl_tb_fic_shell fl_gls_check u_gls_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .irq          (irq),
    .line_rx_ready(line_rx_ready),
    .line_tx_valid(line_tx_valid),
    .line_tx      (line_tx),
    .link_rx_ready(link_rx_ready),
    .link_tx_valid(link_tx_valid),
    .mem_awvalid  (mem_awvalid),
    .mem_awid     (mem_awid),
    .mem_awaddr   (mem_awaddr),
    .mem_awlen    (mem_awlen),
    .mem_awsize   (mem_awsize),
    .mem_awburst  (mem_awburst),
    .mem_wvalid   (mem_wvalid),
    .mem_wstrb    (mem_wstrb),
    .mem_wlast    (mem_wlast),
    .mem_bready   (mem_bready),
    .mem_arvalid  (mem_arvalid),
    .mem_arid     (mem_arid),
    .mem_araddr   (mem_araddr),
    .mem_arlen    (mem_arlen),
    .mem_arsize   (mem_arsize),
    .mem_arburst  (mem_arburst),
    .mem_rready   (mem_rready),
    .psel         (psel),
    .penable      (penable),
    .pready       (pready),
    .pslverr      (pslverr)
);
