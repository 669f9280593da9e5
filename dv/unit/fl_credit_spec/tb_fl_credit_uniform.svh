// ============================================================================
// tb_fl_credit_uniform.svh : uniform 64-byte load of four cards
// ============================================================================

  // A 64-byte packet is a record of 9 words and 84 bytes on the line
  localparam int RecordWords = 9;
  localparam int PageWords = 30;
  localparam int LineBytes = 84;
  localparam int UniformCards = 4;
  localparam int UniformClasses = 6;
  localparam int UniformRefresh = 8192;
  // 400 Gb/s at 600 MHz in line bytes a cycle, 16 fraction bits
  localparam longint SourceRate = 64'd5461333;
  // Receive side: control cells waiting to be split, status entries split
  localparam int RxCells = 32;
  localparam int RxEntries = 128;
  localparam int Target = 99;

  // ==========================================================================
  // Source VOQs toward the design
  // ==========================================================================

  // Pages queued at a source: words used, records that end in the page, and
  // whether the page's last record goes on in the next page
  class Voq;
    int     flow;
    int     page_words [$];
    int     page_ends  [$];
    bit     page_cont  [$];
    int     tail_words;
    int     tail_ends;
    longint reached;
    bit     owed;
    bit     in_cell;
  endclass

  // A cell in flight toward the egress, or a control cell toward the design
  class DataCell;
    longint due;
    int     flow;
    int     ends;
    bit     cont;
  endclass

  class CtrlCell;
    longint     due;
    fl_status_t entries[$];
  endclass

  bit      uniform_mode = 1'b0;
  bit      uniform_measuring = 1'b0;
  int      uniform_cards[UniformCards];
  Voq      voq_of[int];
  int      card_voqs[int][$];
  int      card_pointer[int];
  int      owe_queue[int][$];
  int      cell_flows[int][$];
  longint  cell_start[int];
  longint  line_acc[int];
  longint  packet_count[int];
  longint  refresh_phase[int];
  DataCell in_flight[$];
  CtrlCell ctrl_flight[$];
  CtrlCell rx_cells[$];

  // egress pages per port, line bytes of the packets that end in each
  int      egress_bytes[NumPorts][$];
  longint  line_credit[NumPorts];

  // figures over the window
  longint  sent_bytes[NumPorts];
  longint  line_bytes_out[NumPorts];
  longint  cells_granted[NumPorts];
  longint  waiting_sum[NumPorts];
  longint  samples = 0;
  longint  offered_entries = 0;
  longint  dropped_entries = 0;
  longint  taken_entries = 0;
  longint  seals = 0;
  longint  cells_sent = 0;
  int      rx_cells_peak = 0;
  int      rx_entries_peak = 0;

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

  // A VOQ owes a status: it joins its card's queue of entries to write
  // unless it already waits there or sits in the control cell being built,
  // whose counts are taken when the cell leaves
  function automatic void uniform_owe(Flow f);
    Voq v = voq_of[flow_at[key_of(f.card, f.port, f.cls)]];
    if (v.owed || v.in_cell) return;
    v.owed = 1'b1;
    owe_queue[f.card].push_back(v.flow);
  endfunction

  // A 64-byte packet joins its VOQ's byte stream
  function automatic void add_packet(Voq v);
    Flow f = flows[v.flow];
    int  room = PageWords - v.tail_words;
    bit  was_empty = pages_queued(v) == 0;
    if (RecordWords < room) begin
      v.tail_words += RecordWords;
      v.tail_ends++;
    end else begin
      v.page_words.push_back(PageWords);
      v.page_ends.push_back(v.tail_ends + ((RecordWords == room) ? 1 : 0));
      v.page_cont.push_back(RecordWords != room);
      v.tail_words = RecordWords - room;
      v.tail_ends  = (RecordWords == room) ? 0 : 1;
    end
    v.reached = -1;
    update_demand(f, v);
    if (was_empty) uniform_owe(f);
  endfunction

  // ==========================================================================
  // Sources
  // ==========================================================================

  // Each card sends 400 Gb/s of 64-byte packets, every fourth to the design,
  // and those go to ports and classes in turn
  function automatic void uniform_packets(int card);
    line_acc[card] += SourceRate;
    while (line_acc[card] >= (longint'(LineBytes) << 16)) begin
      line_acc[card] -= longint'(LineBytes) << 16;
      packet_count[card]++;
      if (packet_count[card] % UniformCards == 0) begin
        longint n = packet_count[card] / UniformCards;
        int     port = int'(n % NumPorts);
        int     cls = int'((n / NumPorts) % UniformClasses);
        add_packet(voq_of[flow_at[key_of(card, port, cls)]]);
      end
    end
  endfunction

  // Seal a partial tail page the dequeue has reached with credit, return
  // the credit of an empty VOQ
  function automatic void uniform_voq_step(Voq v);
    Flow f = flows[v.flow];
    int  balance = balance_of(f);
    if (balance > 0 && v.page_words.size() == 0 && v.tail_words > 0) begin
      if (v.reached < 0) v.reached = cycle;
      if (cycle - v.reached >= int'(regs.seal_wait)) begin
        v.page_words.push_back(v.tail_words);
        v.page_ends.push_back(v.tail_ends);
        v.page_cont.push_back(1'b0);
        v.tail_words = 0;
        v.tail_ends  = 0;
        v.reached    = -1;
        seals++;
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
    void'(v.page_words.pop_front());
    in_flight.push_back(c);
    f.sent++;
    cells_sent++;
    if (uniform_measuring) sent_bytes[f.port] += longint'(c.ends) * LineBytes;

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
        if (rx_cells.size() < RxCells) rx_cells.push_back(ctrl_flight[i]);
        else if (uniform_measuring) dropped_entries += ctrl_flight[i].entries.size();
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

  // A cell lands: reassembly retires it, each record it ends is a step of
  // the flow, and its page waits for the line
  function automatic void uniform_arrivals();
    for (int i = in_flight.size() - 1; i >= 0; i--) begin
      DataCell  c = in_flight[i];
      Flow      f;
      fl_open_t ev;
      if (c.due > cycle) continue;
      in_flight.delete(i);
      f = flows[c.flow];
      f.received++;
      cells_arrived++;
      retire_queue.push_back(f.card);
      port_pages[f.port]++;
      total_pages++;
      egress_bytes[f.port].push_back(c.ends * LineBytes);
      f.open_now  = c.cont;
      f.remaining = c.cont ? 1 : 0;
      ev.src      = card_t'(f.card);
      ev.port     = f.port;
      ev.cls      = f.cls;
      ev.received = count_t'(f.received);
      ev.spare    = '0;
      for (int r = 0; r < c.ends; r++) begin
        ev.open      = (r == c.ends - 1) && c.cont;
        ev.remaining = ev.open ? 6'd1 : 6'd0;
        post_open(ev);
      end
    end
  endfunction

  // Ports send their complete packets at PORT_RATE; a page leaves with the
  // last packet that ends in it
  function automatic void uniform_line();
    for (int p = 0; p < NumPorts; p++) begin
      line_credit[p] += longint'(regs.port_rate[p]);
      if (egress_bytes[p].size() == 0) begin
        if (line_credit[p] > (longint'(LineBytes) << 16)) line_credit[p] = longint'(LineBytes) << 16;
        continue;
      end
      if (line_credit[p] >= (longint'(egress_bytes[p][0]) << 16)) begin
        line_credit[p] -= longint'(egress_bytes[p][0]) << 16;
        if (uniform_measuring) line_bytes_out[p] += egress_bytes[p][0];
        void'(egress_bytes[p].pop_front());
        port_pages[p]--;
        total_pages--;
      end
    end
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
      if (uniform_measuring && cycle % 16 == 0) begin
        samples++;
        foreach (voq_of[k]) begin
          automatic Flow f = flows[k];
          if (pages_queued(voq_of[k]) > 0 && balance_of(f) <= 0) waiting_sum[f.port]++;
        end
      end
    end

  always @(posedge clk) if (rst_n && uniform_measuring && status_valid && status_ready) taken_entries++;

  // ==========================================================================
  // Test
  // ==========================================================================

  function automatic void uniform_regs();
    regs                  = reset_regs();
    regs.refresh_interval = 20'(UniformRefresh);
  endfunction

  // Three source cards and the design's own send uniform 64-byte traffic at
  // 400 Gb/s, a quarter of it to the design, over 8 ports and classes 0 to 5
  task automatic uniform64();
    int     warmup = 40000;
    int     window = 200000;
    real    lowest = 100.0;
    real    highest = 0.0;
    void'($value$plusargs("warmup=%d", warmup));
    void'($value$plusargs("window=%d", window));
    watchdog_cycles = cycle + warmup + window + 10000;
    source_sees_up[OwnCard] = 1'b1;
    foreach (peers[i]) uniform_cards[i] = peers[i];

    foreach (uniform_cards[i]) begin
      int card = uniform_cards[i];
      refresh_phase[card] = $urandom_range(int'(regs.refresh_interval) - 1);
      line_acc[card]      = longint'($urandom_range(LineBytes - 1)) << 16;
      packet_count[card]  = $urandom_range(UniformCards - 1);
      card_pointer[card]  = 0;
      for (int p = 0; p < NumPorts; p++)
        for (int c = 0; c < UniformClasses; c++) begin
          automatic Flow f = add_flow(card, p, c);
          automatic Voq  v = new;
          v.flow    = flow_at[key_of(card, p, c)];
          v.reached = -1;
          voq_of[v.flow] = v;
          card_voqs[card].push_back(v.flow);
        end
    end
    for (int p = 0; p < NumPorts; p++) line_credit[p] = 0;
    $display("uniform64: cards %p, %0d flows, CTRL_WAIT %0d, SEAL_WAIT %0d, REFRESH_INTERVAL %0d, ACTIVE_FLOW_LIMIT %0d",
             uniform_cards, flows.size(), regs.ctrl_wait, regs.seal_wait, regs.refresh_interval,
             regs.active_flow_limit);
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
      real granted = 100.0 * real'(sent_bytes[p]) / (rate * real'(window));
      real line = 100.0 * real'(line_bytes_out[p]) / (rate * real'(window));
      real tokens = 100.0 * real'(cells_granted[p]) * 240.0 / (rate * real'(window));
      real waiting = real'(waiting_sum[p]) / real'(samples);
      $display("uniform64: port %0d granted %0d cells carrying %6.2f %% of its rate, %6.2f %% of PORT_RATE in cells, %6.2f %% sent on the line, %5.2f of %0d flows waiting without credit",
               p, cells_granted[p], granted, tokens, line, waiting, UniformCards * UniformClasses);
      if (granted < lowest) lowest = granted;
      if (granted > highest) highest = granted;
      if (granted < real'(Target))
        violation($sformatf("uniform64: port %0d granted %5.2f %% of its rate, target %0d %%", p, granted, Target));
    end
    $display("uniform64: over %0d cycles %0d status entries offered, %0d taken (%5.3f a cycle), %0d dropped with the receive queues full",
             window, offered_entries, taken_entries, real'(taken_entries) / real'(window), dropped_entries);
    $display("uniform64: at most %0d control cells and %0d status entries waiting (queues of %0d and %0d), %0d cells sent, %0d seals",
             rx_cells_peak, rx_entries_peak, RxCells, RxEntries, cells_sent, seals);
    $display("uniform64: ports granted %6.2f %% to %6.2f %% of their rate", lowest, highest);
    uniform_mode = 1'b0;
  endtask
