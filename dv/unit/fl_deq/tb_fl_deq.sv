// ============================================================================
// tb_fl_deq.sv : fl_deq unit testbench
// ============================================================================

module tb_fl_deq;

  import fl_pkg::*;

  localparam int MaxVoqs = 64;
  localparam int Pages = 8192;
  localparam int Cards = FL_CFG.cards;
  localparam longint Watchdog = 600000;
  localparam page_t NoPage = 16'hFFFF;
  localparam int AnswerLimit = 1000;
  // cycles a grant may take from its port to the VOQ
  localparam int CloseLag = 100;

  // ==========================================================================
  // Bench model of one VOQ
  // ==========================================================================

  class voq_c;
    fl_voq_t voq;
    int pages[$];  // page chain in order
    int sent_index = 0;  // next page the design must send
    int tail = 0;  // current tail page, -1 when none
    int tail_words = 0;
    int spare = -1;  // next page, taken when the tail filled or was sealed
    bit sealed = 0;
    count_t committed = 0;  // pages committed, partial tail counted once
    fcc_t fcc = 0;  // flow cell count of the next cell
    bit fcc_known = 0;
    // credit as seen by the design
    count_t recv = 0;
    count_t sent = 0;
    // egress model
    count_t eg_granted = 0;
    count_t eg_demand = 0;
    count_t eg_sent = 0;
    count_t eg_returned = 0;
    bit eg_seen = 0;
    // last status entry
    bit st_seen = 0;
    count_t st_a = 0;
    count_t st_b = 0;
    count_t st_c = 0;
    bit restarted = 0;  // no status since the card's clear
    longint answer_due = 0;  // oldest grant or backlog still unanswered
    longint served = 0;
    // close flag of the newest grant taken, and whether its closing page went
    bit close = 0;
    longint close_since = 0;
    bit close_done = 0;
    int close_sent = 0;  // cells sent since the newest closing grant
  endclass

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 0;
  logic rst_n = 1;

  // reset is asserted by an edge before the first clock, so every
  // asynchronous flop starts from its reset value
  initial #0.5 rst_n = 0;

  card_t                        card_id;
  fl_regs_t                     regs;
  fl_peer_t                     peer;
  logic          [MaxCards-1:0] dst_reachable;
  logic                         commit_valid;
  fl_commit_t                   commit;
  logic                         meta_rd_valid;
  page_t                        meta_rd_page;
  fl_page_meta_t                meta_rd_data;
  logic                         seal_req_valid;
  logic                         seal_req_ready;
  fl_seal_req_t                 seal_req;
  logic                         seal_rsp_valid;
  fl_seal_rsp_t                 seal_rsp;
  logic                         grant_valid;
  logic                         grant_ready;
  fl_grant_t                    grant;
  logic                         rd_req_valid;
  logic                         rd_req_ready;
  fl_rd_req_t                   rd_req;
  logic                         status_cell_valid;
  logic                         status_cell_ready;
  fl_ctrl_cell_t                status_cell;

  fl_deq dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .card_id          (card_id),
      .regs             (regs),
      .peer             (peer),
      .dst_reachable    (dst_reachable),
      .commit_valid     (commit_valid),
      .commit           (commit),
      .meta_rd_valid    (meta_rd_valid),
      .meta_rd_page     (meta_rd_page),
      .meta_rd_data     (meta_rd_data),
      .seal_req_valid   (seal_req_valid),
      .seal_req_ready   (seal_req_ready),
      .seal_req         (seal_req),
      .seal_rsp_valid   (seal_rsp_valid),
      .seal_rsp         (seal_rsp),
      .grant_valid      (grant_valid),
      .grant_ready      (grant_ready),
      .grant            (grant),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req           (rd_req),
      .status_cell_valid(status_cell_valid),
      .status_cell_ready(status_cell_ready),
      .status_cell      (status_cell)
  );

  always #1 clk = !clk;

  // ==========================================================================
  // Bench state
  // ==========================================================================

  voq_c                         voqs                                            [ MaxVoqs];
  int                           nvoqs;
  int                           index_of                                        [fl_voq_t];
  voq_c                         all_voqs                                        [fl_voq_t];
  longint                       returns_seen;
  longint                       max_answer;
  longint                       last_reach                                      [MaxCards];
  int                           pool                                            [       $];
  fl_page_meta_t                meta                                            [int];
  bit                           published                                       [int];
  longint                       page_born                                       [int];
  fl_grant_t                    grant_q                                         [       $];
  int                           direct_q                                        [       $];
  fl_seal_req_t                 seal_q                                          [       $];
  longint                       seal_due                                        [       $];

  // knobs
  int                           commit_pct;
  int                           grant_pct;
  int                           loss_pct;
  int                           dup_pct;
  int                           rd_ready_pct;
  int                           status_ready_pct;
  int                           seal_ready_pct;
  int                           refuse_pct;
  int                           max_words;
  int                           credit_cap;
  int                           refresh_period;
  bit                           commits_on;
  bit                           egress_on;
  int                           focus;  // VOQ getting most commits, -1 for none
  int                           focus_pct;
  int                           close_pct;
  int                           exact_pct;
  int                           stale_pct;
  bit                           close_check;

  longint                       cycle;
  longint                       cells;
  longint                       entries;
  longint                       grants_sent;
  longint                       seals_ok;
  longint                       seals_refused;
  longint                       window_start;
  longint                       window_cells;
  logic          [MaxCards-1:0] up_hist                                         [       3];

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  task automatic fail(string msg);
    $display("FAIL: %s (cycle %0d)", msg, cycle);
    $fatal(1, "FAIL: %s", msg);
  endtask

  function automatic count_t count_max(count_t a, count_t b);
    return count_after(a, b) ? a : b;
  endfunction

  // ==========================================================================
  // fl_adm stand-in: packing records into page chains
  // ==========================================================================

  function automatic int new_page();
    int p;
    p            = pool.pop_front();
    meta[p]      = '{next: NoPage, first_off: NoRecord, default: '0};
    published[p] = 0;
    page_born[p] = cycle;
    return p;
  endfunction

  function automatic void publish(int p, int fill);
    meta[p].fill = word_idx_t'(fill);
    published[p] = 1;
  endfunction

  // Appends one record of the given words and returns the commit. A page that
  // fills, or is sealed, gets its successor taken and linked at once, so no
  // link is ever written into a page that may already have been sent.
  function automatic fl_commit_t append(voq_c v, int words, bit err);
    fl_commit_t c;
    int         first;
    int         fresh;
    fresh = 0;
    if (v.tail < 0) begin
      v.tail = new_page();
      v.tail_words = 0;
      v.pages.push_back(v.tail);
      fresh++;
    end else if (v.tail_words == PayloadWords || v.sealed) begin
      v.tail       = v.spare;
      v.tail_words = 0;
      v.sealed     = 0;
      v.spare      = -1;
      v.pages.push_back(v.tail);
      fresh++;
    end
    first = v.tail;
    if (meta[v.tail].first_off == NoRecord) meta[v.tail].first_off = word_idx_t'(v.tail_words);
    if (err) meta[v.tail].err = 1;
    while (words > 0) begin
      int take;
      take = PayloadWords - v.tail_words;
      if (take > words) take = words;
      v.tail_words += take;
      words -= take;
      if (v.tail_words == PayloadWords) begin
        int p;
        p = new_page();
        meta[v.tail].next = page_t'(p);
        meta[v.tail].ends_packet = words == 0;
        publish(v.tail, PayloadWords);
        if (words > 0) begin
          v.pages.push_back(p);
          v.tail       = p;
          v.tail_words = 0;
          if (err) meta[p].err = 1;
          fresh++;
        end else begin
          v.spare = p;
        end
      end
    end
    v.committed += count_t'(fresh);
    c.voq        = v.voq;
    c.first_page = page_t'(first);
    c.tail_page  = page_t'(v.tail);
    c.tail_words = word_idx_t'(v.tail_words);
    c.new_pages  = 6'(fresh);
    return c;
  endfunction

  function automatic int pages_needed(voq_c v, int words);
    int room;
    room = (v.tail < 0 || v.tail_words == PayloadWords || v.sealed) ? 0 :
           PayloadWords - v.tail_words;
    return (words > room) ? (words - room + PayloadWords - 1) / PayloadWords + 1 : 1;
  endfunction

  // ==========================================================================
  // Drivers, after the edge
  // ==========================================================================

  fl_page_meta_t meta_pipe      [2];
  logic          meta_pipe_valid[2];
  bit            grant_fired;
  bit            rd_fired;
  bit            status_fired;
  bit            status_held;
  bit            seal_fired;

  always @(negedge clk) begin
    if (!rst_n) begin
      commit_valid      <= 0;
      grant_valid       <= 0;
      seal_rsp_valid    <= 0;
      rd_req_ready      <= 0;
      status_cell_ready <= 0;
      seal_req_ready    <= 0;
    end else begin
      // commits, directed ones first (VOQ and words in pairs)
      commit_valid <= 0;
      if (direct_q.size() > 0) begin
        voq_c q;
        int   words;
        q     = voqs[direct_q.pop_front()];
        words = direct_q.pop_front();
        commit       <= append(q, words, 1'b0);
        commit_valid <= 1;
      end else if (commits_on && chance(commit_pct) && pool.size() > 64) begin
        int   v;
        int   words;
        voq_c q;
        bit   was_empty;
        v = (focus >= 0 && chance(focus_pct)) ? focus : $urandom_range(nvoqs - 1);
        q = voqs[v];
        words = 1 + $urandom_range(max_words - 1);
        // a record that ends exactly at a page end closes its page
        if (chance(exact_pct)) begin
          int room;
          room  = (q.tail < 0 || q.tail_words == PayloadWords || q.sealed) ? PayloadWords :
                  PayloadWords - q.tail_words;
          words = room + PayloadWords * $urandom_range((max_words - 1) / PayloadWords);
        end
        if (pages_needed(q, words) <= 40 && pool.size() > pages_needed(q, words) + 8) begin
          was_empty = q.sent_index == q.pages.size();
          commit       <= append(q, words, chance(2));
          commit_valid <= 1;
          if (was_empty && q.answer_due < 0 && peer.up[q.voq.dst]) q.answer_due = cycle;
        end
      end

      // grants
      if (!grant_valid || grant_fired) begin
        grant_valid <= 0;
        if (grant_q.size() > 0) begin
          grant       <= grant_q.pop_front();
          grant_valid <= 1;
        end
      end

      // seal responses in order after a short delay
      seal_rsp_valid <= 0;
      if (seal_q.size() > 0 && seal_due[0] <= cycle) begin
        fl_seal_req_t r;
        fl_seal_rsp_t a;
        voq_c         q;
        void'(seal_due.pop_front());
        r = seal_q.pop_front();
        if (!all_voqs.exists(r.voq)) fail("seal for an unknown VOQ");
        q       = all_voqs[r.voq];
        a.voq   = r.voq;
        a.page  = r.page;
        a.ok    = 0;
        a.words = '0;
        if (int'(r.page) == q.tail && q.tail_words < PayloadWords && !q.sealed && !chance(
                refuse_pct
            )) begin
          a.ok              = 1;
          a.words           = word_idx_t'(q.tail_words);
          q.sealed          = 1;
          q.spare           = new_page();
          meta[q.tail].next = page_t'(q.spare);
          meta[q.tail].ends_packet = 1'b1;
          publish(q.tail, q.tail_words);
          seals_ok++;
        end else begin
          seals_refused++;
        end
        seal_rsp       <= a;
        seal_rsp_valid <= 1;
      end

      // metadata, two cycles after the read
      meta_rd_data      <= meta_pipe[1];

      rd_req_ready      <= chance(rd_ready_pct);
      status_cell_ready <= chance(status_ready_pct);
      seal_req_ready    <= chance(seal_ready_pct);
    end
  end

  always @(posedge clk) begin
    meta_pipe[1] <= meta_pipe[0];
    if (meta_rd_valid) begin
      int            p;
      fl_page_meta_t m;
      p = int'(meta_rd_page);
      if (meta.exists(p) && published[p]) begin
        m = meta[p];
        // the page after next is only defined once the next page is closed
        // itself, and an entry left by an earlier use of the page is flagged
        m.next2    = page_t'($urandom);
        m.next2_ok = 1'($urandom);
        if (m.next != NoPage && meta.exists(int'(m.next)) && meta[int'(m.next)].next != NoPage) begin
          m.next2    = meta[int'(m.next)].next;
          m.next2_ok = !chance(stale_pct);
        end
        meta_pipe[0] <= m;
      end else begin
        meta_pipe[0] <= '{next: 16'hDEAD, first_off: 5'd29, ends_packet: 1'b1, default: '0};
      end
    end
  end

  // ==========================================================================
  // Egress credit model: grants toward the design
  // ==========================================================================

  int     eg_turn;
  longint last_refresh;

  task automatic queue_grant(voq_c q);
    fl_grant_t g;
    g.card    = q.voq.dst;
    g.port    = q.voq.port;
    g.cls     = q.voq.cls;
    g.granted = q.eg_granted;
    g.close   = chance(close_pct);
    if (chance(loss_pct)) return;
    grant_q.push_back(g);
    if (chance(dup_pct)) grant_q.push_back(g);
  endtask

  task automatic queue_grant_always(voq_c q, bit close = 1'b0);
    fl_grant_t g;
    g.card    = q.voq.dst;
    g.port    = q.voq.port;
    g.cls     = q.voq.cls;
    g.granted = q.eg_granted;
    g.close   = close;
    grant_q.push_back(g);
  endtask

  always @(posedge clk) begin
    if (rst_n && egress_on && grant_q.size() < 8) begin
      if (chance(grant_pct)) begin
        for (int k = 0; k < nvoqs; k++) begin
          voq_c   q;
          count_t need;
          count_t outstanding;
          q           = voqs[(eg_turn+k)%nvoqs];
          need        = q.eg_demand - q.eg_sent;
          outstanding = q.eg_granted - q.eg_sent - q.eg_returned;
          if (q.eg_seen && count_after(need, outstanding) && int'(outstanding) < credit_cap) begin
            q.eg_granted += count_t'(GrantCells);
            queue_grant(q);
            eg_turn = (eg_turn + k + 1) % nvoqs;
            break;
          end
        end
      end
      if (cycle - last_refresh > refresh_period) begin
        last_refresh = cycle;
        for (int k = 0; k < nvoqs; k++) begin
          voq_c q;
          q = voqs[k];
          if (q.eg_seen && q.eg_granted != q.eg_sent + q.eg_returned) queue_grant(q);
        end
      end
    end
  end

  // ==========================================================================
  // Monitors, at the edge
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) fail("watchdog");
    grant_fired  = grant_valid && grant_ready;
    rd_fired     = rd_req_valid && rd_req_ready;
    status_fired = status_cell_valid && status_cell_ready;
    // a status cell is first offered only if its card was up a cycle before,
    // and then held
    if (rst_n && status_cell_valid && !status_held && !up_hist[0][status_cell.dst])
      fail("status cell offered to a card that was not up a cycle before");
    status_held = status_cell_valid && !status_cell_ready;
    seal_fired  = seal_req_valid && seal_req_ready;
    for (int c = 0; c < MaxCards; c++) begin
      if (dst_reachable[c] && peer.up[c]) last_reach[c] = cycle;
    end
    up_hist[2] = up_hist[1];
    up_hist[1] = up_hist[0];
    up_hist[0] = peer.up;
    if (rst_n) begin
      if (grant_fired) begin
        fl_voq_t gv;
        voq_c    q;
        gv = '{dst: grant.card, port: grant.port, cls: grant.cls};
        if (all_voqs.exists(gv)) begin
          q = all_voqs[gv];
          if (peer.up[grant.card]) begin
            if (count_after(grant.granted, q.recv)) begin
              q.close       = grant.close;
              q.close_since = cycle;
              q.close_done  = 0;
              q.close_sent  = 0;
            end
            q.recv = count_max(grant.granted, q.recv);
            if (q.answer_due < 0) q.answer_due = cycle;
          end
        end
        grants_sent++;
      end

      if (seal_fired) begin
        if (all_voqs.exists(
                seal_req.voq
            ) && int'(seal_req.page) == all_voqs[seal_req.voq].tail &&
                cycle - page_born[int'(seal_req.page)] < longint'(regs.seal_wait))
          fail($sformatf(
               "seal of page %0d after %0d cycles, before the wait",
               seal_req.page,
               cycle - page_born[int'(seal_req.page)]
               ));
        seal_q.push_back(seal_req);
        seal_due.push_back(cycle + 1 + $urandom_range(4));
      end

      if (rd_fired) begin
        voq_c q;
        int   p;
        if (!all_voqs.exists(rd_req.voq)) fail("read request for an unknown VOQ");
        q = all_voqs[rd_req.voq];
        if (q.sent_index >= q.pages.size()) fail("cell sent from an empty VOQ");
        p = q.pages[q.sent_index];
        if (int'(rd_req.page) != p)
          fail($sformatf(
               "VOQ %0h sent page %0d, expected %0d (index %0d)",
               rd_req.voq,
               rd_req.page,
               p,
               q.sent_index
               ));
        if (!published[p]) fail($sformatf("page %0d sent before it was complete", p));
        if (rd_req.first_off != meta[p].first_off || rd_req.fill != meta[p].fill)
          fail($sformatf(
               "page %0d first_off %0d fill %0d, expected %0d %0d",
               p,
               rd_req.first_off,
               rd_req.fill,
               meta[p].first_off,
               meta[p].fill
               ));
        if (rd_req.void_cell != meta[p].err) fail("void flag differs from the page error");
        if (close_check && q.close && q.close_done)
          fail($sformatf("VOQ %0h sent page %0d past the page that ended its closing grant",
                         rd_req.voq, p));
        if (q.close && cycle - q.close_since > CloseLag && meta[p].ends_packet) q.close_done = 1;
        q.close_sent++;
        if (q.fcc_known && rd_req.fcc != q.fcc)
          fail($sformatf(
               "VOQ %0h sent flow cell count %0d, expected %0d", rd_req.voq, rd_req.fcc, q.fcc));
        q.fcc       = rd_req.fcc + 1'b1;
        q.fcc_known = 1;
        q.sent += 1'b1;
        if (count_after(q.sent, q.recv))
          fail($sformatf("VOQ %0h sent %0d cells with %0d granted", rd_req.voq, q.sent, q.recv));
        if (cycle - last_reach[rd_req.voq.dst] > 16)
          fail("cell sent to a card that is down or unreachable");
        q.sent_index++;
        q.served++;
        pool.push_back(p);
        cells++;
        window_cells++;
      end

      if (status_fired) begin
        if (status_cell.restart != RESTART_NONE) fail("status cell with a restart code");
        if (status_cell.count == 0 || status_cell.count > CtrlEntries) fail("status cell count");
        for (int i = 0; i < int'(status_cell.count); i++) begin
          fl_entry_t e;
          fl_voq_t   ev;
          voq_c      q;
          e  = status_cell.entries[i];
          ev = '{dst: status_cell.dst, port: e.port, cls: e.cls};
          if (e.etype != ENTRY_STATUS) fail("entry that is not a status");
          if (!all_voqs.exists(ev)) fail("status for an unknown VOQ");
          q = all_voqs[ev];
          // the first status after a clear reports sent and returned of zero
          // (interface specification, section 8.5)
          if (q.restarted && (e.b != 0 || e.c != 0))
            fail($sformatf(
                 "VOQ %0h first status after the clear reports sent %0d returned %0d, expected 0 0",
                 ev,
                 e.b,
                 e.c
                 ));
          q.restarted = 0;
          if (count_after(e.b, e.a)) fail("status with sent past demand");
          if (count_after(e.b + e.c, q.recv))
            fail($sformatf(
                 "status %0d %0d %0d with sent and returned past recv %0d", e.a, e.b, e.c, q.recv));
          if (count_after(e.b, q.sent + 4)) fail("status sent ahead of the cells");
          if (q.st_seen && (count_after(
                  q.st_a, e.a
              ) || count_after(
                  q.st_b, e.b
              ) || count_after(
                  q.st_c, e.c
              )))
            fail($sformatf(
                 "status went back: %0d %0d %0d after %0d %0d %0d",
                 e.a,
                 e.b,
                 e.c,
                 q.st_a,
                 q.st_b,
                 q.st_c
                 ));
          if (q.st_seen && e.c != q.st_c) returns_seen++;
          q.st_seen = 1;
          q.st_a    = e.a;
          q.st_b    = e.b;
          q.st_c    = e.c;
          if (q.answer_due >= 0 && cycle - q.answer_due > max_answer)
            max_answer = cycle - q.answer_due;
          q.answer_due  = -1;
          q.eg_seen     = 1;
          q.eg_demand   = count_max(e.a, q.eg_demand);
          q.eg_sent     = count_max(e.b, q.eg_sent);
          q.eg_returned = count_max(e.c, q.eg_returned);
          entries++;
        end
      end

      for (int k = 0; k < nvoqs; k++) begin
        if (voqs[k].answer_due >= 0 && cycle - voqs[k].answer_due > AnswerLimit + longint'(regs.ctrl_wait) &&
            peer.up[voqs[k].voq.dst])
          fail($sformatf("VOQ %0d owes a status entry since cycle %0d", k, voqs[k].answer_due));
      end
    end
  end

  // ==========================================================================
  // Setup and phases
  // ==========================================================================

  // The flow cell count starts at 0 after reset
  task automatic place_voq(int k, fl_voq_t v);
    if (!all_voqs.exists(v)) begin
      all_voqs[v]            = new();
      all_voqs[v].voq        = v;
      all_voqs[v].tail       = -1;
      all_voqs[v].answer_due = -1;
      all_voqs[v].fcc_known  = 1;
    end
    voqs[k]        = all_voqs[v];
    voqs[k].served = 0;
    index_of[v]    = k;
  endtask

  task automatic make_voqs(int n, int cards_used);
    index_of.delete();
    nvoqs = n;
    for (int k = 0; k < n; k++) begin
      fl_voq_t v;
      do begin
        v.dst  = card_t'($urandom_range(cards_used - 1));
        v.port = port_t'($urandom);
        v.cls  = class_t'($urandom);
      end while (index_of.exists(
          v
      ));
      place_voq(k, v);
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    repeat (4) @(posedge clk);
    pool.delete();
    all_voqs.delete();
    for (int p = 0; p < Pages; p++) pool.push_back(p);
    meta.delete();
    published.delete();
    grant_q.delete();
    seal_q.delete();
    seal_due.delete();
    meta_pipe[0] = '0;
    meta_pipe[1] = '0;
    @(negedge clk);
    rst_n = 1;
  endtask

  task automatic knobs(int cpct, int words, int gpct, int loss, int dup, int rdy, int sts,
                       int refuse);
    commit_pct       = cpct;
    max_words        = words;
    grant_pct        = gpct;
    loss_pct         = loss;
    dup_pct          = dup;
    rd_ready_pct     = rdy;
    status_ready_pct = sts;
    seal_ready_pct   = rdy;
    refuse_pct       = refuse;
  endtask

  function automatic int backlog();
    int n;
    n = 0;
    for (int k = 0; k < nvoqs; k++) n += voqs[k].pages.size() - voqs[k].sent_index;
    return n;
  endfunction

  // Runs until every committed page has been sent and every status settled
  task automatic drain(string name);
    longint start;
    commits_on = 0;
    start = cycle;
    while (backlog() > 0) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        for (int k = 0; k < nvoqs; k++) begin
          voq_c q;
          q = voqs[k];
          if (q.pages.size() > q.sent_index)
            $display("VOQ %0d: %0d pages left, recv %0d sent %0d, status %0d %0d %0d, granted %0d",
                     k, q.pages.size() - q.sent_index, q.recv, q.sent, q.st_a, q.st_b, q.st_c,
                     q.eg_granted);
        end
        fail($sformatf("%s: %0d pages never sent", name, backlog()));
      end
    end
    // with no further grants, every VOQ must hand back what it holds by itself
    egress_on = 0;
    repeat (1000) @(posedge clk);
    for (int k = 0; k < nvoqs; k++) begin
      voq_c q;
      q = voqs[k];
      if (q.st_seen && (q.st_b != q.sent || q.st_b + q.st_c != q.recv))
        fail($sformatf(
             "%s: VOQ %0d kept credit once empty: sent %0d/%0d returned %0d recv %0d",
             name,
             k,
             q.st_b,
             q.sent,
             q.st_c,
             q.recv
             ));
    end
    egress_on = 1;
    repeat (3 * refresh_period + 4 * int'(regs.ctrl_wait) + 200) @(posedge clk);
    for (int k = 0; k < nvoqs; k++) begin
      voq_c q;
      q = voqs[k];
      if (!q.st_seen) continue;
      if (q.st_b != q.sent || q.st_a != q.sent)
        fail($sformatf("%s: VOQ %0d final status %0d %0d, sent %0d", name, k, q.st_a, q.st_b, q.sent
             ));
      if (q.st_b + q.st_c != q.recv)
        fail($sformatf(
             "%s: VOQ %0d kept credit: sent %0d returned %0d recv %0d",
             name,
             k,
             q.st_b,
             q.st_c,
             q.recv
             ));
    end
    $display("phase %-9s done: cells %0d entries %0d grants %0d seals %0d/%0d cycle %0d", name,
             cells, entries, grants_sent, seals_ok, seals_refused, cycle);
  endtask

  // Clears the credit state toward the card on both sides (interface
  // specification, section 8.5). The bench's state is cleared after the edge
  // that takes the clear, since a cell or status taken at that edge belongs
  // to the old session. A card that comes up with its clear owes a status
  // entry for every VOQ with pages queued.
  task automatic clear_now(card_t c, bit up);
    fl_grant_t kept[$];
    while (grant_q.size() > 0) begin
      fl_grant_t g;
      g = grant_q.pop_front();
      if (g.card != c) kept.push_back(g);
    end
    grant_q = kept;
    @(negedge clk);
    peer.clear_valid = 1'b1;
    peer.clear_card  = c;
    if (up) peer.up[c] = 1'b1;
    @(negedge clk);
    peer.clear_valid = 1'b0;
    foreach (all_voqs[v]) begin
      if (v.dst == c) begin
        voq_c q;
        q             = all_voqs[v];
        q.recv        = 0;
        q.sent        = 0;
        q.close       = 0;
        q.close_done  = 0;
        q.fcc         = 0;
        q.fcc_known   = 1;
        q.eg_granted  = 0;
        q.eg_demand   = 0;
        q.eg_sent     = 0;
        q.eg_returned = 0;
        q.eg_seen     = 0;
        q.st_seen     = 0;
        q.restarted   = 1;
        q.answer_due  = (up && q.pages.size() > q.sent_index) ? cycle : -1;
      end
    end
  endtask

  // Takes the card down, clears it after the given cycles, brings it up
  task automatic clear_card(card_t c, int down_cycles = 150);
    @(negedge clk);
    peer.up[c] = 1'b0;
    repeat (down_cycles) @(posedge clk);
    clear_now(c, 1'b0);
    repeat (150) @(posedge clk);
    @(negedge clk);
    peer.up[c] = 1'b1;
    // entries discarded while the card was down come back with the sweep
    foreach (all_voqs[v]) if (v.dst == c) all_voqs[v].answer_due = -1;
    $display("card %0d cleared at cycle %0d", c, cycle);
  endtask

  // Backlog first, then one burst of credit, and the cell rate measured
  task automatic rate_phase(string name, int n, int cards_used, int pages, real floor);
    real rate;
    make_voqs(n, cards_used);
    knobs(100, 60, 0, 0, 0, 100, 100, 0);
    egress_on  = 0;
    commits_on = 1;
    focus      = -1;
    while (backlog() < pages) @(posedge clk);
    commits_on = 0;
    repeat (20) @(posedge clk);
    for (int k = 0; k < n; k++) begin
      voq_c q;
      q = voqs[k];
      q.eg_seen    = 1;
      q.eg_granted = count_t'(q.pages.size());
      queue_grant(q);
    end
    window_cells = 0;
    while (window_cells == 0) @(posedge clk);
    window_start = cycle;
    while (window_cells < pages / 2) @(posedge clk);
    rate = real'(window_cells) / real'(cycle - window_start);
    if (n == 1) begin
      // a refreshed grant for the VOQ held in a slot is answered at once
      voq_c q;
      q = voqs[0];
      repeat (300 + int'(regs.ctrl_wait)) if (q.answer_due >= 0) @(posedge clk);
      if (q.answer_due >= 0) fail("first grant not answered while the VOQ is held");
      queue_grant_always(q);
      while (q.answer_due < 0) @(posedge clk);
      repeat (300 + int'(regs.ctrl_wait)) if (q.answer_due >= 0) @(posedge clk);
      if (q.answer_due >= 0) fail("refreshed grant not answered while the VOQ is held");
    end
    $display("phase %-9s rate %0.3f cells a cycle with %0d VOQs", name, rate, n);
    if (rate < floor) fail($sformatf("%s: rate %0.3f below %0.2f", name, rate, floor));
    egress_on = 1;
    drain(name);
  endtask

  // ==========================================================================
  // Closing grants
  // ==========================================================================

  function automatic bit ends_at(voq_c q, int k);
    int p;
    p = q.pages[k];
    // a partial tail page is sealed once the VOQ parks on it
    return meta[p].ends_packet || k == q.pages.size() - 1;
  endfunction

  // Cells a closing grant of the given size sends from the head
  function automatic int closing_cells(voq_c q, int grant);
    for (int k = q.sent_index; k < q.pages.size(); k++) begin
      if (k - q.sent_index + 1 == grant || ends_at(q, k)) return k - q.sent_index + 1;
    end
    return 0;
  endfunction

  task automatic settle();
    repeat (2 * int'(regs.seal_wait) + 4 * int'(regs.ctrl_wait) + 1500) @(posedge clk);
  endtask

  task automatic check_settled(string name, voq_c q, int k);
    if (q.st_b != q.sent || q.st_b + q.st_c != q.recv)
      fail($sformatf(
           "%s: VOQ %0d status sent %0d returned %0d, model sent %0d granted %0d",
           name,
           k,
           q.st_b,
           q.st_c,
           q.sent,
           q.recv
           ));
  endtask

  // Cells sent on a grant of 16 against the count expected from the pages
  task automatic check_grant_cells(string label, voq_c q, int k, count_t start, int expected);
    if (int'(q.sent - start) != expected)
      fail($sformatf(
           "close: VOQ %0d sent %0d cells on %s of 16, expected %0d",
           k,
           q.sent - start,
           label,
           expected
           ));
  endtask

  task automatic close_phase();
    int     expect_cells [$];
    count_t sent_before  [$];
    directed_voqs(6, 4);

    // closing grant on a backlog outside the slots
    for (int k = 0; k < nvoqs; k++) begin
      for (int r = 0; r < 4; r++) begin
        direct_q.push_back(k);
        direct_q.push_back(20 + $urandom_range(100));
      end
    end
    while (direct_q.size() > 0) @(posedge clk);
    settle();
    for (int k = 0; k < nvoqs; k++) begin
      voq_c q;
      q = voqs[k];
      expect_cells.push_back(closing_cells(q, 16));
      sent_before.push_back(q.sent);
      q.eg_seen    = 1;
      q.eg_granted = q.recv + 16;
      queue_grant_always(q, 1'b1);
    end
    settle();
    for (int k = 0; k < nvoqs; k++) begin
      voq_c q;
      q = voqs[k];
      check_grant_cells("a closing grant", q, k, sent_before[k], expect_cells[k]);
      check_settled("close", q, k);
    end
    $display("phase close     closing grants stopped at the packet ends");

    // a refreshed grant that is not newer leaves the flag set
    for (int k = 0; k < nvoqs; k++) begin
      sent_before[k] = voqs[k].sent;
      queue_grant_always(voqs[k], 1'b0);
    end
    settle();
    for (int k = 0; k < nvoqs; k++) begin
      if (voqs[k].sent != sent_before[k])
        fail($sformatf("close: VOQ %0d sent after a grant that was not newer", k));
    end

    // a newer grant that does not close sends across packet ends
    for (int k = 0; k < nvoqs; k++) begin
      voq_c q;
      q = voqs[k];
      expect_cells[k] = q.pages.size() - q.sent_index;
      if (expect_cells[k] > 16) expect_cells[k] = 16;
      sent_before[k] = q.sent;
      q.eg_granted   = q.recv + 16;
      queue_grant_always(q, 1'b0);
    end
    settle();
    for (int k = 0; k < nvoqs; k++) begin
      voq_c q;
      q = voqs[k];
      check_grant_cells("an open grant", q, k, sent_before[k], expect_cells[k]);
      check_settled("reopen", q, k);
    end

    // a refreshed closing grant leaves the flag clear: every page ends a
    // packet, yet all the credit is sent
    for (int k = 0; k < nvoqs; k++) begin
      for (int r = 0; r < 12; r++) begin
        direct_q.push_back(k);
        direct_q.push_back(voqs[k].tail_words == PayloadWords || voqs[k].sealed ?
                           PayloadWords : PayloadWords - voqs[k].tail_words);
        while (direct_q.size() > 0) @(posedge clk);
      end
    end
    settle();
    for (int k = 0; k < nvoqs; k++) begin
      voq_c q;
      q = voqs[k];
      sent_before[k] = q.sent;
      q.eg_granted   = q.recv + 8;
      queue_grant_always(q, 1'b0);
      queue_grant_always(q, 1'b1);
    end
    settle();
    for (int k = 0; k < nvoqs; k++) begin
      if (int'(voqs[k].sent - sent_before[k]) != 8)
        fail($sformatf(
             "close: VOQ %0d sent %0d of 8 cells after a refreshed closing grant",
             k,
             voqs[k].sent - sent_before[k]
             ));
      check_settled("refresh", voqs[k], k);
    end
    $display("phase close     a refreshed grant kept the flag");

    // a closing grant forwarded into the slot of a VOQ that is sending
    begin
      voq_c q;
      longint taken;
      int     after;
      q = voqs[0];
      for (int r = 0; r < 8; r++) begin
        direct_q.push_back(0);
        direct_q.push_back(PayloadWords);
      end
      while (direct_q.size() > 0) @(posedge clk);
      rd_ready_pct = 10;
      sent_before[0] = q.sent;
      q.eg_granted = q.recv + 6;
      queue_grant_always(q, 1'b0);
      while (q.sent == sent_before[0]) @(posedge clk);
      q.eg_granted = q.recv + 6;
      queue_grant_always(q, 1'b1);
      while (!q.close) @(posedge clk);
      taken = cycle;
      after = 0;
      sent_before[0] = q.sent;
      rd_ready_pct = 100;
      settle();
      after = int'(q.sent - sent_before[0]);
      // the close lands within a few cells at a read every ten cycles
      if (after == 0 || after > 4)
        fail($sformatf("close: %0d cells sent after a closing grant reached the slot", after));
      check_settled("slot", q, 0);
      if (int'(q.recv - q.sent - q.st_c) != 0) fail("close: slot kept credit after its close");
      $display("phase close     forwarded close took %0d cells, returned %0d", after,
               q.st_c);
    end

    // a VOQ that empties while a closing grant is in flight
    begin
      voq_c   q;
      count_t returned_before;
      q = voqs[1];
      q.eg_granted = q.recv + count_t'(q.pages.size() - q.sent_index);
      queue_grant_always(q, 1'b0);
      settle();
      direct_q.push_back(1);
      direct_q.push_back(70);
      settle();
      returned_before = q.st_c;
      sent_before[1] = q.sent;
      expect_cells[1] = q.pages.size() - q.sent_index;
      q.eg_granted = q.recv + count_t'(expect_cells[1]);
      queue_grant_always(q, 1'b0);
      while (q.sent != sent_before[1] + count_t'(expect_cells[1])) @(posedge clk);
      q.eg_granted = q.eg_granted + 8;
      queue_grant_always(q, 1'b1);
      settle();
      if (q.st_c - returned_before != 8)
        fail($sformatf("close: emptied VOQ returned %0d of 8", q.st_c - returned_before));
      // pages that come later wait for a newer grant
      direct_q.push_back(1);
      direct_q.push_back(70);
      settle();
      if (q.sent != sent_before[1] + count_t'(expect_cells[1]))
        fail("close: pages committed after the return were sent without a newer grant");
      check_settled("empty", q, 1);
      $display("phase close     emptied VOQ returned the closing grant");
    end

    grant_pct = 60;
    egress_on = 1;
    drain("close");
  endtask

  // VOQs fed and granted by the phase itself, with the egress stopped
  task automatic directed_voqs(int n, int cards_used);
    make_voqs(n, cards_used);
    knobs(0, 90, 0, 0, 0, 100, 100, 0);
    egress_on  = 0;
    commits_on = 0;
  endtask

  // ==========================================================================
  // Small grants around the end of a visit
  // ==========================================================================

  // One backlogged VOQ gets a few cells of credit at a time. Each grant
  // lands a set number of cycles after the last cell of the one before, so
  // the sweep puts grants on every step of the leave, write-back and reload.
  task automatic regrant_phase();
    voq_c   q;
    longint start;
    directed_voqs(1, 1);
    q         = voqs[0];
    q.eg_seen = 1;
    for (int offset = 0; offset < 40; offset++) begin
      for (int shape = 0; shape < 4; shape++) begin
        if (q.pages.size() - q.sent_index < 16) begin
          for (int r = 0; r < 8; r++) begin
            direct_q.push_back(0);
            direct_q.push_back(4 * PayloadWords);
          end
          while (direct_q.size() > 0) @(posedge clk);
        end
        q.eg_granted = q.recv + count_t'(1 + shape % 2);
        queue_grant_always(q);
        // shapes 2 and 3 follow with a second, newer grant straight behind
        if (shape >= 2) begin
          q.eg_granted = q.eg_granted + 1'b1;
          queue_grant_always(q);
        end
        start = cycle;
        while (q.sent != q.eg_granted) begin
          @(posedge clk);
          if (cycle - start > 2000)
            fail($sformatf("regrant: offset %0d shape %0d sent %0d of %0d", offset, shape,
                           q.sent, q.eg_granted));
        end
        repeat (offset) @(posedge clk);
      end
    end
    settle();
    check_settled("regrant", q, 0);
    $display("phase regrant   %0d cells on small grants, fcc %0d", q.served, q.fcc);
    grant_pct = 60;
    egress_on = 1;
    drain("regrant");
  endtask

  // ==========================================================================
  // Equal grants around a load
  // ==========================================================================

  // A cell of credit brings the VOQ into a slot, and a newer open grant with
  // an equal closing one straight behind lands a set number of cycles later.
  // Only the open one is newer, so all nine cells go and none return, over
  // pages that each end a packet.
  task automatic race_phase();
    voq_c   q;
    count_t sent_before;
    count_t returned_before;
    directed_voqs(1, 1);
    q         = voqs[0];
    q.eg_seen = 1;
    for (int delay = 0; delay < 40; delay++) begin
      while (q.pages.size() - q.sent_index < 12) begin
        direct_q.push_back(0);
        direct_q.push_back(q.tail_words == PayloadWords || q.sealed || q.tail < 0 ?
                           PayloadWords : PayloadWords - q.tail_words);
        while (direct_q.size() > 0) @(posedge clk);
      end
      settle();
      sent_before     = q.sent;
      returned_before = q.st_c;
      q.eg_granted    = q.recv + 1'b1;
      queue_grant_always(q);
      repeat (delay) @(posedge clk);
      q.eg_granted = q.eg_granted + 8;
      queue_grant_always(q, 1'b0);
      queue_grant_always(q, 1'b1);
      settle();
      if (q.sent - sent_before != 9 || q.st_c != returned_before)
        fail($sformatf(
             "race: delay %0d sent %0d of 9 cells and returned %0d after an equal closing grant",
             delay,
             q.sent - sent_before,
             q.st_c - returned_before
             ));
      check_settled("race", q, 0);
    end
    $display("phase race      equal closing grants left the flag clear");
    grant_pct = 60;
    egress_on = 1;
    drain("race");
  endtask

  // ==========================================================================
  // Clears of a card
  // ==========================================================================

  // Whole pages from a page boundary, one record
  task automatic commit_pages(int k, int pages);
    direct_q.push_back(k);
    direct_q.push_back(pages * PayloadWords);
    while (direct_q.size() > 0) @(posedge clk);
  endtask

  task automatic wait_sent(string name, voq_c q, count_t target);
    longint start;
    start = cycle;
    while (q.sent != target) begin
      @(posedge clk);
      if (cycle - start > 4000)
        fail($sformatf("%s: VOQ %0h sent %0d of %0d cells", name, q.voq, q.sent, target));
    end
  endtask

  // The monitor checks every cell's flow cell count against the bench's,
  // which a clear sets to 0 (interface specification, section 4.4). The
  // sweep takes the card down two to four cycles before its clear, at a
  // varied time after a grant, so the clear finds the VOQ in a slot, loading
  // or in the table. Port 0 class 0
  // is the first VOQ of the table's clear walk, so a slot that writes it
  // back after the clear writes behind the walk.
  task automatic fcc_restart_phase();
    voq_c q;
    directed_voqs(1, 1);
    index_of.delete();
    place_voq(0, '{dst: card_t'(0), port: port_t'(0), cls: class_t'(0)});
    q = voqs[0];

    // four cells, a restart of the card, then one more packet
    commit_pages(0, 4);
    q.eg_granted = q.recv + 4;
    queue_grant_always(q);
    wait_sent("fcc_restart", q, 4);
    settle();
    clear_card(q.voq.dst);
    commit_pages(0, 2);
    settle();
    if (q.restarted || q.st_b != 0 || q.st_c != 0 || q.st_a != 2)
      fail($sformatf(
           "fcc_restart: status after the clear %0d %0d %0d, expected 2 0 0", q.st_a, q.st_b, q.st_c
           ));
    q.eg_granted = q.recv + 2;
    queue_grant_always(q);
    wait_sent("fcc_restart", q, 2);
    $display("phase fcc       two cells after the restart, next count %0d", q.fcc);

    for (int offset = 0; offset < 24; offset++) begin
      if (q.pages.size() - q.sent_index < 12) commit_pages(0, 16);
      q.eg_granted = q.recv + 8;
      queue_grant_always(q);
      repeat (offset) @(posedge clk);
      clear_card(q.voq.dst, 2 + offset % 3);
      settle();
      if (q.restarted) fail($sformatf("fcc_restart: offset %0d no status after the clear", offset));
      q.eg_granted = q.recv + 2;
      queue_grant_always(q);
      wait_sent("fcc_restart", q, 2);
    end
    $display("phase fcc       24 clears near a grant, every count restarted at 0");
    grant_pct = 60;
    egress_on = 1;
    drain("fcc");
  endtask

  // The first status of each VOQ after the clear reports sent and returned
  // of zero (interface specification, section 8.5). In each round the VOQs send and return credit,
  // the card goes down, every VOQ is refilled from empty so it owes an
  // entry, and the card is cleared and comes up in one cycle, a swept
  // number of cycles after the last commit.
  task automatic clear_status_phase();
    card_t c;
    directed_voqs(16, 1);
    c = voqs[0].voq.dst;
    for (int offset = 0; offset < 16; offset++) begin
      for (int k = 0; k < nvoqs; k++) begin
        direct_q.push_back(k);
        direct_q.push_back(2 * PayloadWords);
      end
      while (direct_q.size() > 0) @(posedge clk);
      for (int k = 0; k < nvoqs; k++) begin
        voq_c q;
        q            = voqs[k];
        q.eg_seen    = 1;
        q.eg_granted = q.recv + count_t'(q.pages.size() - q.sent_index + 2);
        queue_grant_always(q);
      end
      settle();
      for (int k = 0; k < nvoqs; k++)
      if (voqs[k].st_b == 0 || voqs[k].st_c == 0)
        fail($sformatf(
             "clear_status: VOQ %0d reported sent %0d returned %0d before the clear",
             k,
             voqs[k].st_b,
             voqs[k].st_c
             ));

      @(negedge clk);
      peer.up[c] = 1'b0;
      repeat (150) @(posedge clk);
      for (int k = 0; k < nvoqs; k++) begin
        direct_q.push_back(k);
        direct_q.push_back(10 + $urandom_range(50));
      end
      while (direct_q.size() > 0) @(posedge clk);
      repeat (offset) @(posedge clk);
      clear_now(c, 1'b1);
      settle();
      for (int k = 0; k < nvoqs; k++) begin
        voq_c q;
        q = voqs[k];
        if (q.restarted || q.st_b != 0 || q.st_c != 0 ||
            q.st_a != count_t'(q.pages.size() - q.sent_index))
          fail($sformatf(
               "clear_status: offset %0d VOQ %0d status %0d %0d %0d after the clear, expected %0d 0 0",
               offset,
               k,
               q.st_a,
               q.st_b,
               q.st_c,
               q.pages.size() - q.sent_index
               ));
      end
    end
    $display("phase clear     16 clears with the card up, first statuses zero");
    grant_pct = 60;
    egress_on = 1;
    drain("clear_status");
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    int    seed;
    int    seed_knob;
    string test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    process::self().srandom(seed);
    cycle                 = 0;
    card_id               = 7'd3;
    regs                  = '0;
    regs.seal_wait        = 16'd40;
    regs.ctrl_wait        = 16'd64;
    regs.refresh_interval = 20'd3000;
    refresh_period        = 2500;
    if ($value$plusargs("seal_wait=%d", seed_knob)) regs.seal_wait = 16'(seed_knob);
    if ($value$plusargs("ctrl_wait=%d", seed_knob)) regs.ctrl_wait = 16'(seed_knob);
    if ($value$plusargs("refresh=%d", seed_knob)) regs.refresh_interval = 20'(seed_knob);
    credit_cap    = 16;
    peer          = '0;
    peer.up       = '1;
    dst_reachable = '1;
    commits_on    = 0;
    egress_on     = 0;
    focus         = -1;
    focus_pct     = 0;
    close_pct     = 0;
    exact_pct     = 0;
    stale_pct     = 5;
    close_check   = 1;
    knobs(0, 20, 0, 0, 0, 100, 100, 0);
    do_reset();

    // +incast: one VOQ of an incast source, backlogged and granted a little
    // at a time, with closing, repeated and refreshed grants
    if ($test$plusargs("incast")) begin
      make_voqs(2, 1);
      knobs(30, 300, 4, 0, 10, 70, 60, 10);
      focus      = 0;
      focus_pct  = 95;
      close_pct  = 30;
      exact_pct  = 20;
      commits_on = 1;
      egress_on  = 1;
      repeat (60000) @(posedge clk);
      close_pct = 0;
      grant_pct = 60;
      drain("incast");
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    // +test=NAME runs one directed test
    if ($value$plusargs("test=%s", test_name)) begin
      case (test_name)
        "fcc_restart": fcc_restart_phase();
        "clear_status": clear_status_phase();
        default: fail($sformatf("unknown test %s", test_name));
      endcase
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    if ($test$plusargs("race")) begin
      race_phase();
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    if ($test$plusargs("regrant")) begin
      regrant_phase();
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    // one VOQ alone, with a few page-after-next entries flagged stale
    rate_phase("single", 1, 1, 300, 0.85);

    // +single_target checks one VOQ alone against a cell every cycle
    if ($test$plusargs("single_target")) begin
      stale_pct = 0;
      rate_phase("target", 1, 1, 300, 0.95);
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    // several VOQs share the slots and the metadata port
    rate_phase("spread", 8, 8, 600, 0.90);

    // one VOQ holding a slot while the others are picked around it
    make_voqs(9, 4);
    knobs(60, 40, 40, 0, 0, 100, 100, 0);
    focus      = 0;
    focus_pct  = 50;
    credit_cap = 64;
    commits_on = 1;
    egress_on  = 1;
    repeat (6000) @(posedge clk);
    for (int k = 1; k < nvoqs; k++)
    if (voqs[k].served == 0) fail($sformatf("VOQ %0d starved beside a busy one", k));
    $display("busy-slot service: %0d for the busy VOQ, %0d for VOQ 1", voqs[0].served,
             voqs[1].served);
    credit_cap = 16;
    focus      = -1;
    drain("busy_slot");

    // grants landing on VOQs that emptied meanwhile are handed back
    begin
      longint returns_before;
      returns_before = returns_seen;
      egress_on = 0;
      for (int k = 0; k < nvoqs; k++) begin
        voq_c q;
        q = voqs[k];
        if (!q.st_seen || q.sent_index != q.pages.size()) continue;
        q.eg_granted = q.recv + count_t'(GrantCells);
        queue_grant_always(q);
      end
      repeat (2000) @(posedge clk);
      if (returns_seen == returns_before)
        fail("credit that arrived after the VOQ emptied was kept");
      egress_on = 1;
      drain("in_flight");
    end

    close_phase();

    // small packets at low load: partial tails are sealed after their wait
    make_voqs(24, 16);
    knobs(8, 12, 60, 0, 0, 100, 100, 20);
    commits_on = 1;
    repeat (8000) @(posedge clk);
    if (seals_ok == 0) fail("no tail page was sealed");
    drain("seal");

    // lost and duplicated grant entries, backpressure everywhere
    make_voqs(40, 32);
    knobs(50, 80, 50, 10, 10, 60, 40, 10);
    close_pct  = 30;
    exact_pct  = 20;
    commits_on = 1;
    repeat (12000) @(posedge clk);
    drain("lossy");
    close_pct = 0;
    exact_pct = 0;

    // reachability changing under traffic
    make_voqs(16, 4);
    knobs(50, 60, 60, 0, 0, 80, 80, 5);
    commits_on = 1;
    for (int i = 0; i < 20; i++) begin
      dst_reachable[$urandom_range(3)] = 1'b0;
      repeat (200 + $urandom_range(200)) @(posedge clk);
      dst_reachable[3:0] = '1;
      repeat (200) @(posedge clk);
    end
    drain("reach");

    // peer restart: credit state toward one card cleared while it is down
    make_voqs(16, 4);
    knobs(50, 60, 60, 0, 0, 80, 80, 5);
    commits_on = 1;
    repeat (3000) @(posedge clk);
    clear_card(voqs[0].voq.dst);
    repeat (3000) @(posedge clk);
    drain("clear");

    // reset in mid-traffic, then an access in the first cycle after it
    make_voqs(32, 16);
    knobs(60, 80, 50, 5, 5, 70, 70, 10);
    commits_on = 1;
    repeat (3000 + $urandom_range(2000)) @(posedge clk);
    commits_on = 0;
    egress_on  = 0;
    do_reset();
    make_voqs(32, 16);
    commits_on = 1;
    egress_on  = 1;
    repeat (8000) @(posedge clk);
    drain("reset");

    // ========================================================================
    // Mutant checks
    // ========================================================================

    // refresh sweep: backlogged VOQs with no commit and no grant are reported
    // again at every sweep
    if (regs.refresh_interval != '0) begin
      longint entries_before;
      int     backlogged;
      make_voqs(8, 4);
      knobs(100, 60, 0, 0, 0, 100, 100, 0);
      egress_on  = 0;
      commits_on = 1;
      while (backlog() < 40) @(posedge clk);
      commits_on = 0;
      repeat (4 * int'(regs.ctrl_wait) + 500) @(posedge clk);
      backlogged = 0;
      for (int k = 0; k < nvoqs; k++) if (voqs[k].pages.size() > voqs[k].sent_index) backlogged++;
      entries_before = entries;
      repeat (3 * int'(regs.refresh_interval) + 4 * int'(regs.ctrl_wait) + 200) @(posedge clk);
      if (entries - entries_before < longint'(2 * backlogged))
        fail($sformatf(
             "refresh: %0d status entries in three sweeps for %0d backlogged VOQs",
             entries - entries_before,
             backlogged
             ));
      $display("phase refresh   %0d status entries in three sweeps for %0d backlogged VOQs",
               entries - entries_before, backlogged);
      knobs(0, 60, 60, 0, 0, 100, 100, 0);
      egress_on = 1;
      drain("refresh");
    end

    if (returns_seen == 0) fail("no VOQ returned credit");
    $display("cells %0d status entries %0d returns %0d longest answer %0d cycles %0d", cells,
             entries, returns_seen, max_answer, cycle);
    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(card_id)
    `FL_DIGEST(regs)
    `FL_DIGEST(peer)
    `FL_DIGEST(dst_reachable)
    `FL_DIGEST(commit_valid)
    `FL_DIGEST(commit)
    `FL_DIGEST(meta_rd_data)
    `FL_DIGEST(seal_req_ready)
    `FL_DIGEST(seal_rsp_valid)
    `FL_DIGEST(seal_rsp)
    `FL_DIGEST(grant_valid)
    `FL_DIGEST(grant)
    `FL_DIGEST(rd_req_ready)
    `FL_DIGEST(status_cell_ready)
  end

endmodule
