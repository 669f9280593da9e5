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
  // Statuses taken in the window and not yet in the flow record, per flow
  Entry   unmerged[int][$];
  int     unmerged_count = 0;
  int     unmerged_peak = 0;
  longint merge_peak = 0;
  longint merged_count = 0;
  Entry   answer_taken[int];  // flow: the status that answers its grant
  Entry   in_record[int];  // flow: newest counts merged into its record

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

  // A status counts as taken at the port and as merged once the flow record
  // holds counts none older than its own, whether an operation of the flow
  // pipeline carried them in then or earlier. The waits and the credit loop
  // are checked up to the merge.
  function automatic void chassis_taken(Entry e);
    int key = key_of(int'(e.st.card), int'(e.st.port), int'(e.st.cls));
    bit known = in_record.exists(key) &&
        merged_into(e, in_record[key].st.demand, in_record[key].st.sent, in_record[key].st.returned);
    if (answer_since.exists(key) && answer_delivered.exists(key) && !answer_taken.exists(key)) begin
      if (known) close_loop(key, int'(e.st.card), int'(e.st.port), int'(e.st.cls));
      else answer_taken[key] = e;
    end
    if (!chassis_measuring) return;
    taken_count++;
    if (known) begin
      merged_count++;
      if (cycle - e.due > merge_peak) merge_peak = cycle - e.due;
      if (cycle - e.due > IntakeWait)
        violation($sformatf("chassis status merged late: %0d/%0d/%0d merged %0d cycles after arrival",
                            e.st.card, e.st.port, e.st.cls, cycle - e.due));
    end else begin
      unmerged[key].push_back(e);
      unmerged_count++;
      if (unmerged_count > unmerged_peak) unmerged_peak = unmerged_count;
    end
    if (cycle - e.due > wait_peak) wait_peak = cycle - e.due;
    if (cycle - e.due > IntakeWait)
      violation($sformatf("chassis status wait long: %0d/%0d/%0d waited %0d cycles", e.st.card,
                          e.st.port, e.st.cls, cycle - e.due));
  endfunction

  function automatic bit merged_into(Entry e, count_t demand, count_t sent, count_t returned);
    return !count_after(e.st.demand, demand) && !count_after(e.st.sent, sent) &&
        !count_after(e.st.returned, returned);
  endfunction

  function automatic void close_loop(int key, int card, int port, int cls);
    longint loop = cycle - answer_since[key];
    answer_since.delete(key);
    answer_delivered.delete(key);
    answer_taken.delete(key);
    if (chassis_measuring && loop_start <= cycle - loop) begin
      loops++;
      if (loop > loop_peak) loop_peak = loop;
      if (loop > 2 * delay_max + IntakeWait)
        violation($sformatf("chassis credit loop long: %0d/%0d/%0d took %0d cycles", card, port,
                            cls, loop));
    end
  endfunction

  function automatic void record_counts(int key, int card, int port, int cls, count_t demand,
                                        count_t sent, count_t returned);
    Entry r;
    if (!in_record.exists(key)) begin
      r = new;
      r.st.demand   = demand;
      r.st.sent     = sent;
      r.st.returned = returned;
      in_record[key] = r;
      return;
    end
    r = in_record[key];
    if (count_after(demand, r.st.demand)) r.st.demand = demand;
    if (count_after(sent, r.st.sent)) r.st.sent = sent;
    if (count_after(returned, r.st.returned)) r.st.returned = returned;
  endfunction

  // Loops that opened before the window close unchecked
  always @(posedge clk)
    if (rst_n && chassis_mode && dut.u_flow.d1_q.valid && dut.u_flow.d1_q.op == fl_credit_pkg::OP_STATUS) begin
      int     key;
      count_t demand;
      count_t sent;
      count_t returned;
      int     card;
      int     port;
      int     cls;
      card     = int'(dut.u_flow.d1_q.src);
      port     = int'(dut.u_flow.d1_q.port);
      cls      = int'(dut.u_flow.d1_q.cls);
      key      = key_of(card, port, cls);
      demand   = dut.u_flow.d1_demand_q;
      sent     = dut.u_flow.d1_sent_q;
      returned = dut.u_flow.d1_returned_q;
      record_counts(key, card, port, cls, demand, sent, returned);
      if (answer_taken.exists(key) && merged_into(answer_taken[key], demand, sent, returned))
        close_loop(key, card, port, cls);
      if (unmerged.exists(key)) begin
        Entry left[$];
        Entry e;
        left.delete();
        foreach (unmerged[key][i]) begin
          e = unmerged[key][i];
          if (!merged_into(e, demand, sent, returned)) begin
            left.push_back(e);
            continue;
          end
          merged_count++;
          unmerged_count--;
          if (cycle - e.due > merge_peak) merge_peak = cycle - e.due;
          if (cycle - e.due > IntakeWait)
            violation($sformatf("chassis status merged late: %0d/%0d/%0d merged %0d cycles after arrival",
                                e.st.card, e.st.port, e.st.cls, cycle - e.due));
        end
        unmerged[key] = left;
      end
    end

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
    // the window's last statuses are given the wait bound to be merged
    repeat (IntakeWait) @(posedge clk);
    foreach (unmerged[key])
      foreach (unmerged[key][i])
        violation($sformatf("chassis status not merged: %0d/%0d/%0d arrived at %0d",
                            unmerged[key][i].st.card, unmerged[key][i].st.port,
                            unmerged[key][i].st.cls, unmerged[key][i].due));
    $display("chassis: %0d statuses merged into the flow record, the longest %0d cycles after arrival (bound %0d), at most %0d taken and not merged",
             merged_count, merge_peak, IntakeWait, unmerged_peak);
    $display("chassis: %0d credit loops to the merge, the longest %0d cycles (bound %0d)", loops, loop_peak,
             2 * delay_max + IntakeWait);
    if (taken_count == 0 || loops == 0 || merged_count == 0)
      fail("chassis: no status taken, merged or no credit loop closed");
  endtask
