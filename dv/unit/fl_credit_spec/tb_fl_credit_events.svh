// ============================================================================
// tb_fl_credit_events.svh : restart and peer-down event counts
// ============================================================================

  // ==========================================================================
  // Event monitor
  // ==========================================================================

  // Increments of CREDIT_RESTARTS and CREDIT_PEER_DOWN as the stat output
  // carries them, and the cards whose up bit fell
  longint              restart_events = 0;
  longint              down_events = 0;
  longint              up_falls = 0;
  logic [MaxCards-1:0] up_before = '0;

  always @(negedge clk)
    if (rst_n) begin
      restart_events += longint'(stat.restart);
      down_events += longint'(stat.peer_down);
      up_falls += longint'($countones(up_before & ~peer.up));
      up_before = peer.up;
    end else begin
      up_before = '0;
    end

  // Stat pulses are registered, so a few cycles pass before an event shows
  localparam int EventSettle = 64;

  // Wait until the design has taken every restart code given to it
  task automatic restart_codes_taken();
    while (restart_pool.size() != 0 || cur_restart != null) @(posedge clk);
    repeat (EventSettle) @(posedge clk);
  endtask

  // Acknowledgements from a card at random gaps, none of them answering a
  // request of the design
  task automatic send_acks(int card, int count);
    longint due = cycle + 1;
    for (int i = 0; i < count; i++) begin
      send_restart(card, RESTART_ACK, due);
      due += $urandom_range(80);
    end
    restart_codes_taken();
  endtask

  // ==========================================================================
  // Restart count
  // ==========================================================================

  // A card that is up sends acknowledgements the design never asked for,
  // then a request, a second request while in quarantine, and more
  // acknowledgements once it is up again. Only the two requests count.
  task automatic restart_count();
    int     card = peers[2];
    int     acks_first = $urandom_range(5, 2);
    int     acks_last = $urandom_range(5, 2);
    longint base;
    longint rise_first;
    longint rise_requests;
    longint rise_last;

    // acknowledgements while up
    base = restart_events;
    send_acks(card, acks_first);
    rise_first = restart_events - base;
    if (!peer.up[card]) fail($sformatf("restart count: card %0d taken down by acknowledgements", card));

    // a request, and one more while in quarantine
    base = restart_events;
    expect_clear[card] = 1'b1;
    source_restart(card);
    restart_codes_taken();
    if (peer.up[card] || !expect_clear[card])
      fail($sformatf("restart count: card %0d not in quarantine after its request", card));
    send_restart(card, RESTART_REQUEST, cycle + 1);
    restart_codes_taken();
    if (peer.up[card] || !expect_clear[card])
      fail("restart count: bench timing, the quarantine ended before the second request");
    wait_up(card, 4 * Lifetime + 4 * Refresh, "restart count");
    if (expect_clear[card]) fail($sformatf("restart count: card %0d up again without a clear", card));
    repeat (EventSettle) @(posedge clk);
    rise_requests = restart_events - base;

    // acknowledgements once up again
    base = restart_events;
    send_acks(card, acks_last);
    rise_last = restart_events - base;
    if (!peer.up[card]) fail($sformatf("restart count: card %0d taken down by acknowledgements", card));

    $display("restart count: card %0d, %0d acknowledgements raised the count by %0d, 2 requests by %0d, %0d acknowledgements by %0d",
             card, acks_first, rise_first, rise_requests, acks_last, rise_last);
    if (rise_first != 0 || rise_last != 0)
      fail($sformatf(
           "restart count: %0d acknowledgements from card %0d while not requesting raised CREDIT_RESTARTS by %0d, expected 0",
           acks_first + acks_last,
           card,
           rise_first + rise_last
           ));
    if (rise_requests != 2)
      fail($sformatf(
           "restart count: a request and a request in quarantine from card %0d raised CREDIT_RESTARTS by %0d, expected 2",
           card,
           rise_requests
           ));
  endtask

  // ==========================================================================
  // Peer-down count
  // ==========================================================================

  int down_cards[$];

  // Six neighbouring cards of the build as peers, ahead of the others
  function automatic void pick_down_cards();
    int first = $urandom_range(CFG.cards - 6, OwnCard + 1);
    for (int card = first; card < first + 6; card++) begin
      down_cards.push_back(card);
      if (!flow_known_card(card)) peers.push_back(card);
    end
  endfunction

  // Six cards become unreachable in one cycle and are taken down one
  // lifetime later: the count rises by six, and not again when they return
  task automatic peer_down_count();
    longint lost_at;
    longint down_at   [int];
    longint base_events;
    longint base_falls;
    longint rise;
    bit     all_down;
    string  names = "";

    // every card lost at once
    base_events = down_events;
    base_falls  = up_falls;
    foreach (down_cards[i]) begin
      expect_clear[down_cards[i]]   = 1'b1;
      card_reachable[down_cards[i]] = 1'b0;
    end
    lost_at = cycle;
    foreach (down_cards[i]) names = {names, $sformatf(" %0d", down_cards[i])};

    // taken down one lifetime later
    do begin
      @(posedge clk);
      all_down = 1'b1;
      foreach (down_cards[i]) begin
        int card = down_cards[i];
        if (peer.up[card]) all_down = 1'b0;
        else if (!down_at.exists(card)) down_at[card] = cycle;
      end
      if (cycle - lost_at > 8 * Lifetime)
        foreach (down_cards[i])
          if (peer.up[down_cards[i]])
            fail($sformatf("peer down: card %0d still up %0d cycles after it became unreachable",
                           down_cards[i], cycle - lost_at));
    end while (!all_down);
    foreach (down_at[card])
      if (down_at[card] - lost_at < Lifetime - 8 || down_at[card] - lost_at > Lifetime + 16 + 8)
        violation($sformatf(
                  "card %0d taken down %0d cycles after it became unreachable, expected %0d",
                  card,
                  down_at[card] - lost_at,
                  Lifetime
                  ));
    repeat (EventSettle) @(posedge clk);
    rise = down_events - base_events;
    $display("peer down: cards%s unreachable at cycle %0d, %0d up bits fell, CREDIT_PEER_DOWN rose by %0d",
             names, lost_at, up_falls - base_falls, rise);
    if (rise != down_cards.size())
      fail($sformatf(
           "peer down: %0d cards taken down in the same cycles raised CREDIT_PEER_DOWN by %0d, expected %0d",
           down_cards.size(),
           rise,
           down_cards.size()
           ));
    if (up_falls - base_falls != down_cards.size())
      fail($sformatf("peer down: %0d up bits fell for %0d cards taken down", up_falls - base_falls,
                     down_cards.size()));

    // cleared after the quarantine, then back through the handshake
    while (cycle - lost_at < 16 * Lifetime) begin
      bit pending = 1'b0;
      foreach (down_cards[i]) if (expect_clear[down_cards[i]]) pending = 1'b1;
      if (!pending) break;
      @(posedge clk);
    end
    foreach (down_cards[i])
      if (expect_clear[down_cards[i]])
        fail($sformatf("peer down: unreachable card %0d not cleared", down_cards[i]));
    foreach (down_cards[i]) begin
      request_seen.delete(down_cards[i]);
      card_reachable[down_cards[i]] = 1'b1;
    end
    foreach (down_cards[i]) wait_up(down_cards[i], 3 * Lifetime + 4 * Refresh + 500, "peer down");
    repeat (EventSettle) @(posedge clk);
    if (down_events - base_events != down_cards.size())
      fail($sformatf("peer down: CREDIT_PEER_DOWN rose to %0d once the cards were up again, expected %0d",
                     down_events - base_events, down_cards.size()));
  endtask
