// ============================================================================
// tb_fic.sv : top-level testbench of one to eight FICs
// ============================================================================

module tb_fic #(
  parameter int FICS = 8
);

  import fl_pkg::*;
  import fl_tb_pkg::*;

  localparam int Ports = 8;
  localparam int Links = 8;
  localparam int TickCycles = 256;
  localparam int ApbTimeout = 8;
  localparam int EgqPages = 4096;
  localparam int DefaultFics = 4;
  localparam int DrainStep = 256;
  // A packet is removed by HOLE_TIMEOUT + 32 after its hole shows, plus a
  // cycle for each open packet of the source, and counters take a few more
  localparam int RemovalSlack = 32 + 64 + 32;

  // ==========================================================================
  // Clock, resets and run state
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fic_clk[FICS];
  bit   fic_on[FICS];
  logic fic_rst_n[FICS];
  card_t card_id[FICS];
  int   edges_since[FICS];
  bit   offer_mode;
  bit   powered = 1'b0;
  bit   passed = 1'b0;
  int   adm_seen[FICS][8];
  longint released_at;
  bit   refresh_moved = 1'b0;

  // incast backlog samples
  int     backlog_every = 0;
  longint backlog_next  = -1;
  longint backlog_at   [$];
  int     backlog_level[$];
  int     backlog_peak [$];
  int   run_wants[$];

  localparam int FateDelivered = 2;

  // The clock starts after every reset has fallen, so asynchronous resets
  // see an edge before the first clock edge, whatever state a run starts in
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    powered <= 1'b1;
    fl_tb_cfg::now <= fl_tb_cfg::now + 1;
    if (fl_tb_cfg::now % TickCycles == 0) fl_model_tick(fl_tb_cfg::now);
  end

  // The clock of a FIC beyond +fics is held low from time zero, so the
  // simulator never evaluates it, its models or its checks.
  for (genvar f = 0; f < FICS; f++) begin : g_clock
    assign fic_clk[f] = clk & fic_on[f];

    always @(posedge fic_clk[f])
      edges_since[f] <= !fic_rst_n[f] ? 0 : (edges_since[f] < 1000000 ? edges_since[f] + 1 : edges_since[f]);
  end

  // ==========================================================================
  // Per-FIC signals
  // ==========================================================================

  logic               irq          [FICS];
  logic               line_rx_valid[FICS];
  logic               line_rx_ready[FICS];
  fl_line_beat_t      line_rx      [FICS];
  logic               line_tx_valid[FICS];
  logic               line_tx_ready[FICS];
  fl_line_beat_t      line_tx      [FICS];
  logic [7:0]         tx_port_ready[FICS];
  logic [7:0]         link_up      [FICS];
  logic [7:0]         link_rx_valid[FICS];
  logic [7:0]         link_rx_ready[FICS];
  logic [7:0][255:0]  link_rx_data [FICS];
  logic [7:0]         link_tx_valid[FICS];
  logic [7:0]         link_tx_ready[FICS];
  logic [7:0][255:0]  link_tx_data [FICS];

  logic [1:0]         mem_awvalid  [FICS];
  logic [1:0]         mem_awready  [FICS];
  logic [1:0][6:0]    mem_awid     [FICS];
  logic [1:0][31:0]   mem_awaddr   [FICS];
  logic [1:0][7:0]    mem_awlen    [FICS];
  logic [1:0][2:0]    mem_awsize   [FICS];
  logic [1:0][1:0]    mem_awburst  [FICS];
  logic [1:0]         mem_wvalid   [FICS];
  logic [1:0]         mem_wready   [FICS];
  logic [1:0][1023:0] mem_wdata    [FICS];
  logic [1:0][127:0]  mem_wstrb    [FICS];
  logic [1:0]         mem_wlast    [FICS];
  logic [1:0]         mem_bvalid   [FICS];
  logic [1:0]         mem_bready   [FICS];
  logic [1:0][6:0]    mem_bid      [FICS];
  logic [1:0][1:0]    mem_bresp    [FICS];
  logic [1:0]         mem_arvalid  [FICS];
  logic [1:0]         mem_arready  [FICS];
  logic [1:0][6:0]    mem_arid     [FICS];
  logic [1:0][31:0]   mem_araddr   [FICS];
  logic [1:0][7:0]    mem_arlen    [FICS];
  logic [1:0][2:0]    mem_arsize   [FICS];
  logic [1:0][1:0]    mem_arburst  [FICS];
  logic [1:0]         mem_rvalid   [FICS];
  logic [1:0]         mem_rready   [FICS];
  logic [1:0][6:0]    mem_rid      [FICS];
  logic [1:0][1023:0] mem_rdata    [FICS];
  logic [1:0][1:0]    mem_rresp    [FICS];
  logic [1:0]         mem_rlast    [FICS];

  logic               psel         [FICS];
  logic               penable      [FICS];
  logic               pwrite       [FICS];
  logic [15:0]        paddr        [FICS];
  logic [31:0]        pwdata       [FICS];
  logic [3:0]         pstrb        [FICS];
  logic [2:0]         pprot        [FICS];
  logic               pready       [FICS];
  logic [31:0]        prdata       [FICS];
  logic               pslverr      [FICS];

  // ==========================================================================
  // FICs and their line and memory models
  // ==========================================================================

  for (genvar f = 0; f < FICS; f++) begin : g_fic
    fl_tb_fic_shell u_fic (
      .clk          (fic_clk[f]),
      .rst_n        (fic_rst_n[f]),
      .card_id      (card_id[f]),
      .irq          (irq[f]),
      .line_rx_valid(line_rx_valid[f]),
      .line_rx_ready(line_rx_ready[f]),
      .line_rx      (line_rx[f]),
      .line_tx_valid(line_tx_valid[f]),
      .line_tx_ready(line_tx_ready[f]),
      .line_tx      (line_tx[f]),
      .tx_port_ready(tx_port_ready[f]),
      .link_up      (link_up[f]),
      .link_rx_valid(link_rx_valid[f]),
      .link_rx_ready(link_rx_ready[f]),
      .link_rx_data (link_rx_data[f]),
      .link_tx_valid(link_tx_valid[f]),
      .link_tx_ready(link_tx_ready[f]),
      .link_tx_data (link_tx_data[f]),
      .mem_awvalid  (mem_awvalid[f]),
      .mem_awready  (mem_awready[f]),
      .mem_awid     (mem_awid[f]),
      .mem_awaddr   (mem_awaddr[f]),
      .mem_awlen    (mem_awlen[f]),
      .mem_awsize   (mem_awsize[f]),
      .mem_awburst  (mem_awburst[f]),
      .mem_wvalid   (mem_wvalid[f]),
      .mem_wready   (mem_wready[f]),
      .mem_wdata    (mem_wdata[f]),
      .mem_wstrb    (mem_wstrb[f]),
      .mem_wlast    (mem_wlast[f]),
      .mem_bvalid   (mem_bvalid[f]),
      .mem_bready   (mem_bready[f]),
      .mem_bid      (mem_bid[f]),
      .mem_bresp    (mem_bresp[f]),
      .mem_arvalid  (mem_arvalid[f]),
      .mem_arready  (mem_arready[f]),
      .mem_arid     (mem_arid[f]),
      .mem_araddr   (mem_araddr[f]),
      .mem_arlen    (mem_arlen[f]),
      .mem_arsize   (mem_arsize[f]),
      .mem_arburst  (mem_arburst[f]),
      .mem_rvalid   (mem_rvalid[f]),
      .mem_rready   (mem_rready[f]),
      .mem_rid      (mem_rid[f]),
      .mem_rdata    (mem_rdata[f]),
      .mem_rresp    (mem_rresp[f]),
      .mem_rlast    (mem_rlast[f]),
      .psel         (psel[f]),
      .penable      (penable[f]),
      .pwrite       (pwrite[f]),
      .paddr        (paddr[f]),
      .pwdata       (pwdata[f]),
      .pstrb        (pstrb[f]),
      .pprot        (pprot[f]),
      .pready       (pready[f]),
      .prdata       (prdata[f]),
      .pslverr      (pslverr[f])
    );

    fl_tb_source #(
      .FIC(f)
    ) u_source (
      .clk          (fic_clk[f]),
      .rst_n        (fic_rst_n[f]),
      .line_rx_valid(line_rx_valid[f]),
      .line_rx_ready(line_rx_ready[f]),
      .line_rx      (line_rx[f])
    );

    fl_tb_sink #(
      .FIC(f)
    ) u_sink (
      .clk          (fic_clk[f]),
      .rst_n        (fic_rst_n[f]),
      .line_tx_valid(line_tx_valid[f]),
      .line_tx_ready(line_tx_ready[f]),
      .line_tx      (line_tx[f]),
      .tx_port_ready(tx_port_ready[f])
    );

    fl_tb_axi_mem #(
      .FIC(f)
    ) u_mem (
      .clk        (fic_clk[f]),
      .rst_n      (fic_rst_n[f]),
      .mem_awvalid(mem_awvalid[f]),
      .mem_awready(mem_awready[f]),
      .mem_awid   (mem_awid[f]),
      .mem_awaddr (mem_awaddr[f]),
      .mem_awlen  (mem_awlen[f]),
      .mem_awsize (mem_awsize[f]),
      .mem_awburst(mem_awburst[f]),
      .mem_wvalid (mem_wvalid[f]),
      .mem_wready (mem_wready[f]),
      .mem_wdata  (mem_wdata[f]),
      .mem_wstrb  (mem_wstrb[f]),
      .mem_wlast  (mem_wlast[f]),
      .mem_bvalid (mem_bvalid[f]),
      .mem_bready (mem_bready[f]),
      .mem_bid    (mem_bid[f]),
      .mem_bresp  (mem_bresp[f]),
      .mem_arvalid(mem_arvalid[f]),
      .mem_arready(mem_arready[f]),
      .mem_arid   (mem_arid[f]),
      .mem_araddr (mem_araddr[f]),
      .mem_arlen  (mem_arlen[f]),
      .mem_arsize (mem_arsize[f]),
      .mem_arburst(mem_arburst[f]),
      .mem_rvalid (mem_rvalid[f]),
      .mem_rready (mem_rready[f]),
      .mem_rid    (mem_rid[f]),
      .mem_rdata  (mem_rdata[f]),
      .mem_rresp  (mem_rresp[f]),
      .mem_rlast  (mem_rlast[f])
    );

    // ========================================================================
    // Handshake and reset assertions
    // ========================================================================

    fl_line_beat_t      line_tx_w;
    logic [7:0][255:0]  link_tx_data_w;
    logic [1:0][31:0]   awaddr_w;
    logic [1:0][7:0]    awlen_w;
    logic [1:0][6:0]    awid_w;
    logic [1:0][1023:0] wdata_w;
    logic [1:0][127:0]  wstrb_w;
    logic [1:0]         wlast_w;
    logic [1:0][31:0]   araddr_w;
    logic [1:0][6:0]    arid_w;
    assign line_tx_w      = line_tx[f];
    assign link_tx_data_w = link_tx_data[f];
    assign awaddr_w       = mem_awaddr[f];
    assign awlen_w        = mem_awlen[f];
    assign awid_w         = mem_awid[f];
    assign wdata_w        = mem_wdata[f];
    assign wstrb_w        = mem_wstrb[f];
    assign wlast_w        = mem_wlast[f];
    assign araddr_w       = mem_araddr[f];
    assign arid_w         = mem_arid[f];

    wire quiet = !line_rx_ready[f] && !line_tx_valid[f] && link_tx_valid[f] == '0 && link_rx_ready[f] == '0 &&
                 mem_awvalid[f] == '0 && mem_wvalid[f] == '0 && mem_arvalid[f] == '0 &&
                 mem_bready[f] == '0 && mem_rready[f] == '0 && !pready[f] && !irq[f];

    // From a random start, a flop whose asynchronous reset starts low sees
    // no reset edge and takes its reset value only at the first clock edge,
    // so the first edge after time zero is not checked
    a_reset_quiet : assert property (@(posedge fic_clk[f]) powered && edges_since[f] < 3 |-> quiet)
    else
      fl_tb_cfg::fail($sformatf({"FIC %0d: a port is active in reset or in the three cycles after it (rst_n %0d, edge %0d, ",
                                 "line %0d%0d, link %h %h, mem %b%b%b%b%b, apb %0d, irq %0d)"}, f, fic_rst_n[f],
                                edges_since[f], line_rx_ready[f], line_tx_valid[f], link_tx_valid[f], link_rx_ready[f],
                                mem_awvalid[f], mem_wvalid[f], mem_arvalid[f], mem_bready[f], mem_rready[f], pready[f],
                                irq[f]));

    a_rx_ready_fourth_edge : assert property (@(posedge fic_clk[f]) fic_rst_n[f] && edges_since[f] == 3 |-> line_rx_ready[f])
    else fl_tb_cfg::fail($sformatf("FIC %0d: line_rx_ready low at the fourth edge after reset", f));

    // ========================================================================
    // Cover points on the ports
    // ========================================================================

    wire out_of_reset = fic_rst_n[f] && edges_since[f] >= 3;

    fl_tb_cover_point #(.NAME("bp_line_rx")) u_cov_line_rx (
      .clk (fic_clk[f]),
      .cond(out_of_reset && line_rx_valid[f] && !line_rx_ready[f])
    );
    fl_tb_cover_point #(.NAME("bp_line_tx")) u_cov_line_tx (
      .clk (fic_clk[f]),
      .cond(out_of_reset && line_tx_valid[f] && !line_tx_ready[f])
    );
    fl_tb_cover_point #(.NAME("bp_tx_port")) u_cov_tx_port (
      .clk (fic_clk[f]),
      .cond(out_of_reset && line_tx_valid[f] && tx_port_ready[f] != '1)
    );
    fl_tb_cover_point #(.NAME("bp_apb")) u_cov_apb (
      .clk (fic_clk[f]),
      .cond(out_of_reset && psel[f] && penable[f] && !pready[f])
    );
    for (genvar l = 0; l < Links; l++) begin : g_cov_link
      fl_tb_cover_point #(
        .NAME ("bp_link_tx"),
        .INDEX(l)
      ) u_cov_link_tx (
        .clk (fic_clk[f]),
        .cond(out_of_reset && link_up[f][l] && link_tx_valid[f][l] && !link_tx_ready[f][l])
      );
    end
    for (genvar p = 0; p < 2; p++) begin : g_cov_mem
      fl_tb_cover_point #(
        .NAME ("bp_mem_aw"),
        .INDEX(p)
      ) u_cov_aw (
        .clk (fic_clk[f]),
        .cond(out_of_reset && mem_awvalid[f][p] && !mem_awready[f][p])
      );
      fl_tb_cover_point #(
        .NAME ("bp_mem_w"),
        .INDEX(p)
      ) u_cov_w (
        .clk (fic_clk[f]),
        .cond(out_of_reset && mem_wvalid[f][p] && !mem_wready[f][p])
      );
      fl_tb_cover_point #(
        .NAME ("bp_mem_ar"),
        .INDEX(p)
      ) u_cov_ar (
        .clk (fic_clk[f]),
        .cond(out_of_reset && mem_arvalid[f][p] && !mem_arready[f][p])
      );
      fl_tb_cover_point #(
        .NAME ("bp_mem_b"),
        .INDEX(p)
      ) u_cov_b (
        .clk (fic_clk[f]),
        .cond(out_of_reset && mem_bvalid[f][p] && !mem_bready[f][p])
      );
    end

    a_link_rx_ready : assert property (@(posedge fic_clk[f]) fic_rst_n[f] && edges_since[f] >= 3 |-> link_rx_ready[f] == '1)
    else fl_tb_cfg::fail($sformatf("FIC %0d: link_rx_ready low out of reset", f));

    a_mem_rready : assert property (@(posedge fic_clk[f]) fic_rst_n[f] && edges_since[f] >= 3 |-> mem_rready[f] == '1)
    else fl_tb_cfg::fail($sformatf("FIC %0d: mem_rready low out of reset", f));

    // In reset tests the line and every up link offer a beat in the first
    // cycle after reset, and both must be taken
    a_first_cycle_line : assert property (@(posedge fic_clk[f]) offer_mode && fic_rst_n[f] && edges_since[f] == 3 |->
      line_rx_valid[f] && line_rx_ready[f])
    else fl_tb_cfg::fail($sformatf("FIC %0d: no line transfer in the first cycle after reset (valid %0d ready %0d)", f,
                                   line_rx_valid[f], line_rx_ready[f]));

    a_first_cycle_links : assert property (@(posedge fic_clk[f]) offer_mode && fic_rst_n[f] && edges_since[f] == 3 |->
      (link_rx_valid[f] & link_rx_ready[f] & link_up[f]) == link_up[f])
    else fl_tb_cfg::fail($sformatf("FIC %0d: link transfers %b of %b in the first cycle after reset", f,
                                   link_rx_valid[f] & link_rx_ready[f], link_up[f]));

    // Previous-cycle copies for the hold checks; the simulator's $stable
    // mixes up generate iterations, so the past values are kept by hand.
    fl_line_beat_t      line_tx_q;
    logic [7:0][255:0]  link_tx_data_q;
    logic               line_tx_stall_q;
    logic [7:0]         link_stall_q;
    logic [1:0]         aw_stall_q;
    logic [1:0]         w_stall_q;
    logic [1:0]         ar_stall_q;
    logic [1:0][31:0]   awaddr_q;
    logic [1:0][7:0]    awlen_q;
    logic [1:0][1023:0] wdata_q;
    logic [1:0][127:0]  wstrb_q;
    logic [1:0]         wlast_q;
    logic [1:0][31:0]   araddr_q;
    logic [1:0][6:0]    arid_q;

    always @(posedge fic_clk[f]) begin
      line_tx_q       <= line_tx_w;
      link_tx_data_q  <= link_tx_data_w;
      line_tx_stall_q <= fic_rst_n[f] && line_tx_valid[f] && !line_tx_ready[f];
      link_stall_q    <= {8{fic_rst_n[f]}} & link_up[f] & link_tx_valid[f] & ~link_tx_ready[f];
      aw_stall_q      <= {2{fic_rst_n[f]}} & mem_awvalid[f] & ~mem_awready[f];
      w_stall_q       <= {2{fic_rst_n[f]}} & mem_wvalid[f] & ~mem_wready[f];
      ar_stall_q      <= {2{fic_rst_n[f]}} & mem_arvalid[f] & ~mem_arready[f];
      awaddr_q        <= awaddr_w;
      awlen_q         <= awlen_w;
      wdata_q         <= wdata_w;
      wstrb_q         <= wstrb_w;
      wlast_q         <= wlast_w;
      araddr_q        <= araddr_w;
      arid_q          <= arid_w;
    end

    a_line_tx_hold : assert property (@(posedge fic_clk[f]) disable iff (!fic_rst_n[f])
      line_tx_stall_q |-> line_tx_valid[f] && line_tx_w == line_tx_q)
    else fl_tb_cfg::fail($sformatf("FIC %0d: line transmit beat changed while stalled", f));

    for (genvar l = 0; l < Links; l++) begin : g_link
      a_link_tx_hold : assert property (@(posedge fic_clk[f]) disable iff (!fic_rst_n[f] || !link_up[f][l])
        link_stall_q[l] |-> link_tx_valid[f][l] && link_tx_data_w[l] == link_tx_data_q[l])
      else fl_tb_cfg::fail($sformatf("FIC %0d: link %0d beat changed while stalled", f, l));
    end

    for (genvar p = 0; p < 2; p++) begin : g_mem
      a_aw_hold : assert property (@(posedge fic_clk[f]) disable iff (!fic_rst_n[f])
        aw_stall_q[p] |-> mem_awvalid[f][p] && awaddr_w[p] == awaddr_q[p] && awlen_w[p] == awlen_q[p])
      else fl_tb_cfg::fail($sformatf("FIC %0d: mem %0d write address dropped while stalled", f, p));

      a_w_hold : assert property (@(posedge fic_clk[f]) disable iff (!fic_rst_n[f])
        w_stall_q[p] |-> mem_wvalid[f][p] && wdata_w[p] == wdata_q[p] && wstrb_w[p] == wstrb_q[p] &&
          wlast_w[p] == wlast_q[p])
      else fl_tb_cfg::fail($sformatf("FIC %0d: mem %0d write data dropped while stalled", f, p));

      a_ar_hold : assert property (@(posedge fic_clk[f]) disable iff (!fic_rst_n[f])
        ar_stall_q[p] |-> mem_arvalid[f][p] && araddr_w[p] == araddr_q[p] && arid_w[p] == arid_q[p])
      else fl_tb_cfg::fail($sformatf("FIC %0d: mem %0d read address dropped while stalled", f, p));
    end

  end

  // ==========================================================================
  // Fabric
  // ==========================================================================

  fl_tb_fabric #(
    .FICS(FICS)
  ) u_fabric (
    .clk          (clk),
    .rst_n        (rst_n),
    .fic_rst_n    (fic_rst_n),
    .edges_since  (edges_since),
    .link_tx_valid(link_tx_valid),
    .link_tx_ready(link_tx_ready),
    .link_tx_data (link_tx_data),
    .link_rx_valid(link_rx_valid),
    .link_rx_ready(link_rx_ready),
    .link_rx_data (link_rx_data),
    .link_up      (link_up)
  );

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic apb_access(int f, bit write, logic [15:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                            input bit expect_error = 1'b0);
    int waits = 0;
    @(negedge clk);
    psel[f]    = 1'b1;
    penable[f] = 1'b0;
    pwrite[f]  = write;
    paddr[f]   = addr;
    pwdata[f]  = wdata;
    pstrb[f]   = 4'hF;
    pprot[f]   = 3'b000;
    @(negedge clk);
    penable[f] = 1'b1;
    while (!pready[f]) begin
      @(negedge clk);
      if (++waits > ApbTimeout) begin
        fl_tb_cfg::fail($sformatf("FIC %0d: APB access to %h never completed", f, addr));
        break;
      end
    end
    rdata = prdata[f];
    if (pslverr[f] != expect_error)
      fl_tb_cfg::fail($sformatf("FIC %0d: APB access to %h pslverr %0d", f, addr, pslverr[f]));
    @(negedge clk);
    psel[f]    = 1'b0;
    penable[f] = 1'b0;
  endtask

  task automatic apb_write(int f, logic [15:0] addr, logic [31:0] data);
    logic [31:0] unused;
    apb_access(f, 1'b1, addr, data, unused);
  endtask

  task automatic apb_read(int f, logic [15:0] addr, output logic [31:0] data);
    apb_access(f, 1'b0, addr, '0, data);
  endtask

  // ==========================================================================
  // Plusargs and test defaults
  // ==========================================================================

  function automatic void parse_sizes(string text);
    int colon = -1;
    int start = 0;
    fl_tb_cfg::size_list.delete();
    for (int i = 0; i < text.len(); i++) if (text[i] == ":") colon = i;
    if (colon > 0) begin
      fl_tb_cfg::size_min = text.substr(0, colon - 1).atoi();
      fl_tb_cfg::size_max = text.substr(colon + 1, text.len() - 1).atoi();
      return;
    end
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        fl_tb_cfg::size_list.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
    end
  endfunction

  function automatic void test_defaults(string test);
    fl_tb_cfg::warmup = 0;
    case (test)
      "smoke": begin
        fl_tb_cfg::packets = 24;
        fl_tb_cfg::load = 0.3;
        parse_sizes("64:1500");
        fl_tb_cfg::cycles = 20000;
      end
      "uniform": begin
        fl_tb_cfg::cycles = 250000;
        fl_tb_cfg::warmup = 50000;
        parse_sizes("64:9216");
      end
      "incast": begin
        fl_tb_cfg::load = 0.25;
        fl_tb_cfg::classes = 1;
        fl_tb_cfg::cycles = 250000;
        fl_tb_cfg::warmup = 50000;
        fl_tb_cfg::drained_end = 0;
        parse_sizes("64:9216");
      end
      "skew": begin
        fl_tb_cfg::skew = 400;
        fl_tb_cfg::load = 0.9;
        fl_tb_cfg::cycles = 100000;
        parse_sizes("64:9216");
      end
      "link_down", "link_down_busy": begin
        fl_tb_cfg::link = 3;
        fl_tb_cfg::at = 50000;
        fl_tb_cfg::load = 0.8;
        fl_tb_cfg::cycles = 100000;
        parse_sizes("64:9216");
      end
      "reach": begin
        fl_tb_cfg::link = 2;
        fl_tb_cfg::at = 20000;
        fl_tb_cfg::reach_until = 45000;
        fl_tb_cfg::load = 0.6;
        fl_tb_cfg::cycles = 60000;
        parse_sizes("64:2000");
      end
      "seq_wrap": begin
        fl_tb_cfg::load = 1.0;
        fl_tb_cfg::cycles = 120000;
        fl_tb_cfg::cell_drop = 2.0e-3;
        parse_sizes("64:600");
      end
      "voq_empty": begin
        fl_tb_cfg::load = 0.02;
        fl_tb_cfg::fixed_port = 1;
        fl_tb_cfg::fixed_class = 3;
        fl_tb_cfg::cycles = 31000;
        parse_sizes("64:300");
      end
      "jumbo_drop": begin
        fl_tb_cfg::load = 0.3;
        fl_tb_cfg::packets = 6;
        fl_tb_cfg::fixed_port = 0;
        fl_tb_cfg::fixed_class = 0;
        fl_tb_cfg::cycles = 20000;
        parse_sizes("9216");
      end
      "axi_reverse": begin
        fl_tb_cfg::axi_reverse = 1;
        fl_tb_cfg::load = 0.7;
        fl_tb_cfg::cycles = 40000;
        parse_sizes("64:9216");
      end
      "mem_err": begin
        fl_tb_cfg::mem_rd_err = 1.0e-3;
        fl_tb_cfg::mem_wr_err = 1.0e-3;
        fl_tb_cfg::load = 0.6;
        fl_tb_cfg::cycles = 60000;
        parse_sizes("64:4000");
      end
      "reset", "late_grant_restart", "late_grant_reset": begin
        fl_tb_cfg::reset_offer = 1;
        fl_tb_cfg::reset_fic = 1;
        fl_tb_cfg::at = 22000;
        fl_tb_cfg::slow_plane = 5;
        // The slow plane keeps cells in flight across the reset. Its delay
        // plus its queue must stay below the hole timeout, or cells between
        // FICs that are not reset time out as the specification allows and
        // the model cannot predict which.
        fl_tb_cfg::slow_delay = 800;
        fl_tb_cfg::hole_timeout = 2000;
        fl_tb_cfg::load = 0.5;
        fl_tb_cfg::cycles = 25000;
        parse_sizes("64:4000");
      end
      "runts": begin
        fl_tb_cfg::runts = 0.03;
        fl_tb_cfg::oversize = 0.01;
        fl_tb_cfg::load = 0.5;
        fl_tb_cfg::cycles = 40000;
        parse_sizes("64:9216");
      end
      "crc": begin
        fl_tb_cfg::cell_corrupt = 2.0e-4;
        fl_tb_cfg::load = 0.7;
        fl_tb_cfg::cycles = 60000;
        parse_sizes("64:9216");
      end
      // Runs of lost cells from FIC 0 to card 1 beside a flow with a packet
      // open across them: pairs of different flows and of one flow, and
      // runs of three that no later number names
      "hole_pair", "hole_run": begin
        fl_tb_cfg::fixed_dst = 1;
        fl_tb_cfg::fixed_class = 0;
        fl_tb_cfg::load = 0.3;
        fl_tb_cfg::cycles = 46000;
        parse_sizes("1200:9216");
      end
      // One cell dropped at the last sequence number before the wrap, toward
      // the FIC itself. At full load with packets of up to 600 bytes and the
      // raised port rate the numbers wrap near cycle 48,000.
      "wrap_hole": begin
        fl_tb_cfg::load = 1.0;
        fl_tb_cfg::drop_seq = 16383;
        fl_tb_cfg::port_rate = 4369067;
        fl_tb_cfg::cycles = 80000;
        parse_sizes("64:600");
      end
      "voq_deep": begin
        fl_tb_cfg::load = 1.0;
        fl_tb_cfg::fixed_dst = 0;
        fl_tb_cfg::fixed_port = 0;
        fl_tb_cfg::fixed_class = 0;
        fl_tb_cfg::hold_port = 0;
        fl_tb_cfg::adm_limit = 131071;
        fl_tb_cfg::ctrl_wait = 0;
        fl_tb_cfg::port_rate = 4369067;
        fl_tb_cfg::mem_lat_min = 10;
        fl_tb_cfg::mem_lat_max = 40;
        fl_tb_cfg::cycles = 200000;
        fl_tb_cfg::drain = 1500000;
        parse_sizes("1000:9216");
      end
      "regs": begin
        fl_tb_cfg::runts = 0.02;
        fl_tb_cfg::oversize = 0.01;
        fl_tb_cfg::cell_corrupt = 1.0e-4;
        fl_tb_cfg::cell_drop = 1.0e-4;
        fl_tb_cfg::adm_limit = 40;
        fl_tb_cfg::irq_trials = 9;
        fl_tb_cfg::load = 0.6;
        fl_tb_cfg::cycles = 41000;
        parse_sizes("64:4000");
      end
      "admission": begin
        fl_tb_cfg::adm_sweep = 1;
        fl_tb_cfg::load = 1.0;
        fl_tb_cfg::fixed_port = 0;
        fl_tb_cfg::hold_port = 0;
        fl_tb_cfg::port_rate = 4369067;
        fl_tb_cfg::cycles = 40000;
        parse_sizes("64:1500");
      end
      "line_stall": begin
        fl_tb_cfg::tx_stall = 0.3;
        fl_tb_cfg::load = 0.5;
        fl_tb_cfg::cycles = 36000;
        parse_sizes("64:9216");
      end
      // Write responses come back within three cycles of the last beat, ahead
      // of the write's own record in the memory port
      "mem_fast": begin
        fl_tb_cfg::mem_lat_min = 1;
        fl_tb_cfg::mem_lat_max = 8;
        fl_tb_cfg::load = 0.6;
        fl_tb_cfg::cycles = 36000;
        parse_sizes("64:9216");
      end
      // FIC 0 sends to card 1 alone, which no plane reaches from at until
      // reach_until, while card 1 still reaches FIC 0. The removal comes
      // after the window of 2L + T that follows the bring-up handshake.
      "late_grant_down": begin
        fl_tb_cfg::fixed_dst = 1;
        fl_tb_cfg::at = 30000;
        fl_tb_cfg::reach_until = 45000;
        fl_tb_cfg::load = 0.2;
        fl_tb_cfg::cycles = 61000;
        parse_sizes("64:1500");
      end
      // FIC 0 sends every packet to card 1, so each of its VOQs toward the
      // card stays backlogged, and card 1 is reset alone six times
      "peer_restart": begin
        fl_tb_cfg::reset_fic = 1;
        fl_tb_cfg::fixed_dst = 1;
        fl_tb_cfg::slow_plane = 5;
        fl_tb_cfg::slow_delay = 800;
        fl_tb_cfg::hole_timeout = 2000;
        fl_tb_cfg::load = 0.5;
        fl_tb_cfg::cycles = 250000;
        parse_sizes("64:1500");
      end
      // FICs 1 and 2 keep a class 0 flow each backlogged toward port 2 of
      // FIC 0, at 1.2 times the port's rate between them, and the last FIC
      // sends one packet of class 7 or 6 at a time to the same port
      "strict_wait": begin
        fl_tb_cfg::active_limit = 2;
        fl_tb_cfg::fixed_dst = 0;
        fl_tb_cfg::fixed_port = 2;
        fl_tb_cfg::fixed_class = 0;
        fl_tb_cfg::load = 0.6;
        fl_tb_cfg::at = 30000;
        fl_tb_cfg::warmup = 30000;
        fl_tb_cfg::cycles = 130000;
        parse_sizes("9216");
      end
      // From at, the planes stop reaching the card of FIC reach_card one
      // after another, reach_stagger cycles apart, and all reach it again at
      // reach_until. FIC 0 sends the card half its packets and its links
      // take 30 % of beats, so the queues of the last links to reach the
      // card are full of its cells when their maps lose it.
      "removed_card": begin
        fl_tb_cfg::reach_card = 1;
        fl_tb_cfg::reach_period = 128;
        fl_tb_cfg::reach_stagger = 16;
        fl_tb_cfg::first_tx_share = 0.3;
        fl_tb_cfg::at = 25000;
        fl_tb_cfg::reach_until = 40000;
        fl_tb_cfg::load = 0.8;
        fl_tb_cfg::cycles = 52000;
        parse_sizes("64:1500");
      end
      // FIC 0 sends to cards P (FIC 1) and Q (FIC 2). Planes 0 and 1 reach
      // both, planes 2 and 7 reach P alone, and the sequence of stalls, map
      // changes and a link fall starts at at.
      "place_stall": begin
        fl_tb_cfg::at = 28000;
        fl_tb_cfg::hole_timeout = 3000;
        fl_tb_cfg::load = 0.8;
        fl_tb_cfg::cycles = 33200;
        parse_sizes("64:600");
      end
      "bringup": begin
        fl_tb_cfg::bringup_check = 1;
        fl_tb_cfg::load = 0.2;
        fl_tb_cfg::cycles = 8000;
        parse_sizes("64:1500");
      end
      default: begin
        fl_tb_cfg::cycles = 50000;
        parse_sizes("64:9216");
      end
    endcase
  endfunction

  function automatic void read_plusargs();
    string  text;
    int     value;
    real    number;
    longint big;
    if ($value$plusargs("test=%s", text)) fl_tb_cfg::test = text;
    test_defaults(fl_tb_cfg::test);
    if ($value$plusargs("seed=%d", value)) fl_tb_cfg::seed = value;
    if ($value$plusargs("fics=%d", value)) fl_tb_cfg::fics = value;
    else fl_tb_cfg::fics = DefaultFics;
    if ($value$plusargs("load=%f", number)) fl_tb_cfg::load = number;
    if ($value$plusargs("sizes=%s", text)) parse_sizes(text);
    if ($value$plusargs("sources=%d", value)) fl_tb_cfg::sources = value;
    if ($value$plusargs("port=%d", value)) fl_tb_cfg::port = value;
    if ($value$plusargs("skew=%d", value)) fl_tb_cfg::skew = value;
    if ($value$plusargs("cell_drop=%f", number)) fl_tb_cfg::cell_drop = number;
    if ($value$plusargs("cell_corrupt=%f", number)) fl_tb_cfg::cell_corrupt = number;
    if ($value$plusargs("link=%d", value)) fl_tb_cfg::link = value;
    if ($value$plusargs("at=%d", big)) fl_tb_cfg::at = big;
    if ($value$plusargs("cycles=%d", big)) fl_tb_cfg::cycles = big;
    if ($value$plusargs("warmup=%d", big)) fl_tb_cfg::warmup = big;
    if ($value$plusargs("drain=%d", big)) fl_tb_cfg::drain = big;
    if ($value$plusargs("packets=%d", value)) fl_tb_cfg::packets = value;
    if ($value$plusargs("classes=%d", value)) fl_tb_cfg::classes = value;
    if ($value$plusargs("runts=%f", number)) fl_tb_cfg::runts = number;
    if ($value$plusargs("oversize=%f", number)) fl_tb_cfg::oversize = number;
    if ($value$plusargs("axi_reverse=%d", value)) fl_tb_cfg::axi_reverse = value;
    if ($value$plusargs("mem_rd_err=%f", number)) fl_tb_cfg::mem_rd_err = number;
    if ($value$plusargs("mem_wr_err=%f", number)) fl_tb_cfg::mem_wr_err = number;
    if ($value$plusargs("mem_ready=%f", number)) fl_tb_cfg::mem_ready = number;
    if ($value$plusargs("mem_lat=%s", text)) begin
      for (int i = 0; i < text.len(); i++)
        if (text[i] == ":") begin
          fl_tb_cfg::mem_lat_min = text.substr(0, i - 1).atoi();
          fl_tb_cfg::mem_lat_max = text.substr(i + 1, text.len() - 1).atoi();
        end
    end
    if ($value$plusargs("fc_threshold=%d", value)) fl_tb_cfg::fc_threshold = value;
    if ($value$plusargs("lifetime=%d", value)) fl_tb_cfg::lifetime = value;
    if ($value$plusargs("reach_card=%d", value)) fl_tb_cfg::reach_card = value;
    if ($value$plusargs("reach_until=%d", big)) fl_tb_cfg::reach_until = big;
    if ($value$plusargs("reach_period=%d", value)) fl_tb_cfg::reach_period = value;
    if ($value$plusargs("reach_stagger=%d", value)) fl_tb_cfg::reach_stagger = value;
    if ($value$plusargs("first_tx_share=%f", number)) fl_tb_cfg::first_tx_share = number;
    if ($value$plusargs("reset_fic=%d", value)) fl_tb_cfg::reset_fic = value;
    if ($value$plusargs("slow_plane=%d", value)) fl_tb_cfg::slow_plane = value;
    if ($value$plusargs("slow_delay=%d", value)) fl_tb_cfg::slow_delay = value;
    if ($value$plusargs("hole_timeout=%d", value)) fl_tb_cfg::hole_timeout = value;
    if ($value$plusargs("port_rate=%d", value)) fl_tb_cfg::port_rate = value;
    if ($value$plusargs("dst=%d", value)) fl_tb_cfg::fixed_dst = value;
    if ($value$plusargs("dport=%d", value)) fl_tb_cfg::fixed_port = value;
    if ($value$plusargs("class=%d", value)) fl_tb_cfg::fixed_class = value;
    if ($value$plusargs("drop_nth=%d", value)) fl_tb_cfg::drop_nth = value;
    if ($value$plusargs("drop_seq=%d", value)) fl_tb_cfg::drop_seq = value;
    if ($value$plusargs("drained=%d", value)) fl_tb_cfg::drained_end = value;
    if ($value$plusargs("tx_stall=%f", number)) fl_tb_cfg::tx_stall = number;
    if ($value$plusargs("reset_offer=%d", value)) fl_tb_cfg::reset_offer = value;
    if ($value$plusargs("hold_port=%d", value)) fl_tb_cfg::hold_port = value;
    if ($value$plusargs("adm_limit=%d", value)) fl_tb_cfg::adm_limit = value;
    if ($value$plusargs("ctrl_wait=%d", value)) fl_tb_cfg::ctrl_wait = value;
    if ($value$plusargs("active_limit=%d", value)) fl_tb_cfg::active_limit = value;
    if ($value$plusargs("refresh=%d", value)) fl_tb_cfg::refresh = value;
    if ($value$plusargs("refresh_after=%d", value)) fl_tb_cfg::refresh_after = value;
    if ($value$plusargs("backlog_every=%d", value)) backlog_every = value;
    if ($value$plusargs("pair_fcc=%d", value)) fl_tb_cfg::pair_fcc = value;
    if ($value$plusargs("pair_gap=%d", value)) fl_tb_cfg::pair_gap = value;
    if ($value$plusargs("irq_trials=%d", value)) fl_tb_cfg::irq_trials = value;
    if ($test$plusargs("spread")) fl_tb_cfg::spread_cards = 1;
    if ($value$plusargs("fall_after=%d", value)) fl_tb_stall::fall_after = value;
    if ($value$plusargs("share_p=%f", number)) fl_tb_stall::share_p = number;
    if ($value$plusargs("share_q=%f", number)) fl_tb_stall::share_q = number;
    if ($value$plusargs("hold_links=%d", value)) fl_tb_stall::hold_links = value;
    if (fl_tb_cfg::test == "reach" && fl_tb_cfg::reach_card < 0) fl_tb_cfg::reach_card = 1;
    if (fl_tb_cfg::test == "jumbo_drop" && fl_tb_cfg::drop_nth < 0) fl_tb_cfg::drop_nth = 20;
  endfunction

  // ==========================================================================
  // Report and checks
  // ==========================================================================

  function automatic string rate_text(real bits, real cycles);
    return $sformatf("%7.2f Gb/s", bits / cycles * 0.6);
  endfunction

  task automatic check_count(int f, string name, longint got, longint low, longint high);
    string verdict = (got >= low && got <= high) ? "" : "  << mismatch";
    if (low == high) $display("  FIC %0d %-22s %10d  model %0d%s", f, name, got, low, verdict);
    else $display("  FIC %0d %-22s %10d  model %0d to %0d%s", f, name, got, low, high, verdict);
    if (verdict != "") fl_tb_cfg::fail($sformatf("FIC %0d %s is %0d, model says %0d to %0d", f, name, got, low, high));
  endtask

  task automatic report(bit drained);
    logic [31:0] value;
    real         window = real'(fl_tb_cfg::window_end - fl_tb_cfg::window_start);
    real         rate_bits = real'(fl_tb_cfg::port_rate) / 65536.0 * 8.0;
    bit          exact = fl_tb_cfg::reset_fic < 0 && fl_tb_cfg::test != "late_grant_down" &&
                         fl_tb_cfg::test != "removed_card";
    bit          holes_exact = exact && fl_tb_cfg::test != "link_down" && fl_tb_cfg::test != "reach" &&
                               fl_tb_cfg::test != "place_stall" &&
                               fl_tb_cfg::mem_rd_err == 0.0 && fl_tb_cfg::mem_wr_err == 0.0;

    for (int f = 0; f < fl_tb_cfg::fics; f++)
      for (int c = 0; c < 8; c++) begin
        apb_read(f, RegAdmDrop + 16'(4 * c), value);
        adm_seen[f][c] = value;
      end

    $display("");
    $display("Delivered line bits per egress port, cycles %0d to %0d, rate %s per port:", fl_tb_cfg::window_start,
             fl_tb_cfg::window_end, rate_text(rate_bits, 1.0));
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      string line = $sformatf("  FIC %0d", f);
      for (int p = 0; p < Ports; p++)
        line = {line, $sformatf("  p%0d %6.2f%%", p, 100.0 * real'(sink_bits(f, p)) / (rate_bits * window))};
      $display("%s", line);
    end

    // The most a port can deliver in the window is what its sources offered
    // in it plus what was still on its way at the start
    if (fl_tb_cfg::test == "uniform" && window > 0.0) begin
      real window_bytes = rate_bits / 8.0 * window;
      $display("Offered line bytes per egress port in the window, and those still on their way at its start:");
      for (int f = 0; f < fl_tb_cfg::fics; f++) begin
        string line = $sformatf("  FIC %0d", f);
        for (int p = 0; p < Ports; p++) begin
          longint backlog = fl_tb_cfg::offered_early[f][p] - fl_tb_cfg::sent_early[f][p];
          line = {line, $sformatf("  p%0d %6.2f%% +%5.2f%%", p,
                                  100.0 * real'(fl_tb_cfg::offered_window[f][p]) / window_bytes,
                                  100.0 * real'(backlog) / window_bytes)};
        end
        $display("%s", line);
      end
    end

    if (fl_tb_cfg::test == "uniform" && fl_tb_cfg::load >= 1.0 && window > 0.0) begin
      bit any_adm = 1'b0;
      for (int f = 0; f < fl_tb_cfg::fics; f++) for (int c = 0; c < 8; c++) if (adm_drops(f, c) != 0) any_adm = 1'b1;
      for (int f = 0; f < fl_tb_cfg::fics; f++)
        for (int p = 0; p < Ports; p++) begin
          real share = real'(sink_bits(f, p)) / (rate_bits * window);
          if (share < 0.99)
            fl_tb_cfg::fail($sformatf("FIC %0d port %0d delivered %0.2f%% of its rate", f, p, 100.0 * share));
        end
      if (any_adm) fl_tb_cfg::fail("admission dropped packets at full load");
    end

    if (fl_tb_cfg::test == "incast") begin
      longint total = 0;
      $display("Source shares at FIC 0 port %0d:", fl_tb_cfg::port);
      for (int s = 1; s <= fl_tb_cfg::sources; s++) total += sink_src(0, fl_tb_cfg::port, fl_tb_cfg::cards[s]);
      for (int s = 1; s <= fl_tb_cfg::sources; s++) begin
        real share = total == 0 ? 0.0 : real'(sink_src(0, fl_tb_cfg::port, fl_tb_cfg::cards[s])) / real'(total);
        real ratio = share * real'(fl_tb_cfg::sources);
        $display("  card %3d  %6.2f%%  (%5.3f of equal)", fl_tb_cfg::cards[s], 100.0 * share, ratio);
        if (ratio < 0.95 || ratio > 1.05)
          fl_tb_cfg::fail($sformatf("incast share of card %0d is %5.3f of equal", fl_tb_cfg::cards[s], ratio));
      end
    end

    $display("Header names of earlier data cells: %0d prev and %0d prev2 compared, %0d never matched to a cell",
             u_fabric.names_checked[1], u_fabric.names_checked[2], u_fabric.names_expired);
    if (u_fabric.data_cells_in > 16 && (u_fabric.names_checked[1] == 0 || u_fabric.names_checked[2] == 0))
      fl_tb_cfg::fail("no prev or prev2 field was compared with the data cell it names");

    u_fabric.voq_close();
    $display("VOQ sessions: %0d started, %0d flow cell counts compared (%0d wrong), %0d statuses checked, %0d of them the first of their VOQ's session, %0d numbers no plane took",
             u_fabric.voq_sessions, u_fabric.counts_checked, u_fabric.counts_wrong, u_fabric.statuses_checked,
             u_fabric.firsts_checked, u_fabric.numbers_passed);
    if (u_fabric.data_cells_in > 16 && (u_fabric.counts_checked == 0 || u_fabric.firsts_checked == 0))
      fl_tb_cfg::fail("no flow cell count or first status of a session was checked");

    $display("Drops and counters (design against model):");
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      int adm_total = 0;
      int lost_data = fl_model_count(f, CntLostData, -1);
      if (f == fl_tb_cfg::reset_fic) begin
        $display("  FIC %0d was reset under traffic (counters restarted, %0d packets lost in it, %0d in the fabric)", f,
                 fl_model_count(f, CntResetLost, 0), fl_model_count(f, CntResetKept, 0));
        continue;
      end

      apb_read(f, RegRxMalformed, value);
      check_count(f, "RX_MALFORMED", value, fl_model_count(f, CntRunts, 0), fl_model_count(f, CntRunts, 0));
      apb_read(f, RegRxTruncated, value);
      check_count(f, "RX_TRUNCATED", value, fl_model_count(f, CntOversize, 0), fl_model_count(f, CntOversize, 0));
      for (int c = 0; c < 8; c++) begin
        fl_model_set_adm(f, c, adm_seen[f][c]);
        adm_total += adm_seen[f][c];
      end
      if (adm_total == 0) $display("  FIC %0d %-22s %10d", f, "ADM_DROP", 0);
      for (int l = 0; l < Links; l++) begin
        apb_read(f, RegCrcDrop + 16'(4 * l), value);
        if (value != 0 || u_fabric.corrupt_sent[f][l] != 0)
          check_count(f, $sformatf("CRC_DROP[%0d]", l), value, u_fabric.corrupt_sent[f][l], u_fabric.corrupt_sent[f][l]);
      end
      apb_read(f, RegMemWrErr, value);
      check_count(f, "MEM_WR_ERR", value, mem_errors(f, 0), mem_errors(f, 0));
      apb_read(f, RegMemRdErr, value);
      check_count(f, "MEM_RD_ERR", value, mem_errors(f, 1), mem_errors(f, 1));
      apb_read(f, RegTimeoutCells, value);
      if (drained && holes_exact) check_count(f, "RESEQ_TIMEOUT_CELLS", value, lost_data, lost_data);
      else $display("  FIC %0d %-22s %10d  (model lost %0d data cells toward it)", f, "RESEQ_TIMEOUT_CELLS", value, lost_data);
      apb_read(f, RegDiscardPkts, value);
      // Every removed packet whose delimiter arrived is known to the model,
      // so the count has one value without a reset
      if (drained && exact) begin
        if (fl_model_count(f, CntRemovedMaybe, 0) != 0)
          fl_tb_cfg::fail($sformatf("FIC %0d: the model left %0d removed packets uncertain without a reset", f,
                                    fl_model_count(f, CntRemovedMaybe, 0)));
        check_count(f, "RESEQ_DISCARD_PACKETS", value, fl_model_count(f, CntRemoved, 0), fl_model_count(f, CntRemoved, 0));
      end else $display("  FIC %0d %-22s %10d", f, "RESEQ_DISCARD_PACKETS", value);
      apb_read(f, RegWindowDrop, value);
      if (exact && fl_tb_cfg::test != "link_down") check_count(f, "RESEQ_WINDOW_DROP", value, 0, 0);
      else $display("  FIC %0d %-22s %10d", f, "RESEQ_WINDOW_DROP", value);
      apb_read(f, RegUnreachDrop, value);
      $display("  FIC %0d %-22s %10d", f, "UNREACH_DROP", value);
      apb_read(f, RegEntryDrop, value);
      $display("  FIC %0d %-22s %10d", f, "ENTRY_DROP", value);
      if (drained) begin
        for (int p = 0; p < Ports; p++) begin
          logic [31:0] bytes;
          apb_read(f, RegTxPackets + 16'(4 * p), value);
          apb_read(f, RegTxBytes + 16'(4 * p), bytes);
          if (value != sink_packets(f, p) || bytes != 32'(sink_bytes(f, p)))
            fl_tb_cfg::fail($sformatf("FIC %0d TX_PACKETS/TX_BYTES[%0d] %0d/%0d, sink saw %0d/%0d", f, p, value,
                                      bytes, sink_packets(f, p), sink_bytes(f, p)));
        end
      end
      apb_read(f, RegPeakReseq, value);
      $display("  FIC %0d %-22s %10d cells", f, "PEAK_RESEQ", value);
      apb_read(f, RegPeakEgq, value);
      $display("  FIC %0d %-22s %10d pages (%0.1f%%)", f, "PEAK_EGQ", value, 100.0 * real'(value) / EgqPages);
      if (fl_tb_cfg::test == "incast" && f == 0 && value >= EgqPages * 3 / 4)
        fl_tb_cfg::fail($sformatf("egress occupancy %0d pages reaches 75%% of the buffer", value));
      apb_read(f, RegPeakAdm, value);
      $display("  FIC %0d %-22s %10d pages", f, "PEAK_ADM", value);
      if (fl_tb_cfg::irq_trials > 0 && drained && exact) check_regs(f);
    end
  endtask

  // Counters per class and cell, and the interrupt status each event sets
  task automatic check_regs(int f);
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] enable;
    logic [31:0] expect_status = '0;
    int          crc_sent = 0;
    int          adm_total = 0;
    longint      sum;

    apb_read(f, RegRxPackets, value);
    check_count(f, "RX_PACKETS", value, fl_tb_cfg::line_packets[f], fl_tb_cfg::line_packets[f]);
    for (int c = 0; c < 8; c++) begin
      apb_read(f, RegTxClassPkts + 16'(4 * c), value);
      if (fl_tb_cfg::class_out[f][c] != fl_model_count(f, CntDeliveredCls, c))
        fl_tb_cfg::fail($sformatf("FIC %0d: sink and model disagree on class %0d deliveries", f, c));
      check_count(f, $sformatf("TX_CLASS_PACKETS[%0d]", c), value, fl_tb_cfg::class_out[f][c], fl_tb_cfg::class_out[f][c]);
    end

    // Data cells are drained; a control cell may be on its way over each link
    apb_read(f, RegDataCellsTx, value);
    check_count(f, "DATA_CELLS_TX", value, u_fabric.data_cells_from[f], u_fabric.data_cells_from[f]);
    apb_read(f, RegCtrlCellsTx, value);
    check_count(f, "CTRL_CELLS_TX", value, u_fabric.ctrl_cells_from[f], u_fabric.ctrl_cells_from[f] + Links);
    apb_read(f, RegCreditCellsTx, status);
    check_count(f, "CREDIT_CELLS_TX", status, 0, value);

    // Every packet started is malformed, refused or admitted
    for (int c = 0; c < 8; c++) adm_total += adm_seen[f][c];
    apb_read(f, RegAdmAdmit, value);
    check_count(f, "ADM_ADMIT", value, fl_tb_cfg::line_packets[f] - fl_model_count(f, CntRunts, 0) - adm_total,
                fl_tb_cfg::line_packets[f] - fl_model_count(f, CntRunts, 0) - adm_total);

    // Every data cell toward this card was sent against its grants
    // (a VOQ may send one cell past its credit)
    sum = 0;
    for (int c = 0; c < 8; c++) begin
      apb_read(f, RegGrantCells + 16'(4 * c), value);
      sum += value;
    end
    check_count(f, "CREDIT_GRANT_CELLS sum", sum, u_fabric.data_cells_to[fl_tb_cfg::cards[f]] - 64 * fl_tb_cfg::fics,
                32'hFFFF_FFFF);

    for (int l = 0; l < Links; l++) crc_sent += u_fabric.corrupt_sent[f][l];
    expect_status[IrqAdmDrop]   = adm_total != 0;
    expect_status[IrqMalformed] = fl_model_count(f, CntRunts, 0) != 0;
    expect_status[IrqTruncated] = fl_model_count(f, CntOversize, 0) != 0;
    expect_status[IrqCrc]       = crc_sent != 0;
    apb_read(f, RegTimeoutCells, value);
    expect_status[IrqTimeout]   = value != 0;
    apb_read(f, RegWindowDrop, value);
    expect_status[IrqWindow]    = value != 0;
    expect_status[IrqMemWrErr]  = mem_errors(f, 0) != 0;
    expect_status[IrqMemRdErr]  = mem_errors(f, 1) != 0;
    apb_read(f, RegUnreachDrop, value);
    expect_status[IrqUnreach]   = value != 0;
    apb_read(f, RegEntryDrop, value);
    expect_status[IrqEntryDrop] = value != 0;
    sum = 0;
    for (int l = 0; l < Links; l++) begin
      apb_read(f, RegSyncLost + 16'(4 * l), value);
      sum += value;
    end
    expect_status[IrqSyncLost]  = sum != 0;
    apb_read(f, RegPeerDown, value);
    expect_status[IrqPeerDown]  = value != 0;
    apb_read(f, RegIrqStatus, status);
    apb_read(f, RegIrqEnable, enable);
    check_count(f, "IRQ_STATUS", status, expect_status, expect_status);
    if (irq[f] != ((status & enable) != 0))
      fl_tb_cfg::fail($sformatf("FIC %0d: irq %0d with IRQ_STATUS %h and IRQ_ENABLE %h", f, irq[f], status, enable));
  endtask

  // ==========================================================================
  // Hierarchical look-ups into the generated models
  // ==========================================================================

  longint sink_bits_a   [FICS][Ports];
  longint sink_src_a    [FICS][Ports][128];
  int     sink_packets_a[FICS][Ports];
  longint sink_bytes_a  [FICS][Ports];
  int     mem_err_a     [FICS][2];
  int     delivered_a   [FICS];
  int     runts_a       [FICS];
  bit     sink_open_a   [FICS];
  bit     source_open_a [FICS];

  // Sampled on the common clock, so the arrays have one driving clock
  for (genvar f = 0; f < FICS; f++) begin : g_peek
    always @(posedge clk) begin
      delivered_a[f] <= g_fic[f].u_sink.delivered;
      sink_open_a[f] <= g_fic[f].u_sink.pkt_open;
      source_open_a[f] <= g_fic[f].u_source.pkt_open;
      mem_err_a[f][0] <= g_fic[f].u_mem.wr_errors;
      mem_err_a[f][1] <= g_fic[f].u_mem.rd_errors;
      for (int p = 0; p < Ports; p++) begin
        sink_bits_a[f][p]    <= g_fic[f].u_sink.window_bits[p];
        sink_packets_a[f][p] <= g_fic[f].u_sink.tx_packets[p];
        sink_bytes_a[f][p]   <= g_fic[f].u_sink.tx_bytes[p];
      end
    end
    if (f == 0) begin : g_src
      always @(posedge clk)
        for (int p = 0; p < Ports; p++) for (int c = 0; c < 128; c++) sink_src_a[0][p][c] <= g_fic[0].u_sink.window_src[p][c];
    end
  end

  function automatic longint sink_bits(int f, int p);
    return sink_bits_a[f][p];
  endfunction

  function automatic longint sink_src(int f, int p, int card);
    return sink_src_a[f][p][card];
  endfunction

  function automatic int sink_packets(int f, int p);
    return sink_packets_a[f][p];
  endfunction

  function automatic longint sink_bytes(int f, int p);
    return sink_bytes_a[f][p];
  endfunction

  function automatic int mem_errors(int f, int kind);
    return mem_err_a[f][kind];
  endfunction

  // Nothing is left in flight once the fabric and the line transmit streams
  // are empty and the last hole has had time to be declared and its packets
  // removed. A hole no cell has passed yet is given a lifetime and a refresh
  // interval for a control cell to name it.
  function automatic bit settled();
    longint hold = fl_tb_cfg::hole_timeout + RemovalSlack;
    longint unnamed = u_fabric.unnamed_since();
    if (u_fabric.data_in_flight() != 0) return 1'b0;
    for (int f = 0; f < fl_tb_cfg::fics; f++) if (sink_open_a[f]) return 1'b0;
    if (fl_tb_cfg::now < u_fabric.last_data_out + hold || fl_tb_cfg::now < u_fabric.last_visible + hold) return 1'b0;
    if (unnamed >= 0 && fl_tb_cfg::now < unnamed + lifetime_cycles() + refresh_cycles() + hold) return 1'b0;
    return 1'b1;
  endfunction

  // The model may count packets no cell carried as admission drops only up
  // to the design's own ADM_DROP counts
  task automatic tell_admission();
    logic [31:0] value;
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      if (f == fl_tb_cfg::reset_fic) continue;
      for (int c = 0; c < 8; c++) begin
        apb_read(f, RegAdmDrop + 16'(4 * c), value);
        fl_model_set_adm(f, c, value);
      end
    end
  endtask

  // Runs without a drain read the admission counters once the last packet
  // started has left the line and been decided
  task automatic wait_line_idle();
    bit busy = 1'b1;
    while (busy) begin
      @(negedge clk);
      busy = 1'b0;
      for (int f = 0; f < fl_tb_cfg::fics; f++) if (source_open_a[f] || line_rx_valid[f]) busy = 1'b1;
    end
    repeat (64) @(negedge clk);
  endtask

  function automatic int total_delivered();
    int sum = 0;
    for (int f = 0; f < fl_tb_cfg::fics; f++) sum += delivered_a[f];
    return sum;
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================

  task automatic program_fic(int f);
    for (int p = 0; p < Ports; p++) apb_write(f, RegPortRate + 16'(4 * p), fl_tb_cfg::port_rate);
    apb_write(f, RegCellLifetime, lifetime_cycles());
    apb_write(f, RegHoleTimeout, fl_tb_cfg::hole_timeout);
    if (fl_tb_cfg::adm_limit >= 0) begin
      for (int c = 0; c < 8; c++) adm_announce(f, SetVoqLimit, c, fl_tb_cfg::adm_limit);
      adm_settle();
      for (int c = 0; c < 8; c++) adm_apply(f, SetVoqLimit, c, fl_tb_cfg::adm_limit);
    end
    if (fl_tb_cfg::ctrl_wait >= 0) apb_write(f, RegCtrlWait, fl_tb_cfg::ctrl_wait);
    if (fl_tb_cfg::active_limit >= 0 && f == fl_tb_cfg::fixed_dst) apb_write(f, RegActiveLimit, fl_tb_cfg::active_limit);
    apb_write(f, RegRefresh, refresh_cycles());
    if (fl_tb_cfg::irq_trials > 0) apb_write(f, RegIrqEnable, IrqAll);
  endtask

  // ==========================================================================
  // Admission settings
  // ==========================================================================

  // The model hears of an admission setting before it is written, and holds
  // either value possible for packets that start from then until 32 cycles
  // after the write
  localparam int AdmSettle = 32;

  function automatic void adm_announce(int f, int what, int index, int value);
    fl_model_set_limit(f, what, index, value, fl_tb_cfg::now);
  endfunction

  task automatic adm_settle();
    repeat (AdmSettle) @(negedge clk);
  endtask

  function automatic logic [15:0] adm_register(int what, int index);
    case (what)
      SetVoqLimit:  return RegAdmVoqLimit + 16'(4 * index);
      SetPoolLimit: return RegAdmPoolLimit + 16'(4 * index);
      SetReserve:   return RegAdmReserve;
      default:      return RegSealWait;
    endcase
  endfunction

  // The write itself; the model is told once it has been made
  task automatic adm_apply(int f, int what, int index, int value);
    apb_write(f, adm_register(what, index), value);
    fl_model_set_limit(f, what + SetWritten, index, value, fl_tb_cfg::now);
  endtask

  // The fabric drops a cell older than its own lifetime, and the FIC is
  // told a lifetime 1,000 cycles longer. Both are far below the reset
  // values, and the bring-up bound scales with them.
  function automatic int lifetime_cycles();
    return fl_tb_cfg::lifetime + 1000;
  endfunction

  // The interval in force, the later one once it is written
  function automatic int refresh_cycles();
    return refresh_moved ? fl_tb_cfg::refresh_after : fl_tb_cfg::refresh;
  endfunction

  function automatic bit every_pair_delivered();
    for (int g = 0; g < fl_tb_cfg::fics; g++)
      for (int f = 0; f < fl_tb_cfg::fics; f++) if (fl_tb_cfg::first_at[g][fl_tb_cfg::cards[f]] < 0) return 1'b0;
    return 1'b1;
  endfunction

  // The run's own REFRESH_INTERVAL, once the bring-up at the first one is over
  task automatic move_refresh();
    for (int f = 0; f < fl_tb_cfg::fics; f++) apb_write(f, RegRefresh, fl_tb_cfg::refresh_after);
    refresh_moved = 1'b1;
    $display("[%0d] REFRESH_INTERVAL set to %0d", fl_tb_cfg::now, fl_tb_cfg::refresh_after);
  endtask

  task automatic first_access(int f);
    logic [31:0] value;
    // setup phase sampled at the fourth edge after reset
    @(negedge clk);
    psel[f]    = 1'b1;
    penable[f] = 1'b0;
    pwrite[f]  = 1'b0;
    paddr[f]   = RegId;
    @(negedge clk);
    penable[f] = 1'b1;
    repeat (ApbTimeout) begin
      if (pready[f]) break;
      @(negedge clk);
    end
    value = prdata[f];
    if (!pready[f]) fl_tb_cfg::fail($sformatf("FIC %0d: first APB access after reset never completed", f));
    else if (value != IdValue) fl_tb_cfg::fail($sformatf("FIC %0d: ID reads %h in the first access after reset", f, value));
    @(negedge clk);
    psel[f]    = 1'b0;
    penable[f] = 1'b0;
  endtask

  int cov_reset_busy = 0;

  fl_tb_cover_event #(.NAME("reset_mid_traffic")) u_cov_reset (.clk(clk), .count(cov_reset_busy));

  task automatic reset_one(int f, int cycles);
    $display("[%0d] resetting FIC %0d for %0d cycles", fl_tb_cfg::now, f, cycles);
    if (u_fabric.data_in_flight() > 0 || source_open_a[f]) cov_reset_busy++;
    @(negedge clk);
    fic_rst_n[f] = 1'b0;
    fl_model_reset_fic(f, fl_tb_cfg::now);

    // an APB read is held open through the reset and must not complete
    psel[f]    = 1'b1;
    penable[f] = 1'b0;
    pwrite[f]  = 1'b0;
    paddr[f]   = RegId;
    @(negedge clk);
    penable[f] = 1'b1;
    repeat (cycles - 1) @(negedge clk);
    psel[f]    = 1'b0;
    penable[f] = 1'b0;
    fic_rst_n[f] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    first_access(f);
    program_fic(f);
  endtask

  initial begin
    logic [31:0] value;
    bit          drained;

    // Runs start from random state, so the clock enables and the shared
    // tallies are cleared before anything reads them
    for (int f = 0; f < FICS; f++) begin
      fic_on[f]                  = 1'b0;
      fic_rst_n[f]               = 1'b1;
      fl_tb_cfg::words_in[f]     = 0;
      fl_tb_cfg::words_out[f]    = 0;
      fl_tb_cfg::line_packets[f] = 0;
      for (int g = 0; g < FICS; g++) fl_tb_cfg::offer_wait[f][g] = -1;
      for (int c = 0; c < 8; c++) begin
        fl_tb_cfg::class_out[f][c] = 0;
        adm_seen[f][c]             = 0;
      end
      psel[f]      = 1'b0;
      penable[f]   = 1'b0;
      pwrite[f]    = 1'b0;
      paddr[f]     = '0;
      pwdata[f]    = '0;
      pstrb[f]     = '0;
      pprot[f]     = '0;
    end

    // Only the FICs in use see their reset fall. The others keep rst_n high
    // and their clock low, so their testbench models never run.
    read_plusargs();
    #1;
    for (int f = 0; f < fl_tb_cfg::fics && f < FICS; f++) fic_rst_n[f] = 1'b0;

    offer_mode = fl_tb_cfg::reset_offer != 0;
    for (int f = 0; f < FICS; f++) for (int c = 0; c < 128; c++) fl_tb_cfg::first_at[f][c] = -1;
    void'($urandom(fl_tb_cfg::seed));
    process::self().srandom(fl_tb_cfg::seed);
    if (fl_tb_cfg::fics < 1 || fl_tb_cfg::fics > FICS) begin
      $display("FAIL: +fics=%0d, this build holds 1 to %0d FICs", fl_tb_cfg::fics, FICS);
      fl_tb_exit(1);
    end
    for (int f = 0; f < fl_tb_cfg::fics; f++) fic_on[f] = 1'b1;
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      fl_tb_cfg::cards[f] = fl_tb_cfg::spread_cards != 0 ? (f * 127 / (fl_tb_cfg::fics > 1 ? fl_tb_cfg::fics - 1 : 1)) : f;
      card_id[f] = card_t'(fl_tb_cfg::cards[f]);
    end
    if (fl_tb_cfg::test == "strict_wait") begin
      fl_tb_strict::source   = fl_tb_cfg::fics - 1;
      fl_tb_strict::start_at = fl_tb_cfg::at;
    end
    if (fl_tb_cfg::test == "reach" && fl_tb_cfg::reach_card < fl_tb_cfg::fics) fl_tb_cfg::reach_card = fl_tb_cfg::cards[fl_tb_cfg::reach_card];
    fl_tb_removal::start();
    // Removal is not timed while a card is cut off with holes open toward it
    fl_tb_removal::enabled = fl_tb_cfg::reset_fic < 0 && fl_tb_cfg::test != "removed_card";
    fl_tb_removal::trace = $test$plusargs("trace_removal");
    fl_model_set_limit(0, SetPages, 0, FL_CFG.ext_pages, 0);
    fl_model_init(fl_tb_cfg::fics, 8000);
    for (int f = 0; f < fl_tb_cfg::fics; f++) fl_model_set_card(f, fl_tb_cfg::cards[f]);
    u_fabric.setup();
    if (fl_tb_cfg::test == "place_stall") stall_setup();
    u_fabric.restart_window = 2 * lifetime_cycles() + refresh_cycles();
    fl_tb_cfg::window_start = fl_tb_cfg::warmup;
    fl_tb_cfg::window_end   = fl_tb_cfg::cycles;
    $display("test %s seed %0d fics %0d load %0.3f sizes %0d:%0d (%0d listed) cycles %0d warmup %0d",
             fl_tb_cfg::test, fl_tb_cfg::seed, fl_tb_cfg::fics, fl_tb_cfg::load, fl_tb_cfg::size_min, fl_tb_cfg::size_max,
             fl_tb_cfg::size_list.size(), fl_tb_cfg::cycles, fl_tb_cfg::warmup);

    // reset, then an access in the first cycle out of it
    repeat (10) @(negedge clk);
    released_at = fl_tb_cfg::now;
    rst_n = 1'b1;
    for (int f = 0; f < fl_tb_cfg::fics; f++) fic_rst_n[f] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    first_access(0);
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      apb_read(f, RegCard, value);
      if (value != 32'(fl_tb_cfg::cards[f])) fl_tb_cfg::fail($sformatf("FIC %0d: CARD reads %0d", f, value));
      apb_access(f, 1'b0, 16'h0FFC, '0, value, 1'b1);
      program_fic(f);
    end
    if (fl_tb_cfg::pair_fcc >= 0) fork
      watch_pair();
    join_none
    if (fl_tb_cfg::test == "hole_pair") begin
      u_fabric.run_len = 2;
      run_wants = '{1, 2, 1, 2};
      fork
        watch_runs();
      join_none
    end
    if (fl_tb_cfg::test == "hole_run") begin
      u_fabric.run_len = 3;
      run_wants = '{0, 0, 0};
      fork
        watch_runs();
      join_none
    end
    if (fl_tb_cfg::adm_sweep != 0) fork
      admission_sweep();
    join_none
    if (fl_tb_cfg::test == "strict_wait") strict_setup();
    if (fl_tb_cfg::test == "late_grant_down") fork
      late_grant_down();
    join_none
    if (fl_tb_cfg::test == "late_grant_restart" || fl_tb_cfg::test == "late_grant_reset") late_grant_reset();
    if (fl_tb_cfg::test == "peer_restart") fork
      peer_restarts();
    join_none
    if (fl_tb_cfg::test == "removed_card") fork
      removed_card();
    join_none
    if (fl_tb_cfg::test == "place_stall") fork
      place_stall();
    join_none

    // traffic
    while (fl_tb_cfg::now < fl_tb_cfg::cycles) begin
      @(negedge clk);
      if (fl_tb_cfg::test == "voq_deep" && fl_tb_cfg::now % 1000 == 0 && deep_enough()) break;
      if (wrap_passed()) break;
      if (restarts_ended()) break;
      if (fl_tb_cfg::now == fl_tb_cfg::warmup && fl_tb_cfg::warmup > 0)
        for (int f = 0; f < fl_tb_cfg::fics; f++) begin
          apb_write(f, RegPeakReseq, 0);
          apb_write(f, RegPeakEgq, 0);
          apb_write(f, RegPeakAdm, 0);
        end
      if (fl_tb_cfg::reset_fic >= 0 && fl_tb_cfg::now == fl_tb_cfg::at) reset_one(fl_tb_cfg::reset_fic, 16);
      if (fl_tb_cfg::refresh_after >= 0 && !refresh_moved && every_pair_delivered()) move_refresh();
      if (backlog_due()) sample_backlog();
    end
    fl_tb_cfg::sources_stop = 1;
    fl_tb_cfg::cell_corrupt = 0.0;
    $display("[%0d] sources stopped, %0d packets delivered", fl_tb_cfg::now, total_delivered());
    if (fl_tb_cfg::test == "voq_deep") release_port();
    else if (fl_tb_cfg::hold_port >= 0) fl_tb_cfg::hold_release = 1;

    // drain until every packet is delivered or explained
    drained = 1'b0;
    while (fl_tb_cfg::drained_end != 0 && fl_tb_cfg::now < fl_tb_cfg::cycles + fl_tb_cfg::drain) begin
      repeat (DrainStep) @(negedge clk);
      if (!settled()) continue;
      if (fl_model_outstanding() != 0) tell_admission();
      if (fl_model_outstanding() == 0) begin
        drained = 1'b1;
        break;
      end
    end
    if (fl_tb_cfg::drained_end == 0) wait_line_idle();
    if (fl_tb_cfg::drained_end != 0 && !drained) begin
      // packets whose last cells were lost may only be explained by counters
      drained = 1'b1;
      $display("[%0d] drain ended with %0d packets outstanding", fl_tb_cfg::now, fl_model_outstanding());
    end
    $display("[%0d] drained, last data cell out at %0d, last hole visible at %0d", fl_tb_cfg::now,
             u_fabric.last_data_out, u_fabric.last_visible);
    fl_model_flush();

    report(drained);
    check_egress(drained && fl_model_outstanding() == 0);
    if (u_fabric.run_len > 0) check_runs();
    void'(fl_model_finish(drained));
    check_admission();
    if (fl_tb_cfg::adm_sweep != 0) check_sweep();
    if (fl_tb_cfg::irq_trials > 0) irq_sweep(fl_tb_cfg::fics - 1);
    if (fl_tb_cfg::bringup_check != 0) check_bringup();
    if (u_fabric.late_form >= 0) check_late();
    if (fl_tb_cfg::test == "peer_restart") check_restarts();
    if (fl_tb_cfg::test == "wrap_hole") check_wrap();
    if (fl_tb_cfg::test == "strict_wait") check_strict();
    if (fl_tb_cfg::test == "removed_card") check_removed();
    if (backlog_every > 0) check_backlog();
    if (fl_model_errors() > 0) fl_tb_cfg::fail($sformatf("scoreboard: %s", fl_model_first_error()));
    fl_tb_cover::report();
    $display("Scoreboard: %0d packets delivered, %0d removed (%0d more ambiguous), %0d pending at the end",
             total_delivered(), sum_count(CntRemoved), sum_count(CntRemovedAmbig), sum_count(CntPending));
    if (fl_tb_cfg::failed != 0) begin
      fl_tb_cfg::report_fail();
      fl_tb_exit(1);
    end
    if (total_delivered() == 0) begin
      $display("FAIL: no packet was delivered");
      fl_tb_exit(1);
    end
    passed = 1'b1;
    $finish;
  end

  // The verdict goes out after the simulator's own finish message
  final if (passed) $display("PASS");

  // Admission drops: the packets the model found certain to be dropped and
  // the uncertain ones no cell carried, plus at most the uncertain ones
  // whose fate stays open. A class the model was certain of is exact.
  task automatic check_admission();
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      if (f == fl_tb_cfg::reset_fic) continue;
      for (int c = 0; c < 8; c++) begin
        int low  = fl_model_count(f, CntAdmDefinite, c);
        int high = low + fl_model_count(f, CntAdmAmbiguous, c);
        if (adm_seen[f][c] != 0 || high != 0) check_count(f, $sformatf("ADM_DROP[%0d]", c), adm_seen[f][c], low, high);
      end
    end
  endtask

  function automatic int adm_drops(int f, int c);
    return adm_seen[f][c];
  endfunction

  function automatic int sum_count(int what);
    int sum = 0;
    for (int f = 0; f < fl_tb_cfg::fics; f++) sum += fl_model_count(f, what, -1);
    return sum;
  endfunction

  // ==========================================================================
  // Egress checks: open pages, sequence numbers, removal time
  // ==========================================================================

  task automatic check_egress(bit complete);
    logic [31:0] value;

    $display("Pages of open packets per egress port, peak (budget %0d a port, %0d in all):", OpenPagesPort, OpenPagesAll);
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      string line = $sformatf("  FIC %0d", f);
      // a reset clears the buffer but leaves the model's packets open
      if (f == fl_tb_cfg::reset_fic) begin
        $display("  FIC %0d not checked (reset under traffic)", f);
        continue;
      end
      for (int p = 0; p < Ports; p++) begin
        int peak = fl_model_open_peak(f, p);
        line = {line, $sformatf("  p%0d %4d", p, peak)};
        if (peak > OpenPagesPort)
          fl_tb_cfg::fail($sformatf("FIC %0d port %0d: open packets held %0d pages", f, p, peak));
      end
      $display("%s  all %5d", line, fl_model_open_peak(f, -1));
      if (fl_model_open_peak(f, -1) > OpenPagesAll)
        fl_tb_cfg::fail($sformatf("FIC %0d: open packets held %0d pages", f, fl_model_open_peak(f, -1)));
    end

    // Numbers no plane saw are the cells discarded as unreachable
    if (complete) u_fabric.numbers_close();
    if (complete) $display("Sequence numbers given to cells no plane took:");
    else $display("Sequence numbers given to cells no plane took (run not drained, so only those passed):");
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      int missing = u_fabric.numbers_missing_from(f);
      if (!u_fabric.numbers_checked(f)) begin
        $display("  FIC %0d not checked (a reset or a card taken down ended a session)", f);
        continue;
      end
      apb_read(f, RegUnreachDrop, value);
      $display("  FIC %0d %10d  UNREACH_DROP %0d", f, missing, value);
      // A card taken down restarts its numbers, so no plane shows the last
      // numbers it gave before that
      if (complete && fl_tb_cfg::test != "removed_card" ? missing != value : missing > value)
        fl_tb_cfg::fail($sformatf("FIC %0d gave %0d sequence numbers to cells no plane took, UNREACH_DROP %0d", f,
                                  missing, value));
    end

    fl_tb_removal::report();
  endtask

  // ==========================================================================
  // Deep VOQ: one port held until its VOQ passes 32,767 pages
  // ==========================================================================

  // Words queued beyond what the held port's egress share and the cells in
  // flight can hold, so the VOQ itself is past 32,767 pages
  localparam longint DeepWords = longint'(32768 + 1024 + 256) * 30;

  function automatic bit deep_enough();
    return fl_tb_cfg::words_in[0] - fl_tb_cfg::words_out[0] >= DeepWords;
  endfunction

  task automatic release_port();
    logic [31:0] value;
    if (!deep_enough())
      fl_tb_cfg::fail($sformatf("the held VOQ reached only %0d words by cycle %0d",
                                fl_tb_cfg::words_in[0] - fl_tb_cfg::words_out[0], fl_tb_cfg::now));
    apb_read(0, RegPeakAdm, value);
    $display("[%0d] releasing port %0d with %0d words queued, PEAK_ADM %0d pages", fl_tb_cfg::now,
             fl_tb_cfg::hold_port, fl_tb_cfg::words_in[0] - fl_tb_cfg::words_out[0], value);
    if (value < 32768) fl_tb_cfg::fail($sformatf("PEAK_ADM is %0d pages, the VOQ never passed 32,767", value));
    for (int c = 0; c < 8; c++) begin
      apb_read(0, RegAdmDrop + 16'(4 * c), value);
      if (value != 0) fl_tb_cfg::fail($sformatf("ADM_DROP[%0d] is %0d with the VOQ limit raised", c, value));
    end
    fl_tb_cfg::hold_release = 1;
  endtask

  // ==========================================================================
  // Admission sweep: one port held while the limits move
  // ==========================================================================

  // Bring-up ends near cycle 20,000, so steps 0 to 3 run while no VOQ has
  // credit and steps 4 and 5 once the held port's buffer has filled. A long
  // seal wait keeps every partial tail page open under the sweep.
  localparam int SweepSteps = 6;
  localparam longint SweepAt[SweepSteps] = '{0, 8000, 13000, 17000, 26000, 33000};
  localparam int SweepVoqBase[SweepSteps] = '{10, 40, 40, 80, 120, 40};
  localparam int SweepVoqStep[SweepSteps] = '{14, 14, 14, 14, 14, 0};
  localparam int SweepPool2[SweepSteps] = '{-1, 30, 30, -1, -1, -1};
  localparam int SweepReserveGap[SweepSteps] = '{-1, -1, 600, -1, -1, -1};
  localparam int SweepSealWait = 65535;

  task automatic admission_sweep();
    int ext = int'(FL_CFG.ext_pages);
    for (int step = 0; step < SweepSteps; step++) begin
      int voq[8];
      int pool[8];
      int reserve = SweepReserveGap[step] < 0 ? AdmReserveReset : ext - SweepReserveGap[step];
      while (fl_tb_cfg::now < SweepAt[step]) @(negedge clk);
      for (int c = 0; c < 8; c++) begin
        voq[c]  = SweepVoqBase[step] + SweepVoqStep[step] * c;
        pool[c] = c % 2 == 1 ? voq[c] * 3 / 2 : ext;
      end
      if (SweepPool2[step] >= 0) pool[2] = SweepPool2[step];
      $display("[%0d] admission sweep step %0d: VOQ limits %0d + %0d per class, reserve %0d", fl_tb_cfg::now, step,
               SweepVoqBase[step], SweepVoqStep[step], reserve);

      for (int f = 0; f < fl_tb_cfg::fics; f++) begin
        if (step == 0) adm_announce(f, SetSealWait, 0, SweepSealWait);
        for (int c = 0; c < 8; c++) begin
          adm_announce(f, SetVoqLimit, c, voq[c]);
          adm_announce(f, SetPoolLimit, c, pool[c]);
        end
        adm_announce(f, SetReserve, 0, reserve);
      end
      adm_settle();
      for (int f = 0; f < fl_tb_cfg::fics; f++) begin
        if (step == 0) adm_apply(f, SetSealWait, 0, SweepSealWait);
        for (int c = 0; c < 8; c++) begin
          adm_apply(f, SetVoqLimit, c, voq[c]);
          adm_apply(f, SetPoolLimit, c, pool[c]);
        end
        adm_apply(f, SetReserve, 0, reserve);
      end
    end
  endtask

  // Every reason must have dropped packets the model was certain of
  task automatic check_sweep();
    string names[3] = '{"VOQ limit", "class pool", "reserve"};
    int    reason[3] = '{0, 0, 0};
    $display("Admission sweep per FIC (model):");
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      $display("  FIC %0d  offered %6d  dropped for certain %6d (VOQ %0d, pool %0d, reserve %0d)  uncertain %0d", f,
               fl_model_count(f, CntOffered, -1), fl_model_count(f, CntAdmCertain, -1),
               fl_model_count(f, CntAdmReason, 0), fl_model_count(f, CntAdmReason, 1),
               fl_model_count(f, CntAdmReason, 2), fl_model_count(f, CntAdmMaybe, -1));
      for (int r = 0; r < 3; r++) reason[r] += fl_model_count(f, CntAdmReason, r);
    end
    for (int r = 0; r < 3; r++)
      if (reason[r] == 0) fl_tb_cfg::fail($sformatf("the sweep made no drop certain by the %s", names[r]));
  endtask

  // ==========================================================================
  // Two lost cells in a row: removal deadline of the first flow's packet
  // ==========================================================================

  task automatic watch_pair();
    logic [31:0] value;
    longint      deadline;
    longint      done_at = -1;
    int          expect_low;
    int          expect_high;
    while (u_fabric.pair_visible < 0 && fl_tb_cfg::now < fl_tb_cfg::cycles) @(negedge clk);
    if (u_fabric.pair_visible < 0 || u_fabric.pair_next_time < 0) begin
      fl_tb_cfg::fail($sformatf("two consecutive cells were not lost (first %0d, next %0d, visible %0d)",
                                u_fabric.pair_drop_time, u_fabric.pair_next_time, u_fabric.pair_visible));
      fl_tb_cfg::pair_done = fl_tb_cfg::now;
      return;
    end
    if (u_fabric.pair_next_port == u_fabric.pair_port && u_fabric.pair_next_cls == u_fabric.pair_cls)
      fl_tb_cfg::fail("the second lost cell belongs to the first flow");

    // one more cycle for each open packet of the source, here at most two
    deadline = u_fabric.pair_visible + fl_tb_cfg::hole_timeout + 32 + 2;
    $display("[%0d] hole at seq %0d visible at %0d, removal due by %0d", fl_tb_cfg::now, u_fabric.pair_seq,
             u_fabric.pair_visible, deadline);

    // the first read sampled after the deadline must show the removal
    while (done_at < 0) begin
      apb_read(1, RegDiscardPkts, value);
      if (fl_tb_cfg::now > deadline) done_at = fl_tb_cfg::now;
    end
    expect_low  = fl_model_count(1, CntRemoved, 0);
    expect_high = expect_low;
    $display("[%0d] RESEQ_DISCARD_PACKETS %0d at the deadline, model %0d to %0d (%0d removed unseen)", done_at, value,
             expect_low, expect_high, fl_model_count(1, CntRemovedUnseen, 0));
    if (expect_low < 1) fl_tb_cfg::fail("the model removed no packet of the first flow");
    if (value < expect_low || value > expect_high)
      fl_tb_cfg::fail($sformatf("RESEQ_DISCARD_PACKETS %0d by cycle %0d, model %0d to %0d", value, done_at,
                                expect_low, expect_high));
    fl_tb_cfg::pair_done = fl_tb_cfg::now;
  endtask

  // ==========================================================================
  // Runs of lost cells beside an open flow
  // ==========================================================================

  // One run at a time, each once the last is resolved. The discard count is
  // read until the removal deadline of the run has passed, and must then
  // equal the model's. A run of three or more may be named by a control cell,
  // and then either outcome is right until the packets arrive or not.
  task automatic watch_runs();
    logic [31:0] value;
    longint      next_at = 24000;
    for (int e = 0; e < run_wants.size(); e++) begin
      longint deadline;
      longint done_at = -1;
      int     expect_count;
      bit     either = 1'b0;
      while (fl_tb_cfg::now < next_at) @(negedge clk);
      u_fabric.run_want  = run_wants[e];
      u_fabric.run_armed = 1'b1;
      while (u_fabric.run_made <= e && fl_tb_cfg::now < fl_tb_cfg::cycles - 6000) @(negedge clk);
      if (u_fabric.run_made <= e) begin
        u_fabric.run_armed = 1'b0;
        fl_tb_cfg::fail($sformatf("run %0d of %0d lost cells (flows %s) found no other flow open", e, u_fabric.run_len,
                                  run_wants[e] == 1 ? "different" : run_wants[e] == 2 ? "the same" : "any"));
        break;
      end
      while (u_fabric.run_visible < 0 && fl_tb_cfg::now < u_fabric.run_time + 20000) @(negedge clk);
      if (u_fabric.run_visible < 0) begin
        fl_tb_cfg::fail($sformatf("run %0d at seq %0d never became visible", e, u_fabric.run_first));
        break;
      end

      // one more cycle a number of the run and a flow of the source
      deadline = u_fabric.run_visible + fl_tb_cfg::hole_timeout + 32;
      if (u_fabric.run_len > 2) deadline += u_fabric.run_len + 8;
      while (done_at < 0) begin
        apb_read(1, RegDiscardPkts, value);
        if (fl_tb_cfg::now > deadline) done_at = fl_tb_cfg::now;
      end
      expect_count = fl_model_count(1, CntRemoved, 0);
      for (int i = 0; fl_model_watch(i) >= 0; i++) if (fl_model_watch(i) >> 48 != 0) either = 1'b1;
      $display("[%0d] run %0d at seq %0d visible at %0d: RESEQ_DISCARD_PACKETS %0d by the deadline %0d, model %0d",
               done_at, e, u_fabric.run_first, u_fabric.run_visible, value, deadline, expect_count);
      if (either) $display("  a control cell may have named the first hole, so the count is checked after the drain");
      else if (value != expect_count)
        fl_tb_cfg::fail($sformatf("run %0d at seq %0d: RESEQ_DISCARD_PACKETS %0d by cycle %0d, model %0d", e,
                                  u_fabric.run_first, value, done_at, expect_count));
      next_at = fl_tb_cfg::now + 1000;
    end
    fl_tb_cfg::pair_done = fl_tb_cfg::now;
  endtask

  // The packets open in other flows across each run: kept across a run of
  // two, removed by a run of three that no control cell names
  task automatic check_runs();
    int watched = 0;
    $display("Packets open in other flows across the runs (port, class, packet, fate):");
    for (int i = 0; fl_model_watch(i) >= 0; i++) begin
      longint w         = fl_model_watch(i);
      int     flow      = int'(w >> 40) & 63;
      int     fate      = int'(w >> 32) & 255;
      bit     either    = w[48];
      bit     delivered = fate == FateDelivered;
      watched++;
      $display("  (%0d, %0d) packet %0d %s%s", flow / 8, flow % 8, int'(w[31:0]), delivered ? "delivered" : "removed",
               either ? ", either allowed" : "");
      if (u_fabric.run_len == 2 && !delivered)
        fl_tb_cfg::fail($sformatf("packet %0d of flow (%0d, %0d), open across two lost cells of other flows, was removed",
                                  int'(w[31:0]), flow / 8, flow % 8));
      if (u_fabric.run_len > 2 && delivered && !either)
        fl_tb_cfg::fail($sformatf("packet %0d of flow (%0d, %0d), open across three lost cells, was delivered",
                                  int'(w[31:0]), flow / 8, flow % 8));
    end
    if (watched == 0) fl_tb_cfg::fail("no packet was open in another flow across a run");
    $display("Removed packets per flow from card %0d to card %0d (model):", fl_tb_cfg::cards[0], fl_tb_cfg::cards[1]);
    fl_model_flow_report(fl_tb_cfg::cards[0], fl_tb_cfg::cards[1]);
  endtask

  // ==========================================================================
  // Hole across the sequence number wrap
  // ==========================================================================

  // Traffic stops a while after a cell of the new lap has passed the hole
  localparam int WrapTail = 4000;

  function automatic bit wrap_passed();
    return fl_tb_cfg::test == "wrap_hole" && u_fabric.cov_seq_wrap_hole > 0 && u_fabric.seq_drop_at >= 0 &&
           fl_tb_cfg::now > u_fabric.seq_drop_at + WrapTail;
  endfunction

  // The model checks every packet; here the hole must have been made, passed
  // within its timeout, and have removed no more than one cell can touch
  task automatic check_wrap();
    int removed = fl_model_count(0, CntRemoved, 0) + fl_model_count(0, CntRemovedUnseen, 0);
    $display("Hole at seq %0d: dropped at %0d, %0d packets removed (model), seq_wrap_hole hit %0d times",
             fl_tb_cfg::drop_seq, u_fabric.seq_drop_at, removed, u_fabric.cov_seq_wrap_hole);
    if (u_fabric.seq_drop_at < 0) fl_tb_cfg::fail($sformatf("no cell took sequence number %0d", fl_tb_cfg::drop_seq));
    else if (u_fabric.cov_seq_wrap_hole == 0) fl_tb_cfg::fail("no cell of the next lap passed the hole in its timeout");
    if (removed < 1 || removed > 5) fl_tb_cfg::fail($sformatf("the model removed %0d packets for one lost cell", removed));
  endtask

  // ==========================================================================
  // Interrupt status cleared in the cycle of a new event
  // ==========================================================================

  // A CRC error is put into an idle cell on link 0 and IRQ_STATUS is written
  // one to clear at a sweep of offsets around the cycle the error is counted.
  // Whatever the order, the event must show on irq at least once.
  task automatic irq_sweep(int f);
    logic [31:0] value;
    logic [31:0] crc_before;
    logic [31:0] crc_after;
    longint      start;
    longint      last_beat;
    longint      rise;
    int          latency = -1;
    int          write_cycles = 0;
    bit          issue_late = 1'b0;

    apb_write(f, RegIrqEnable, 32'(1) << IrqCrc);
    start = fl_tb_cfg::now;
    apb_write(f, RegIrqStatus, IrqAll);
    write_cycles = int'(fl_tb_cfg::now - start);

    for (int trial = 0; trial <= fl_tb_cfg::irq_trials; trial++) begin
      int offset = trial == 0 ? 0 : (trial - 1) % 9 - 4;
      bit seen = 1'b0;
      if (issue_late) break;
      apb_write(f, RegIrqStatus, IrqAll);
      apb_read(f, RegCrcDrop, crc_before);
      if (irq[f]) fl_tb_cfg::fail($sformatf("FIC %0d: irq high after IRQ_STATUS was cleared", f));
      // the marked cell goes out in eight back-to-back beats
      u_fabric.marked_start[f] = -1;
      u_fabric.corrupt_idle[0][f] = 1'b1;
      while (u_fabric.marked_start[f] < 0 && fl_tb_cfg::now < start + 100000) @(negedge clk);
      last_beat = u_fabric.marked_start[f] + 7;

      if (trial == 0) begin
        // calibration: the cycle irq rises after the cell's last beat
        rise = -1;
        repeat (400) begin
          @(negedge clk);
          if (irq[f] && rise < 0) rise = fl_tb_cfg::now;
        end
        if (rise < 0) begin
          fl_tb_cfg::fail($sformatf("FIC %0d: a CRC error never raised irq", f));
          return;
        end
        latency = int'(rise - last_beat);
        $display("[%0d] FIC %0d: irq rises %0d cycles after the last beat of a bad cell, a write takes %0d",
                 fl_tb_cfg::now, f, latency, write_cycles);
      end else begin
        longint issue = last_beat + latency + offset - write_cycles;
        if (issue < fl_tb_cfg::now) begin
          fl_tb_cfg::fail($sformatf("irq sweep: the clear for offset %0d would start in the past", offset));
          issue_late = 1'b1;
        end
        fork
          begin
            while (fl_tb_cfg::now < issue) @(negedge clk);
            apb_write(f, RegIrqStatus, 32'(1) << IrqCrc);
          end
          begin
            while (fl_tb_cfg::now < last_beat + latency + 40) begin
              @(negedge clk);
              if (irq[f]) seen = 1'b1;
            end
          end
        join
        if (u_fabric.marked_done[f] != last_beat)
          fl_tb_cfg::fail($sformatf("irq sweep: the marked cell ended at %0d, not %0d", u_fabric.marked_done[f],
                                    last_beat));
        if (!seen)
          fl_tb_cfg::fail($sformatf("FIC %0d: CRC event lost, W1C of IRQ_STATUS at offset %0d cleared it", f, offset));
      end
      apb_read(f, RegCrcDrop, crc_after);
      if (crc_after != crc_before + 1)
        fl_tb_cfg::fail($sformatf("FIC %0d: CRC_DROP[0] went from %0d to %0d for one bad cell", f, crc_before, crc_after));
    end
    $display("[%0d] FIC %0d: %0d clears of IRQ_STATUS around a CRC event", fl_tb_cfg::now, f, fl_tb_cfg::irq_trials);
  endtask

  // ==========================================================================
  // Strict-priority wait behind deficit flows
  // ==========================================================================

  // Bound from a strict packet's first beat at its source to its last beat
  // at the port, when the deficit flows hold every place of the port as it
  // arrives. The intake wait is the 512 cycles of the full chassis.
  task automatic strict_setup();
    logic [31:0] limit;
    logic [31:0] quantum;
    logic [31:0] margin;
    logic [31:0] ctrl;
    real         rate = real'(fl_tb_cfg::port_rate) / 65536.0;
    real         cell_cycles;
    int          plane = 0;
    int          status;
    int          places;
    int          drain;
    int          leave;
    int          grant;
    int          line;

    apb_read(fl_tb_cfg::fixed_dst, RegActiveLimit, limit);
    apb_read(fl_tb_cfg::fixed_dst, RegActiveQuantum, quantum);
    apb_read(fl_tb_cfg::fixed_dst, RegCreditMargin, margin);
    apb_read(fl_tb_cfg::fixed_dst, RegCtrlWait, ctrl);
    if (limit != 32'(fl_tb_cfg::active_limit))
      fl_tb_cfg::fail($sformatf("ACTIVE_FLOW_LIMIT reads %0d after %0d was written", limit, fl_tb_cfg::active_limit));
    for (int l = 0; l < Links; l++) if (u_fabric.delay[l] > plane) plane = u_fabric.delay[l];

    // cycles a granted cell at the lower bucket rate
    cell_cycles = 240.0 / (rate * (1.0 - real'(margin) / 64.0));

    // Deficit flows stop only at a page that ends a packet, at most 72
    // pages on, and their grants take turns with the other place's.
    status = int'(532.0 / LineBytesPerCycle) + fl_tb_cfg::mem_lat_max + int'(ctrl) + plane + 512;
    places = int'(real'(limit * quantum + 8) * cell_cycles);
    drain  = int'(2.0 * 72.0 * cell_cycles);
    leave  = 2 * (int'(ctrl) + plane) + fl_tb_cfg::mem_lat_max + 512;
    grant  = int'(8.0 * cell_cycles) + int'(ctrl) + 2 * plane + fl_tb_cfg::mem_lat_max;
    line   = EgressLatency + int'((9236.0 + 532.0) / rate);

    fl_tb_strict::bound = status + places + drain + leave + grant + line;
    $display("strict wait bound %0d cycles: status %0d, places %0d, drain %0d, leave %0d, grant %0d, line %0d",
             fl_tb_strict::bound, status, places, drain, leave, grant, line);
    $display("  ACTIVE_FLOW_LIMIT %0d, ACTIVE_QUANTUM %0d, CREDIT_MARGIN %0d, CTRL_WAIT %0d, %0.1f cycles a cell",
             limit, quantum, margin, ctrl, cell_cycles);
  endtask

  task automatic check_strict();
    int  port = fl_tb_cfg::fixed_port;
    real window = real'(fl_tb_cfg::window_end - fl_tb_cfg::window_start);
    real share = real'(sink_bits(fl_tb_cfg::fixed_dst, port)) /
                 (real'(fl_tb_cfg::port_rate) / 65536.0 * 8.0 * window);

    $display("Strict packets from card %0d to FIC %0d port %0d, bound %0d cycles:", fl_tb_cfg::cards[fl_tb_strict::source],
             fl_tb_cfg::fixed_dst, port, fl_tb_strict::bound);
    for (int c = 7; c >= 6; c--) begin
      $display("  class %0d  %4d sent  %4d delivered  longest %6d cycles (packet %0d)", c, fl_tb_strict::sent[c-6],
               fl_tb_strict::arrived[c-6], fl_tb_strict::worst[c-6], fl_tb_strict::worst_number[c-6]);
      if (fl_tb_strict::arrived[c-6] == 0) fl_tb_cfg::fail($sformatf("no class %0d packet was delivered", c));
    end
    $display("  %0d late, %0d still waiting", fl_tb_strict::late, fl_tb_strict::waiting);
    if (fl_tb_strict::waiting != 0)
      fl_tb_cfg::fail($sformatf("%0d strict packets were never delivered", fl_tb_strict::waiting));
    if (share < 0.99)
      fl_tb_cfg::fail($sformatf("FIC %0d port %0d delivered %0.2f%% of its rate", fl_tb_cfg::fixed_dst, port, 100.0 * share));
    for (int f = 0; f < fl_tb_cfg::fics; f++)
      for (int c = 0; c < 8; c++)
        if (adm_seen[f][c] != 0) fl_tb_cfg::fail($sformatf("FIC %0d dropped %0d packets of class %0d at admission", f,
                                                           adm_seen[f][c], c));
  endtask

  // ==========================================================================
  // Grants in the fabric while their VOQ is cleared
  // ==========================================================================

  // Restart requests FIC 1 had handled when card 1 was taken down
  logic [31:0] late_restarts;

  // The last reachability cell takes about 12 cycles, the restart
  // controller rounds a wait up by up to 16 and the poll of CREDIT_PEER_DOWN
  // sees the count up to 24 cycles late
  localparam int DownSlack = 64;

  // FIC 1's grants to FIC 0 are held across the reset of FIC 1 (form 1) or
  // of FIC 0 (form 2) and arrive 400 cycles after it
  function automatic void late_grant_reset();
    int form = fl_tb_cfg::reset_fic == 1 ? 1 : 2;
    if (fl_tb_cfg::fics != 2 || fl_tb_cfg::reset_fic < 0 || fl_tb_cfg::reset_fic > 1)
      fl_tb_cfg::fail("late grant tests run with two FICs and reset FIC 0 or 1");
    u_fabric.credit_check = 1'b1;
    u_fabric.late_hold(1, 0, form, fl_tb_cfg::at - 600, fl_tb_cfg::at, fl_tb_cfg::at + 400, fl_tb_cfg::at + 20);
  endfunction

  // FIC 0 takes card 1 down a lifetime after its maps lose it and clears its
  // VOQs toward it a quarantine later. Card 1 keeps refreshing its grants,
  // and those that enter around the clear are held past it.
  task automatic late_grant_down();
    logic [31:0] value;
    logic [31:0] earlier;
    int          card = fl_tb_cfg::cards[1];
    longint      down_at = -1;
    longint      lost_at = -1;
    longint      clear_at;
    if (fl_tb_cfg::fics != 2) fl_tb_cfg::fail("late_grant_down runs with two FICs");
    u_fabric.credit_check = 1'b1;
    while (fl_tb_cfg::now < fl_tb_cfg::at) @(negedge clk);
    apb_read(0, RegPeerDown, earlier);
    apb_read(1, RegRestarts, late_restarts);
    for (int l = 0; l < Links; l++) begin
      u_fabric.reach_map[l][card] = 1'b0;
      if (u_fabric.last_reach[l][0] + fl_tb_cfg::reach_period > lost_at)
        lost_at = u_fabric.last_reach[l][0] + fl_tb_cfg::reach_period;
    end
    u_fabric.session_restart(0, 1, 1'b1);
    $display("[%0d] fabric: no plane reaches card %0d", fl_tb_cfg::now, card);

    while (down_at < 0 && fl_tb_cfg::now < fl_tb_cfg::at + 20000) begin
      apb_read(0, RegPeerDown, value);
      if (value != earlier) down_at = fl_tb_cfg::now;
      else repeat (16) @(negedge clk);
    end
    if (down_at < 0) begin
      fl_tb_cfg::fail($sformatf("FIC 0 never took card %0d down", card));
      return;
    end
    if (down_at < lost_at + lifetime_cycles() || down_at > lost_at + lifetime_cycles() + DownSlack)
      fl_tb_cfg::fail($sformatf("FIC 0 took card %0d down by %0d, its maps lost the card from %0d", card, down_at,
                                lost_at));
    clear_at = down_at + lifetime_cycles() + refresh_cycles() + 16;
    u_fabric.numbers_end(0, 1);
    u_fabric.numbers_end(1, 0);
    $display("[%0d] FIC 0 took card %0d down, its maps lost the card from %0d, its VOQs toward it are cleared by %0d",
             fl_tb_cfg::now, card, lost_at, clear_at);
    u_fabric.late_hold(1, 0, 0, clear_at - 1200, clear_at + 200, clear_at + 400, clear_at + 32);

    // FIC 0 has cleared its VOQs toward card 1 by now and sends the card
    // nothing until the card acknowledges its request. No plane takes the
    // acknowledgement that goes with the clear, since none reaches the card.
    while (fl_tb_cfg::now < fl_tb_cfg::reach_until) @(negedge clk);
    fl_model_session_restart(0, 1);
    u_fabric.voq_restart(0, 1, 1'b1);
    for (int l = 0; l < Links; l++) u_fabric.reach_map[l][card] = 1'b1;
    $display("[%0d] fabric: every plane reaches card %0d again", fl_tb_cfg::now, card);
  endtask

  // Each held grant must have reached FIC 0 after the event, and FIC 0 must
  // have sent toward FIC 1 in the session that followed, within its grants
  task automatic check_late();
    logic [31:0] value;
    int          form = u_fabric.late_form;
    $display("Late grants: %0d control cells held, %0d grant entries delivered after the event", u_fabric.late_taken,
             u_fabric.late_entries);
    $display("Session credit: %0d data cells checked against their session's grants, %0d of them spent the last cell granted, %0d from FIC 0 toward FIC 1 after the event",
             u_fabric.credit_compared, u_fabric.credit_spent, u_fabric.session_total(0, 1));
    if (u_fabric.cov_late_grant[form] == 0) fl_tb_cfg::fail("no held grant entry reached FIC 0 after the event");
    if (u_fabric.sent_wait[0][1] || u_fabric.session_total(0, 1) == 0)
      fl_tb_cfg::fail("FIC 0 sent no data cell toward FIC 1 in the session after the event");

    // a late grant entry that is dropped is not counted
    apb_read(0, RegEntryDrop, value);
    $display("  FIC 0 %-22s %10d", "ENTRY_DROP", value);
    if (value != 0) fl_tb_cfg::fail($sformatf("FIC 0 ENTRY_DROP is %0d with no control queue full", value));
    if (fl_tb_cfg::test == "late_grant_down") begin
      apb_read(1, RegRestarts, value);
      $display("  FIC 1 %-22s %10d, %0d before card 1 was taken down", "CREDIT_RESTARTS", value, late_restarts);
      if (value == late_restarts) fl_tb_cfg::fail("FIC 1 handled no restart request of card 0 after it was taken down");
    end
  endtask

  // ==========================================================================
  // Restarts of one card under backlog
  // ==========================================================================

  localparam int Restarts = 6;
  localparam int RestartSpread = 6000;
  localparam int RestartTail = 5000;
  localparam int SessionWait = 60000;

  int     restarts_made = 0;
  longint restarts_over = -1;

  // Each reset of card 1 falls at a random point once FIC 0's new session
  // toward it carries data, and traffic stops a while after the last
  task automatic peer_restarts();
    for (int r = 0; r <= Restarts; r++) begin
      longint since = fl_tb_cfg::now;
      while (u_fabric.sent_wait[0][1] && fl_tb_cfg::now < since + SessionWait) @(negedge clk);
      if (u_fabric.sent_wait[0][1]) begin
        fl_tb_cfg::fail($sformatf("FIC 0 sent no data cell toward FIC 1 in the %0d cycles after restart %0d",
                                  SessionWait, r));
        break;
      end
      if (r == Restarts) begin
        restarts_over = fl_tb_cfg::now + RestartTail;
        break;
      end
      repeat ($urandom_range(RestartSpread, 200)) @(negedge clk);
      reset_one(1, 16);
      restarts_made++;
    end
    if (restarts_over < 0) restarts_over = fl_tb_cfg::now;
  endtask

  function automatic bit restarts_ended();
    return restarts_over >= 0 && fl_tb_cfg::now >= restarts_over;
  endfunction

  task automatic check_restarts();
    $display("Restarts of card 1: %0d made, %0d sessions of FIC 0 toward it began with an acknowledgement, %0d first statuses and %0d first cells of its VOQs checked",
             restarts_made, u_fabric.ack_sessions[0][1], u_fabric.firsts_of[0][1], u_fabric.first_cells[0][1]);
    if (restarts_made < Restarts) fl_tb_cfg::fail($sformatf("card 1 restarted %0d times of %0d", restarts_made, Restarts));
    if (u_fabric.ack_sessions[0][1] < Restarts)
      fl_tb_cfg::fail($sformatf("FIC 0 acknowledged %0d restarts of card 1 with a clear", u_fabric.ack_sessions[0][1]));
    if (u_fabric.firsts_of[0][1] < Restarts || u_fabric.first_cells[0][1] < Restarts)
      fl_tb_cfg::fail("too few first statuses or first cells of FIC 0's sessions toward card 1 were checked");
  endtask

  // ==========================================================================
  // A card that no plane reaches under traffic
  // ==========================================================================

  longint removed_lost_at[FICS];
  longint removed_down_at[FICS];
  int     removed_last = -1;
  bit     gap_on = 1'b0;
  bit     gap_told[FICS][FICS];

  // The planes drop the card from their maps one after another in an order
  // the seed picks, each sending its new map at its next cell boundary. Each
  // other FIC must take the card down a lifetime after the last of those
  // maps reached it, and each session toward and from the card starts again
  // once every plane reaches it.
  task automatic removed_card();
    int          gone = fl_tb_cfg::reach_card;
    int          card;
    int          pending;
    int          order[Links];
    longint      changed;
    logic [31:0] earlier[FICS];
    logic [31:0] value;

    if (fl_tb_cfg::fics != 3 || gone < 1 || gone > 2) begin
      fl_tb_cfg::fail("removed_card runs with three FICs and +reach_card=1 or 2");
      return;
    end
    card = fl_tb_cfg::cards[gone];
    for (int f = 0; f < FICS; f++) begin
      removed_lost_at[f] = -1;
      removed_down_at[f] = -1;
      for (int g = 0; g < FICS; g++) gap_told[f][g] = 1'b0;
    end
    for (int l = 0; l < Links; l++) order[l] = l;
    order.shuffle();
    removed_last = order[Links-1];
    gap_on = 1'b1;

    while (fl_tb_cfg::now < fl_tb_cfg::at) @(negedge clk);
    for (int f = 0; f < fl_tb_cfg::fics; f++) if (f != gone) apb_read(f, RegPeerDown, earlier[f]);
    if (u_fabric.data_in_flight() > 0) u_fabric.cov_reach_change++;
    for (int k = 0; k < Links; k++) begin
      while (fl_tb_cfg::now < fl_tb_cfg::at + k * fl_tb_cfg::reach_stagger) @(negedge clk);
      u_fabric.reach_map[order[k]][card] = 1'b0;
      for (int f = 0; f < fl_tb_cfg::fics; f++) u_fabric.last_reach[order[k]][f] = fl_tb_cfg::now - fl_tb_cfg::reach_period;
      $display("[%0d] fabric: plane %0d stops reaching card %0d", fl_tb_cfg::now, order[k], card);
    end
    changed = fl_tb_cfg::now;

    // the first map of the last plane without the card, toward each FIC
    pending = fl_tb_cfg::fics - 1;
    while (pending > 0 && fl_tb_cfg::now < changed + 4 * fl_tb_cfg::reach_period) begin
      @(negedge clk);
      for (int f = 0; f < fl_tb_cfg::fics; f++)
        if (f != gone && removed_lost_at[f] < 0 && u_fabric.last_reach[removed_last][f] >= changed) begin
          removed_lost_at[f] = u_fabric.last_reach[removed_last][f];
          pending--;
        end
    end

    pending = fl_tb_cfg::fics - 1;
    while (pending > 0 && fl_tb_cfg::now < changed + 3 * lifetime_cycles()) begin
      for (int f = 0; f < fl_tb_cfg::fics; f++) begin
        if (f == gone || removed_down_at[f] >= 0) continue;
        apb_read(f, RegPeerDown, value);
        if (value == earlier[f]) continue;
        removed_down_at[f] = fl_tb_cfg::now;
        u_fabric.peer_taken_down(f, gone);
        pending--;
        $display("[%0d] FIC %0d took card %0d down, its last map with the card was replaced at %0d", fl_tb_cfg::now, f,
                 card, removed_lost_at[f]);
      end
      repeat (8) @(negedge clk);
    end
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      if (f == gone) continue;
      if (removed_down_at[f] < 0) fl_tb_cfg::fail($sformatf("FIC %0d never took card %0d down", f, card));
      else if (removed_lost_at[f] < 0 || removed_down_at[f] < removed_lost_at[f] + lifetime_cycles() ||
               removed_down_at[f] > removed_lost_at[f] + lifetime_cycles() + DownSlack)
        fl_tb_cfg::fail($sformatf("FIC %0d took card %0d down by %0d, its last map with the card was replaced at %0d",
                                  f, card, removed_down_at[f], removed_lost_at[f]));
    end

    // Old sessions end here. Cells toward the card that its FIC discarded
    // as unreachable leave holes in their flows' streams.
    while (fl_tb_cfg::now < fl_tb_cfg::reach_until) @(negedge clk);
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      if (f == gone) continue;
      fl_model_session_restart(f, gone);
      u_fabric.voq_restart(f, gone, 1'b1);
      fl_model_stream_break(f, gone);
      u_fabric.numbers_restart(f, gone);
      fl_model_session_restart(gone, f);
      u_fabric.numbers_end(gone, f);
    end
    for (int l = 0; l < Links; l++) u_fabric.reach_map[l][card] = 1'b1;
    $display("[%0d] fabric: every plane reaches card %0d again", fl_tb_cfg::now, card);
  endtask

  // A packet offered toward a card must be followed by a data cell toward
  // it within two lifetimes: a cell decided at its source waits at most one
  // lifetime for its read and a link (protocol, expiry), and its status and
  // grant take less than another. Pairs with the removed card are left out.
  always @(posedge clk)
    if (gap_on)
      for (int s = 0; s < fl_tb_cfg::fics; s++)
        for (int d = 0; d < fl_tb_cfg::fics; d++) begin
          longint since;
          since = fl_tb_cfg::offer_wait[s][d];
          if (s == fl_tb_cfg::reach_card || d == fl_tb_cfg::reach_card || gap_told[s][d]) continue;
          if (since < 0 || u_fabric.pair_cells[s][d] == 0 || fl_tb_cfg::now - since <= 2 * lifetime_cycles()) continue;
          gap_told[s][d] = 1'b1;
          fl_tb_cfg::fail($sformatf("FIC %0d sent no data cell toward FIC %0d in the %0d cycles after a packet offered at %0d",
                                    s, d, 2 * lifetime_cycles(), since));
        end

  task automatic check_removed();
    logic [31:0] value;
    int          gone = fl_tb_cfg::reach_card;
    $display("Card %0d removed from cycle %0d, plane %0d last, every plane back at %0d:", fl_tb_cfg::cards[gone],
             fl_tb_cfg::at, removed_last, fl_tb_cfg::reach_until);
    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      if (f == gone) continue;
      apb_read(f, RegUnreachDrop, value);
      $display("  FIC %0d  map lost at %0d, down at %0d, acknowledged at %0d  UNREACH_DROP %0d, %0d numbers toward it no plane took, %0d cells after the acknowledgement",
               f, removed_lost_at[f], removed_down_at[f], u_fabric.acked_at[f][gone], value,
               u_fabric.numbers_missing[f][gone], u_fabric.later_cells[f][gone]);
      if (u_fabric.acked_at[f][gone] < 0)
        fl_tb_cfg::fail($sformatf("card %0d never acknowledged FIC %0d after it came back", fl_tb_cfg::cards[gone], f));
      else if (u_fabric.later_cells[f][gone] == 0)
        fl_tb_cfg::fail($sformatf("FIC %0d sent no data cell toward card %0d after its acknowledgement", f,
                                  fl_tb_cfg::cards[gone]));
    end

    // FIC 0's cells toward the card fill the last links, so some of them
    // find no link when their maps lose the card. Every number toward the
    // other cards reached a plane.
    apb_read(0, RegUnreachDrop, value);
    if (value == 0)
      fl_tb_cfg::fail($sformatf("FIC 0 discarded no cell toward card %0d as unreachable", fl_tb_cfg::cards[gone]));
    for (int f = 0; f < fl_tb_cfg::fics; f++)
      for (int g = 0; g < fl_tb_cfg::fics; g++)
        if (f != gone && g != gone && u_fabric.numbers_missing[f][g] != 0)
          fl_tb_cfg::fail($sformatf("FIC %0d gave %0d numbers toward FIC %0d, which every plane reaches, to cells no plane took",
                                    f, u_fabric.numbers_missing[f][g], g));
  endtask

  // ==========================================================================
  // Place-stage stall
  // ==========================================================================

  // Steps after at, in cycles
  localparam int StallHold    = 1500;
  localparam int StallBoth    = 1800;
  localparam int StallPlane2  = 2600;
  localparam int StallPlane1  = 2663;
  localparam int StallMap0    = 30;
  localparam int StallResume  = 60;
  localparam int StallLine    = 6000;
  localparam int StallWindow  = 2000;
  localparam int StallBins    = 8;
  localparam int StallBacklog = 8;

  // Planes 0 and 1 reach both cards, planes 2 and 7 reach P alone, and the
  // others neither. Every plane reaches FIC 0. The line starts once the
  // cards are up, so that no backlog from the bring-up lasts into the run.
  function automatic void stall_setup();
    fl_tb_stall::start();
    fl_tb_stall::line_from = fl_tb_cfg::at - StallLine;
    for (int l = 0; l < Links; l++) begin
      u_fabric.reach_map[l][fl_tb_cfg::cards[1]] = l <= 2 || l == 7;
      u_fabric.reach_map[l][fl_tb_cfg::cards[2]] = l <= 1;
    end
  endfunction

  task automatic stall_wait(longint cycle);
    while (fl_tb_cfg::now < cycle) @(negedge clk);
  endtask

  // The links of FIC 0 that reach Q fill with cells for P behind a held
  // last beat, a cell for Q waits for them, and P then leaves the maps of
  // planes 2, 1 and 0 while link 1 falls just after its map arrives
  task automatic place_stall();
    int     card_p = fl_tb_cfg::cards[1];
    int     card_q = fl_tb_cfg::cards[2];
    int     fall;
    longint resumed;
    longint beats_p;
    longint beats_q;
    int     cells_p;
    int     cells_q;
    int     slots_p;
    int     slots_q;
    longint waiting_p;
    longint waiting_q;
    string  summary;
    string  profile = "";

    if (fl_tb_cfg::fics != 3) begin
      fl_tb_cfg::fail("place_stall runs with three FICs");
      return;
    end

    stall_wait(fl_tb_cfg::at);
    fl_tb_stall::only_p = 1'b1;
    $display("[%0d] FIC 0 sends to card %0d alone", fl_tb_cfg::now, card_p);

    stall_wait(fl_tb_cfg::at + StallHold);
    u_fabric.hold_last = 8'(fl_tb_stall::hold_links);
    $display("[%0d] links %b of FIC 0 hold back the last beat of each cell", fl_tb_cfg::now, u_fabric.hold_last);

    stall_wait(fl_tb_cfg::at + StallBoth);
    fl_tb_stall::only_p = 1'b0;
    $display("[%0d] FIC 0 sends to cards %0d and %0d", fl_tb_cfg::now, card_p, card_q);

    stall_wait(fl_tb_cfg::at + StallPlane2);
    u_fabric.reach_drop(2, card_p, 1'b0);

    stall_wait(fl_tb_cfg::at + StallPlane1);
    u_fabric.reach_drop(1, card_p, 1'b1);
    while (u_fabric.reach_start[1] < 0) @(negedge clk);
    fall = fl_tb_stall::fall_after >= 0 ? fl_tb_stall::fall_after : $urandom_range(18, 13);
    stall_wait(u_fabric.reach_start[1] + fall);
    $display("[%0d] link 1 falls %0d cycles after its map started", fl_tb_cfg::now, fall);
    u_fabric.plane_down(1);

    stall_wait(fl_tb_cfg::now + StallMap0);
    u_fabric.reach_drop(0, card_p, 1'b0);
    while (u_fabric.reach_start[0] < 0) @(negedge clk);
    stall_wait(u_fabric.reach_start[0] + StallResume);
    u_fabric.hold_last = '0;
    resumed = fl_tb_cfg::now;
    $display("[%0d] every link of FIC 0 takes beats again", fl_tb_cfg::now);

    beats_p = u_fabric.beats_first[7];
    beats_q = u_fabric.beats_first[0];
    cells_p = u_fabric.first_data[7][1];
    cells_q = u_fabric.first_data[0][2];
    for (int b = 1; b <= StallBins; b++) begin
      int before_p = u_fabric.first_data[7][1];
      int before_q = u_fabric.first_data[0][2];
      stall_wait(resumed + b * StallWindow / StallBins);
      profile = {profile, $sformatf(" %0d/%0d", u_fabric.first_data[7][1] - before_p, u_fabric.first_data[0][2] - before_q)};
    end
    $display("[%0d] data cells on links 7 and 0 per %0d cycles:%s", fl_tb_cfg::now, StallWindow / StallBins, profile);
    if (fl_tb_cfg::now > fl_tb_cfg::cycles) begin
      fl_tb_cfg::fail($sformatf("the sources stopped at %0d, inside the window after the last change at %0d",
                                fl_tb_cfg::cycles, resumed));
      return;
    end

    // Link 7 alone reaches P and link 0 alone reaches Q, and both cards
    // have cells waiting. P takes most slots of link 7 but those of control
    // cells and the plane's flow control. Q's cells share the dequeue and
    // the place stage with P's, which wait for link 7, so Q's floor is far
    // lower.
    slots_p   = int'((u_fabric.beats_first[7] - beats_p) / 8);
    slots_q   = int'((u_fabric.beats_first[0] - beats_q) / 8);
    cells_p   = u_fabric.first_data[7][1] - cells_p;
    cells_q   = u_fabric.first_data[0][2] - cells_q;
    waiting_p = fl_tb_stall::words_to[1] - u_fabric.first_words[1];
    waiting_q = fl_tb_stall::words_to[2] - u_fabric.first_words[2];
    summary = $sformatf({"%0d data cells toward card %0d on link 7 in %0d cell slots and %0d toward card %0d on link 0 in %0d, ",
                         "with about %0d and %0d cells still waiting"}, cells_p, card_p, slots_p, cells_q, card_q, slots_q,
                        waiting_p / 30, waiting_q / 30);
    $display("[%0d] after the last change at %0d, FIC 0 sent %s", fl_tb_cfg::now, resumed, summary);
    if (cells_p >= fl_tb_stall::share_p * slots_p && cells_q >= fl_tb_stall::share_q * slots_q) return;
    if (waiting_p < StallBacklog * 30 || waiting_q < StallBacklog * 30)
      fl_tb_cfg::fail($sformatf("too few cells waited for a card to judge its link's rate after %0d (%s)", resumed, summary));
    else
      fl_tb_cfg::fail($sformatf("fabric transmit stalled after the last change at %0d: FIC 0 sent %s", resumed, summary));
    fl_tb_cfg::report_fail();
    fl_tb_exit(1);
  endtask

  // ==========================================================================
  // Incast backlog against the backlog target
  // ==========================================================================

  localparam logic [15:0] RegEgqPortLimit = 16'h0184;
  localparam int          BacklogSettle   = 8;


  // Samples fall on the warm-up's end and every period from it, so a
  // sample never holds the loop past the cycle of the warm-up clear
  function automatic bit backlog_due();
    if (backlog_every <= 0) return 1'b0;
    if (backlog_next < 0) begin
      backlog_next = fl_tb_cfg::warmup % backlog_every;
      if (backlog_next == 0) backlog_next = backlog_every;
    end
    return fl_tb_cfg::now >= backlog_next;
  endfunction

  // The first read gives the peak since the last sample, and the read after
  // the clear gives the pages in use now. Only the incast port takes
  // traffic at FIC 0, so the buffer's pages are the port's.
  task automatic sample_backlog();
    logic [31:0] peak;
    logic [31:0] level;
    longint      at = fl_tb_cfg::now;

    apb_read(0, RegPeakEgq, peak);
    apb_write(0, RegPeakEgq, 0);
    repeat (BacklogSettle) @(negedge clk);
    apb_read(0, RegPeakEgq, level);

    backlog_at.push_back(at);
    backlog_level.push_back(int'(level));
    backlog_peak.push_back(int'(peak));
    while (backlog_next <= fl_tb_cfg::now) backlog_next += backlog_every;
  endtask

  task automatic check_backlog();
    logic [31:0] margin;
    logic [31:0] limit;
    logic [31:0] port_limit;
    real         window = real'(fl_tb_cfg::window_end - fl_tb_cfg::window_start);
    real         rate_bits = real'(fl_tb_cfg::port_rate) / 65536.0 * 8.0;
    real         delivered;
    real         sum_t = 0.0;
    real         sum_p = 0.0;
    real         sum_tt = 0.0;
    real         sum_tp = 0.0;
    real         slope = 0.0;
    int          largest = 0;
    real         cell_line_bytes;
    longint      fill_cycles;
    longint      started = -1;
    int          flows;
    int          target;
    int          grants;
    int          open_pages;
    int          loop_pages;
    int          low;
    int          high;
    int          checked = 0;
    int          above = 0;
    int          highest = 0;
    longint      first_above = -1;
    int          first_above_pages = 0;
    int          below = 0;
    longint      first_below = -1;
    int          first_below_pages = 0;
    longint      owed;
    bit          owed_checked;

    apb_read(0, RegCreditMargin, margin);
    apb_read(0, RegActiveLimit, limit);
    apb_read(0, RegEgqPortLimit, port_limit);
    foreach (fl_tb_cfg::size_list[i]) if (fl_tb_cfg::size_list[i] > largest) largest = fl_tb_cfg::size_list[i];
    if (fl_tb_cfg::size_list.size() == 0) largest = fl_tb_cfg::size_max;
    flows = fl_tb_cfg::sources * fl_tb_cfg::classes;
    if (flows > int'(limit)) flows = int'(limit);
    target = 24 * (flows + 3);

    // The credit scheduler holds the port's pages plus its coverage at the
    // target, so the pages alone sit below it by the coverage, one 8-cell
    // grant per active flow in flight. Each flow also holds the pages of its
    // open packet, and the largest record (packet plus 15 bytes) can span
    // one page more than its length. A loop within the loop budget lasts at
    // most 8 cells a flow at the port's rate, in which the backlog moves by
    // the margin's part of them.
    grants     = 8 * flows;
    open_pages = flows * ((largest + 15 + 239) / 240 + 1);
    loop_pages = (int'(margin) * grants + 63) / 64;
    low        = target - grants - open_pages - loop_pages;
    high       = target + grants + open_pages + loop_pages;
    delivered  = window > 0.0 ? real'(sink_bits(0, fl_tb_cfg::port)) / (rate_bits * window) : 0.0;

    // Cycles to fill the target from empty at the margin's part of the
    // line's rate, in cells of the largest packet's records
    cell_line_bytes = 240.0 * real'(largest + 20) / real'((largest + 15) / 8 * 8);
    fill_cycles = margin == 0 ? 64'd1 << 40 :
                  longint'(real'(target) * cell_line_bytes * 64.0 / (real'(margin) * rate_bits / 8.0));
    for (int s = 1; s <= fl_tb_cfg::sources; s++) begin
      longint first = fl_tb_cfg::first_at[0][fl_tb_cfg::cards[s]];
      if (first >= 0 && (started < 0 || first < started)) started = first;
    end

    // A port that keeps its rate gains at least the margin's part of its
    // rate in backlog while below the target, so the band's lower edge is
    // owed once that fill time has passed since the first packet. A port
    // held below its rate by the loop owes no backlog.
    owed         = started + fill_cycles;
    owed_checked = delivered >= 0.99 && started >= 0 && owed < fl_tb_cfg::window_end;

    $display("Egress pages of FIC 0 port %0d every %0d cycles, target %0d for %0d flows, band %0d to %0d, EGQ_PORT_LIMIT %0d:",
             fl_tb_cfg::port, backlog_every, target, flows, low, high, port_limit);
    $display("  (band: %0d pages of grants in flight, %0d of open packets, %0d of the loop; port delivered %0.2f%%)",
             grants, open_pages, loop_pages, 100.0 * delivered);
    if (owed_checked) $display("  (first packet at cycle %0d, lower edge owed from cycle %0d)", started, owed);
    else $display("  (first packet at cycle %0d, lower edge owed from cycle %0d, not checked in this run)", started, owed);
    foreach (backlog_at[i]) begin
      bit in_window = backlog_at[i] >= fl_tb_cfg::window_start && backlog_at[i] < fl_tb_cfg::window_end;
      int pages = backlog_level[i] > backlog_peak[i] ? backlog_level[i] : backlog_peak[i];
      if (!in_window) begin
        $display("  %7d  %5d pages  %5d peak since the last sample  (outside the window)", backlog_at[i],
                 backlog_level[i], backlog_peak[i]);
        continue;
      end
      $display("  %7d  %5d pages  %5d peak since the last sample", backlog_at[i], backlog_level[i], backlog_peak[i]);

      checked++;
      sum_t  += real'(backlog_at[i]);
      sum_p  += real'(backlog_level[i]);
      sum_tt += real'(backlog_at[i]) * real'(backlog_at[i]);
      sum_tp += real'(backlog_at[i]) * real'(backlog_level[i]);
      if (pages > highest) highest = pages;
      if (pages > high) begin
        if (first_above < 0) begin
          first_above       = backlog_at[i];
          first_above_pages = pages;
        end
        above++;
      end
      if (owed_checked && backlog_at[i] >= owed && backlog_level[i] < low) begin
        if (first_below < 0) begin
          first_below       = backlog_at[i];
          first_below_pages = backlog_level[i];
        end
        below++;
      end
    end
    if (checked > 1) slope = (real'(checked) * sum_tp - sum_t * sum_p) / (real'(checked) * sum_tt - sum_t * sum_t);
    $display("  %0d samples in the window, highest %0d pages, trend %0.3f pages per 100 cycles", checked, highest,
             100.0 * slope);

    if (checked < 2) fl_tb_cfg::fail($sformatf("only %0d egress page samples in the window", checked));
    if (first_above >= 0)
      fl_tb_cfg::fail($sformatf("egress pages of FIC 0 reach %0d at cycle %0d, above the band of %0d to %0d around the backlog target of %0d (%0d of %0d samples)",
                                first_above_pages, first_above, low, high, target, above, checked));
    if (first_below >= 0)
      fl_tb_cfg::fail($sformatf("egress pages of FIC 0 are %0d at cycle %0d, below the band of %0d to %0d owed from cycle %0d (%0d of %0d samples)",
                                first_below_pages, first_below, low, high, owed, below, checked));
  endtask

  // ==========================================================================
  // Bring-up bound
  // ==========================================================================

  // A card is up with each peer 3L + 2T + d + (L + T) + d after reset, and
  // the restart controller may round each of its three waits up by 16
  // cycles. The first packet then needs a status, a grant and its data cell,
  // each one transit, the token bucket's time for one grant, the seal wait,
  // a memory read, reassembly and its own time on the line.
  task automatic check_bringup();
    int     lifetime = lifetime_cycles();
    int     refresh = fl_tb_cfg::refresh;
    real    port_bytes = real'(fl_tb_cfg::port_rate) / 65536.0;
    int     grant_wait = int'(8.0 * 240.0 / (port_bytes * (1.0 + 4.0 / 64.0)));
    int     line_wait = int'(real'(fl_tb_cfg::size_max + 20) / port_bytes);
    int     slowest = 0;
    longint transit;
    longint bound;
    for (int l = 0; l < 8; l++) if (u_fabric.delay[l] > slowest) slowest = u_fabric.delay[l];
    transit = slowest + 2 * 12 + CtrlWaitReset;
    bound = released_at + 3 * lifetime + 2 * refresh + lifetime + refresh + 2 * transit + 3 * 16 + 3 * transit +
            grant_wait + SealWaitReset + fl_tb_cfg::mem_lat_max + line_wait + 256;
    $display("First packet delivered per pair (bound %0d cycles after reset):", bound);
    for (int g = 0; g < fl_tb_cfg::fics; g++) begin
      string line = $sformatf("  to FIC %0d:", g);
      for (int f = 0; f < fl_tb_cfg::fics; f++) begin
        longint at = fl_tb_cfg::first_at[g][fl_tb_cfg::cards[f]];
        line = {line, $sformatf(" %7d", at)};
        if (at < 0 || at > bound)
          fl_tb_cfg::fail($sformatf("first packet from FIC %0d to FIC %0d at %0d, bound %0d", f, g, at, bound));
      end
      $display("%s", line);
    end
  endtask

  // ==========================================================================
  // Watchdogs
  // ==========================================================================

  always @(posedge clk) begin
    if (fl_tb_cfg::now > fl_tb_cfg::cycles + fl_tb_cfg::drain + 100000) begin
      $display("FAIL: watchdog at cycle %0d", fl_tb_cfg::now);
      fl_tb_exit(1);
    end
    if (fl_tb_cfg::failed > 0 && fl_tb_cfg::failed >= 50) begin
      fl_tb_cfg::report_fail();
      fl_tb_exit(1);
    end
  end

endmodule
