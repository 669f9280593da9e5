// ============================================================================
// tb_fl_reseq.sv : resequencer and reassembly against a buffer model
// ============================================================================

module tb_fl_reseq;

  import fl_pkg::*;
  import fl_egress_tb_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam int HoleTimeout = 400;
  localparam int Pages = CFG.egq_pages;
  localparam longint Watchdog = 500000;

  logic           clk;
  logic           rst_n;

  fl_regs_t       regs;
  fl_peer_t       peer;
  logic           rcell_valid;
  logic           rcell_ready;
  fl_rcell_t      rcell;
  logic           seqinfo_valid;
  logic           seqinfo_ready;
  fl_seqinfo_t    seqinfo;
  logic           retire_valid;
  fl_retire_t     retire;
  logic           open_valid;
  fl_open_t       open;
  logic           cw_valid;
  logic           cw_ready;
  fl_egq_wr_t     cw;
  egq_page_t      cw_page;
  logic           ev_valid;
  logic           ev_ready;
  fl_egq_ev_t     ev;
  fl_reseq_stat_t stat;

  longint         cycle;
  int             seed;
  int             retired          [int];
  int             discards;
  int             total_discards;
  int             window_drops;
  int             timeouts;
  int             cw_ready_percent;
  int             ev_ready_percent;
  int             rate_percent;
  bit             checking;
  longint         discard_times    [$];

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  fl_reseq #(
      .CFG(CFG)
  ) u_reseq (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .peer         (peer),
      .rcell_valid  (rcell_valid),
      .rcell_ready  (rcell_ready),
      .rcell        (rcell),
      .seqinfo_valid(seqinfo_valid),
      .seqinfo_ready(seqinfo_ready),
      .seqinfo      (seqinfo),
      .retire_valid (retire_valid),
      .retire       (retire),
      .open_valid   (open_valid),
      .open         (open),
      .cw_valid     (cw_valid),
      .cw_ready     (cw_ready),
      .cw           (cw),
      .cw_page      (cw_page),
      .ev_valid     (ev_valid),
      .ev_ready     (ev_ready),
      .ev           (ev),
      .stat         (stat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  function automatic void fail(string why);
    $display("FAIL: %s (cycle %0d)", why, cycle);
    $fatal(1);
  endfunction

  // No input is taken and nothing is offered while in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 0 && (rcell_ready || seqinfo_ready || cw_valid || ev_valid)) begin
      fail("a port is active in reset");
    end
  end

  // ==========================================================================
  // Buffer model: pages, references, links, packets in flow order
  // ==========================================================================

  cell_c   by_payload[logic [PayloadBits-1:0]];
  cell_c   page_cell [int];
  int      page_refs [int];
  int      page_next [int];
  int      free_q    [$];
  int      open_state[int];
  int      open_cells[int];
  packet_c expect_q  [int]                     [$];
  int      delivered;

  // Received count per flow: the model's and the last one reported
  int      recv_model[int];
  int      recv_next [int];
  int      recv_seen [int];

  function automatic void reset_model();
    free_q.delete();
    for (int p = 0; p < Pages; p++) begin
      free_q.push_back(p);
    end
    page_cell.delete();
    page_refs.delete();
    page_next.delete();
    by_payload.delete();
    open_state.delete();
    open_cells.delete();
    expect_q.delete();
    recv_model.delete();
    recv_next.delete();
    recv_seen.delete();
  endfunction

  // A retired cell counts with the cells its flow skipped since the last one.
  // A name 128 or more cells ahead of the count is stale and counts nothing.
  function automatic void count_retired(cell_c c);
    int id;
    id = (c.src << 6) | (c.port << 3) | c.cls;
    if (!recv_model.exists(id)) begin
      recv_model[id] = 0;
    end
    if (c.lost && recv_next.exists(id) && (c.fcc - recv_next[id] + 256) % 256 >= 128) begin
      return;
    end
    if (recv_next.exists(id)) begin
      recv_model[id] += (c.fcc - recv_next[id] + 256) % 256;
    end
    recv_model[id] = (recv_model[id] + 1) % (1 << CountW);
    recv_next[id]  = (c.fcc + 1) % 256;
  endfunction

  // A lost cell counts itself only where its prev name is taken
  function automatic void model_received(traffic_c t, bit info_at_end);
    t.name_losses(info_at_end);
    foreach (t.cells[i]) begin
      if (!t.cells[i].lost || t.cells[i].named) begin
        count_retired(t.cells[i]);
      end
    end
  endfunction

  // A lost cell whose flow stays unknown removes every packet of its source
  // that is open across it
  function automatic void model_orphans(traffic_c t);
    int      first_at[int];
    int      last_at [int];
    packet_c by_key  [int];
    foreach (t.cells[i]) begin
      foreach (t.cells[i].touched[k]) begin
        packet_c p;
        p = t.cells[i].touched[k];
        if (!first_at.exists(p.key)) begin
          first_at[p.key] = i;
          by_key[p.key]   = p;
        end
        last_at[p.key] = i;
      end
    end
    foreach (t.cells[i]) begin
      if (t.cells[i].lost && t.cells[i].orphan) begin
        foreach (first_at[key]) begin
          if (by_key[key].src == t.cells[i].src && first_at[key] < i && last_at[key] > i) begin
            by_key[key].removed = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic void forget_source(int src);
    foreach (recv_model[id]) begin
      if ((id >> 6) == src) begin
        recv_model.delete(id);
        recv_next.delete(id);
        recv_seen.delete(id);
      end
    end
  endfunction

  task automatic check_received(string what);
    foreach (recv_model[id]) begin
      if (!recv_seen.exists(id)) begin
        fail($sformatf("%s: flow %0d never reported its received count", what, id));
      end else if (recv_seen[id] != recv_model[id]) begin
        fail($sformatf(
             "%s: flow %0d reports %0d cells received, expected %0d",
             what,
             id,
             recv_seen[id],
             recv_model[id]
             ));
      end
    end
  endtask

  function automatic void release_page(int page, int count);
    if (!page_refs.exists(page) || page_refs[page] < count) begin
      fail($sformatf("page %0d released more often than it is referenced", page));
    end
    page_refs[page] -= count;
    if (page_refs[page] == 0) begin
      page_refs.delete(page);
      page_cell.delete(page);
      free_q.push_back(page);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cw_ready <= 1'b0;
      ev_ready <= 1'b0;
    end else begin
      cw_ready <= ($urandom_range(99) < cw_ready_percent) && free_q.size() > 1;
      ev_ready <= ($urandom_range(99) < ev_ready_percent);
    end
  end

  // Take the next free page at the falling edge. A continuous assignment
  // from the queue would change in the same time step as the pop on a
  // write, and the unit may then sample either page.
  always @(negedge clk) begin
    cw_page <= egq_page_t'(free_q.size() != 0 ? free_q[0] : 0);
  end

  // Cell writes: the page takes the cell whose payload was written
  always @(posedge clk) begin
    if (rst_n && cw_valid && cw_ready) begin
      int page;
      page = free_q.pop_front();
      if (!by_payload.exists(cw.payload)) begin
        fail("write of a payload that was never sent");
      end
      page_cell[page] = by_payload[cw.payload];
      page_refs[page] = 0;
    end
  end

  // Reassembly steps
  always @(posedge clk) begin
    if (rst_n && ev_valid && ev_ready) begin
      int id;
      id = (int'(ev.src) << 6) | (int'(ev.port) << 3) | int'(ev.cls);
      if (ev.page_valid) begin
        if (!page_cell.exists(int'(ev.page))) begin
          fail($sformatf("step names page %0d that holds no cell", ev.page));
        end
        if (ev.link_valid) begin
          page_next[int'(ev.link_prev)] = int'(ev.page);
        end
        page_refs[int'(ev.page)] = int'(ev.refs);
      end
      for (int k = 0; k < int'(ev.count); k++) begin
        fl_egq_pkt_t pk;
        cell_c       c;
        packet_c     got;
        packet_c     want;
        int          pg;
        pk = ev.pkts[k];
        if (!page_cell.exists(int'(pk.page))) begin
          fail($sformatf("packet starts in page %0d that holds no cell", pk.page));
        end
        c   = page_cell[int'(pk.page)];
        got = c.word_packet[int'(pk.word)];
        if (checking) begin
          if (!expect_q.exists(id) || expect_q[id].size() == 0) begin
            fail($sformatf(
                 "flow %0d/%0d/%0d delivered packet %0d, none expected",
                 ev.src,
                 ev.port,
                 ev.cls,
                 got.index
                 ));
          end
          want = expect_q[id].pop_front();
          if (got != want || int'(pk.len) != want.len) begin
            fail($sformatf(
                 "flow %0d/%0d/%0d delivered packet %0d of %0d bytes, expected %0d",
                 ev.src,
                 ev.port,
                 ev.cls,
                 got.index,
                 pk.len,
                 want.index
                 ));
          end
        end
        delivered++;
        // the packet leaves at once: release every page it touches
        pg = int'(pk.page);
        for (int n = 0; n < int'(pk.pages); n++) begin
          int nx;
          if (n == 1 && pg != int'(pk.next)) begin
            fail("second page of a packet differs from its link");
          end
          nx = page_next.exists(pg) ? page_next[pg] : -1;
          release_page(pg, 1);
          pg = nx;
        end
      end
      if (ev.discard_valid) begin
        int pg;
        pg = int'(ev.discard_page);
        for (int n = 0; n < int'(ev.discard_pages); n++) begin
          int nx;
          nx = page_next.exists(pg) ? page_next[pg] : -1;
          release_page(pg, 1);
          pg = nx;
        end
      end
      if (ev.page_valid && ev.refs == '0) begin
        page_refs[int'(ev.page)] = 0;
        page_refs.delete(int'(ev.page));
        page_cell.delete(int'(ev.page));
        free_q.push_back(int'(ev.page));
      end
    end
  end

  // Counters and events
  always @(posedge clk) begin
    if (rst_n) begin
      if (retire_valid) begin
        if (!retired.exists(int'(retire.src))) begin
          retired[int'(retire.src)] = 0;
        end
        retired[int'(retire.src)] += int'(retire.count);
      end
      if (stat.packet_discard != '0) begin
        repeat (int'(stat.packet_discard)) discard_times.push_back(cycle);
      end
      discards += int'(stat.packet_discard);
      window_drops += int'(stat.window_drop);
      timeouts += int'(stat.timeout_cells);
      if (open_valid) begin
        int id;
        id = (int'(open.src) << 6) | (int'(open.port) << 3) | int'(open.cls);
        if (open.remaining > 6'd40 || (open.open == (open.remaining == '0))) begin
          fail($sformatf("open event with open %0d and %0d cells to come", open.open, open.remaining
               ));
        end
        open_state[id] = open.open;
        open_cells[id] = int'(open.remaining);
        recv_seen[id]  = int'(open.received);
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  clocking cb @(posedge clk);
    default input #1step output #0.2;
    output rcell_valid, rcell, seqinfo_valid, seqinfo;
    input rcell_ready, seqinfo_ready;
  endclocking

  typedef struct {
    bit          is_info;
    cell_c       c;
    fl_seqinfo_t info;
  } item_t;

  item_t  items                 [$];
  longint seen_at               [int];
  int     expected_window_drops;

  // The cycle at which item k reached the block
  task automatic drive_items();
    foreach (items[i]) begin
      while ($urandom_range(
          99
      ) >= rate_percent) begin
        @(cb);
      end
      if (items[i].is_info) begin
        cb.seqinfo_valid <= 1'b1;
        cb.seqinfo       <= items[i].info;
        do begin
          @(cb);
        end while (!cb.seqinfo_ready);
        cb.seqinfo_valid <= 1'b0;
      end else begin
        // A void cell keeps the record starts of its payload here, which
        // the link receiver never gives, to check they are not counted.
        cb.rcell_valid <= 1'b1;
        cb.rcell       <= items[i].c.to_rcell();
        do begin
          @(cb);
        end while (!cb.rcell_ready);
        cb.rcell_valid <= 1'b0;
      end
      seen_at[i] = cycle;
    end
  endtask

  traffic_c previous;

  function automatic traffic_c new_traffic(int sources);
    traffic_c t;
    t = new(sources);
    if (previous != null) begin
      t.next_seq  = previous.next_seq;
      t.last_cell = previous.last_cell;
    end
    previous = t;
    return t;
  endfunction

  // Cells in send order with losses, voids, duplicates and stale copies
  function automatic void build_items(traffic_c t, int skew, int lose_x10, int void_x10,
                                      int dup_x10, bit info_at_end);
    cell_c order[$];
    cell_c dups [$];
    items.delete();
    order = t.cells;
    foreach (order[i]) begin
      if ($urandom_range(999) < lose_x10) begin
        order[i].lost = 1'b1;
      end else if ($urandom_range(999) < void_x10) begin
        order[i].void_cell = 1'b1;
      end
    end
    shuffle(order, skew, 4);
    foreach (order[i]) begin
      item_t it;
      if (!order[i].lost) begin
        logic      [PayloadBits-1:0] key;
        fl_rcell_t                   r;
        r               = order[i].to_rcell();
        key             = r.payload;
        by_payload[key] = order[i];
        it.is_info      = 0;
        it.c            = order[i];
        items.push_back(it);
        if ($urandom_range(999) < dup_x10) begin
          dups.push_back(order[i]);
        end
      end
      if (dups.size() != 0 && $urandom_range(99) < 3) begin
        it.is_info = 0;
        it.c       = dups.pop_front();
        items.push_back(it);
        expected_window_drops++;
      end
    end
    foreach (dups[i]) begin
      item_t it;
      it.is_info = 0;
      it.c       = dups[i];
      items.push_back(it);
      expected_window_drops++;
    end
    if (info_at_end) begin
      foreach (t.next_seq[s]) begin
        item_t it;
        it.is_info = 1;
        it.info    = t.seqinfo(s);
        items.push_back(it);
      end
    end
    model_received(t, info_at_end);
    t.mark_removed();
    model_orphans(t);
    foreach (t.flows[id]) begin
      foreach (t.flows[id].all[k]) begin
        if (!t.flows[id].all[k].removed) begin
          expect_q[id].push_back(t.flows[id].all[k]);
        end
      end
    end
  endfunction

  function automatic int outstanding();
    int n;
    n = 0;
    foreach (expect_q[id]) begin
      n += expect_q[id].size();
    end
    return n;
  endfunction

  task automatic wait_drained(string what);
    longint start;
    start = cycle;
    while (outstanding() != 0) begin
      @(cb);
      if (cycle - start > 100000) begin
        fail($sformatf("%s: %0d packets never delivered", what, outstanding()));
      end
    end
    repeat (HoleTimeout + 300) @(cb);
    if (stat.held_cells != '0) begin
      fail($sformatf("%s: %0d cells still held", what, stat.held_cells));
    end
    if (free_q.size() != Pages) begin
      fail($sformatf("%s: %0d pages not returned", what, Pages - free_q.size()));
    end
    foreach (open_state[id]) begin
      if (open_state[id] != 0) begin
        fail($sformatf("%s: flow %0d still reported open", what, id));
      end
    end
    check_received(what);
  endtask

  // Removal times against the cycles the losses became visible
  task automatic check_removal(string what, longint visible[$]);
    if (discard_times.size() != visible.size()) begin
      fail($sformatf("%s: %0d removals, expected %0d", what, discard_times.size(), visible.size()));
    end
    foreach (visible[k]) begin
      longint delay;
      delay = discard_times[k] - visible[k];
      $display("%s: loss %0d removed %0d cycles after it became visible", what, k, delay);
      if (delay > HoleTimeout + 32) begin
        fail($sformatf("%s: removal %0d cycles after the loss became visible", what, delay));
      end
      if (delay < HoleTimeout - HoleTimeout / 8) begin
        fail($sformatf("%s: removal only %0d cycles after the loss became visible", what, delay));
      end
    end
    discard_times.delete();
  endtask

  // Removed packets whose delimiter reached the block in an intact cell. One
  // that starts in a lost or void cell cannot be seen and is not counted.
  function automatic int expected_discards(traffic_c t);
    bit started[int];
    int n;
    n = 0;
    foreach (t.cells[i]) begin
      foreach (t.cells[i].touched[k]) begin
        packet_c p;
        p = t.cells[i].touched[k];
        if (!started.exists(p.key)) begin
          started[p.key] = 1'b1;
          if (p.removed && !t.cells[i].lost && !t.cells[i].void_cell) begin
            n++;
          end
        end
      end
    end
    return n;
  endfunction

  task automatic check_discards(string what, traffic_c t);
    int want;
    want = expected_discards(t);
    if (discards != want) begin
      fail($sformatf("%s: %0d packets counted as removed, expected %0d", what, discards, want));
    end
    total_discards += discards;
    discards = 0;
  endtask

  // Item index of the cell with sequence number seq of source src
  function automatic int item_of(int src, int seq);
    foreach (items[i]) begin
      if (!items[i].is_info && items[i].c.src == src && items[i].c.seq == seq) begin
        return i;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    traffic_c  t;
    longint    visible    [$];
    int        lost_seq   [$];
    int        total_seq;
    static int inner_flows[2] = '{3, 5};
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    process::self().srandom(seed);
    regs              = '0;
    regs.hole_timeout = 16'(HoleTimeout);
    peer              = '0;
    peer.up           = '1;
    cycle             = 0;
    checking          = 1'b1;
    cw_ready_percent  = 100;
    ev_ready_percent  = 100;
    rate_percent      = 70;
    cb.rcell_valid   <= 1'b0;
    cb.seqinfo_valid <= 1'b0;
    reset_model();
    rst_n = 1'b0;
    repeat (4) @(cb);
    rst_n <= 1'b1;
    @(cb);

    // ------------------------------------------------------------------------
    // Five jumbo packets of one source lose one cell each within a timeout
    // ------------------------------------------------------------------------
    t = new_traffic(8);
    t.seal_percent = 0;
    for (int n = 0; n < 7; n++) begin
      void'(t.add_packet(3, 1, 2, 9216, 0));
    end
    t.emit_all(3, 1, 2);
    foreach (t.cells[i]) begin
      if (i == 20 || i == 59 || i == 98 || i == 137 || i == 176) begin
        t.cells[i].lost = 1'b1;
      end
    end
    build_items(t, 0, 0, 0, 0, 1);
    drive_items();
    visible.delete();
    foreach (t.cells[i]) begin
      if (t.cells[i].lost) begin
        visible.push_back(seen_at[item_of(3, t.cells[i].seq+1)]);
      end
    end
    wait_drained("five losses");
    check_discards("five losses", t);
    check_removal("five losses", visible);

    // ------------------------------------------------------------------------
    // Two losses, and the 39-cell packet whose middle cell is lost
    // ------------------------------------------------------------------------
    t = new_traffic(8);
    t.seal_percent = 0;
    void'(t.add_packet(5, 0, 7, 700, 0));
    void'(t.add_packet(5, 0, 7, 9216, 0));
    void'(t.add_packet(5, 0, 7, 9216, 0));
    void'(t.add_packet(5, 0, 7, 300, 0));
    t.emit_all(5, 0, 7);
    t.cells[22].lost = 1'b1;
    t.cells[45].lost = 1'b1;
    build_items(t, 0, 0, 0, 0, 1);
    drive_items();
    visible.delete();
    visible.push_back(seen_at[item_of(5, t.cells[22].seq+1)]);
    visible.push_back(seen_at[item_of(5, t.cells[45].seq+1)]);
    wait_drained("two losses");
    check_discards("two losses", t);
    check_removal("two losses", visible);

    // ------------------------------------------------------------------------
    // Last cell of a burst to an idle card, exposed by a control cell
    // ------------------------------------------------------------------------
    t = new_traffic(8);
    t.seal_percent = 0;
    void'(t.add_packet(6, 4, 4, 200, 0));
    void'(t.add_packet(6, 4, 4, 2000, 0));
    t.emit_all(6, 4, 4);
    t.cells[t.cells.size()-1].lost = 1'b1;
    build_items(t, 0, 0, 0, 0, 1);
    drive_items();
    visible.delete();
    visible.push_back(seen_at[items.size()-1]);
    wait_drained("trailing loss");
    check_discards("trailing loss", t);
    check_removal("trailing loss", visible);

    // ------------------------------------------------------------------------
    // Two lost cells in a row: the last cell of one flow's packet, then the
    // first cell of another flow. The first flow sends nothing more, so only
    // the second name in the cell after both can remove its open packet.
    // ------------------------------------------------------------------------
    t = new_traffic(8);
    t.seal_percent = 0;
    void'(t.add_packet(4, 1, 1, 1500, 0));
    t.emit_all(4, 1, 1);
    void'(t.add_packet(4, 2, 2, 2000, 0));
    t.emit_all(4, 2, 2);
    if (t.cells.size() != 16 || t.cells[6].cls != 1 || t.cells[7].cls != 2) begin
      fail("orphan: unexpected cell layout");
    end
    t.cells[6].lost = 1'b1;
    t.cells[7].lost = 1'b1;
    build_items(t, 0, 0, 0, 0, 1);
    drive_items();
    visible.delete();
    visible.push_back(seen_at[item_of(4, t.cells[8].seq)]);
    wait_drained("orphan");
    check_discards("orphan", t);
    check_removal("orphan", visible);

    // ------------------------------------------------------------------------
    // Packets inside a lost cell and inside a void cell. Of each run of
    // packets only the one open across the cell is counted as removed: the
    // two small packets wholly inside it and the one that starts in it are
    // removed unseen.
    // ------------------------------------------------------------------------
    t = new_traffic(8);
    t.seal_percent = 0;
    foreach (inner_flows[f]) begin
      void'(t.add_packet(2, inner_flows[f], inner_flows[f] + 1, 1000, 0));
      void'(t.add_packet(2, inner_flows[f], inner_flows[f] + 1, 64, 0));
      void'(t.add_packet(2, inner_flows[f], inner_flows[f] + 1, 64, 0));
      void'(t.add_packet(2, inner_flows[f], inner_flows[f] + 1, 64, 0));
      void'(t.add_packet(2, inner_flows[f], inner_flows[f] + 1, 1000, 0));
      t.emit_all(2, inner_flows[f], inner_flows[f] + 1);
    end
    if (t.cells.size() != 20 || t.cells[4].touched.size() != 4 || t.cells[14].touched.size() != 4) begin
      fail("inner: unexpected cell layout");
    end
    t.cells[4].lost       = 1'b1;
    t.cells[14].void_cell = 1'b1;
    build_items(t, 0, 0, 0, 0, 1);
    discards = 0;
    drive_items();
    wait_drained("inner");
    if (discards != 2) begin
      fail($sformatf("inner: %0d packets counted as removed, expected 2", discards));
    end
    check_discards("inner", t);

    // ------------------------------------------------------------------------
    // A run of lost cells on one link of a source with several open packets.
    // The next cell after each loss arrives on another link and names it,
    // so only the packets the lost cells carried may be removed.
    // ------------------------------------------------------------------------
    t = new_traffic(8);
    t.seal_percent = 0;
    for (int n = 0; n < 12; n++) begin
      for (int f = 0; f < 4; f++) begin
        void'(t.add_packet(1, f, f + 2, $urandom_range(500, 9216), 0));
      end
    end
    begin
      int ports[$];
      ports = '{0, 1, 2, 3};
      while (ports.size() != 0) begin
        int k;
        k = $urandom_range(ports.size() - 1);
        if (t.emit(1, ports[k], ports[k] + 2) == null) begin
          ports.delete(k);
        end
      end
    end
    begin
      int lost;
      lost = 0;
      // every eighth cell on one link, then every other cell
      for (int i = 35; i <= 91; i += 8) begin
        t.cells[i].lost = 1'b1;
      end
      for (int i = 150; i <= 162; i += 2) begin
        t.cells[i].lost = 1'b1;
      end
      foreach (t.cells[i]) lost += t.cells[i].lost;
      timeouts = 0;
      build_items(t, 24, 0, 0, 0, 1);
      foreach (t.cells[i]) begin
        if (t.cells[i].orphan) begin
          fail("one link: a lost cell of this run names no flow");
        end
      end
      drive_items();
      wait_drained("one link");
      check_discards("one link", t);
      if (timeouts != lost) begin
        fail($sformatf("one link: %0d sequence numbers declared lost, %0d were", timeouts, lost));
      end
      $display("one link: %0d cells, %0d lost, every other packet delivered", t.cells.size(), lost);
      discard_times.delete();
    end

    // ------------------------------------------------------------------------
    // Sequence numbers wrap across a hole
    // ------------------------------------------------------------------------
    t = new_traffic(8);
    t.seal_percent = 10;
    while (t.cells.size() < 16400) begin
      void'(t.add_packet(2, 6, 1, $urandom_range(200, 3000), 0));
      t.emit_all(2, 6, 1);
    end
    foreach (t.cells[i]) begin
      if (i == 16383 || i == 16385 || i == 9000) begin
        t.cells[i].lost = 1'b1;
      end
    end
    timeouts = 0;
    build_items(t, 6, 0, 0, 0, 1);
    drive_items();
    wait_drained("wrap");
    check_discards("wrap", t);
    if (timeouts != 3) begin
      fail($sformatf("wrap: %0d sequence numbers declared lost, expected 3", timeouts));
    end
    $display("wrap: %0d cells through sequence number 16383 to 0, 3 lost and declared",
             t.cells.size());
    discard_times.delete();

    // ------------------------------------------------------------------------
    // Random traffic: losses, voids, duplicates, stale copies, errored records,
    // backpressure on both sides
    // ------------------------------------------------------------------------
    cw_ready_percent      = 90;
    ev_ready_percent      = 80;
    rate_percent          = 80;
    window_drops          = 0;
    expected_window_drops = 0;
    timeouts              = 0;
    t                     = new_traffic(12);
    for (int n = 0; n < 2500; n++) begin
      int src;
      int port;
      src  = $urandom_range(11);
      port = $urandom_range(7);
      void'(t.add_packet(
          src, port, (src + port) % 8, $urandom_range(64, 4000), $urandom_range(99) < 2
      ));
    end
    begin
      int ids[$];
      foreach (t.flows[id]) ids.push_back(id);
      while (ids.size() != 0) begin
        int k;
        k = $urandom_range(ids.size() - 1);
        if (t.emit(t.flows[ids[k]].src, t.flows[ids[k]].port, t.flows[ids[k]].cls) == null) begin
          ids.delete(k);
        end
      end
    end
    total_seq = t.cells.size();
    build_items(t, 40, 8, 4, 15, 1);
    begin
      int lost;
      lost = 0;
      foreach (t.cells[i]) lost += t.cells[i].lost;
      drive_items();
      wait_drained("random");
      if (window_drops != expected_window_drops) begin
        fail($sformatf("window drops %0d, expected %0d", window_drops, expected_window_drops));
      end
      if (timeouts != lost) begin
        fail($sformatf("%0d sequence numbers declared lost, %0d were", timeouts, lost));
      end
      $display("random: %0d cells, %0d lost, %0d duplicates, %0d packets delivered, %0d removed",
               total_seq, lost, window_drops, delivered, discards);
      check_discards("random", t);
    end
    foreach (previous.next_seq[s]) begin
      int sent;
      sent = 0;
      // every sequence number sent since reset retires exactly once
      if (retired.exists(
              s
          ) && retired[s] != previous.next_seq[s] &&
              retired[s] != previous.next_seq[s] + 16384) begin
        fail($sformatf(
             "source %0d retired %0d sequence numbers, %0d were sent",
             s,
             retired[s],
             previous.next_seq[s]
             ));
      end
    end

    // ------------------------------------------------------------------------
    // Restart of one peer: its held cells are freed without retiring, its open
    // packets are dropped, and its numbering starts again at 0
    // ------------------------------------------------------------------------
    begin
      int retired_before;
      int lost_cells;
      t = new_traffic(12);
      t.seal_percent = 0;
      void'(t.add_packet(7, 2, 3, 9216, 0));
      void'(t.add_packet(7, 5, 0, 4000, 0));
      foreach (t.flows[id]) t.emit_all(t.flows[id].src, t.flows[id].port, t.flows[id].cls);
      // a hole early on keeps the rest of the burst held
      t.cells[3].lost = 1'b1;
      build_items(t, 0, 0, 0, 0, 0);
      expect_q.delete();
      retired_before = retired.exists(7) ? retired[7] : 0;
      drive_items();
      repeat (20) @(cb);
      if (stat.held_cells == '0) begin
        fail("restart: the burst should be held behind its hole");
      end
      peer.up[7] <= 1'b0;
      repeat (10) @(cb);
      peer.clear_valid <= 1'b1;
      peer.clear_card  <= card_t'(7);
      forget_source(7);
      @(cb);
      peer.clear_valid <= 1'b0;
      repeat (1200) @(cb);
      peer.up[7] <= 1'b1;
      if (stat.held_cells != '0) begin
        fail($sformatf("restart: %0d cells still held after the clear", stat.held_cells));
      end
      if (free_q.size() != Pages) begin
        fail($sformatf("restart: %0d pages not freed", Pages - free_q.size()));
      end
      if ((retired.exists(7) ? retired[7] : 0) != retired_before + 3) begin
        fail($sformatf(
             "restart: %0d sequence numbers retired, expected the 3 before the hole",
             retired[7] - retired_before
             ));
      end
      // the peer starts again at sequence number 0
      previous.next_seq.delete(7);
      previous.last_cell.delete(7);
      t = new_traffic(12);
      for (int n = 0; n < 40; n++) begin
        void'(t.add_packet(7, $urandom_range(7), 1, $urandom_range(64, 3000), 0));
      end
      foreach (t.flows[id]) t.emit_all(t.flows[id].src, t.flows[id].port, t.flows[id].cls);
      build_items(t, 8, 0, 0, 0, 1);
      discards = 0;
      drive_items();
      wait_drained("after restart");
      check_discards("after restart", t);
      $display("restart: held cells freed, %0d packets delivered from sequence number 0",
               delivered);
    end

    // ------------------------------------------------------------------------
    // Reset in mid-traffic, then a clean run from sequence number 0
    // ------------------------------------------------------------------------
    t = new_traffic(6);
    for (int n = 0; n < 600; n++) begin
      void'(t.add_packet($urandom_range(5), $urandom_range(7), 3, $urandom_range(64, 2000), 0));
    end
    foreach (t.flows[id]) t.emit_all(t.flows[id].src, t.flows[id].port, t.flows[id].cls);
    build_items(t, 10, 0, 0, 0, 0);
    checking = 1'b0;
    fork
      drive_items();
      repeat (800) @(cb);
    join_any
    disable fork;
    cb.rcell_valid <= 1'b0;
    cb.seqinfo_valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(cb);
    reset_model();
    retired.delete();
    previous = null;
    rst_n <= 1'b1;
    @(cb);
    checking = 1'b1;
    t = new_traffic(6);
    for (int n = 0; n < 800; n++) begin
      void'(t.add_packet($urandom_range(5), $urandom_range(7), $urandom_range(7),
                         $urandom_range(64, 5000), 0));
    end
    foreach (t.flows[id]) t.emit_all(t.flows[id].src, t.flows[id].port, t.flows[id].cls);
    build_items(t, 20, 5, 3, 5, 1);
    discards = 0;
    drive_items();
    wait_drained("after reset");
    check_discards("after reset", t);

    // ------------------------------------------------------------------------
    // Two lost cells in a row of two flows while a third flow of the source
    // has a packet open across them. Both losses are named, so the third
    // flow's packet must be delivered.
    // ------------------------------------------------------------------------
    t = new_traffic(8);
    t.seal_percent = 0;
    void'(t.add_packet(4, 3, 3, 3000, 0));
    void'(t.emit(4, 3, 3));
    void'(t.add_packet(4, 1, 1, 1500, 0));
    t.emit_all(4, 1, 1);
    void'(t.add_packet(4, 2, 2, 2000, 0));
    t.emit_all(4, 2, 2);
    t.emit_all(4, 3, 3);
    if (t.cells.size() != 29 || t.cells[7].cls != 1 || t.cells[8].cls != 2) begin
      fail("named pair: unexpected cell layout");
    end
    t.cells[7].lost = 1'b1;
    t.cells[8].lost = 1'b1;
    discard_times.delete();
    build_items(t, 0, 0, 0, 0, 1);
    foreach (t.cells[i]) begin
      if (t.cells[i].orphan) begin
        fail("named pair: a lost cell of the pair names no flow");
      end
    end
    drive_items();
    visible.delete();
    visible.push_back(seen_at[item_of(4, t.cells[9].seq)]);
    wait_drained("named pair");
    check_discards("named pair", t);
    check_removal("named pair", visible);

    // ------------------------------------------------------------------------
    // Stale name: one flow loses every cell after its first, over 128 in a
    // row, and the source's next cell belongs to another flow. The prev name
    // of the last loss is that many cells ahead of the flow's count, so it
    // removes and counts nothing, and the open packet goes with the holes
    // that no cell names.
    // ------------------------------------------------------------------------
    begin
      int first_other;
      t = new_traffic(8);
      t.seal_percent = 0;
      for (int n = 0; n < 4; n++) begin
        void'(t.add_packet(3, 4, 5, 9216, 0));
      end
      t.emit_all(3, 4, 5);
      first_other = t.cells.size();
      void'(t.add_packet(3, 6, 7, 500, 0));
      t.emit_all(3, 6, 7);
      if (first_other < 131) begin
        fail($sformatf("stale name: only %0d cells of the first flow", first_other));
      end
      for (int i = 1; i < first_other; i++) begin
        t.cells[i].lost = 1'b1;
      end
      timeouts = 0;
      build_items(t, 0, 0, 0, 0, 1);
      drive_items();
      wait_drained("stale name");
      check_discards("stale name", t);
      if (timeouts != first_other - 1) begin
        fail($sformatf(
             "stale name: %0d sequence numbers declared lost, expected %0d",
             timeouts,
             first_other - 1
             ));
      end
    end
    discard_times.delete();

    $display("delivered %0d packets, %0d removed, %0d window drops, %0d timeouts", delivered,
             total_discards, window_drops, timeouts);
    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(regs)
    `FL_DIGEST(peer)
    `FL_DIGEST(rcell_valid)
    `FL_DIGEST(rcell)
    `FL_DIGEST(seqinfo_valid)
    `FL_DIGEST(seqinfo)
    `FL_DIGEST(cw_ready)
    `FL_DIGEST(cw_page)
    `FL_DIGEST(ev_ready)
  end

endmodule
