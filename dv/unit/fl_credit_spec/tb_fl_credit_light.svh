// ============================================================================
// tb_fl_credit_light.svh : light strict-priority flows beside class 0
// ============================================================================

  // Class 0 packets in cells, and enough of them that no class 0 flow runs
  // dry before the window closes
  localparam int HeavyPacket = 13;
  localparam int HeavyPackets = 100;
  // Bucket level at the window's two ends, one full grant each
  localparam int BucketSlack = 2 * GrantCells;
  // Data cells wait this long at the source, as for a memory read and a
  // link, which stays within one lifetime with the fabric delay. Without it
  // a light flow leaves the active set within about 80 cycles of its grant.
  localparam int SourceWait = 100;

  // A source wait or control delay longer than the bench's lifetime needs a
  // longer CELL_LIFETIME from reset on, because the restart checks follow it
  function automatic void light_regs();
    int lifetime;
    if ($value$plusargs("lifetime=%d", lifetime)) regs.cell_lifetime = 20'(lifetime);
  endfunction

  // Every source has a backlogged class 0 flow and a class 7 and a class 6
  // flow that each queue one 64-byte packet (one cell) a period, on one port
  // draining at its reset PORT_RATE. Classes 7 and 6 are granted first, and
  // class 0 must get the rest of the port's token rate.
  task automatic light_flows();
    int     port = $urandom_range(NumPorts - 1);
    int     sources = 4;
    int     period = 600;
    int     limit = ActiveLimit;
    int     warmup = 4000;
    int     window = 20000;
    Flow    heavy[$];
    Flow    light[$];
    int     phase[$];
    longint heavy_cells = 0;
    longint light_cells = 0;
    longint shut_cycles = 0;
    longint light_places = 0;
    real    rate;
    real    lowest;
    void'($value$plusargs("sources=%d", sources));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("limit=%d", limit));
    void'($value$plusargs("window=%d", window));
    data_delay = SourceWait;
    void'($value$plusargs("data_delay=%d", data_delay));
    void'($value$plusargs("ctrl_delay=%d", ctrl_delay));
    if (sources > peers.size()) fail($sformatf("light: %0d sources, the bench has %0d peers", sources, peers.size()));
    regs.active_flow_limit = 11'(limit);

    // flows
    for (int i = 0; i < sources; i++) begin
      automatic Flow f = add_flow(peers[i], port, 0);
      f.packet_cells = HeavyPacket;
      heavy.push_back(f);
      for (int cls = 7; cls >= 6; cls--) begin
        light.push_back(add_flow(peers[i], port, cls));
        phase.push_back($urandom_range(period - 1));
      end
    end
    foreach (heavy[i]) add_demand(heavy[i], HeavyPacket * HeavyPackets);
    $display("light: port %0d, %0d sources, classes 7 and 6 one cell every %0d cycles, ACTIVE_FLOW_LIMIT %0d",
             port, sources, period, limit);

    // warm-up, then the window
    for (int t = 0; t < warmup + window; t++) begin
      if (t == warmup) begin
        measuring = 1'b1;
        drained[port] = 0;
      end
      foreach (light[i]) if (t % period == phase[i]) add_demand(light[i], 1);
      if (measuring) begin
        if (shut_since[port][0] >= 0) shut_cycles++;
        foreach (light[i]) if (active(light[i])) light_places++;
      end
      @(posedge clk);
    end
    measuring = 1'b0;

    // cells granted against the token rate
    foreach (heavy[i]) heavy_cells += heavy[i].measured;
    foreach (light[i]) light_cells += light[i].measured;
    rate = real'(regs.port_rate[port]) / 65536.0 / 240.0;
    // The bucket gains at least PORT_RATE x (1 - CREDIT_MARGIN / 64) x 27/32 a cycle
    lowest = (1.0 - real'(regs.credit_margin) / 64.0) * 27.0 / 32.0 * rate * real'(window)
        - real'(BucketSlack);
    $display("light: over %0d cycles %0d cells granted (%5.1f %% of the port's rate), class 0 %0d, classes 7 and 6 %0d, %0d pages drained (%5.1f %%)",
             window, heavy_cells + light_cells,
             100.0 * real'(heavy_cells + light_cells) / (rate * real'(window)), heavy_cells,
             light_cells, drained[port], 100.0 * real'(drained[port]) / (rate * real'(window)));
    $display("light: classes 7 and 6 held %0.2f places on average, a class 0 flow was shut out %0.1f %% of the window",
             real'(light_places) / real'(window), 100.0 * real'(shut_cycles) / real'(window));
    if (heavy_cells == 0)
      fail($sformatf("light: class 0 got no credit in %0d cycles while classes 7 and 6 got %0d cells",
                     window, light_cells));
    if (real'(heavy_cells) < lowest - real'(light_cells))
      fail($sformatf(
           "light: class 0 granted %0d cells in %0d cycles, the port's token rate less the %0d cells of classes 7 and 6 gives at least %0d",
           heavy_cells,
           window,
           light_cells,
           int'(lowest) - light_cells
           ));
    foreach (heavy[i])
      if (heavy[i].measured == 0)
        fail($sformatf("light: backlogged class 0 flow of card %0d not granted in %0d cycles",
                       heavy[i].card, window));
    settle("light", 200000);
  endtask
