// ============================================================================
// tb_fl_credit_strict.svh : strict classes shut out behind full places
// ============================================================================

  // Flows in the places send 9,216-byte packets and hold enough of them to
  // stay backlogged through a case
  localparam int LongPacket = 39;
  localparam int FillPackets = 40;
  localparam int StrictPackets = 12;
  // Cells land this long after they leave their source, longer than the time
  // between two grants to one flow in a place. A flow in a place then always
  // has cells in flight and never leaves the active set by itself.
  localparam int StrictDataDelay = 900;
  localparam int StrictLifetime = 1024;
  localparam int StrictWindow = 16000;
  // A closing grant may be decided this long after its shut-out flow entered
  localparam int WayLag = GrantLag + 64;

  // ==========================================================================
  // Giving-way monitor
  // ==========================================================================

  bit     way_watch       [NumPorts];
  longint way_since       [NumPorts] [3];  // shut-out flow of the level since, or -1
  longint way_last        [NumPorts] [3];  // last cycle with a shut-out flow of the level
  longint way_total       [int];
  int     way_closing     [NumPorts];
  int     way_wrong       [NumPorts];

  // Classes 0 to 5 count as one level when flows give way
  function automatic int way_level(int cls);
    return (cls >= 6) ? cls - 5 : 0;
  endfunction

  function automatic void strict_regs();
    regs.cell_lifetime = 20'(StrictLifetime);
  endfunction

  always @(negedge clk) if (rst_n) way_step();

  function automatic void way_step();
    for (int p = 0; p < NumPorts; p++) begin
      int count = 0;
      bit shut[3] = '{default: 1'b0};
      if (!way_watch[p]) continue;

      // shut-out levels
      foreach (port_flows[p][i]) if (active(flows[port_flows[p][i]])) count++;
      if (count >= int'(regs.active_flow_limit))
        foreach (port_flows[p][i]) begin
          Flow o = flows[port_flows[p][i]];
          if (!active(o) && need(o) > 0) shut[way_level(o.cls)] = 1'b1;
        end
      for (int l = 0; l < 3; l++) begin
        if (!shut[l]) begin
          way_since[p][l] = -1;
        end else begin
          if (way_since[p][l] < 0) way_since[p][l] = cycle;
          way_last[p][l] = cycle;
        end
      end

      // grants of this cycle
      foreach (port_flows[p][i]) begin
        int  k = port_flows[p][i];
        Flow f = flows[k];
        int  g;
        if (!way_total.exists(k)) way_total[k] = f.grants_total;
        g = int'(f.grants_total - way_total[k]);
        way_total[k] = f.grants_total;
        if (g > 0) way_grant(f, g, f.close_sent, f.used - g);
      end
    end
  endfunction

  // A closing grant needs a shut-out flow of the flow's level or above. An
  // open grant past the quantum is wrong once such a flow has waited.
  function automatic void way_grant(Flow f, int g, bit close, int used_before);
    int level = way_level(f.cls);
    bit reason = 1'b0;
    for (int l = level; l < 3; l++) if (way_last[f.port][l] >= cycle - WayLag) reason = 1'b1;
    if (close) begin
      way_closing[f.port]++;
      if (!reason) begin
        way_wrong[f.port]++;
        violation($sformatf(
                  "closing grant to %0d/%0d/%0d with no shut-out flow of class %0s for %0d cycles",
                  f.card,
                  f.port,
                  f.cls,
                  (f.cls >= 6) ? $sformatf("%0d or above", f.cls) : "0 to 7",
                  WayLag
                  ));
      end
      return;
    end
    if (used_before < int'(regs.active_quantum) + GrantCells) return;
    for (int l = level; l < 3; l++)
      if (way_since[f.port][l] >= 0 && cycle - way_since[f.port][l] > GrantLag + 16)
        violation($sformatf(
                  "open grant to %0d/%0d/%0d after %0d cells while a flow of level %0d has been shut out for %0d cycles",
                  f.card,
                  f.port,
                  f.cls,
                  used_before,
                  l,
                  cycle - way_since[f.port][l]
                  ));
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================

  // Every flow in a place may still be granted the rest of an open packet,
  // its outstanding credit and one grant already decided before the first
  // of them leaves, all at the lowest token rate. Each of its grants can
  // wait one credit loop, and freeing the place and granting the strict
  // flow take one loop each.
  function automatic longint strict_bound(int places, real rate_low);
    int     per_flow = LongPacket + FlowCap + GrantCells;
    longint loop = 2 * GrantLag + 3 * delay_max + 2 * ctrl_delay + data_delay;
    longint grants = (per_flow + GrantCells - 1) / GrantCells;
    return longint'(real'(places * per_flow) / rate_low) + (grants + 2) * loop;
  endfunction

  function automatic longint port_granted(int port);
    longint total = 0;
    foreach (port_flows[port][i]) total += flows[port_flows[port][i]].grants_total;
    return total;
  endfunction

  // Backlogged flows of the given cards and classes take every place of the
  // port and pass their quantum, then a flow of class cls asks for credit
  task automatic strict_case(int port, int fill_cards[$], int fill_classes[$], int card, int cls);
    Flow    fill[$];
    Flow    strict;
    int     places = int'(regs.active_flow_limit);
    real    rate = real'(regs.port_rate[port]) / 65536.0 / 240.0;
    real    rate_low = rate * (1.0 - real'(regs.credit_margin) / 64.0) * 27.0 / 32.0;
    real    lowest;
    longint bound = strict_bound(places, rate_low);
    longint start;
    longint waited;
    longint window_start;
    longint cells;
    string  name = $sformatf("strict wait, class %0d on port %0d", cls, port);
    way_watch[port] = 1'b1;

    // places
    foreach (fill_cards[i]) begin
      automatic Flow f = add_flow(fill_cards[i], port, fill_classes[i]);
      f.packet_cells = LongPacket;
      fill.push_back(f);
      add_demand(f, LongPacket * FillPackets);
    end
    strict = add_flow(card, port, cls);
    strict.packet_cells = LongPacket;
    start = cycle;
    forever begin
      automatic bit held = 1'b1;
      foreach (fill[i]) if (!active(fill[i]) || fill[i].used < int'(regs.active_quantum) + GrantCells) held = 1'b0;
      if (held) break;
      if (cycle - start > 40000) fail($sformatf("%s: the places never all passed the quantum", name));
      @(posedge clk);
    end
    $display("%s: %0d places held past the quantum after %0d cycles", name, places, cycle - start);

    // strict flow asks
    add_demand(strict, LongPacket * StrictPackets);
    while (strict.rep_demand != strict.demand) @(posedge clk);
    start = cycle;
    while (strict.first_grant < 0 && cycle - start <= 2 * bound) @(posedge clk);
    waited = (strict.first_grant < 0) ? cycle - start : strict.first_grant - start;
    $display("%s: %0s after %0d cycles (bound %0d), %0d closing grants on the port",
             name, (strict.first_grant < 0) ? "not granted" : "granted", waited, bound,
             way_closing[port]);
    if (strict.first_grant < 0 || waited > bound)
      violation($sformatf(
                "class %0d flow %0d/%0d/%0d %0s %0d cycles after its status, bound %0d",
                cls,
                card,
                port,
                cls,
                (strict.first_grant < 0) ? "still waits" : "granted",
                waited,
                bound
                ));

    // grant rate with the strict flow in
    window_start = cycle;
    cells = port_granted(port);
    repeat (StrictWindow) @(posedge clk);
    cells = port_granted(port) - cells;
    lowest = rate_low * real'(StrictWindow) - real'(2 * GrantCells);
    $display("%s: %0d cells granted over %0d cycles, %5.1f %% of PORT_RATE (at least %0d), class %0d %0d cells in all",
             name, cells, StrictWindow, 100.0 * real'(cells) / (rate * real'(StrictWindow)),
             int'(lowest), cls, strict.grants_total);
    if (real'(cells) < lowest)
      violation($sformatf("port %0d granted %0d cells in %0d cycles from cycle %0d, the token rate gives at least %0d",
                          port, cells, StrictWindow, window_start, int'(lowest)));
    foreach (fill[i])
      if (fill[i].backlog == 0)
        fail($sformatf("%s: flow of card %0d ran dry inside the window", name, fill[i].card));
  endtask

  // Two places at the reset PORT_RATE: class 7 and class 6 behind class 0,
  // and class 7 behind class 6. Then the reset ACTIVE_FLOW_LIMIT at a faster
  // port, every place held by classes 0 and 3, which share the port equally.
  task automatic strict_wait();
    int fill_cards[$];
    int fill_classes[$];
    watchdog_cycles = cycle + 600000;
    data_delay = StrictDataDelay;
    for (int p = 0; p < NumPorts; p++) for (int l = 0; l < 3; l++) begin
      way_since[p][l] = -1;
      way_last[p][l]  = -1;
    end

    // two places
    regs.active_flow_limit = 11'd2;
    fork
      strict_case(0, '{peers[0], peers[1]}, '{0, 0}, peers[2], 7);
      strict_case(1, '{peers[3], peers[4]}, '{0, 0}, peers[5], 6);
      strict_case(2, '{peers[6], peers[7]}, '{6, 6}, peers[8], 7);
    join

    // reset limit
    regs.active_flow_limit = 11'(ActiveLimit);
    for (int p = 3; p < 5; p++) regs.port_rate[p] = 24'(60 << 16);
    fill_cards.delete();
    fill_classes.delete();
    for (int i = 0; i < ActiveLimit; i++) begin
      fill_cards.push_back(peers[i%peers.size()]);
      fill_classes.push_back(((i + i / peers.size()) % 2 == 0) ? 0 : 3);
    end
    fork
      strict_case(3, fill_cards, fill_classes, peers[1], 7);
      strict_case(4, fill_cards, fill_classes, peers[2], 6);
    join

    $display("strict wait: %0d closing grants, %0d without a shut-out flow allowed to take the place",
             closing_grants, way_wrong.sum());
    settle("strict wait", 400000);
  endtask
