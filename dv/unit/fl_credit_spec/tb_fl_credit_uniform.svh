// ============================================================================
// tb_fl_credit_uniform.svh : uniform full load of four cards
// ============================================================================

  localparam int PageWords = 30;
  localparam int CellBytes = 240;
  localparam int PadPages = 32;
  localparam int UniformCards = 4;
  localparam int UniformRefresh = 8192;
  // 400 Gb/s at 600 MHz in line bytes a cycle, 16 fraction bits
  localparam longint SourceRate = 64'd5461333;
  // Receive side: control cells waiting to be split, status entries split
  localparam int RxCells = 32;
  localparam int RxEntries = 128;
  localparam int Target = 99;
  localparam int SampleCycles = 16;

  // ==========================================================================
  // Source VOQs toward the design
  // ==========================================================================

  // Pages queued at a source: words used, records that end in the page,
  // whether the page's last record goes on in the next page, and the words
  // of that record still to come
  class Voq;
    int     flow;
    int     page_words [$];
    int     page_ends  [$];
    bit     page_cont  [$];
    int     page_rest  [$];
    int     tail_words;
    int     tail_ends;
    int     since_end;
    longint reached;
    bit     owed;
    bit     in_cell;
    int     seen_granted;
    int     egress_pages;
  endclass

  // A cell in flight toward the egress, or a control cell toward the design
  class DataCell;
    longint due;
    int     flow;
    int     ends;
    bit     cont;
    int     rest;
    int     words;
  endclass

  class CtrlCell;
    longint     due;
    fl_status_t entries[$];
  endclass

  // A complete packet waiting for its port's line, and the pages it frees
  class LinePacket;
    int bytes;
    int pages;
  endclass

  // traffic
  int        packet_bytes = 64;
  int        record_words = 9;
  int        line_bytes = 84;
  int        uniform_classes = 6;
  bit        random_classes = 1'b0;
  bit        entry_per_event = 1'b0;

  bit        uniform_mode = 1'b0;
  bit        uniform_measuring = 1'b0;
  int        uniform_cards[UniformCards];
  Voq        voq_of[int];
  int        card_voqs[int][$];
  int        card_pointer[int];
  int        owe_queue[int][$];
  int        cell_flows[int][$];
  longint    cell_start[int];
  longint    line_acc[int];
  longint    packet_count[int];
  longint    refresh_phase[int];
  DataCell   in_flight[$];
  CtrlCell   ctrl_flight[$];
  CtrlCell   rx_cells[$];

  // egress: complete packets per port in completion order
  LinePacket line_queue[NumPorts][$];
  longint    line_credit[NumPorts];

  // figures over the window, per port
  longint    sent_bytes[NumPorts];
  longint    line_bytes_out[NumPorts];
  longint    cells_granted[NumPorts];
  longint    grant_count[NumPorts];
  longint    port_cells[NumPorts];
  longint    port_words[NumPorts];
  longint    port_seals[NumPorts];
  longint    waiting_sum[NumPorts];
  longint    covered_sum[NumPorts];
  longint    active_sum[NumPorts];
  longint    at_target[NumPorts];
  longint    samples = 0;
  longint    offered_entries = 0;
  longint    dropped_entries = 0;
  longint    taken_entries = 0;
  longint    stalled = 0;
  longint    stall_run = 0;
  longint    stall_longest = 0;
  longint    seals = 0;
  longint    cells_sent = 0;
  int        rx_cells_peak = 0;
  int        rx_entries_peak = 0;
  longint    port_dropped[NumPorts];
  longint    cells_landed = 0;
  longint    cells_close = 0;
  longint    landed_at = -1000;
  int        landed_card = -1;

  // Reference token bucket per port, in bytes with 16 fraction bits. It
  // keeps no tokens over a cycle in which no flow of the port can be
  // granted, so it shows only what the port earns while a flow waits with
  // demand the design has taken.
  bit        check_tokens = 1'b0;
  int        token_lag = 512;
  int        token_slack = 24;
  bit        token_shown[NumPorts];
  bit        flow_eligible[int];
  longint    need_since[int];
  longint    bucket[NumPorts];
  bit        port_eligible[NumPorts];
  longint    eligible_cycles[NumPorts];
  longint    eligible_flows[NumPorts];
  longint    eligible_granted[NumPorts];
  longint    eligible_tokens[NumPorts];
  longint    unspent[NumPorts];
  longint    unspent_run[NumPorts];
  longint    unspent_longest[NumPorts];
  longint    bucket_peak[NumPorts];
  longint    picks_refused = 0;
  longint    stat_cells = 0;
  longint    class_waiting[NumClasses];
  longint    class_granted[NumClasses];

  function automatic int pages_queued(Voq v);
    return v.page_words.size() + ((v.tail_words > 0) ? 1 : 0);
  endfunction

  function automatic int balance_of(Flow f);
    return count_diff(f.recv, f.sent) - f.returned;
  endfunction

  // demand is sent plus the queued pages, a partial tail page counting one
  function automatic void update_demand(Flow f, Voq v);
    int next = f.sent + pages_queued(v);
    if (next < f.demand) fail($sformatf("uniform: demand of %0d/%0d/%0d fell", f.card, f.port, f.cls));
    f.demand = next;
  endfunction

  // A VOQ owes a status entry. Merged, it joins its card's queue of entries
  // unless it already waits there or sits in the control cell being built.
  // Per event, every event writes an entry of its own. The counts are taken
  // when the cell leaves either way.
  function automatic void uniform_owe(Flow f);
    Voq v = voq_of[flow_at[key_of(f.card, f.port, f.cls)]];
    if (!entry_per_event && (v.owed || v.in_cell)) return;
    v.owed = 1'b1;
    owe_queue[f.card].push_back(v.flow);
  endfunction

  // Pages that end a packet restart the count toward padding
  function automatic void push_page(Voq v, int words, int ends, bit cont, int rest);
    v.page_words.push_back(words);
    v.page_ends.push_back(ends);
    v.page_cont.push_back(cont);
    v.page_rest.push_back(rest);
    v.since_end = (ends > 0 && !cont) ? 0 : v.since_end + 1;
    v.tail_words = 0;
    v.tail_ends  = 0;
  endfunction

  // A packet's record joins its VOQ's stream of 30-word pages. The tail page
  // is padded at the packet end once 32 pages have gone without an end.
  function automatic void add_packet(Voq v);
    Flow f = flows[v.flow];
    int  words = record_words;
    bit  was_empty = pages_queued(v) == 0;
    while (words > 0) begin
      int room = PageWords - v.tail_words;
      int take = (words < room) ? words : room;
      v.tail_words += take;
      words -= take;
      if (words == 0) v.tail_ends++;
      if (v.tail_words == PageWords) push_page(v, PageWords, v.tail_ends, words > 0, words);
    end
    if (v.since_end >= PadPages && v.tail_words > 0) push_page(v, v.tail_words, v.tail_ends, 1'b0, 0);
    v.reached = -1;
    update_demand(f, v);
    if (was_empty) uniform_owe(f);
  endfunction

  // ==========================================================================
  // Sources
  // ==========================================================================

  // Each card sends 400 Gb/s, every fourth packet to the design, those to
  // ports in turn, and to classes in turn or at random
  function automatic void uniform_packets(int card);
    line_acc[card] += SourceRate;
    while (line_acc[card] >= (longint'(line_bytes) << 16)) begin
      line_acc[card] -= longint'(line_bytes) << 16;
      packet_count[card]++;
      if (packet_count[card] % UniformCards == 0) begin
        longint n = packet_count[card] / UniformCards;
        int     port = int'(n % NumPorts);
        int     cls = random_classes ? $urandom_range(uniform_classes - 1) : int'((n / NumPorts) % uniform_classes);
        add_packet(voq_of[flow_at[key_of(card, port, cls)]]);
      end
    end
  endfunction

  // Seal a partial tail page the dequeue has reached with credit, return
  // the credit of an empty VOQ
  function automatic void uniform_voq_step(Voq v);
    Flow f = flows[v.flow];
    int  balance = balance_of(f);
    if (f.granted != v.seen_granted) begin
      if (uniform_measuring) grant_count[f.port]++;
      v.seen_granted = f.granted;
    end
    if (balance > 0 && v.page_words.size() == 0 && v.tail_words > 0) begin
      if (v.reached < 0) v.reached = cycle;
      if (cycle - v.reached >= int'(regs.seal_wait)) begin
        push_page(v, v.tail_words, v.tail_ends, 1'b0, 0);
        v.reached = -1;
        seals++;
        if (uniform_measuring) port_seals[f.port]++;
      end
    end else begin
      v.reached = -1;
    end
    if (balance > 0 && pages_queued(v) == 0) begin
      f.returned += balance;
      uniform_owe(f);
    end
  endfunction

  // One data cell a cycle to the design, VOQs in turn, each served until its
  // credit is spent or it has nothing to send
  function automatic void uniform_send(int card);
    int      list[$] = card_voqs[card];
    int      pick = -1;
    int      words;
    Voq      v;
    Flow     f;
    DataCell c;
    for (int k = 0; k < list.size(); k++) begin
      int i = (card_pointer[card] + k) % list.size();
      Voq w = voq_of[list[i]];
      if (w.page_words.size() > 0 && balance_of(flows[w.flow]) > 0) begin
        pick = i;
        break;
      end
    end
    if (pick < 0) return;
    card_pointer[card] = pick;
    v = voq_of[list[pick]];
    f = flows[v.flow];

    c      = new;
    c.due  = fabric_delay() + data_delay;
    c.flow = v.flow;
    c.ends = v.page_ends.pop_front();
    c.cont = v.page_cont.pop_front();
    c.rest = v.page_rest.pop_front();
    words  = v.page_words.pop_front();
    c.words = words;
    in_flight.push_back(c);
    f.sent++;
    cells_sent++;
    if (uniform_measuring) begin
      sent_bytes[f.port] += longint'(c.ends) * line_bytes;
      port_cells[f.port]++;
      port_words[f.port] += words;
    end

    // under a closing grant the VOQ stops after a page that ends a packet
    if (f.close && !c.cont && balance_of(f) > 0) begin
      f.returned += balance_of(f);
      uniform_owe(f);
    end
    if (balance_of(f) == 0 && pages_queued(v) > 0) uniform_owe(f);
    if (pages_queued(v) == 0) uniform_owe(f);
    if (balance_of(f) == 0 || v.page_words.size() == 0) card_pointer[card] = (pick + 1) % list.size();
  endfunction

  // Entries are written one a cycle into the card's control cell toward the
  // design. The cell leaves full or CTRL_WAIT after its first entry, and its
  // entries carry the counts of that moment.
  function automatic void uniform_control(int card);
    if (owe_queue[card].size() > 0) begin
      Voq v = voq_of[owe_queue[card].pop_front()];
      v.owed    = 1'b0;
      v.in_cell = 1'b1;
      if (cell_flows[card].size() == 0) cell_start[card] = cycle;
      cell_flows[card].push_back(v.flow);
    end
    if (cell_flows[card].size() == CtrlEntries ||
        (cell_flows[card].size() > 0 && cycle - cell_start[card] >= int'(regs.ctrl_wait))) begin
      CtrlCell cc = new;
      cc.due = fabric_delay() + ctrl_delay;
      foreach (cell_flows[card][i]) begin
        Flow        f = flows[cell_flows[card][i]];
        fl_status_t st;
        voq_of[cell_flows[card][i]].in_cell = 1'b0;
        st.card     = card_t'(f.card);
        st.port     = f.port;
        st.cls      = f.cls;
        st.demand   = count_t'(f.demand);
        st.sent     = count_t'(f.sent);
        st.returned = count_t'(f.returned);
        cc.entries.push_back(st);
      end
      if (uniform_measuring) offered_entries += cc.entries.size();
      cell_flows[card].delete();
      ctrl_flight.push_back(cc);
    end
  endfunction

  function automatic void uniform_refresh(int card);
    if ((cycle + refresh_phase[card]) % longint'(regs.refresh_interval) != 0) return;
    foreach (card_voqs[card][i]) begin
      Voq v = voq_of[card_voqs[card][i]];
      if (pages_queued(v) > 0) uniform_owe(flows[v.flow]);
    end
  endfunction

  // ==========================================================================
  // Receive side and egress
  // ==========================================================================

  // A control cell that finds the cell queue full loses its entries. Cells
  // are split one entry a cycle into the status queue in front of the design.
  function automatic void uniform_receive();
    int waiting;
    for (int i = ctrl_flight.size() - 1; i >= 0; i--)
      if (ctrl_flight[i].due <= cycle) begin
        if (uniform_measuring && ctrl_flight[i].entries.size() > 0) begin
          int from = int'(ctrl_flight[i].entries[0].card);
          cells_landed++;
          if (from != landed_card && cycle - landed_at <= 4) cells_close++;
          landed_at   = cycle;
          landed_card = from;
        end
        if (rx_cells.size() < RxCells) begin
          rx_cells.push_back(ctrl_flight[i]);
        end else if (uniform_measuring) begin
          dropped_entries += ctrl_flight[i].entries.size();
          foreach (ctrl_flight[i].entries[k]) port_dropped[ctrl_flight[i].entries[k].port]++;
        end
        ctrl_flight.delete(i);
      end
    waiting = status_pool.size() + ((cur_status != null) ? 1 : 0);
    if (rx_cells.size() > 0 && waiting < RxEntries) begin
      Entry e = new;
      e.due  = cycle;
      e.st   = rx_cells[0].entries.pop_front();
      e.card = int'(e.st.card);
      status_pool.push_back(e);
      if (rx_cells[0].entries.size() == 0) void'(rx_cells.pop_front());
    end
    if (uniform_measuring) begin
      if (rx_cells.size() > rx_cells_peak) rx_cells_peak = rx_cells.size();
      if (waiting > rx_entries_peak) rx_entries_peak = waiting;
    end
  endfunction

  // A cell lands: reassembly retires it, and each record it ends is a
  // complete packet for the line. A page is freed with the last packet
  // that has words in it.
  function automatic void uniform_arrivals();
    for (int i = in_flight.size() - 1; i >= 0; i--) begin
      DataCell  c = in_flight[i];
      Flow      f;
      Voq       v;
      fl_open_t ev;
      if (c.due > cycle) continue;
      in_flight.delete(i);
      f = flows[c.flow];
      v = voq_of[c.flow];
      f.received++;
      cells_arrived++;
      retire_queue.push_back(f.card);
      port_pages[f.port]++;
      total_pages++;
      v.egress_pages++;
      for (int r = 0; r < c.ends; r++) begin
        LinePacket lp = new;
        lp.bytes = line_bytes;
        lp.pages = (r == 0) ? v.egress_pages - 1 : 0;
        if (r == c.ends - 1 && !c.cont) lp.pages++;
        line_queue[f.port].push_back(lp);
      end
      if (c.ends > 0) v.egress_pages = c.cont ? 1 : 0;
      f.open_now   = c.cont;
      f.remaining  = c.cont ? (c.rest + PageWords - 1) / PageWords : 0;
      ev.src       = card_t'(f.card);
      ev.port      = f.port;
      ev.cls       = f.cls;
      ev.received  = count_t'(f.received);
      ev.open      = f.open_now;
      ev.remaining = 6'(f.remaining);
      ev.spare     = word_idx_t'(PageWords - c.words);
      post_open(ev);
      if (uniform_measuring) bucket[f.port] += longint'((PageWords - c.words) * 8) << 16;
    end
  endfunction

  // Ports send their complete packets at PORT_RATE
  function automatic void uniform_line();
    for (int p = 0; p < NumPorts; p++) begin
      line_credit[p] += longint'(regs.port_rate[p]);
      if (line_queue[p].size() == 0) begin
        if (line_credit[p] > (longint'(line_bytes) << 16)) line_credit[p] = longint'(line_bytes) << 16;
        continue;
      end
      if (line_credit[p] >= (longint'(line_queue[p][0].bytes) << 16)) begin
        LinePacket lp = line_queue[p].pop_front();
        line_credit[p] -= longint'(lp.bytes) << 16;
        if (uniform_measuring) line_bytes_out[p] += lp.bytes;
        port_pages[p] -= lp.pages;
        total_pages -= lp.pages;
      end
    end
  endfunction

  // Flows waiting without credit, flows holding coverage, and whether the
  // port's pages and coverage are at or above 24 x (active flows + 3)
  function automatic void uniform_sample();
    samples++;
    for (int p = 0; p < NumPorts; p++) begin
      int covered = 0;
      int holding = 0;
      int actives = 0;
      foreach (port_flows[p][i]) begin
        Flow f = flows[port_flows[p][i]];
        int  flow_cover = coverage(f);
        if (!voq_of.exists(port_flows[p][i])) continue;
        if (pages_queued(voq_of[port_flows[p][i]]) > 0 && balance_of(f) <= 0) waiting_sum[p]++;
        if (flow_cover > 0) begin
          holding++;
          covered += flow_cover;
        end
        if (active(f)) actives++;
      end
      covered_sum[p] += holding;
      active_sum[p] += actives;
      if (port_pages[p] + covered >= 24 * (actives + 3)) at_target[p]++;
    end
  endfunction

  // A flow can be granted when its need by the counts the design has taken
  // has been positive for token_lag cycles and every gate passes with a
  // margin. Inactive flows count only in classes 0 to 5 and with two places
  // free, and active flows near ACTIVE_QUANTUM only while no flow is shut
  // out, so that giving way and handed-down places never make a port look
  // idle that the design may rightly hold back.
  function automatic void uniform_token_step();
    int reservation[int];
    int port_cover[NumPorts];
    int actives[NumPorts];
    bit shut_out[NumPorts];
    int all_cover = 0;
    int margin = 16;
    for (int p = 0; p < NumPorts; p++) begin
      port_cover[p] = 0;
      actives[p] = 0;
      shut_out[p] = 1'b0;
      port_eligible[p] = 1'b0;
    end
    foreach (flows[i]) begin
      Flow f = flows[i];
      int  flow_cover = coverage(f);
      if (!voq_of.exists(i)) continue;
      if (!reservation.exists(f.card)) reservation[f.card] = 0;
      reservation[f.card] += flow_cover;
      port_cover[f.port] += flow_cover;
      all_cover += flow_cover;
      if (active(f)) actives[f.port]++;
      if (need(f) > 0) begin
        if (!need_since.exists(i)) need_since[i] = cycle;
      end else if (need_since.exists(i)) begin
        need_since.delete(i);
      end
    end
    foreach (flows[i]) begin
      Flow f = flows[i];
      if (voq_of.exists(i) && need(f) > 0 && !active(f) && actives[f.port] >= int'(regs.active_flow_limit))
        shut_out[f.port] = 1'b1;
    end
    foreach (flows[i]) begin
      Flow f = flows[i];
      int  p = f.port;
      int  g;
      bit  can;
      flow_eligible[i] = 1'b0;
      if (!voq_of.exists(i) || !need_since.exists(i) || cycle - need_since[i] < token_lag) continue;
      if (!peer.up[f.card] || !source_sees_up[f.card]) continue;
      g = min3(GrantCells, need(f), FlowCap - outstanding(f));
      if (g <= 0) continue;
      if (reservation[f.card] + g > WindowCells - margin) continue;
      if (port_pages[p] + port_cover[p] + g >= int'(regs.egq_port_limit) - margin) continue;
      if (total_pages + all_cover + g >= int'(regs.egq_global_limit) - margin) continue;
      if (active(f)) can = (f.used < int'(regs.active_quantum) - GrantCells) || !shut_out[p];
      else can = (f.cls <= 5) && (actives[p] <= int'(regs.active_flow_limit) - 2);
      if (!can) continue;
      flow_eligible[i] = 1'b1;
      port_eligible[p] = 1'b1;
      eligible_flows[p]++;
      class_waiting[f.cls]++;
    end

    // gain at the high rate only while clearly below the backlog target
    for (int p = 0; p < NumPorts; p++) begin
      longint rate = longint'(regs.port_rate[p]);
      longint slack = longint'(token_slack * CellBytes) << 16;
      bit     below = port_pages[p] + port_cover[p] + 8 < 24 * (actives[p] + 3);
      longint gain = below ? rate * (64 + longint'(regs.credit_margin)) / 64
                           : rate * (64 - longint'(regs.credit_margin)) / 64;
      bucket[p] += gain;
      if (bucket[p] < -slack) bucket[p] = -slack;
      if (!port_eligible[p]) begin
        if (bucket[p] > 0) bucket[p] = 0;
        unspent_run[p] = 0;
        continue;
      end
      eligible_cycles[p]++;
      eligible_tokens[p] += gain;
      if (bucket[p] > bucket_peak[p]) bucket_peak[p] = bucket[p];
      if (bucket[p] > slack) begin
        if (!token_shown[p]) show_waiting(p);
        unspent[p] += bucket[p] - slack;
        bucket[p] = slack;
        unspent_run[p]++;
        if (unspent_run[p] > unspent_longest[p]) unspent_longest[p] = unspent_run[p];
      end else begin
        unspent_run[p] = 0;
      end
    end
  endfunction

  // The flows of a port that waited with taken demand when its tokens
  // first passed the slack
  function automatic void show_waiting(int p);
    token_shown[p] = 1'b1;
    $display("uniform: [%0d] port %0d holds %0d cells of tokens past the slack, flows with taken demand:",
             cycle, p, token_slack);
    foreach (port_flows[p][i]) begin
      int  k = port_flows[p][i];
      Flow f = flows[k];
      if (!voq_of.exists(k) || !need_since.exists(k)) continue;
      $display("uniform:   %0d/%0d/%0d%s need %0d for %0d cycles, outstanding %0d, coverage %0d, open %0b (%0d cells to come), used %0d, status taken %0d cycles ago, %0d pages at the source, balance %0d",
               f.card, f.port, f.cls, flow_eligible[k] ? " (can be granted)" : "", need(f), cycle - need_since[k], outstanding(f), coverage(f),
               f.open_now, f.remaining, f.used, cycle - f.status_at, pages_queued(voq_of[k]), balance_of(f));
    end
  endfunction

  // Grants the design sends are paid from the reference bucket
  function automatic void uniform_charge(Flow f, int g);
    if (!uniform_measuring) return;
    bucket[f.port] -= longint'(g * CellBytes) << 16;
    class_granted[f.cls] += g;
    if (port_eligible[f.port]) eligible_granted[f.port] += g;
  endfunction

  always @(negedge clk)
    if (rst_n && uniform_mode) begin
      foreach (uniform_cards[i]) begin
        automatic int card = uniform_cards[i];
        if (!peer.up[card] || !source_sees_up[card]) continue;
        uniform_packets(card);
        foreach (card_voqs[card][k]) uniform_voq_step(voq_of[card_voqs[card][k]]);
        uniform_send(card);
        uniform_refresh(card);
        uniform_control(card);
      end
      uniform_receive();
      uniform_arrivals();
      uniform_line();
      if (uniform_measuring) uniform_token_step();
      if (uniform_measuring && cycle % SampleCycles == 0) uniform_sample();
    end

  // Grants and refused picks the design signals on its statistics port
  always @(posedge clk)
    if (rst_n && uniform_measuring) begin
      if (stat.refused) picks_refused++;
      if (stat.grant) stat_cells += stat.grant_cells;
    end

  // Entries taken, and cycles an offered entry was refused
  always @(posedge clk)
    if (rst_n && uniform_measuring && status_valid) begin
      if (status_ready) begin
        taken_entries++;
        stall_run = 0;
      end else begin
        stalled++;
        stall_run++;
        if (stall_run > stall_longest) stall_longest = stall_run;
      end
    end

  // ==========================================================================
  // Test
  // ==========================================================================

  function automatic void uniform_regs();
    regs                  = reset_regs();
    regs.refresh_interval = 20'(UniformRefresh);
  endfunction

  // Three source cards and the design's own send uniform traffic of one
  // packet size at 400 Gb/s, a quarter of it to the design. Every status
  // entry crosses the receive side's queues.
  task automatic uniform64();
    int  warmup = 40000;
    int  window = 200000;
    real lowest = 1000.0;
    real highest = 0.0;
    int  flows_per_port;
    void'($value$plusargs("warmup=%d", warmup));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("classes=%d", uniform_classes));
    void'($value$plusargs("sizes=%d", packet_bytes));
    void'($value$plusargs("data_delay=%d", data_delay));
    void'($value$plusargs("ctrl_delay=%d", ctrl_delay));
    void'($value$plusargs("token_lag=%d", token_lag));
    void'($value$plusargs("token_slack=%d", token_slack));
    random_classes  = $test$plusargs("random_classes");
    entry_per_event = $test$plusargs("entry_per_event");
    check_tokens    = $test$plusargs("check_tokens");
    if (uniform_classes < 1 || uniform_classes > NumClasses) fail($sformatf("uniform: %0d classes", uniform_classes));
    if (packet_bytes < 64 || packet_bytes > 9216) fail($sformatf("uniform: %0d-byte packets", packet_bytes));

    // a record is the packet and its 8-byte delimiter in whole words
    record_words   = (packet_bytes + 8 + 7) / 8;
    line_bytes     = packet_bytes + 20;
    flows_per_port = UniformCards * uniform_classes;
    watchdog_cycles = cycle + warmup + window + 10000;
    source_sees_up[OwnCard] = 1'b1;
    foreach (peers[i]) uniform_cards[i] = peers[i];

    foreach (uniform_cards[i]) begin
      int card = uniform_cards[i];
      refresh_phase[card] = $urandom_range(int'(regs.refresh_interval) - 1);
      line_acc[card]      = longint'($urandom_range(line_bytes - 1)) << 16;
      packet_count[card]  = $urandom_range(UniformCards - 1);
      card_pointer[card]  = 0;
      for (int p = 0; p < NumPorts; p++)
        for (int c = 0; c < uniform_classes; c++) begin
          automatic Flow f = add_flow(card, p, c);
          automatic Voq  v = new;
          v.flow    = flow_at[key_of(card, p, c)];
          v.reached = -1;
          voq_of[v.flow] = v;
          card_voqs[card].push_back(v.flow);
        end
    end
    for (int p = 0; p < NumPorts; p++) line_credit[p] = 0;
    $display("uniform: cards %p, %0d flows, %0d-byte packets (records of %0d words, %0d line bytes), %0d classes %s, %s",
             uniform_cards, flows.size(), packet_bytes, record_words, line_bytes, uniform_classes,
             random_classes ? "at random" : "in turn", entry_per_event ? "an entry per event" : "owed entries merged");
    $display("uniform: CTRL_WAIT %0d, SEAL_WAIT %0d, REFRESH_INTERVAL %0d, ACTIVE_FLOW_LIMIT %0d, CREDIT_MARGIN %0d, warm-up %0d, window %0d",
             regs.ctrl_wait, regs.seal_wait, regs.refresh_interval, regs.active_flow_limit,
             regs.credit_margin, warmup, window);
    uniform_mode = 1'b1;

    repeat (warmup) @(posedge clk);
    foreach (flows[i]) flows[i].measured = 0;
    uniform_measuring = 1'b1;
    measuring = 1'b1;
    repeat (window) @(posedge clk);
    uniform_measuring = 1'b0;
    measuring = 1'b0;

    // figures per port
    foreach (flows[i]) cells_granted[flows[i].port] += flows[i].measured;
    for (int p = 0; p < NumPorts; p++) begin
      real rate = real'(regs.port_rate[p]) / 65536.0;
      real tokens = rate * (1.0 + real'(regs.credit_margin) / 64.0) * real'(window) / real'(CellBytes);
      real carried = 100.0 * real'(sent_bytes[p]) / (rate * real'(window));
      real line = 100.0 * real'(line_bytes_out[p]) / (rate * real'(window));
      real per_grant = (grant_count[p] > 0) ? real'(cells_granted[p]) / real'(grant_count[p]) : 0.0;
      real fill = (port_cells[p] > 0) ? real'(port_words[p]) / real'(port_cells[p]) : 0.0;
      real sealed = (grant_count[p] > 0) ? real'(port_seals[p]) / real'(grant_count[p]) : 0.0;
      $display("uniform: port %0d granted %0d cells of a token rate of %0.0f, %0d grants of %4.2f cells, cells of %5.2f words, %4.2f seals a grant",
               p, cells_granted[p], tokens, grant_count[p], per_grant, fill, sealed);
      $display("uniform: port %0d cells sent carry %6.2f %% of its rate, %6.2f %% delivered on the line, of %0d flows %5.2f wait without credit, %5.2f hold coverage, %5.2f active, at or above the backlog target %5.1f %% of the time",
               p, carried, line, flows_per_port, real'(waiting_sum[p]) / real'(samples),
               real'(covered_sum[p]) / real'(samples), real'(active_sum[p]) / real'(samples),
               100.0 * real'(at_target[p]) / real'(samples));
      $display("uniform: port %0d flows waited with taken demand in %5.2f %% of cycles (%5.2f such flows on average), granted %0d cells there against %0.0f tokens, %0.1f cells of tokens unspent past a slack of %0d, at most %0d cycles in a row, reference bucket peak %0.1f cells, %0d entries dropped",
               p, 100.0 * real'(eligible_cycles[p]) / real'(window),
               (eligible_cycles[p] > 0) ? real'(eligible_flows[p]) / real'(eligible_cycles[p]) : 0.0,
               eligible_granted[p], real'(eligible_tokens[p]) / 65536.0 / real'(CellBytes),
               real'(unspent[p]) / 65536.0 / real'(CellBytes), token_slack, unspent_longest[p],
               real'(bucket_peak[p]) / 65536.0 / real'(CellBytes), port_dropped[p]);
      if (check_tokens && unspent[p] > 0)
        violation($sformatf("uniform: port %0d left %0.1f cells of tokens unspent while a flow waited with taken demand",
                            p, real'(unspent[p]) / 65536.0 / real'(CellBytes)));
      if (line < lowest) lowest = line;
      if (line > highest) highest = line;
      if (line < real'(Target))
        violation($sformatf("uniform: port %0d delivered %5.2f %% of its rate, target %0d %%", p, line, Target));
    end
    $display("uniform: over %0d cycles %0d status entries offered, %0d taken (%5.3f a cycle), ENTRY_DROP %0d",
             window, offered_entries, taken_entries, real'(taken_entries) / real'(window), dropped_entries);
    $display("uniform: status_ready low under a waiting entry in %0d cycles, at most %0d in a row",
             stalled, stall_longest);
    $display("uniform: at most %0d control cells and %0d status entries waiting (queues of %0d and %0d), %0d cells sent, %0d seals",
             rx_cells_peak, rx_entries_peak, RxCells, RxEntries, cells_sent, seals);
    $display("uniform: the design signalled %0d cells granted and %0d picks refused", stat_cells, picks_refused);
    for (int c = 0; c < uniform_classes; c++)
      $display("uniform: class %0d granted %0d cells, %5.2f flows of it on average can be granted and wait",
               c, class_granted[c], real'(class_waiting[c]) / real'(window));
    $display("uniform: %0d control cells landed, %5.2f entries a cell, %0d within 4 cycles of a cell of another source",
             cells_landed, (cells_landed > 0) ? real'(offered_entries) / real'(cells_landed) : 0.0, cells_close);
    $display("uniform: ports delivered %6.2f %% to %6.2f %% of their rate", lowest, highest);
    uniform_mode = 1'b0;
  endtask
