// ============================================================================
// tb_fl_credit_chassis.svh : status load of a full chassis
// ============================================================================

  // ==========================================================================
  // Status intake monitor
  // ==========================================================================

  // Status entries that fl_frx holds in front of the intake: 60 in its queue
  // and two cells of 30 waiting to be split. More waiting would be dropped.
  localparam int IntakeHold = 120;
  // Longest wait of a status at the intake (specification, section 8.3)
  localparam int IntakeWait = 512;
  // Entries a source puts in one control cell, one entry a cycle
  localparam int CellEntries = 30;
  // Reset value of REFRESH_INTERVAL
  localparam int RefreshReset = 32768;

  bit     chassis_mode = 1'b0;
  bit     own_source = 1'b0;
  bit     chassis_measuring = 1'b0;
  longint chassis_phase[int];
  longint answer_since[int];  // flow: cycle its grant left the design
  bit     answer_delivered[int];  // flow: the grant has reached the source
  int     waiting_peak = 0;
  longint wait_peak = 0;
  longint loop_peak = 0;
  longint loops = 0;
  longint loop_start = 0;
  longint taken_count = 0;
  longint offered_count = 0;

  function automatic fl_regs_t reset_regs();
    fl_regs_t r;
    r = '0;
    for (int c = 0; c < NumClasses; c++) begin
      r.adm_voq_limit[c]  = 17'd4096;
      r.adm_pool_limit[c] = 17'(CFG.ext_pages);
    end
    r.adm_reserve      = 17'd80;
    r.seal_wait        = 16'd32;
    r.ctrl_wait        = 16'd64;
    r.refresh_interval = 20'(RefreshReset);
    r.link_mask        = 8'hFF;
    r.reach_aging      = 20'd8192;
    r.cell_lifetime    = 20'd4096;
    r.hole_timeout     = 16'd1024;
    for (int p = 0; p < NumPorts; p++) r.port_rate[p] = 24'd682667;
    r.credit_margin        = 6'd4;
    r.egq_port_limit       = 13'(CFG.egq_pages / 4);
    r.egq_global_limit     = 13'(CFG.egq_pages - CFG.egq_pages / 8);
    r.egq_complete_reserve = 13'(CFG.egq_pages / 16);
    r.active_flow_limit    = 11'(ActiveLimit);
    r.active_quantum       = 16'(ActiveQuantum);
    for (int c = 0; c < 6; c++) r.class_quantum[c] = 16'd8;
    r.flow_quantum = 16'd9216;
    return r;
  endfunction

  // Each source card sweeps its backlogged VOQs toward the design once an
  // interval, at a phase of its own, one entry a cycle in cells of 30. A cell
  // leaves when its last entry is written and crosses the fabric whole, so
  // its entries reach the receive side in the same cycle.
  function automatic void chassis_refresh();
    foreach (chassis_phase[card]) begin
      int     sent = 0;
      longint cell_due = 0;
      if ((cycle + chassis_phase[card]) % longint'(regs.refresh_interval) != 0) continue;
      if (!peer.up[card] || !source_sees_up[card]) continue;
      foreach (card_flows[card][i]) begin
        Flow f = flows[card_flows[card][i]];
        int  pooled = status_pool.size();
        if (f.backlog == 0) continue;
        if (sent % CellEntries == 0) cell_due = fabric_delay() + longint'(sent + CellEntries);
        owe_status(f);
        if (status_pool.size() > pooled) status_pool[$].due = cell_due;
        sent++;
      end
      if (chassis_measuring) offered_count += sent;
    end
  endfunction

  // Loops that opened before the window close unchecked
  function automatic void chassis_taken(Entry e);
    int     key = key_of(int'(e.st.card), int'(e.st.port), int'(e.st.cls));
    longint loop;
    if (answer_since.exists(key) && answer_delivered.exists(key)) begin
      loop = cycle - answer_since[key];
      answer_since.delete(key);
      answer_delivered.delete(key);
      if (chassis_measuring && loop_start <= cycle - loop) begin
        loops++;
        if (loop > loop_peak) loop_peak = loop;
        if (loop > 2 * delay_max + IntakeWait)
          violation($sformatf("chassis credit loop long: %0d/%0d/%0d took %0d cycles", e.st.card,
                              e.st.port, e.st.cls, loop));
      end
    end
    if (!chassis_measuring) return;
    taken_count++;
    if (cycle - e.due > wait_peak) wait_peak = cycle - e.due;
    if (cycle - e.due > IntakeWait)
      violation($sformatf("chassis status wait long: %0d/%0d/%0d waited %0d cycles", e.st.card,
                          e.st.port, e.st.cls, cycle - e.due));
  endfunction

  // Statuses that have reached the intake and wait there
  always @(negedge clk)
    if (rst_n && chassis_measuring && cycle % 8 == 0) begin
      int waiting;
      waiting = (cur_status != null) ? 1 : 0;
      foreach (status_pool[i]) if (status_pool[i].due <= cycle) waiting++;
      if (waiting > waiting_peak) waiting_peak = waiting;
      if (waiting > IntakeHold)
        violation($sformatf("chassis intake overflow: %0d statuses wait, fl_frx holds %0d",
                            waiting, IntakeHold));
    end

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // Every VOQ of 128 cards toward the design backlogged, at the reset
  // settings. The first report of each VOQ comes with its card's sweep.
  task automatic chassis();
    longint start;
    longint window;
    int     intervals = 2;
    void'($value$plusargs("intervals=%d", intervals));
    window = longint'(intervals) * longint'(regs.refresh_interval);
    watchdog_cycles = cycle + 2 * window + 100000;
    source_sees_up[OwnCard] = 1'b1;
    foreach (peers[i]) begin
      chassis_phase[peers[i]] = $urandom_range(int'(regs.refresh_interval) - 1);
      for (int p = 0; p < NumPorts; p++)
        for (int c = 0; c < NumClasses; c++) begin
          automatic Flow f = add_flow(peers[i], p, c);
          f.packet_cells = $urandom_range(39, 1);
          f.backlog      = f.packet_cells * 40;
          f.demand       = f.backlog;
        end
    end
    $display("chassis: %0d flows from %0d cards, refresh interval %0d", flows.size(), peers.size(),
             regs.refresh_interval);
    chassis_mode = 1'b1;

    // one whole sweep first, so every flow has reported
    repeat (int'(regs.refresh_interval)) @(posedge clk);
    chassis_measuring = 1'b1;
    start = cycle;
    loop_start = cycle;
    repeat (window) @(posedge clk);
    chassis_measuring = 1'b0;

    $display("chassis: over %0d cycles %0d refresh statuses offered, %0d statuses taken (%5.3f a cycle)",
             window, offered_count, taken_count, real'(taken_count) / real'(window));
    $display("chassis: at most %0d statuses waiting (%0d held), longest wait %0d cycles (bound %0d)",
             waiting_peak, IntakeHold, wait_peak, IntakeWait);
    $display("chassis: %0d credit loops, the longest %0d cycles (bound %0d)", loops, loop_peak,
             2 * delay_max + IntakeWait);
    if (taken_count == 0 || loops == 0) fail("chassis: no status taken or no credit loop closed");
  endtask
