// ============================================================================
// tb_fl_egress.sv : resequencer and egress queue together, cells to packets
// ============================================================================

module tb_fl_egress;

  import fl_pkg::*;
  import fl_egress_tb_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam int HoleTimeout = 400;
  localparam longint Watchdog = 400000;

  logic                 clk;
  logic                 rst_n;

  fl_regs_t             regs;
  fl_peer_t             peer;
  logic                 rcell_valid;
  logic                 rcell_ready;
  fl_rcell_t            rcell;
  logic                 seqinfo_valid;
  logic                 seqinfo_ready;
  fl_seqinfo_t          seqinfo;
  logic                 retire_valid;
  fl_retire_t           retire;
  logic                 open_valid;
  fl_open_t             open;
  logic                 cw_valid;
  logic                 cw_ready;
  fl_egq_wr_t           cw;
  egq_page_t            cw_page;
  logic                 ev_valid;
  logic                 ev_ready;
  fl_egq_ev_t           ev;
  logic                 tx_valid;
  logic                 tx_ready;
  fl_line_beat_t        tx;
  logic           [7:0] tx_port_ready;
  fl_egq_occ_t          occ;
  fl_egq_stat_t         egq_stat;
  fl_reseq_stat_t       reseq_stat;

  longint               cycle;
  int                   seed;
  int                   retired;
  int                   discards;
  int                   window_drops;
  int                   timeouts;
  int                   tx_ready_percent;
  int                   port_ready_percent;
  int                   rate_percent;
  bit                   checking;
  int                   expected_window_drops;

  scoreboard_c          board;

  // ==========================================================================
  // Units under test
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
      .stat         (reseq_stat)
  );

  fl_egq #(
      .CFG(CFG)
  ) u_egq (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .cw_valid     (cw_valid),
      .cw_ready     (cw_ready),
      .cw           (cw),
      .cw_page      (cw_page),
      .ev_valid     (ev_valid),
      .ev_ready     (ev_ready),
      .ev           (ev),
      .tx_valid     (tx_valid),
      .tx_ready     (tx_ready),
      .tx           (tx),
      .tx_port_ready(tx_port_ready),
      .occ          (occ),
      .stat         (egq_stat)
  );

  // ==========================================================================
  // Clock, watchdog, configuration
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL: watchdog at cycle %0d, %0d packets outstanding", cycle, board.outstanding());
      $fatal(1);
    end
  end

  function automatic void fail(string why);
    $display("FAIL: %s (cycle %0d)", why, cycle);
    $fatal(1);
  endfunction

  // No input is taken and nothing is offered while in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 0 && (rcell_ready || seqinfo_ready || tx_valid)) begin
      fail("a port is active in reset");
    end
  end

  initial begin
    regs                  = '0;
    regs.hole_timeout     = 16'(HoleTimeout);
    regs.flow_quantum     = 16'd9216;
    regs.egq_port_limit   = 13'd1024;
    regs.egq_global_limit = 13'd3584;
    for (int p = 0; p < NumPorts; p++) begin
      regs.port_rate[p] = 24'd682667;
    end
    for (int c = 0; c < 6; c++) begin
      regs.class_quantum[c] = 16'd8;
    end
    peer    = '0;
    peer.up = '1;
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (retire_valid) begin
        retired += int'(retire.count);
      end
      discards += int'(reseq_stat.packet_discard);
      window_drops += int'(reseq_stat.window_drop);
      timeouts += int'(reseq_stat.timeout_cells);
    end
  end

  // Trace of the interfaces between the units, with +trace
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (rcell_valid && rcell_ready) begin
        $display("%0d cell src %0d seq %0d flow %0d/%0d fcc %0d first %0d fill %0d void %0d",
                 cycle, rcell.hdr.src, rcell.hdr.seq, rcell.hdr.port, rcell.hdr.cls, rcell.hdr.fcc,
                 rcell.hdr.first_off, rcell.hdr.fill, rcell.hdr.void_cell);
      end
      if (cw_valid && cw_ready) begin
        $display("%0d write page %0d", cycle, cw_page);
      end
      if (ev_valid && ev_ready) begin
        $display("%0d step flow %0d/%0d/%0d page %0d refs %0d link %0d count %0d discard %0d",
                 cycle, ev.src, ev.port, ev.cls, ev.page, ev.refs, ev.link_valid, ev.count,
                 ev.discard_valid);
      end
    end
  end

  // Transmit sink: packets are contiguous, one open packet at a time
  byte cur_bytes [$];
  bit  in_packet;
  int  cur_src;
  int  cur_port;
  int  cur_cls;
  bit  held_beat;

  // Port readiness a start may rest on: seen in a cycle since the beat ahead
  // of it was first offered, while that beat held no byte of the port, or in
  // the cycle before when no beat was offered
  logic [NumPorts-1:0] ready_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet  = 0;
      held_beat  = 0;
      ready_seen = '0;
      cur_bytes.delete();
    end else begin
      if (tx_valid && !held_beat) begin
        for (int k = 0; k < 2; k++) begin
          if (tx.seg[k].valid && tx.seg[k].sop && !ready_seen[tx.seg[k].user.port]) begin
            fail($sformatf("packet offered on port %0d without its ready seen", tx.seg[k].user.port
                 ));
          end
        end
      end
      if (in_packet && !tx_valid) begin
        fail("gap inside a packet on the transmit stream");
      end
      ready_seen = ready_seen_next(ready_seen, tx_port_ready, tx_valid, held_beat, tx);
      held_beat = tx_valid && !tx_ready;
      if (tx_valid && tx_ready) begin
        for (int k = 0; k < 2; k++) begin
          fl_seg_t s;
          s = tx.seg[k];
          if (!s.valid) begin
            if (in_packet && k == 0) begin
              fail("empty segment inside a packet");
            end
            continue;
          end
          if (s.sop) begin
            if (in_packet) begin
              fail("start of packet inside a packet");
            end
            in_packet = 1;
            cur_src   = int'(s.user.card);
            cur_port  = int'(s.user.port);
            cur_cls   = int'(s.user.cls);
            cur_bytes.delete();
          end else if (!in_packet) begin
            fail("segment outside a packet");
          end
          for (int b = 0; b < SegBytes; b++) begin
            if (!s.eop || b < SegBytes - int'(s.empty)) begin
              cur_bytes.push_back(s.data[b*8+:8]);
            end
          end
          if (s.eop) begin
            string why;
            in_packet = 0;
            if (checking && !board.check(cur_src, cur_port, cur_cls, cur_bytes, why)) begin
              fail(why);
            end
          end
        end
      end
    end
  end

  // Line and port backpressure
  always @(posedge clk) begin
    tx_ready <= ($urandom_range(99) < tx_ready_percent);
    for (int p = 0; p < NumPorts; p++) begin
      if ($urandom_range(99) < 10) begin
        tx_port_ready[p] <= ($urandom_range(99) < port_ready_percent);
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  typedef struct {
    bit          is_info;
    cell_c       c;
    fl_seqinfo_t info;
  } item_t;

  item_t items[$];

  // Stimulus goes through a clocking block, so inputs change after the edge
  // and ready is the value sampled at it
  clocking cb @(posedge clk);
    default input #1step output #0.2;
    output rcell_valid, rcell, seqinfo_valid, seqinfo;
    input rcell_ready, seqinfo_ready;
  endclocking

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
        cb.rcell_valid <= 1'b1;
        cb.rcell       <= items[i].c.to_rcell();
        do begin
          @(cb);
        end while (!cb.rcell_ready);
        cb.rcell_valid <= 1'b0;
      end
    end
    items.delete();
  endtask

  // Cells of a traffic set in send order with losses, voids and duplicates
  function automatic void build_items(traffic_c t, int skew, int lose_percent_x10,
                                      int void_percent_x10, int dup_percent_x10);
    cell_c order[$];
    cell_c dups [$];
    order = t.cells;
    foreach (order[i]) begin
      if ($urandom_range(999) < lose_percent_x10) begin
        order[i].lost = 1'b1;
      end else if ($urandom_range(999) < void_percent_x10) begin
        order[i].void_cell = 1'b1;
      end
    end
    shuffle(order, skew, 4);
    foreach (order[i]) begin
      item_t it;
      if (order[i].lost) begin
        if (trace) begin
          $display("lost src %0d seq %0d flow %0d/%0d fcc %0d", order[i].src, order[i].seq,
                   order[i].port, order[i].cls, order[i].fcc);
        end
        continue;
      end
      it.is_info = 0;
      it.c    = order[i];
      items.push_back(it);
      if ($urandom_range(999) < dup_percent_x10) begin
        dups.push_back(order[i]);
      end
      if (dups.size() != 0 && $urandom_range(99) < 5) begin
        it.c = dups.pop_front();
        items.push_back(it);
        expected_window_drops++;
      end
    end
    while (dups.size() != 0) begin
      item_t it;
      it.is_info = 0;
      it.c    = dups.pop_front();
      items.push_back(it);
      expected_window_drops++;
    end
    // every source ends its burst with a control cell
    for (int s = 0; s < t.sources; s++) begin
      item_t it;
      if (t.next_seq.exists(s)) begin
        it.is_info = 1;
        it.info    = t.seqinfo(s);
        items.push_back(it);
      end
    end
    t.mark_removed();
    t.mark_orphans(1'b1);
  endfunction

  traffic_c previous;

  // Sequence numbers carry on from the previous traffic set
  function automatic traffic_c random_traffic(int sources, int packets, int max_len);
    traffic_c t;
    int       flows_per_source;
    t = new(sources);
    if (previous != null) begin
      t.next_seq  = previous.next_seq;
      t.last_cell = previous.last_cell;
    end
    previous = t;
    flows_per_source = 3;
    for (int n = 0; n < packets; n++) begin
      int src;
      int port;
      int cls;
      int len;
      src  = $urandom_range(sources - 1);
      port = $urandom_range(7);
      cls  = (src + port + $urandom_range(flows_per_source - 1)) % 8;
      case ($urandom_range(
          3
      ))
        0: len = 64;
        1: len = $urandom_range(65, 300);
        2: len = $urandom_range(64, max_len);
        default: len = $urandom_range(64, 1500);
      endcase
      void'(t.add_packet(src, port, cls, len, $urandom_range(99) < 2));
    end
    // interleave the flows' cells per source
    begin
      int ids[$];
      foreach (t.flows[id]) begin
        ids.push_back(id);
      end
      while (ids.size() != 0) begin
        int    k;
        cell_c c;
        k = $urandom_range(ids.size() - 1);
        c = t.emit(t.flows[ids[k]].src, t.flows[ids[k]].port, t.flows[ids[k]].cls);
        if (c == null) begin
          ids.delete(k);
        end
      end
    end
    return t;
  endfunction

  task automatic wait_drained(string what, longint limit);
    longint start;
    start = cycle;
    while (board.outstanding() != 0) begin
      @(cb);
      if (cycle - start > limit) begin
        fail($sformatf("%s: %0d packets never arrived", what, board.outstanding()));
      end
    end
    repeat (HoleTimeout + 200) @(cb);
  endtask

  task automatic check_idle(string what);
    if (occ.total_pages != '0) begin
      fail($sformatf("%s: %0d pages still in use after the traffic", what, occ.total_pages));
    end
    if (reseq_stat.held_cells != '0) begin
      fail($sformatf("%s: %0d cells still held", what, reseq_stat.held_cells));
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (occ.port_pages[p] != '0) begin
        fail($sformatf("%s: port %0d holds %0d pages", what, p, occ.port_pages[p]));
      end
    end
  endtask

  task automatic reset_block();
    rst_n            <= 1'b0;
    cb.rcell_valid   <= 1'b0;
    cb.seqinfo_valid <= 1'b0;
    repeat (5) @(cb);
    rst_n <= 1'b1;
    @(cb);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    traffic_c t;
    int       total;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    // The sequence and the processes it forks draw from this process's own
    // generator, which the simulator does not reseed on $urandom(seed). That
    // call still seeds the generator of the always blocks.
    void'($urandom(seed));
    process::self().srandom(seed);
    board              = new();
    cycle              = 0;
    tx_ready_percent   = 90;
    port_ready_percent = 85;
    rate_percent       = 70;
    tx_port_ready      = '1;
    tx_ready           = 1'b1;
    cb.rcell_valid   <= 1'b0;
    cb.seqinfo_valid <= 1'b0;
    checking = 1'b1;
    rst_n    = 1'b0;
    repeat (4) @(cb);
    rst_n <= 1'b1;
    @(cb);

    // ------------------------------------------------------------------------
    // 39-cell packet whose middle cell is lost, between two good ones
    // ------------------------------------------------------------------------
    t = new(4);
    previous = t;
    t.seal_percent = 0;
    void'(t.add_packet(2, 3, 5, 1000, 0));
    void'(t.add_packet(2, 3, 5, 9216, 0));
    void'(t.add_packet(2, 3, 5, 500, 0));
    t.emit_all(2, 3, 5);
    t.cells[20].lost = 1'b1;
    build_items(t, 0, 0, 0, 0);
    board.load(t);
    if (board.outstanding() != 2) begin
      fail("jumbo case: expected exactly the jumbo removed");
    end
    drive_items();
    wait_drained("jumbo", 20000);
    check_idle("jumbo");
    $display("jumbo with a lost middle cell: %0d delivered, %0d removed", board.delivered,
             discards);

    // ------------------------------------------------------------------------
    // Random traffic with losses, voids, duplicates and errored records
    // ------------------------------------------------------------------------
    t = random_traffic(6, 1500, 9216);
    build_items(t, 24, 8, 4, 10);
    board.load(t);
    total = board.outstanding();
    drive_items();
    wait_drained("random", 200000);
    check_idle("random");
    $display("random: %0d packets expected and delivered, %0d removed by the model, %0d discards",
             total, t.count_removed(), discards);
    if (window_drops != expected_window_drops) begin
      fail($sformatf("window drops %0d, expected %0d", window_drops, expected_window_drops));
    end

    // ------------------------------------------------------------------------
    // Reset in mid-traffic, then a clean run from sequence 0
    // ------------------------------------------------------------------------
    t = random_traffic(4, 600, 3000);
    build_items(t, 8, 0, 0, 0);
    checking = 1'b0;
    fork
      drive_items();
      begin
        repeat (1500) @(cb);
      end
    join_any
    disable fork;
    items.delete();
    reset_block();
    previous = null;
    board.clear();
    check_idle("after reset");
    checking = 1'b1;
    t = random_traffic(5, 800, 9216);
    build_items(t, 16, 5, 3, 5);
    board.load(t);
    drive_items();
    wait_drained("after reset", 200000);
    check_idle("after reset traffic");

    $display("retired %0d, timeouts %0d, window drops %0d, discards %0d, delivered %0d", retired,
             timeouts, window_drops, discards, board.delivered);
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
    `FL_DIGEST(tx_ready)
    `FL_DIGEST(tx_port_ready)
  end

endmodule
