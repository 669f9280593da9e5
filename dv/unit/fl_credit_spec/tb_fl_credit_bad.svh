// ============================================================================
// tb_fl_credit_bad.svh : protocol-error status amid live traffic
// ============================================================================

  // Packets and pages
  localparam int PacketMinBytes = 64;
  localparam int PacketMaxBytes = 3000;
  localparam int PacketMinGap = 300;
  localparam int PacketMaxGap = 1000;
  localparam int CellWords = 30;

  Entry   bad_entry;
  Flow    bad_flow;
  longint bad_taken_at = -1;
  longint bad_grants_before = 0;
  bit     bad_watching = 1'b0;
  Flow    watched[$];
  longint eligible_since[$];
  longint grants_known[$];
  longint wait_bound;
  longint longest_wait = 0;

  // ==========================================================================
  // Watch on the status port and on every flow of the test
  // ==========================================================================

  // The entry is checked against the counts the bench holds just before it
  // is taken, so a true status that overtook it cannot hide the error
  always @(negedge clk) begin
    if (rst_n && bad_entry != null && status_valid && status_ready && cur_status == bad_entry)
      bad_taken();
    if (rst_n && bad_watching) watch_flows();
  end

  function automatic int newer(int a, int b);
    return after(a, b) ? a : b;
  endfunction

  function automatic void bad_taken();
    Flow f = bad_flow;
    int  demand = newer(int'(bad_entry.st.demand), f.rep_demand);
    int  sent = newer(int'(bad_entry.st.sent), f.rep_sent);
    int  returned = newer(int'(bad_entry.st.returned), f.rep_returned);
    int  ahead = count_diff(demand, sent);
    // Outstanding credit is at most the flow cap, so the design has granted
    // at most the held sent and returned plus FlowCap
    int  excess = count_diff(sent + returned, f.rep_sent + f.rep_returned + FlowCap);
    $display("[%0d] bad status taken: merged demand %0d ahead of sent, sent and returned %0d past the grant bound",
             cycle, ahead, excess);
    if (ahead <= FullVoq && excess <= 0)
      fail($sformatf("bad_status: bench error, merged status of %0d/%0d/%0d is no protocol error",
                     f.card, f.port, f.cls));
    bad_taken_at      = cycle + 1;
    bad_grants_before = f.grants_total;
    bad_entry         = null;
  endfunction

  // A flow eligible for a grant must get one within wait_bound, and no flow
  // is ever granted past its demand plus the credit it returned
  function automatic void watch_flows();
    foreach (watched[i]) begin
      Flow f = watched[i];
      int  cells = min3(GrantCells, need(f), FlowCap - outstanding(f));
      if (f.grants_total != grants_known[i]) begin
        grants_known[i]   = f.grants_total;
        eligible_since[i] = -1;
      end
      if (cells <= 0) eligible_since[i] = -1;
      else if (eligible_since[i] < 0) eligible_since[i] = cycle;
      if (eligible_since[i] >= 0 && cycle - eligible_since[i] > longest_wait)
        longest_wait = cycle - eligible_since[i];
      if (eligible_since[i] >= 0 && cycle - eligible_since[i] > wait_bound)
        fail($sformatf(
             "bad_status: flow %0d/%0d/%0d eligible for %0d cells (need %0d, outstanding %0d) and not granted for %0d cycles%s",
             f.card,
             f.port,
             f.cls,
             cells,
             need(
                 f
             ),
             outstanding(
                 f
             ),
             cycle - eligible_since[i],
             (f == bad_flow && bad_taken_at >= 0) ?
                 $sformatf(", %0d cycles after the bad status", cycle - bad_taken_at) : ""
             ));
      if (count_diff(f.granted, f.demand + f.returned) > 0)
        violation($sformatf(
                  "flow %0d/%0d/%0d granted %0d cells, past demand %0d plus returned %0d",
                  f.card,
                  f.port,
                  f.cls,
                  f.granted,
                  f.demand,
                  f.returned
                  ));
    end
  endfunction

  // ==========================================================================
  // Source side
  // ==========================================================================

  // Records are packed back to back into pages of 30 words, and a tail page
  // that has been sent is closed. Every page reaches the egress model as a
  // whole packet, because that model counts packets in whole cells.
  function automatic int queue_packet(Flow f, int words);
    int bytes = $urandom_range(PacketMaxBytes, PacketMinBytes);
    int pages;
    if (words < f.sent * CellWords) words = f.sent * CellWords;
    words += 1 + (bytes + 7) / 8;
    pages = (words + CellWords - 1) / CellWords;
    if (pages > f.demand) add_demand(f, pages - f.demand);
    return words;
  endfunction

  // One status entry of the flow that is a protocol error, in a control cell
  // of its own. The demand offset starts at 8 cells above the limit so that
  // the cells sent before the entry is taken keep it an error.
  function automatic void send_bad(string kind);
    Flow  f = bad_flow;
    Entry e = new;
    int   demand = f.demand;
    int   sent = f.sent;
    if (kind == "sent" || kind == "both") sent = f.granted + $urandom_range(220, 200);
    if (kind == "demand" || kind == "both") demand = sent + FullVoq + 1 + $urandom_range(100, 8);
    e.due         = cycle;
    e.card        = f.card;
    e.st.card     = card_t'(f.card);
    e.st.port     = f.port;
    e.st.cls      = f.cls;
    e.st.demand   = count_t'(demand);
    e.st.sent     = count_t'(sent);
    e.st.returned = count_t'(f.returned);
    e.bogus       = 1'b1;
    status_pool.push_back(e);
    bad_entry = e;
    $display("[%0d] bad status (%s) of %0d/%0d/%0d: demand %0d sent %0d returned %0d, source demand %0d sent %0d, granted %0d",
             cycle, kind, f.card, f.port, f.cls, demand, sent, f.returned, f.demand, f.sent,
             f.granted);
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  // Four flows queue packets of 64 to 3,000 bytes, two of them on one port
  // and class from different cards, two on card P. After a few packets P
  // sends one status of its flow on the shared port that is a protocol error,
  // then goes on with its true statuses. Every flow must be served as if the
  // bad entry had never come. The kind none leaves the bad entry out.
  task automatic bad_status();
    string  kind;
    string  kinds      [3] = '{"demand", "sent", "both"};
    int     packets = 16;
    int     port = $urandom_range(NumPorts - 1);
    int     cls = $urandom_range(NumClasses - 1);
    int     other_port = (port + 1 + $urandom_range(NumPorts - 2)) % NumPorts;
    int     third_port = other_port;
    int     bad_after = $urandom_range(4, 1);
    longint bad_at = -1;
    int     queued     [$];
    int     words      [$];
    longint next_at    [$];
    bit     busy;
    real    grant_time;
    real    grant_loop;
    longint settle_bound = 0;
    longint last_packet;

    if (!$value$plusargs("kind=%s", kind)) kind = kinds[$urandom_range(2)];
    if (kind != "demand" && kind != "sent" && kind != "both" && kind != "none")
      fail($sformatf("bad_status: unknown kind %s", kind));
    void'($value$plusargs("packets=%d", packets));
    while (third_port == port || third_port == other_port) third_port = $urandom_range(NumPorts - 1);

    // flows
    bad_flow = add_flow(peers[2], port, cls);
    watched.push_back(bad_flow);
    watched.push_back(add_flow(peers[2], other_port, $urandom_range(NumClasses - 1)));
    watched.push_back(add_flow(peers[3], port, cls));
    watched.push_back(add_flow(peers[4], third_port, $urandom_range(NumClasses - 1)));
    foreach (watched[i]) begin
      queued.push_back(0);
      words.push_back(0);
      next_at.push_back(cycle + $urandom_range(PacketMaxGap, PacketMinGap));
      eligible_since.push_back(-1);
      grants_known.push_back(0);
    end

    // Wait bound: the status reaches the flow, then the port's tokens at its
    // lowest rate for one full grant to the flow and two to the other flow
    // of its class, which round robin among sources allows
    grant_time = real'(GrantCells * 240) * 65536.0 /
        (real'(regs.port_rate[port]) * (1.0 - real'(regs.credit_margin) / 64.0) * 27.0 / 32.0);
    wait_bound = GrantLag + longint'(3.0 * grant_time);
    // One credit loop: grant decision, grant and status through the fabric,
    // and eight cells of each of the card's two flows
    grant_loop = real'(GrantLag + 2 * (delay_max + ctrl_delay) + data_delay + GrantCells * 2);
    $display("bad_status: kind %s after packet %0d of %0d/%0d/%0d, %0d packets a flow, wait bound %0d cycles",
             kind, bad_after, bad_flow.card, port, cls, packets, wait_bound);
    bad_watching = 1'b1;

    // traffic and the bad entry
    do begin
      busy = 1'b0;
      foreach (watched[i]) begin
        if (queued[i] >= packets) continue;
        busy = 1'b1;
        if (cycle < next_at[i]) continue;
        words[i] = queue_packet(watched[i], words[i]);
        queued[i]++;
        next_at[i] = cycle + $urandom_range(PacketMaxGap, PacketMinGap);
        if (i == 0 && queued[i] == bad_after && kind != "none")
          bad_at = cycle + $urandom_range(400, 100);
      end
      if (cycle == bad_at) send_bad(kind);
      @(posedge clk);
    end while (busy || (bad_at >= cycle));
    last_packet = cycle;
    if (kind != "none") begin
      repeat (GrantLag) @(posedge clk);
      if (bad_taken_at < 0) fail("bad_status: the bad status was never taken");
    end

    // Every VOQ empties: the port's cells at its lowest token rate, one
    // credit loop a grant, and the egress drained at the port's rate
    for (int p = 0; p < NumPorts; p++) begin
      longint cells = 0;
      longint bound;
      foreach (watched[i]) if (watched[i].port == p) cells += watched[i].demand - watched[i].sent;
      bound = wait_bound + longint'(real'(cells) * grant_time / GrantCells) +
          longint'(real'((cells + GrantCells - 1) / GrantCells + 1) * grant_loop) +
          longint'(real'(port_pages[p] + cells) * 240.0 * 65536.0 / real'(regs.port_rate[p])) + 64;
      if (bound > settle_bound) settle_bound = bound;
    end
    settle("bad_status", settle_bound);
    bad_watching = 1'b0;
    $display("bad_status: settled %0d cycles after the last packet (bound %0d), longest wait for a grant %0d cycles (bound %0d)",
             cycle - last_packet, settle_bound, longest_wait, wait_bound);
    if (kind != "none")
      $display("bad_status: %0d cells granted to %0d/%0d/%0d after the bad status",
               bad_flow.grants_total - bad_grants_before, bad_flow.card, bad_flow.port, bad_flow.cls);
  endtask
