// ============================================================================
// tb_fl_egq.sv : egress queue, buffer and output scheduler
// ============================================================================

module tb_fl_egq;

  import fl_pkg::*;
  import fl_egress_tb_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam longint Watchdog = 600000;

  logic                clk;
  logic                rst_n;

  fl_regs_t            regs;
  logic                cw_valid;
  logic                cw_ready;
  fl_egq_wr_t          cw;
  egq_page_t           cw_page;
  logic                ev_valid;
  logic                ev_ready;
  fl_egq_ev_t          ev;
  logic                tx_valid;
  logic                tx_ready;
  fl_line_beat_t       tx;
  logic          [7:0] tx_port_ready;
  fl_egq_occ_t         occ;
  fl_egq_stat_t        stat;

  longint              cycle;
  int                  seed;
  bit                  checking;
  bit                  random_ready;
  int                  tx_ready_percent;
  int                  port_ready_percent;
  scoreboard_c         board;

  // per-port and per-class output record
  longint              port_bytes         [  NumPorts];
  longint              class_bytes        [NumClasses];
  int                  packets_out;
  int                  two_start_beats;
  longint              first_start;
  longint              last_start;
  int                  class_order        [         $];

  // line side of the rate test
  localparam real BucketCap = 9236.0;
  localparam int WireOverhead = 20;

  string               test_name;
  bit                  rate_mode;
  bit                  line_free;
  bit                  in_window;
  real                 rate_bytes;
  real                 bucket             [  NumPorts];
  real                 window_sent        [  NumPorts];
  real                 window_clipped     [  NumPorts];
  longint              window_dry         [  NumPorts];

  // ==========================================================================
  // Unit under test
  // ==========================================================================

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
      .stat         (stat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Transmit side alone, started once the main sequence is done
  logic tx_bench_start;
  logic tx_bench_finished;

  fl_egq_tx_bench u_tx_bench (
      .clk     (clk),
      .start   (tx_bench_start),
      .finished(tx_bench_finished)
  );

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
    if (!rst_n && cycle > 0 && (cw_ready || ev_ready || tx_valid)) begin
      fail("a port is active in reset");
    end
  end

  // ==========================================================================
  // Transmit sink
  // ==========================================================================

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
        int starts;
        starts = 0;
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
            starts++;
            cur_src  = int'(s.user.card);
            cur_port = int'(s.user.port);
            cur_cls  = int'(s.user.cls);
            cur_bytes.delete();
            if (packets_out == 0) begin
              first_start = cycle;
            end
            last_start = cycle;
            packets_out++;
          end else if (!in_packet) begin
            fail("segment outside a packet");
          end
          for (int b = 0; b < SegBytes; b++) begin
            if (!s.eop || b < SegBytes - int'(s.empty)) begin
              cur_bytes.push_back(s.data[b*8+:8]);
            end
          end
          if (rate_mode) begin
            real bytes;
            bytes = real'(s.eop ? SegBytes - int'(s.empty) : SegBytes);
            if (s.sop) begin
              bytes += real'(WireOverhead);
            end
            bucket[cur_port] -= bytes;
            if (in_window) begin
              window_sent[cur_port] += bytes;
            end
          end
          if (s.eop) begin
            string why;
            in_packet = 0;
            port_bytes[cur_port] += cur_bytes.size();
            class_bytes[cur_cls] += cur_bytes.size();
            class_order.push_back(cur_cls);
            if (checking && !board.check(cur_src, cur_port, cur_cls, cur_bytes, why)) begin
              fail(why);
            end
          end
        end
        if (starts == 2) begin
          two_start_beats++;
        end
      end

      // Buckets fill at the port rate after this cycle's debits. A port is
      // ready while its bucket is not negative, as on the card.
      if (rate_mode) begin
        for (int p = 0; p < NumPorts; p++) begin
          bucket[p] += rate_bytes;
          if (bucket[p] > BucketCap) begin
            if (in_window) begin
              window_clipped[p] += bucket[p] - BucketCap;
            end
            bucket[p] = BucketCap;
          end
          if (in_window && occ.port_pages[p] == '0) begin
            window_dry[p]++;
          end
          tx_port_ready[p] <= line_free ? (in_window || rate_stop) : bucket[p] >= 0.0;
        end
      end
    end
  end

  bit alternate_ready;

  always @(posedge clk) begin
    if (alternate_ready) begin
      tx_ready <= !tx_ready;
    end
    if (random_ready) begin
      tx_ready <= ($urandom_range(99) < tx_ready_percent);
      for (int p = 0; p < NumPorts; p++) begin
        if ($urandom_range(99) < 10) begin
          tx_port_ready[p] <= ($urandom_range(99) < port_ready_percent);
        end
      end
    end
  end

  // ==========================================================================
  // Bench reassembly: pages, references and completed packets per flow
  // ==========================================================================

  typedef struct {
    bit        open;
    int        rem;
    egq_page_t start_page;
    int        start_word;
    int        len;
    int        pages;
    egq_page_t tail_page;
    egq_page_t second_page;
    bit        keep;
  } flow_state_t;

  flow_state_t state             [int];
  int          discard_percent;
  int          write_stalls;
  int          write_read_cycles;

  always @(posedge clk) begin
    if (cw_valid && !cw_ready) begin
      write_stalls++;
    end
    if (cw_valid && cw_ready && u_egq.rd_valid != 2'b00) begin
      write_read_cycles++;
    end
  end

  // Stimulus goes through a clocking block, so inputs change after the edge
  // and ready is the value sampled at it
  clocking cb @(posedge clk);
    default input #1step output #0.2;
    output cw_valid, cw, ev_valid, ev;
    input cw_ready, cw_page, ev_ready;
  endclocking

  task automatic write_cell(cell_c c, output egq_page_t page);
    fl_egq_wr_t w;
    for (int k = 0; k < PayloadWords; k++) begin
      w.payload[k*64+:64] = c.words[k];
    end
    w.port = port_t'(c.port);
    cb.cw_valid <= 1'b1;
    cb.cw       <= w;
    do begin
      @(cb);
    end while (!cb.cw_ready);
    page = cb.cw_page;
    cb.cw_valid <= 1'b0;
  endtask

  task automatic send_step(fl_egq_ev_t e);
    cb.ev_valid <= 1'b1;
    cb.ev       <= e;
    do begin
      @(cb);
    end while (!cb.ev_ready);
    cb.ev_valid <= 1'b0;
  endtask

  // One cell of a flow: write it, then hand over its reassembly step
  task automatic cell_step(traffic_c t, cell_c c);
    int          id;
    egq_page_t   page;
    fl_egq_ev_t  e;
    fl_rcell_t   r;
    flow_state_t st;
    int          count;
    int          refs;

    write_cell(c, page);
    id = t.flow_id(c.src, c.port, c.cls);
    if (!state.exists(id)) begin
      state[id] = '{default: 0};
    end
    st     = state[id];
    r      = c.to_rcell();
    e      = '0;
    e.src  = card_t'(c.src);
    e.port = port_t'(c.port);
    e.cls  = class_t'(c.cls);
    count  = 0;
    refs   = 0;
    if (st.open) begin
      refs++;
      e.link_valid = 1'b1;
      e.link_prev  = st.tail_page;
      if (st.rem <= c.fill) begin
        st.open = 0;
        if (st.keep) begin
          e.pkts[count] = '{
              page: st.start_page,
              word: word_idx_t'(st.start_word),
              len: len_t'(st.len),
              pages: EgqPagesW'(st.pages + 1),
              next: (st.pages == 1) ? page : st.second_page
          };
          count++;
        end else begin
          e.discard_valid = 1'b1;
          e.discard_page  = st.start_page;
          e.discard_pages = EgqPagesW'(st.pages + 1);
        end
      end else begin
        st.rem = st.rem - c.fill;
        if (st.pages == 1) begin
          st.second_page = page;
        end
        st.pages     = st.pages + 1;
        st.tail_page = page;
      end
    end
    if (!st.open) begin
      for (int i = 0; i < MaxRecStarts; i++) begin
        if (r.recs[i].valid) begin
          int stop;
          stop = int'(r.recs[i].offset) + 1 + (int'(r.recs[i].len) + 7) / 8;
          if (stop <= c.fill) begin
            if (!c.touched[i+(c.first_off==0?0 : 1)].removed) begin
              e.pkts[count] = '{
                  page: page,
                  next: page,
                  word: r.recs[i].offset,
                  len: r.recs[i].len,
                  pages: EgqPagesW'(1)
              };
              count++;
              refs++;
            end
          end else begin
            refs++;
            st.open       = 1;
            st.rem        = stop - c.fill;
            st.start_page = page;
            st.start_word = int'(r.recs[i].offset);
            st.len        = int'(r.recs[i].len);
            st.pages      = 1;
            st.tail_page  = page;
            st.keep       = !c.touched[$].removed;
          end
        end
      end
    end
    state[id]    = st;
    e.page_valid = 1'b1;
    e.page       = page;
    e.refs       = EgqRefsW'(refs);
    e.count      = 3'(count);
    if (step_behind) begin
      step_queue.push_back(e);
    end else begin
      send_step(e);
    end
  endtask

  // Steps sent from a queue trail their writes, so a cell can go in every
  // cycle
  bit         step_behind;
  fl_egq_ev_t step_queue  [$];

  task automatic send_queued_steps();
    forever begin
      if (step_queue.size() == 0) begin
        @(cb);
      end else begin
        send_step(step_queue[0]);
        void'(step_queue.pop_front());
      end
    end
  endtask

  // Packets to flows; a few are marked for removal at the egress
  function automatic traffic_c make_traffic(int ports, int flows_per_port, int packets, int min_len,
                                            int max_len, int cls_mode);
    traffic_c t;
    t = new(8);
    t.seal_percent = 3;
    for (int n = 0; n < packets; n++) begin
      int      port;
      int      src;
      int      cls;
      packet_c p;
      port = $urandom_range(ports - 1);
      src  = $urandom_range(flows_per_port - 1);
      cls  = (cls_mode < 0) ? $urandom_range(7) : cls_mode;
      p    = t.add_packet(src, port, cls, $urandom_range(min_len, max_len), 0);
      p.removed = $urandom_range(99) < discard_percent;
    end
    return t;
  endfunction

  task automatic feed(traffic_c t);
    int ids[$];
    foreach (t.flows[id]) begin
      ids.push_back(id);
    end
    while (ids.size() != 0) begin
      int    k;
      cell_c c;
      k = $urandom_range(ids.size() - 1);
      // a flow sends until its open packet is complete, as the credit
      // scheduler serves an open packet exhaustively
      do begin
        c = t.emit(t.flows[ids[k]].src, t.flows[ids[k]].port, t.flows[ids[k]].cls);
        if (c != null) begin
          cell_step(t, c);
        end
      end while (c != null && t.flows[ids[k]].word_in_record != 0);
      if (c == null) begin
        ids.delete(k);
      end
    end
  endtask

  // Flows of the higher classes first, so every visit starts with them queued
  task automatic feed_by_class(traffic_c t);
    for (int c = NumClasses - 1; c >= 0; c--) begin
      foreach (t.flows[id]) begin
        if (t.flows[id].cls == c) begin
          cell_c x;
          do begin
            x = t.emit(t.flows[id].src, t.flows[id].port, t.flows[id].cls);
            if (x != null) begin
              cell_step(t, x);
            end
          end while (x != null);
        end
      end
    end
  endtask

  // Where the missing packets wait, for the log of a failed drain
  function automatic void show_state();
    foreach (board.expect_q[id]) begin
      if (board.expect_q[id].size() != 0) begin
        $display("flow %0d/%0d/%0d: %0d packets missing, next %0d bytes", id >> 6, (id >> 3) & 7,
                 id & 7, board.expect_q[id].size(), board.expect_q[id][0].len);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      $display("port %0d: visit state %0d, flow %0d, fetch %0d, in flight %0d, deficit %0d, ready %0b",
               p, u_egq.u_queue.state_q[p], u_egq.u_queue.flow_q[p], u_egq.u_queue.fetch_q[p],
               u_egq.u_queue.u_sched.pending_q[p], u_egq.u_queue.u_sched.port_deficit_q[p],
               tx_port_ready[p]);
    end
    $display("lists not empty %h, pages in use %0d", u_egq.u_queue.list_nonempty_q,
             occ.total_pages);
  endfunction

  task automatic wait_drained(string what, longint limit);
    longint start;
    start = cycle;
    while (board.outstanding() != 0) begin
      @(cb);
      if (cycle - start > limit) begin
        show_state();
        fail($sformatf("%s: %0d packets never arrived", what, board.outstanding()));
      end
    end
    repeat (200) @(cb);
    if (occ.total_pages != '0) begin
      fail($sformatf("%s: %0d pages still in use", what, occ.total_pages));
    end
  endtask

  // A port toggled this way is not ready at a share of the round starts
  int toggled_port;

  always @(posedge clk) begin
    if (toggled_port >= 0) begin
      tx_port_ready[toggled_port] <= (cycle % 32) < 24;
    end
  end

  // Ports 0 to 3 at rates 1:2:3:4 and backlogged in proportion
  task automatic port_drr_case(string what, int toggled);
    traffic_c t;
    tx_port_ready = '0;
    for (int p = 0; p < 4; p++) begin
      regs.port_rate[p] = 24'(200000 * (p + 1));
    end
    // each port gets packets in proportion to its rate, so all stay backlogged
    t = new(8);
    t.seal_percent = 3;
    for (int n = 0; n < 900; n++) begin
      int pick;
      int port;
      pick = $urandom_range(9);
      port = (pick < 1) ? 0 : (pick < 3) ? 1 : (pick < 6) ? 2 : 3;
      void'(t.add_packet($urandom_range(2), port, 0, $urandom_range(500, 1500), 0));
    end
    board.load(t);
    feed(t);
    clear_counts();
    tx_port_ready = '1;
    toggled_port  = toggled;
    // shares measured while every port still has packets
    repeat (5000) @(cb);
    begin
      longint total;
      string  missed;
      total  = port_bytes[0] + port_bytes[1] + port_bytes[2] + port_bytes[3];
      missed = "";
      for (int p = 0; p < 4; p++) begin
        real share;
        real want;
        share = real'(port_bytes[p]) / real'(total);
        want  = real'(p + 1) / 10.0;
        $display("%s, port %0d: %0.3f of the bytes (%0d of %0d), rate share %0.3f", what, p,
                 share, port_bytes[p], total, want);
        if (share < want * 0.9 || share > want * 1.1) begin
          missed = {missed, $sformatf(" port %0d share %0.3f against %0.3f", p, share, want)};
        end
      end
      if (missed != "") begin
        fail({what, ":", missed});
      end
    end
    wait_drained(what, 60000);
    toggled_port  = -1;
    tx_port_ready = '1;
    for (int p = 0; p < NumPorts; p++) begin
      regs.port_rate[p] = 24'd682667;
    end
  endtask

  task automatic clear_counts();
    foreach (port_bytes[p]) port_bytes[p] = 0;
    foreach (class_bytes[c]) class_bytes[c] = 0;
    packets_out     = 0;
    two_start_beats = 0;
    class_order.delete();
  endtask

  // ==========================================================================
  // Rate test: every port backlogged and drained at its configured rate
  // ==========================================================================

  int  rate_sources;
  int  rate_classes;
  int  rate_min_len;
  int  rate_max_len;
  int  rate_backlog;
  int  turn_cells;
  bit  split_turns;
  bit  rate_stop;
  int  flow_turn     [NumPorts];

  // Packets are added to a flow as its cells are needed, so cells are full
  // and a packet's cells follow each other, as the credit scheduler sends
  // an open packet to its end
  task automatic rate_cells(traffic_c t, int port);
    int    src;
    int    cls;
    int    id;
    int    words;
    cell_c c;
    src = flow_turn[port] % rate_sources;
    cls = (flow_turn[port] / rate_sources) % rate_classes;
    flow_turn[port]++;
    id    = t.flow_id(src, port, cls);
    words = 0;
    if (t.flows.exists(id)) begin
      foreach (t.flows[id].pending[k]) begin
        words += t.flows[id].pending[k].record_words();
      end
    end
    while (words < turn_cells * PayloadWords) begin
      packet_c p;
      p = t.add_packet(src, port, cls, $urandom_range(rate_min_len, rate_max_len), 0);
      board.add(p);
      words += p.record_words();
    end
    // A flow's turn may also end inside a record, as a grant does on the
    // card, so the next visit starts in a page its port no longer holds
    if (split_turns) begin
      repeat (turn_cells) begin
        c = t.emit(src, port, cls);
        cell_step(t, c);
      end
    end else begin
      do begin
        c = t.emit(src, port, cls);
        cell_step(t, c);
      end while (t.flows[id].word_in_record != 0);
    end
  endtask

  // The port with the fewest pages below the backlog target gets the next
  // cells, from its flows in turn
  task automatic rate_feed(traffic_c t);
    while (!rate_stop) begin
      int port;
      int least;
      port  = -1;
      least = rate_backlog;
      for (int p = 0; p < NumPorts; p++) begin
        if (int'(occ.port_pages[p]) < least) begin
          least = int'(occ.port_pages[p]);
          port  = p;
        end
      end
      if (port < 0) begin
        @(cb);
      end else begin
        rate_cells(t, port);
      end
    end
  endtask

  task automatic rate_test();
    traffic_c t;
    string    sizes;
    longint   warmup;
    longint   window;
    real      bucket_start[NumPorts];
    real      bucket_end  [NumPorts];
    real      worst;
    int       low_ports;
    int       seal_percent;
    int       starts_before;
    int       starts_in_window;
    bit       line_free_run;
    rate_sources = 4;
    rate_classes = 8;
    rate_min_len = 64;
    rate_max_len = 9216;
    rate_backlog = 256;
    turn_cells   = 2;
    warmup       = 20000;
    window       = 60000;
    void'($value$plusargs("sources=%d", rate_sources));
    void'($value$plusargs("classes=%d", rate_classes));
    void'($value$plusargs("backlog=%d", rate_backlog));
    void'($value$plusargs("turn_cells=%d", turn_cells));
    split_turns = $test$plusargs("split_turns");
    void'($value$plusargs("warmup=%d", warmup));
    void'($value$plusargs("cycles=%d", window));
    seal_percent = 0;
    void'($value$plusargs("seal=%d", seal_percent));
    line_free     = $test$plusargs("line_free");
    line_free_run = line_free;
    if ($value$plusargs("sizes=%s", sizes)) begin
      rate_min_len = sizes.atoi();
      rate_max_len = rate_min_len;
      for (int i = 0; i < sizes.len(); i++) begin
        if (sizes[i] == ":") begin
          rate_max_len = sizes.substr(i + 1, sizes.len() - 1).atoi();
        end
      end
    end
    foreach (flow_turn[p]) flow_turn[p] = 0;
    t = new(rate_sources);
    t.seal_percent = seal_percent;
    rate_bytes = real'(regs.port_rate[0]) / 65536.0;
    for (int p = 0; p < NumPorts; p++) begin
      bucket[p]         = 0.0;
      window_sent[p]    = 0.0;
      window_clipped[p] = 0.0;
      window_dry[p]     = 0;
    end
    in_window = 1'b0;
    rate_stop = 1'b0;
    rate_mode = 1'b1;
    $display("rate test: %0d sources x %0d classes a port, %0d to %0d bytes, backlog %0d pages, seal %0d %%%s",
             rate_sources, rate_classes, rate_min_len, rate_max_len, rate_backlog, seal_percent,
             line_free ? ", line free" : "");

    step_behind = 1'b1;
    fork
      send_queued_steps();
    join_none
    fork
      rate_feed(t);
      begin
        repeat (warmup) @(cb);
        bucket_start  = bucket;
        starts_before = packets_out;
        in_window     = 1'b1;
        repeat (window) @(cb);
        in_window        = 1'b0;
        bucket_end       = bucket;
        starts_in_window = packets_out - starts_before;
        rate_stop        = 1'b1;
      end
    join

    while (step_queue.size() != 0) begin
      @(cb);
    end
    disable send_queued_steps;
    step_behind = 1'b0;

    // packets still waiting for a cell go in after the window
    foreach (t.flows[id]) begin
      cell_c c;
      c = t.emit(t.flows[id].src, t.flows[id].port, t.flows[id].cls);
      while (c != null) begin
        cell_step(t, c);
        c = t.emit(t.flows[id].src, t.flows[id].port, t.flows[id].cls);
      end
    end

    // A packet in flight at either end of the window moves the bytes sent by
    // up to a jumbo, so the share counts the buckets' change as well. What
    // remains is the line time lost while a port was ready and not served.
    worst     = 2.0;
    low_ports = 0;
    for (int p = 0; p < NumPorts; p++) begin
      real raw;
      real share;
      raw   = window_sent[p] / (rate_bytes * real'(window));
      share = (window_sent[p] + bucket_end[p] - bucket_start[p]) / (rate_bytes * real'(window));
      if (line_free) begin
        share = raw;
      end
      $display("port %0d: %0.2f %% of its rate (%0.2f %% by bytes sent alone), %0.0f bytes lost at the cap, %0d cycles with no page",
               p, 100.0 * share, 100.0 * raw, window_clipped[p], window_dry[p]);
      if (share < worst) begin
        worst = share;
      end
      if (share < (line_free ? 1.0 : 0.99)) begin
        low_ports++;
      end
    end
    $display("%0d packet starts in %0d cycles, %0.4f a cycle", starts_in_window, window,
             real'(starts_in_window) / real'(window));
    wait_drained("rate", 400000);
    rate_mode = 1'b0;
    line_free = 1'b0;

    // With every line free, each port must leave at its line rate at least
    // while it keeps a backlog
    if (line_free_run) begin
      int dry_ports;
      dry_ports = 0;
      foreach (window_dry[p]) begin
        if (window_dry[p] != 0) dry_ports++;
      end
      if (dry_ports != 0) begin
        fail($sformatf("%0d ports ran out of pages, so the window does not measure the egress",
                       dry_ports));
      end
      if (low_ports != 0) begin
        fail($sformatf("%0d ports below their line rate with every line free, lowest %0.2f %%",
                       low_ports, 100.0 * worst));
      end
    end else if (low_ports != 0) begin
      fail($sformatf("%0d ports below 99 %% of their rate, lowest %0.2f %%", low_ports,
                     100.0 * worst));
    end
  endtask

  // ==========================================================================
  // Latency test: each release alone, from its step to the line
  // ==========================================================================

  // Egress latency bound of the interface specification (egress scheduling)
  localparam int EgressLatencyBound = 23;

  bit     latency_mode;
  bit     latency_armed;
  bit     latency_held;
  bit     pick_armed;
  longint release_cycle;
  longint pick_cycle;
  int     pick_best;
  int     pick_worst;
  int     line_worst;
  int     released_packets;
  int     ended_packets;
  int     latency_worst;
  int     latency_count         [int];

  // The first start offered after a release belongs to the released packet,
  // as nothing else is queued then
  always @(posedge clk) begin
    if (!rst_n) begin
      latency_armed = 1'b0;
      latency_held  = 1'b0;
      pick_armed    = 1'b0;
    end else begin
      if (latency_armed && tx_valid && !latency_held &&
          ((tx.seg[0].valid && tx.seg[0].sop) || (tx.seg[1].valid && tx.seg[1].sop))) begin
        int latency;
        latency       = int'(cycle - release_cycle);
        latency_armed = 1'b0;
        if (int'(cycle - pick_cycle) > line_worst) begin
          line_worst = int'(cycle - pick_cycle);
        end
        if (!latency_count.exists(latency)) begin
          latency_count[latency] = 0;
        end
        latency_count[latency]++;
        if (latency > latency_worst) begin
          latency_worst = latency;
        end
      end
      latency_held = tx_valid && !tx_ready;
      if (pick_armed && u_egq.job_valid && u_egq.job_ready) begin
        pick_armed = 1'b0;
        pick_cycle = cycle;
        if (int'(cycle - release_cycle) > pick_worst) begin
          pick_worst = int'(cycle - release_cycle);
        end
        if (int'(cycle - release_cycle) < pick_best) begin
          pick_best = int'(cycle - release_cycle);
        end
      end
      if (tx_valid && tx_ready) begin
        for (int k = 0; k < 2; k++) begin
          if (tx.seg[k].valid && tx.seg[k].eop) begin
            ended_packets++;
          end
        end
      end
      if (ev_valid && ev_ready && ev.count != '0) begin
        if (latency_mode && released_packets != ended_packets) begin
          fail("a release met packets still queued");
        end
        released_packets += int'(ev.count);
        latency_armed = latency_mode;
        pick_armed    = latency_mode;
        release_cycle = cycle;
      end
    end
  end

  // Packets of every size on random flows, each released once the block has
  // sent everything before it and idled for up to 40 cycles. A packet may
  // start in the page its port holds from the packet before.
  task automatic latency_test();
    traffic_c t;
    int       ids[$];
    int       packets;
    packets = 600;
    void'($value$plusargs("packets=%d", packets));
    t = new(8);
    t.seal_percent = 3;
    for (int n = 0; n < packets; n++) begin
      int pick;
      int len;
      pick = $urandom_range(9);
      len = (pick < 4) ? $urandom_range(64, 128) : (pick < 7) ? $urandom_range(129, 600) :
          $urandom_range(601, 9216);
      void'(t.add_packet($urandom_range(2), $urandom_range(7), $urandom_range(7), len, 0));
    end
    board.load(t);
    tx_ready      = 1'b1;
    tx_port_ready = '1;
    latency_mode  = 1'b1;
    latency_worst = 0;
    pick_best     = 1000;
    pick_worst    = 0;
    line_worst    = 0;
    latency_count.delete();
    foreach (t.flows[id]) begin
      ids.push_back(id);
    end
    while (ids.size() != 0) begin
      int    k;
      cell_c c;
      k = $urandom_range(ids.size() - 1);
      do begin
        c = t.emit(t.flows[ids[k]].src, t.flows[ids[k]].port, t.flows[ids[k]].cls);
        if (c != null) begin
          cell_step(t, c);
          while (released_packets != ended_packets) begin
            @(cb);
          end
          repeat ($urandom_range(40)) @(cb);
        end
      end while (c != null && t.flows[ids[k]].word_in_record != 0);
      if (c == null) begin
        ids.delete(k);
      end
    end
    wait_drained("latency", 20000);
    latency_mode = 1'b0;
    foreach (latency_count[n]) begin
      $display("latency %0d cycles: %0d releases", n, latency_count[n]);
    end
    $display("egress latency: worst %0d cycles over %0d packets, bound %0d", latency_worst,
             released_packets, EgressLatencyBound);
    $display("release to pick %0d to %0d cycles, pick to line at most %0d cycles", pick_best,
             pick_worst, line_worst);
    if (latency_worst > EgressLatencyBound) begin
      fail($sformatf("egress latency %0d cycles above the bound of %0d", latency_worst,
                     EgressLatencyBound));
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    traffic_c t;
    real      rate;
    tx_bench_start = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    // The sequence and the processes it forks draw from this process's own
    // generator, which the simulator does not reseed on $urandom(seed). That
    // call still seeds the generator of the always blocks.
    void'($urandom(seed));
    process::self().srandom(seed);
    board = new();
    state.delete();
    regs              = '0;
    regs.flow_quantum = 16'd9216;
    for (int p = 0; p < NumPorts; p++) begin
      regs.port_rate[p] = 24'd682667;
    end
    for (int c = 0; c < 6; c++) begin
      regs.class_quantum[c] = 16'd8;
    end
    cycle           = 0;
    checking        = 1'b1;
    rate_mode       = 1'b0;
    latency_mode    = 1'b0;
    in_window       = 1'b0;
    random_ready    = 1'b0;
    alternate_ready = 1'b0;
    toggled_port    = -1;
    tx_ready        = 1'b1;
    tx_port_ready   = '0;
    cb.cw_valid <= 1'b0;
    cb.ev_valid <= 1'b0;
    discard_percent    = 0;
    tx_ready_percent   = 90;
    port_ready_percent = 80;
    rst_n              = 1'b0;
    repeat (4) @(cb);
    rst_n <= 1'b1;
    @(cb);

    if ($value$plusargs("test=%s", test_name) && test_name == "rate") begin
      rate_test();
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    if (test_name == "latency") begin
      latency_test();
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    if (test_name == "class_order") begin
      class_order_test();
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    // ------------------------------------------------------------------------
    // 64-byte packets on all eight ports: packets a cycle at the output
    // ------------------------------------------------------------------------
    t = make_traffic(8, 2, 9000, 64, 64, 0);
    t.seal_percent = 0;
    board.load(t);
    feed(t);
    clear_counts();
    tx_port_ready = '1;
    wait_drained("64-byte", 40000);
    rate = real'(packets_out) / real'(last_start - first_start + 1);
    $display("64-byte packets: %0d in %0d cycles, %0.3f a cycle, %0d beats with two starts",
             packets_out, last_start - first_start + 1, rate, two_start_beats);
    if (rate < 0.99) begin
      fail($sformatf("64-byte output %0.3f packets a cycle, below 0.99", rate));
    end
    if (two_start_beats < packets_out / 3) begin
      fail($sformatf("only %0d beats carried two packet starts", two_start_beats));
    end

    // the line takes every other beat: two starts a beat keep the rate
    t = make_traffic(8, 2, 6000, 64, 64, 0);
    t.seal_percent = 0;
    tx_port_ready = '0;
    board.load(t);
    feed(t);
    clear_counts();
    alternate_ready = 1'b1;
    tx_port_ready   = '1;
    wait_drained("64-byte alternate", 40000);
    alternate_ready = 1'b0;
    tx_ready        = 1'b1;
    rate            = real'(packets_out) / real'(last_start - first_start + 1);
    $display(
        "64-byte packets, line ready every other cycle: %0.3f a cycle, %0d beats with two starts",
        rate, two_start_beats);
    if (rate < 0.95 || two_start_beats < packets_out / 3) begin
      fail($sformatf(
           "two starts a beat: %0.3f packets a cycle, %0d beats with two", rate, two_start_beats));
    end

    // ------------------------------------------------------------------------
    // Writes at one a cycle while the output reads: no write ever waits
    // ------------------------------------------------------------------------
    t = make_traffic(8, 4, 2500, 200, 1500, -1);
    board.load(t);
    tx_port_ready     = '1;
    write_stalls      = 0;
    write_read_cycles = 0;
    feed(t);
    wait_drained("write and read", 60000);
    $display("writes in a cycle with a buffer read: %0d, write stalls %0d", write_read_cycles,
             write_stalls);
    if (write_read_cycles == 0 || write_stalls != 0) begin
      fail("writes and reads did not proceed together");
    end

    // ------------------------------------------------------------------------
    // Port DRR weighted by rate, all ports backlogged
    // ------------------------------------------------------------------------
    port_drr_case("port DRR", -1);
    port_drr_case("port DRR, port 0 ready 24 cycles in 32", 0);

    // ------------------------------------------------------------------------
    // Classes: 7 before 6 before DRR over 0 to 5
    // ------------------------------------------------------------------------
    tx_port_ready = '0;
    for (int c = 0; c < 6; c++) begin
      regs.class_quantum[c] = 16'(4 * (c + 1));
    end
    t = make_traffic(1, 2, 1000, 64, 1500, -1);
    board.load(t);
    feed_by_class(t);
    clear_counts();
    tx_port_ready = '1;
    repeat (1000) @(cb);
    begin
      longint total;
      total = 0;
      for (int c = 0; c < 6; c++) begin
        total += class_bytes[c];
      end
      for (int c = 0; c < 6; c++) begin
        $display("class %0d: %0d bytes", c, class_bytes[c]);
      end
      if (total != 0) begin
        fail("classes 0 to 5 were served while class 6 or 7 had packets");
      end
    end
    wait_drained("classes", 60000);
    begin
      int seen7;
      int last7;
      int first6;
      seen7  = 0;
      last7  = -1;
      first6 = -1;
      foreach (class_order[i]) begin
        if (class_order[i] == 7) last7 = i;
        if (class_order[i] == 6 && first6 < 0) first6 = i;
      end
      if (first6 >= 0 && last7 > first6) begin
        fail("a class 6 packet left before the last class 7 packet");
      end
    end
    for (int c = 0; c < 6; c++) begin
      regs.class_quantum[c] = 16'd8;
    end

    // Class DRR shares with only classes 0 to 5
    tx_port_ready = '0;
    for (int c = 0; c < 6; c++) begin
      regs.class_quantum[c] = 16'(4 * (c + 1));
    end
    t = new(8);
    for (int n = 0; n < 900; n++) begin
      void'(t.add_packet($urandom_range(1), 2, n % 6, $urandom_range(300, 1500), 0));
    end
    board.load(t);
    feed(t);
    clear_counts();
    tx_port_ready = '1;
    repeat (2000) @(cb);
    // The window holds about six rounds. At its edges a class can be one
    // quantum ahead of or behind the others, and every class can overshoot
    // its deficit by under one packet, which moves the total as well. Class c
    // with share w and quantum Q therefore stays within (1 - w) Q + (1 + 4 w)
    // P bytes of w times the total, with P the largest packet.
    begin
      longint total;
      total = 0;
      for (int c = 0; c < 6; c++) begin
        total += class_bytes[c];
      end
      for (int c = 0; c < 6; c++) begin
        real share;
        real want;
        real quantum;
        real error;
        real limit;
        share   = real'(class_bytes[c]) / real'(total);
        want    = real'(c + 1) / 21.0;
        quantum = real'(regs.class_quantum[c]) * 240.0;
        error   = real'(class_bytes[c]) - want * real'(total);
        limit   = (1.0 - want) * quantum + (1.0 + 4.0 * want) * 1500.0;
        $display("class %0d: %0.3f of the bytes, quantum share %0.3f, %0.0f bytes off, limit %0.0f",
                 c, share, want, error, limit);
        if (error > limit || error < -limit) begin
          fail($sformatf("class %0d %0.0f bytes off its share, limit %0.0f", c, error, limit));
        end
      end
    end
    wait_drained("class DRR", 60000);
    for (int c = 0; c < 6; c++) begin
      regs.class_quantum[c] = 16'd8;
    end

    // ------------------------------------------------------------------------
    // Random traffic, removals, port ready toggling, line backpressure
    // ------------------------------------------------------------------------
    random_ready    = 1'b1;
    discard_percent = 5;
    t = make_traffic(8, 6, 3000, 64, 9216, -1);
    board.load(t);
    feed(t);
    wait_drained("random", 200000);

    // ------------------------------------------------------------------------
    // Reset in mid-traffic, then a clean run
    // ------------------------------------------------------------------------
    t = make_traffic(8, 4, 1500, 64, 4000, -1);
    checking = 1'b0;
    fork
      feed(t);
      repeat (2000) @(cb);
    join_any
    disable fork;
    cb.cw_valid <= 1'b0;
    cb.ev_valid <= 1'b0;
    rst_n       <= 1'b0;
    repeat (3) @(cb);
    rst_n <= 1'b1;
    @(cb);
    if (occ.total_pages != '0) begin
      fail("pages in use right after reset");
    end
    board.clear();
    state.delete();
    checking = 1'b1;
    t = make_traffic(8, 4, 1500, 64, 9216, -1);
    board.load(t);
    feed(t);
    wait_drained("after reset", 200000);

    // ------------------------------------------------------------------------
    // Transmit side: 64-byte packets of alternating flows on one port
    // ------------------------------------------------------------------------
    tx_bench_start = 1'b1;
    wait (tx_bench_finished);

    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Mutant checks
  // ==========================================================================

  // Classes 0 to 5 of one port take their turns in cyclic class order. Each
  // case resets the block and sends one packet of a chosen class alone, so
  // the case starts from where that packet left the port. It then loads a
  // few classes with their own quanta while the port is held, and releases
  // it.
  //
  // The reset is needed because a class may keep a spent deficit while its
  // queue is empty, and that would let it sit out a turn of the next case.
  // Every quantum is above the largest packet, so after the reset every turn
  // sends a packet, and the next backlogged class in cyclic order must
  // follow each one.
  task automatic class_order_test();
    int cases;
    int boundaries;
    cases      = 40;
    boundaries = 0;
    void'($value$plusargs("cases=%d", cases));
    tx_ready = 1'b1;
    for (int n = 0; n < cases; n++) begin
      traffic_c t;
      int       port;
      int       lead;
      int       loaded   [6];
      int       remaining[6];
      int       order    [$];
      int       members;
      port = $urandom_range(NumPorts - 1);
      lead = $urandom_range(5);
      for (int c = 0; c < 6; c++) begin
        regs.class_quantum[c] = 16'($urandom_range(8, 16));
      end

      // reset, then the lead packet alone
      cb.cw_valid <= 1'b0;
      cb.ev_valid <= 1'b0;
      rst_n       <= 1'b0;
      repeat (3) @(cb);
      rst_n <= 1'b1;
      @(cb);
      state.delete();
      tx_port_ready = '1;
      t = new(8);
      t.seal_percent = 0;
      void'(t.add_packet(0, port, lead, 64, 0));
      board.load(t);
      feed(t);
      wait_drained("class order lead", 20000);

      // a few classes loaded while the port is held
      tx_port_ready = '0;
      t = new(8);
      t.seal_percent = 3;
      members = 0;
      while (members < 3) begin
        members = 0;
        for (int c = 0; c < 6; c++) begin
          loaded[c] = ($urandom_range(99) < 60) ? $urandom_range(3, 12) : 0;
          if (loaded[c] != 0) members++;
        end
      end
      for (int c = 0; c < 6; c++) begin
        for (int k = 0; k < loaded[c]; k++) begin
          void'(t.add_packet($urandom_range(1), port, c, $urandom_range(64, 1200), 0));
        end
      end
      board.load(t);
      feed(t);
      repeat (50) @(cb);
      clear_counts();
      tx_port_ready = '1;
      wait_drained("class order", 40000);

      // turns against cyclic class order
      order     = class_order;
      remaining = loaded;
      if (order.size() != loaded.sum()) begin
        fail($sformatf("class order: %0d packets sent, %0d loaded", order.size(), loaded.sum()));
      end
      foreach (order[i]) begin
        if (i > 0 && order[i] != order[i-1]) begin
          int want;
          want = -1;
          for (int step = 1; step <= 6 && want < 0; step++) begin
            if (remaining[(order[i-1] + step) % 6] != 0) want = (order[i-1] + step) % 6;
          end
          boundaries++;
          if (order[i] != want) begin
            $display("class order, case %0d on port %0d: %p", n, port, order);
            fail($sformatf("class %0d took the turn after class %0d, class %0d was due", order[i],
                           order[i-1], want));
          end
        end
        remaining[order[i]]--;
      end
    end
    $display("class order: %0d cases, %0d turn changes checked", cases, boundaries);
    if (boundaries < cases) begin
      fail($sformatf("class order: only %0d turn changes in %0d cases", boundaries, cases));
    end
    for (int c = 0; c < 6; c++) begin
      regs.class_quantum[c] = 16'd8;
    end
  endtask

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(regs)
    `FL_DIGEST(cw_valid)
    `FL_DIGEST(cw)
    `FL_DIGEST(ev_valid)
    `FL_DIGEST(ev)
    `FL_DIGEST(tx_ready)
    `FL_DIGEST(tx_port_ready)
  end

endmodule
