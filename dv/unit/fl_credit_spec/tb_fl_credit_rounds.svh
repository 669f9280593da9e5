// ============================================================================
// tb_fl_credit_rounds.svh : round-robin skips of backlogged flows
// ============================================================================

  // ==========================================================================
  // Skip monitor
  // ==========================================================================

  // Grants to a decision already in the pipeline may land once more
  localparam int RoundSlack = 1;

  int     round_port = -1;
  int     round_skips[int][int];  // waiting flow, other flow: grants to the other
  longint round_since[int];  // waiting flow eligible since, or -1
  longint round_total[int];  // grants_total at the last sample
  int     round_worst = 0;
  longint round_counted = 0;

  // Needs credit and passes the gates that this test keeps open, so only
  // the source pointers of its class decide when it is granted
  function automatic bit round_eligible(Flow f);
    return peer.up[f.card] && min3(GrantCells, need(f), FlowCap - outstanding(f)) > 0;
  endfunction

  always @(negedge clk) if (rst_n && round_port >= 0) round_step();

  function automatic void round_step();
    int granted[int];

    // grants since the last sample
    foreach (port_flows[round_port][i]) begin
      int k = port_flows[round_port][i];
      if (!round_total.exists(k)) round_total[k] = flows[k].grants_total;
      if (flows[k].grants_total != round_total[k]) granted[k] = 1;
      round_total[k] = flows[k].grants_total;
    end

    // Each grant skips the eligible flows of its class, active or not
    foreach (granted[o]) begin
      foreach (port_flows[round_port][i]) begin
        int k = port_flows[round_port][i];
        if (k == o || flows[k].cls != flows[o].cls || granted.exists(k)) continue;
        if (!round_since.exists(k) || round_since[k] < 0 || cycle - round_since[k] < GrantLag)
          continue;
        round_skips[k][o] = round_skips[k].exists(o) ? round_skips[k][o] + 1 : 1;
        round_counted++;
        if (round_skips[k][o] > round_worst) round_worst = round_skips[k][o];
        if (round_skips[k][o] > 1 + RoundSlack)
          violation($sformatf(
                    "flow %0d/%0d/%0d, eligible since cycle %0d, skipped %0d times for flow %0d/%0d/%0d of its class",
                    flows[k].card,
                    flows[k].port,
                    flows[k].cls,
                    round_since[k],
                    round_skips[k][o],
                    flows[o].card,
                    flows[o].port,
                    flows[o].cls
                    ));
      end
    end

    // a grant or a lapse starts the count again
    foreach (port_flows[round_port][i]) begin
      int k = port_flows[round_port][i];
      bit eligible = round_eligible(flows[k]);
      if (granted.exists(k) || !eligible) begin
        round_skips.delete(k);
        round_since[k] = -1;
      end
      if (eligible && (!round_since.exists(k) || round_since[k] < 0)) round_since[k] = cycle;
    end
  endfunction

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // Flows of three classes from every peer on one port, with packets of one
  // to six cells. Flows go idle and come back at random. The active limit
  // and the buffer gates are set so that they never close.
  task automatic rounds();
    int     classes[3] = '{1, 4, 7};
    int     idle[int];
    longint stop;
    int     cycles = 60000;
    void'($value$plusargs("cycles=%d", cycles));
    round_port                  = $urandom_range(NumPorts - 1);
    regs.active_flow_limit      = 11'(peers.size() * 3 + 1);
    regs.port_rate[round_port]  = 24'(200 << 16);
    foreach (peers[i])
      foreach (classes[c]) begin
        automatic Flow f = add_flow(peers[i], round_port, classes[c]);
        f.packet_cells = $urandom_range(6, 1);
        add_demand(f, f.packet_cells * $urandom_range(8, 2));
      end
    $display("rounds: %0d flows on port %0d", port_flows[round_port].size(), round_port);

    stop = cycle + cycles;
    while (cycle < stop) begin
      repeat (16) @(posedge clk);
      foreach (port_flows[round_port][i]) begin
        int  k = port_flows[round_port][i];
        Flow f = flows[k];
        if (idle.exists(k)) begin
          if ($urandom_range(99) < 2) idle.delete(k);
          continue;
        end
        if ($urandom_range(999) < 5) begin
          idle[k] = 1;
          continue;
        end
        if (f.backlog < 2 * f.packet_cells && $urandom_range(99) < 20)
          add_demand(f, f.packet_cells * $urandom_range(4, 1));
      end
    end
    round_port = -1;
    $display("rounds: %0d skips counted, at most %0d grants to one flow while another waited",
             round_counted, round_worst);
    if (round_counted == 0) fail("rounds: no flow ever waited for another of its class");
    settle("rounds", 60000);
  endtask
