// ============================================================================
// tb_fl_deq_spec.sv : specification testbench of the dequeue scheduler
// ============================================================================

module tb_fl_deq_spec;

  timeunit 1ns; timeprecision 1ps;

  import fl_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam int Words = PayloadWords;
  localparam int Cards = 4;
  localparam int PoolPages = 16384;
  localparam int GateLag = 8;
  localparam int StarveLimit = 3000;
  // Under stress the read side stalls for long stretches, so a waiting VOQ
  // is bounded in cells of other VOQs instead, one round of each of the
  // design's four pick pointers
  localparam int StressStarveLimit = 20000;
  localparam int Subschedulers = 4;
  localparam int AnswerSlack = 600;
  // Under stress the table that also scans owed entries is busy with
  // loads, write-backs and grants most cycles, so answers take longer
  localparam int StressAnswerSlack = 4000;
  localparam longint WatchdogCycles = 400000;
  localparam int DrainLimit = 30000;
  localparam int CountMask = (1 << CountW) - 1;
  // A grant taken this many cycles before a cell may not yet govern it
  localparam int CloseLag = 8;
  // Cells two VOQs of one card may differ by over a window of equal credit
  localparam int FairBound = 4 * GrantCells;

  // ==========================================================================
  // Clock, reset and failure
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  int     seed;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + $urandom % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================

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

  fl_deq #(
      .CFG(CFG)
  ) dut (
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

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned commit_percent = 8;
  int unsigned grant_percent = 30;
  int unsigned rd_ready_percent = 100;
  int unsigned status_ready_percent = 100;
  int unsigned seal_ready_percent = 100;
  int unsigned seal_refuse_percent = 20;
  int unsigned seal_delay_min = 1;
  int unsigned seal_delay_max = 6;
  int unsigned err_percent = 2;
  int unsigned extra_grant_percent = 3;  // grant to a VOQ that may be empty
  int unsigned grant_gap = 4;  // most cycles between grant entries
  int unsigned close_percent = 0;  // grant entries with the close flag
  bit          feed_on = 1'b0;  // top every VOQ up to the same credit
  longint      next_grant = 0;
  int          max_record = 1153;
  bit          commits_on = 1'b1;
  bit          grants_on = 1'b1;

  int          stress_set                                                              [$];

  // stress traffic
  bit          stress_on = 1'b0;
  int unsigned credit_cap = GrantCells;  // outstanding credit the egress allows
  int unsigned regrant_max = 8;  // most cycles from a spent balance to its top-up
  int unsigned repeat_percent = 10;  // grant entries that repeat the newest count
  int unsigned older_percent = 30;  // of those, an older count instead
  int unsigned pair_percent = 10;  // commit to the VOQ of the grant presented
  int unsigned refill_percent = 30;  // commit to a VOQ holding at most one page
  int unsigned burst_percent = 10;  // commits to one VOQ in consecutive cycles
  int unsigned chain_percent = 20;  // a second grant entry right behind the first
  int unsigned stall_percent = 0;  // memory read side stops for a while
  int unsigned stall_max = 100;
  int          stall_left = 0;
  int          backlog_cap = 150;  // pages queued per VOQ before commits stop
  int          queued_limit = 5000;  // pages held by the testbench before commits stop
  int          burst_voq = -1;
  bit          read_hold = 1'b0;  // memory read side stopped by a directed test
  int          burst_left = 0;

  // ==========================================================================
  // Page store of the buffer manager side
  // ==========================================================================

  typedef struct {
    int next;
    int first_off;
    int fill;
    bit err;
    bit ends;
    bit linked;  // next is meaningful
  } meta_t;

  meta_t meta_of[int];
  longint meta_seen[int];  // last metadata read of a page
  longint queued_at[int];
  int    free_pages[$];
  int    recycle_page[$];
  longint recycle_due[$];

  function automatic int take_page();
    int page;
    if (free_pages.size() == 0) fail("page pool of the testbench ran dry");
    page = free_pages.pop_front();
    meta_of[page] = '{
        next: $urandom % PoolPages,
        first_off: int'(NoRecord),
        fill: 0,
        err: chance(err_percent),
        ends: 1'b0,
        linked: 1'b0
    };
    return page;
  endfunction

  // ==========================================================================
  // VOQ model
  // ==========================================================================

  typedef struct {
    int     card;
    int     queue[$];        // committed pages not yet sent, oldest first
    bit     has_tail;
    int     tail_page;
    int     tail_words;
    bit     tail_sealed;
    int     spare;           // page linked after a full or sealed tail, or -1
    longint tail_since;
    int     demand;
    int     sent;
    int     recv;
    int     granted;         // egress side, cumulative
    int     returned;        // largest reported
    int     rep_demand;
    int     rep_sent;
    bit     fcc_known;
    int     fcc;
    bit     demand_exact;
    longint answer_due;      // status owed for a grant or a backlog, or 0
    bit     seal_open;
    longint last_send;
    longint eligible_since;
    // closing grants
    bit     close;           // flag of the newest grant taken
    longint close_since;
    longint close_until;     // a newer open grant cleared the flag then
    bit     closed;          // the page ending a packet has been sent
    int     close_recv;      // recv when the VOQ stopped
    int     close_sent;
    longint return_due;      // return of the balance owed, or 0
    int     close_stops;
    bit     last_ends;       // the last cell sent ended a packet
    bit     stop_seen;       // a packet end was sent under a closing grant
    int     stop_recv;       // newest grant and cells sent at that packet end
    int     stop_sent;
    int     accept_sent;     // cells sent when the newest grant was taken
    longint filled_at;       // the queue last turned backlogged
    longint empty_at;        // the last page queued was sent
    longint regrant_at;      // stress: top-up grant due, or 0
    int     cells_waited;    // cells of all VOQs when this one became eligible
    // Grant entries taken at the port but not yet known to be applied. The
    // specification sets no time by which an entry governs the VOQ, so a
    // stop is final only once every newer entry is known to be applied.
    int     pend_recv[$];
    bit     pend_close[$];
    int     known_recv;      // newest grant known to be applied
    bit     known_close;
    longint known_at;
    bit     stop_open;       // a pending grant may have come after the stop
    bit     stop_all_close;  // every grant that could govern the stop closes
    longint returned_at;     // returned last changed then
  } voq_t;

  voq_t voqs[int];
  int voq_list[$];
  int cards[Cards];

  function automatic int voq_card(int voq);
    return voq >> 6;
  endfunction

  function automatic void add_voq(int voq);
    voq_t v;
    v.card           = voq_card(voq);
    v.has_tail       = 1'b0;
    v.spare          = -1;
    v.demand_exact   = 1'b1;
    v.answer_due     = 0;
    v.last_send      = 0;
    v.eligible_since = cycle;
    v.close          = 1'b0;
    v.closed         = 1'b0;
    v.return_due     = 0;
    v.close_stops    = 0;
    v.last_ends      = 1'b0;
    v.stop_seen      = 1'b0;
    v.close_until    = -CloseLag - 1;
    v.filled_at      = 0;
    v.empty_at       = 0;
    v.regrant_at     = 0;
    v.cells_waited   = cells;
    v.known_recv     = 0;
    v.known_close    = 1'b0;
    v.known_at       = -1;
    v.stop_open      = 1'b0;
    v.stop_all_close = 1'b0;
    v.returned_at    = 0;
    voqs[voq]        = v;
    voq_list.push_back(voq);
  endfunction

  function automatic bit page_sendable(int voq, int page);
    return page != voqs[voq].tail_page || voqs[voq].tail_words == Words || voqs[voq].tail_sealed;
  endfunction

  // Append a record of the given words as the buffer manager would
  function automatic fl_commit_t make_commit(int voq, int rec_words);
    fl_commit_t c;
    int         start;
    int         page;
    int         left = rec_words;
    int         first;
    int         pages = 0;
    if (!voqs[voq].has_tail || voqs[voq].tail_words == Words || voqs[voq].tail_sealed) begin
      page = voqs[voq].spare >= 0 ? voqs[voq].spare : take_page();
      start = 0;
      voqs[voq].spare = -1;
      voqs[voq].tail_sealed = 1'b0;
      voqs[voq].queue.push_back(page);
      queued_at[page] = cycle;
      voqs[voq].tail_since = cycle;
      pages = 1;
    end else begin
      page  = voqs[voq].tail_page;
      start = voqs[voq].tail_words;
    end
    first = page;
    if (meta_of[page].first_off == int'(NoRecord)) meta_of[page].first_off = start;
    while (start + left > Words) begin
      int next = take_page();
      left -= Words - start;
      meta_of[page].fill = Words;
      meta_of[page].next = next;
      meta_of[page].linked = 1'b1;
      page = next;
      start = 0;
      voqs[voq].queue.push_back(page);
      queued_at[page] = cycle;
      voqs[voq].tail_since = cycle;
      pages++;
    end
    meta_of[page].fill   = start + left;
    meta_of[page].ends   = start + left == Words;
    voqs[voq].tail_page  = page;
    voqs[voq].tail_words = start + left;
    voqs[voq].has_tail   = 1'b1;
    // a full tail links the next page at once
    if (start + left == Words) begin
      voqs[voq].spare = take_page();
      meta_of[page].next = voqs[voq].spare;
      meta_of[page].linked = 1'b1;
    end
    voqs[voq].demand += pages;
    c.voq        = fl_voq_t'(voq);
    c.first_page = page_t'(first);
    c.tail_page  = page_t'(page);
    c.tail_words = word_idx_t'(voqs[voq].tail_words);
    c.new_pages  = 6'(pages);
    return c;
  endfunction

  // ==========================================================================
  // Stimulus queues and pipes
  // ==========================================================================

  typedef struct {
    int     voq;
    int     page;
    longint due;
    bit     stale;
  } seal_job_t;

  typedef struct {
    int     page;
    longint due;
  } meta_job_t;

  int        commit_q           [    $];  // VOQ and record words, in pairs
  fl_grant_t grant_q            [    $];
  int        grant_voq          [    $];
  seal_job_t seal_jobs          [    $];
  meta_job_t meta_jobs          [    $];
  bit        grant_held = 1'b0;
  longint    unreachable_since  [Cards];
  longint    down_since         [Cards];

  int        cells = 0;
  int        status_entries = 0;
  int        status_of          [  int];  // entries per VOQ
  int        status_cells = 0;
  int        seal_requests = 0;
  int        seal_grants = 0;
  int        stale_seals = 0;
  int        grants_given = 0;
  int        returns_seen = 0;

  // Status may wait CTRL_WAIT in its batch before the cell leaves
  function automatic int answer_limit();
    return int'(regs.ctrl_wait) + answer_slack;
  endfunction

  function automatic bit card_usable(int card);
    return peer.up[card] && dst_reachable[card];
  endfunction

  // Equal credit: a VOQ of the fed set gets the next grant once it has
  // spent the last one
  int feed_set[$];

  function automatic void feed_grants();
    int start;
    if (grant_q.size() > 2 || feed_set.size() == 0) return;
    start = $urandom % feed_set.size();
    for (int i = 0; i < feed_set.size(); i++) begin
      int   voq = feed_set[(i+start)%feed_set.size()];
      voq_t v = voqs[voq];
      bit   pending = 1'b0;
      foreach (grant_voq[k]) if (grant_voq[k] == voq) pending = 1'b1;
      if (pending || v.granted - v.sent - v.returned > 0 || v.queue.size() == 0) continue;
      voqs[voq].granted += GrantCells;
      push_grant(voq, voqs[voq].granted, 1'b0);
      return;
    end
  endfunction

  function automatic void push_grant(int voq, int granted, bit close);
    fl_grant_t g;
    g.card    = card_t'(voqs[voq].card);
    g.port    = port_t'(voq >> 3);
    g.cls     = class_t'(voq);
    g.granted = count_t'(granted);
    g.close   = close;
    grant_q.push_back(g);
    grant_voq.push_back(voq);
  endfunction

  // Credit the VOQs that have pages and too little balance
  function automatic void plan_grants();
    int order[$];
    if (feed_on) begin
      feed_grants();
      return;
    end
    if (stress_on) begin
      stress_grants();
      return;
    end
    if (!grants_on || grant_q.size() > 2 || cycle < next_grant) return;
    next_grant = cycle + pick(1, grant_gap);
    order = voq_list;
    order.shuffle();
    foreach (order[i]) begin
      int   voq = order[i];
      voq_t v = voqs[voq];
      int   owed = v.queue.size() - (v.granted - v.sent - v.returned);
      bit   pending = 1'b0;
      foreach (grant_voq[k]) if (grant_voq[k] == voq) pending = 1'b1;
      // outstanding credit is capped as the egress scheduler caps it
      if (pending || !peer.up[v.card] || v.granted - v.sent - v.returned >= 2 * GrantCells)
        continue;
      if (owed > 0 && chance(grant_percent) || chance(extra_grant_percent)) begin
        fl_grant_t g;
        int        amount = chance(20) ? pick(1, GrantCells) : GrantCells;
        g.card  = card_t'(v.card);
        g.port  = port_t'(voq >> 3);
        g.cls   = class_t'(voq);
        g.close = close_percent != 0 && chance(close_percent);
        // a repeated or older grant must change nothing
        if (chance(5) && voqs[voq].granted > 3)
          g.granted = count_t'(voqs[voq].granted - pick(0, 3));
        else begin
          voqs[voq].granted += amount;
          g.granted = count_t'(voqs[voq].granted);
        end
        grant_q.push_back(g);
        grant_voq.push_back(voq);
        break;
      end
    end
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  function automatic void issue_commit(int voq, int rec);
    bit was_empty = voqs[voq].queue.size() == 0;
    if (was_empty) voqs[voq].filled_at = cycle;
    commit_valid = 1'b1;
    commit       = make_commit(voq, rec);
    if (voq == trace_voq)
      $display(
          "%0d VOQ %0h commit of %0d pages, tail %0d words",
          cycle,
          voq,
          commit.new_pages,
          commit.tail_words
      );
    if (was_empty && voqs[voq].answer_due == 0 && peer.up[voqs[voq].card])
      voqs[voq].answer_due = cycle + answer_limit();
    if (stress_on && was_empty) note_balance(voq);
  endfunction

  task automatic drive();
    if (!rst_n) begin
      commit_valid   = 1'b0;
      seal_rsp_valid = 1'b0;
      grant_valid    = 1'b0;
      return;
    end

    // commits, no ready
    commit_valid = 1'b0;
    commit       = 'x;
    if (commit_q.size() != 0) begin
      int voq = commit_q.pop_front();
      int rec = commit_q.pop_front();
      issue_commit(voq, rec);
    end else if (stress_on) begin
      stress_commit();
    end else if (commits_on && chance(
            commit_percent
        ) && voq_list.size() != 0 && free_pages.size() > 2000) begin
      int voq = voq_list[pick(0, voq_list.size()-1)];
      int rec = chance(50) ? 9 : pick(9, max_record);
      issue_commit(voq, rec);
    end

    // grants, held until taken
    plan_grants();
    if (!grant_held && grant_q.size() != 0) grant_held = 1'b1;
    grant_valid    = grant_held;
    grant          = grant_held ? grant_q[0] : 'x;

    // seal answers, in request order
    seal_rsp_valid = 1'b0;
    seal_rsp       = 'x;
    if (seal_jobs.size() != 0 && seal_jobs[0].due <= cycle) begin
      seal_job_t job = seal_jobs.pop_front();
      voq_t v = voqs[job.voq];
      bit        grant_it = !job.stale && v.has_tail && v.tail_page == job.page && v.tail_words > 0 &&
          v.tail_words < Words && !v.tail_sealed && !chance(
          seal_refuse_percent
      );
      seal_rsp_valid = 1'b1;
      seal_rsp.voq   = fl_voq_t'(job.voq);
      seal_rsp.page  = page_t'(job.page);
      seal_rsp.ok    = grant_it;
      seal_rsp.words = grant_it ? word_idx_t'(v.tail_words) : '0;
      if (job.voq == trace_voq)
        $display(
            "%0d VOQ %0h seal answer page %0d ok %0b words %0d",
            cycle,
            job.voq,
            job.page,
            grant_it,
            v.tail_words
        );
      if (grant_it) begin
        voqs[job.voq].tail_sealed = 1'b1;
        meta_of[job.page].ends = 1'b1;
        voqs[job.voq].spare = take_page();
        meta_of[job.page].next = voqs[job.voq].spare;
        meta_of[job.page].linked = 1'b1;
        seal_grants++;
      end
    end
    seal_req_ready = chance(seal_ready_percent);

    // metadata two cycles after the read
    meta_rd_data   = 'x;
    if (meta_jobs.size() != 0 && meta_jobs[0].due == cycle) begin
      meta_job_t job = meta_jobs.pop_front();
      meta_t     m = meta_of[job.page];
      meta_rd_data.next        = page_t'(m.next);
      meta_rd_data.first_off   = word_idx_t'(m.first_off);
      meta_rd_data.fill        = word_idx_t'(m.fill);
      meta_rd_data.err         = m.err;
      meta_rd_data.ends_packet = m.ends;

      // The page after next is known once next is closed, and an entry left
      // by an earlier use of the page reads as not valid now and then.
      // Before that both fields are free, so they carry junk. Neither draws
      // on the random stream, which keeps the older seeds' traffic.
      if (m.linked && meta_of.exists(m.next) && meta_of[m.next].linked) begin
        meta_rd_data.next2    = page_t'(meta_of[m.next].next);
        meta_rd_data.next2_ok = (job.page + cycle) % 64 != 0;
      end else begin
        meta_rd_data.next2    = page_t'((job.page * 7919 + cycle) % PoolPages);
        meta_rd_data.next2_ok = ((job.page ^ cycle) & 1) != 0;
      end
    end

    if (read_hold) begin
      rd_req_ready = 1'b0;
    end else if (stress_on && stall_left > 0) begin
      rd_req_ready = 1'b0;
      stall_left--;
    end else begin
      rd_req_ready = chance(rd_ready_percent);
      if (stress_on && chance(stall_percent)) stall_left = pick(1, stall_max);
    end
    status_cell_ready = chance(status_ready_percent);

    // pages come back some time after their read
    while (recycle_page.size() != 0 && recycle_due[0] <= cycle) begin
      free_pages.push_back(recycle_page.pop_front());
      void'(recycle_due.pop_front());
    end
  endtask

  // ==========================================================================
  // Handshake stability
  // ==========================================================================

  bit            rd_wait = 1'b0;
  bit            seal_wait_q = 1'b0;
  bit            status_wait = 1'b0;
  fl_rd_req_t    rd_held;
  fl_seal_req_t  seal_held;
  fl_ctrl_cell_t status_held;

  task automatic check_stable();
    if (rd_wait && (!rd_req_valid || rd_req != rd_held))
      fail("rd_req dropped or changed before ready");
    if (seal_wait_q && (!seal_req_valid || seal_req != seal_held))
      fail("seal_req dropped or changed before ready");
    if (status_wait && (!status_cell_valid || status_cell != status_held))
      fail("status cell dropped or changed before ready");
    rd_wait     = rd_req_valid && !rd_req_ready;
    seal_wait_q = seal_req_valid && !seal_req_ready;
    status_wait = status_cell_valid && !status_cell_ready;
    rd_held     = rd_req;
    seal_held   = seal_req;
    status_held = status_cell;
  endtask

  // ==========================================================================
  // Sample
  // ==========================================================================

  // Sent plus returned at some time shows that the VOQ had then taken a grant
  // of at least that count. Pending entries below it are overtaken, and the
  // first one at or above it is known to be applied.
  function automatic void grant_known(int voq, int spent, longint at);
    if (spent <= voqs[voq].known_recv) return;
    while (voqs[voq].pend_recv.size() != 0 && voqs[voq].pend_recv[0] < spent) begin
      void'(voqs[voq].pend_recv.pop_front());
      void'(voqs[voq].pend_close.pop_front());
    end
    if (voqs[voq].pend_recv.size() == 0) return;
    voqs[voq].known_recv  = voqs[voq].pend_recv.pop_front();
    voqs[voq].known_close = voqs[voq].pend_close.pop_front();
    voqs[voq].known_at    = at;
  endfunction

  function automatic void take_cell();
    int     voq = int'(rd_req.voq);
    int     page = int'(rd_req.page);
    voq_t   v;
    meta_t  m;
    longint decided;
    if (!voqs.exists(voq)) fail($sformatf("cell for VOQ %0h that has no pages", voq));
    v = voqs[voq];
    if (v.queue.size() == 0) fail($sformatf("cell for VOQ %0h, which has no page queued", voq));
    if (page != v.queue[0])
      fail($sformatf("cell of VOQ %0h reads page %0d, the next page is %0d", voq, page, v.queue[0]
           ));
    if (!page_sendable(voq, page))
      fail($sformatf(
           "cell of VOQ %0h reads the open tail page %0d (%0d words, not sealed)",
           voq,
           page,
           v.tail_words
           ));
    m = meta_of[page];

    // A cell can be decided well before it shows here, behind a stalled
    // read side or a deeper pipeline, though never before its page's
    // metadata returned. The checks that depend on when it was decided
    // take that earliest time.
    decided = cycle;
    if (meta_seen.exists(page) && meta_seen[page] + 2 < cycle) decided = meta_seen[page] + 2;

    if (int'(rd_req.first_off) != m.first_off || int'(rd_req.fill) != m.fill || rd_req.void_cell != m.err)
      fail($sformatf(
           "cell of VOQ %0h page %0d: first_off %0d fill %0d void %0b, expected %0d %0d %0b",
           voq,
           page,
           rd_req.first_off,
           rd_req.fill,
           rd_req.void_cell,
           m.first_off,
           m.fill,
           m.err
           ));
    if (v.fcc_known && int'(rd_req.fcc) != (v.fcc + 1) % 256)
      fail($sformatf("cell of VOQ %0h: fcc %0d after %0d", voq, rd_req.fcc, v.fcc));
    if (v.sent + 1 + v.returned > v.recv)
      fail($sformatf(
           "cell of VOQ %0h beyond its credit: %0d sent and %0d returned of %0d granted",
           voq,
           v.sent + 1,
           v.returned,
           v.recv
           ));
    if (!peer.up[v.card] && cycle - down_since[card_slot(v.card)] > GateLag)
      fail($sformatf("cell of VOQ %0h while card %0d is not up", voq, v.card));
    if (!dst_reachable[v.card] && cycle - unreachable_since[card_slot(v.card)] > GateLag)
      fail($sformatf("cell of VOQ %0h while card %0d is not reachable", voq, v.card));
    // A stop that a pending grant may have followed allows one more run. When
    // every grant that could govern the stop closes, the run shows that the
    // oldest pending grant came after the stop.
    if (v.close && v.closed && v.stop_open) begin
      if (v.stop_all_close) grant_known(voq, v.known_recv + 1, -1);
      voqs[voq].closed     = 1'b0;
      voqs[voq].stop_open  = 1'b0;
      voqs[voq].return_due = 0;
    end
    // This cell's own count shows the grants it needed applied before it
    grant_known(voq, v.sent + 1 + (v.returned_at <= decided ? v.returned : 0), -1);
    v = voqs[voq];
    if (v.close && v.closed)
      fail($sformatf(
           "cell of VOQ %0h page %0d after the page that ended a packet under its closing grant (%0d sent then, grant %0d)",
           voq,
           page,
           v.close_sent,
           v.recv
           ));
    if (voq == trace_voq)
      $display("%0d VOQ %0h cell page %0d ends %0b close %0b", cycle, voq, page, m.ends, v.close);
    voqs[voq].last_ends = m.ends;
    // A packet end under a closing grant may stop the VOQ even within the lag
    // of a newer grant, open or closing, so the return it would give is noted
    // either way
    if ((v.close || v.close_until >= decided - CloseLag) && m.ends) begin
      voqs[voq].stop_seen = 1'b1;
      voqs[voq].stop_recv = v.recv;
      voqs[voq].stop_sent = v.sent + 1;
    end
    // The first page ending a packet under a closing grant stops the VOQ. The
    // stop is final when every grant taken was applied before the cell was
    // decided. Otherwise the return is judged against the newest grant known
    // to be applied then, if any.
    if (v.close && m.ends) begin
      bit known_before = v.known_at <= decided;
      bit final_stop = v.pend_recv.size() == 0 && known_before;
      bit all_close = known_before && v.known_close;
      foreach (v.pend_close[i]) all_close &= v.pend_close[i];
      voqs[voq].closed         = 1'b1;
      voqs[voq].stop_open      = !final_stop;
      voqs[voq].stop_all_close = all_close;
      voqs[voq].close_sent     = v.sent + 1;
      voqs[voq].close_recv     = final_stop ? v.recv : v.known_recv;
      voqs[voq].close_stops++;
      if ((final_stop || all_close) && voqs[voq].close_recv - v.sent - 1 - v.returned > 0 &&
          v.queue.size() > 1)
        voqs[voq].return_due = cycle + answer_limit();
      if ((final_stop || all_close) && voqs[voq].answer_due == 0 && v.rep_sent <= v.sent)
        voqs[voq].answer_due = cycle + answer_limit();
    end
    voqs[voq].fcc_known = 1'b1;
    voqs[voq].fcc = int'(rd_req.fcc);
    voqs[voq].sent++;
    voqs[voq].last_send = cycle;
    void'(voqs[voq].queue.pop_front());
    // the design may have seen the VOQ empty when it chose this cell
    if (voqs[voq].queue.size() == 0 || queued_at[voqs[voq].queue[0]] > decided - CloseLag)
      voqs[voq].empty_at = cycle;

    // Turning empty, or spending the balance with pages left, owes a status
    // entry. An entry that already counts this cell was built after it was
    // decided, so it has answered.
    if ((voqs[voq].queue.size() == 0 || voqs[voq].recv == voqs[voq].sent + voqs[voq].returned) &&
        voqs[voq].answer_due == 0 && voqs[voq].rep_sent < voqs[voq].sent)
      voqs[voq].answer_due = cycle + answer_limit();
    recycle_page.push_back(page);
    recycle_due.push_back(cycle + pick(20, 200));
    meta_of.delete(page);
    queued_at.delete(page);
    meta_seen.delete(page);
    cells++;
    resolve_returns(voq, m.ends, decided);
    if (stress_on) note_balance(voq);
  endfunction

  function automatic int card_slot(int card);
    for (int i = 0; i < Cards; i++) if (cards[i] == card) return i;
    return 0;
  endfunction

  function automatic void take_status();
    int card = int'(status_cell.dst);
    int count = int'(status_cell.count);
    if (count == 0 || count > CtrlEntries) fail($sformatf("status cell with %0d entries", count));
    if (status_cell.restart != RESTART_NONE) fail("status cell carries a restart code");
    if (!peer.up[card] && cycle - down_since[card_slot(card)] > GateLag)
      fail($sformatf("status cell to card %0d, which is not up", card));
    for (int i = 0; i < count; i++) begin
      fl_entry_t e = status_cell.entries[i];
      int        voq = card << 6 | int'(e.port) << 3 | int'(e.cls);
      voq_t      v;
      if (e.etype != ENTRY_STATUS)
        fail($sformatf("entry %0d of a status cell has type %0d", i, e.etype));
      if (!voqs.exists(voq))
        fail($sformatf("status entry for VOQ %0h, which never had traffic", voq));
      v = voqs[voq];
      // cells decided but still queued toward rd_req may be counted
      if (int'(e.b) < v.rep_sent)
        fail($sformatf("status of VOQ %0h: sent %0d after %0d", voq, e.b, v.rep_sent));
      if (int'(e.b) > v.sent) sent_claims.push_back('{voq: voq, sent: int'(e.b), t: cycle});
      if (int'(e.c) < v.returned)
        fail($sformatf("status of VOQ %0h: returned %0d after %0d", voq, e.c, v.returned));
      if (int'(e.b) + int'(e.c) > v.recv)
        fail(
            $sformatf(
            "status of VOQ %0h: %0d sent and %0d returned exceed %0d granted", voq, e.b, e.c, v.recv
            ));
      if (v.demand_exact && (int'(e.a) > v.demand || int'(e.a) < v.rep_demand))
        fail($sformatf(
             "status of VOQ %0h: demand %0d, pages committed %0d, last reported %0d",
             voq,
             e.a,
             v.demand,
             v.rep_demand
             ));
      if (int'(e.c) > v.returned) begin
        // an empty VOQ returns its balance, and so does one stopped by a
        // closing grant after a page that ends a packet. The entry of that
        // stop can arrive after a newer grant, so the return it accounts for
        // (granted less sent at the stop) stays allowed.
        if (v.queue.size() != 0 && cycle - v.filled_at > answer_limit() + CloseLag &&
            cycle - v.empty_at > answer_limit() + CloseLag && !v.closed &&
            !(v.close && v.last_ends && v.last_send >= v.close_since) &&
            !(v.stop_seen && int'(e.c) + v.stop_sent <= v.stop_recv)) begin
          // the cell that ends the packet or empties the VOQ may still wait
          // for the read side, so the return is judged when it leaves
          if (int'(e.b) > v.sent)
            return_claims.push_back('{voq: voq, sent: int'(e.b), returned: int'(e.c), t: cycle,
                                    close: v.close, close_until: v.close_until, recv: v.recv});
          else
            fail($sformatf(
                 "status of VOQ %0h returns %0d cells while backlogged (%0d pages) with no closing grant: %0d sent and %0d returned of %0d granted",
                 voq,
                 int'(e.c) - v.returned,
                 v.queue.size(),
                 e.b,
                 e.c,
                 v.recv
                 ));
        end
        returns_seen++;
      end
      if (v.return_due != 0 && int'(e.c) + v.close_sent >= v.close_recv) voqs[voq].return_due = 0;
      grant_known(voq, int'(e.b) + int'(e.c), cycle);
      // built right after the stop with every grant applied and none left
      // over, so no pending grant can reopen it
      if (v.closed && voqs[voq].stop_open && voqs[voq].pend_recv.size() == 0 &&
          int'(e.b) == v.close_sent && int'(e.b) + int'(e.c) == v.recv)
        voqs[voq].stop_open = 1'b0;
      if (int'(e.c) > v.returned) voqs[voq].returned_at = cycle;
      if (voq == trace_voq)
        $display("%0d VOQ %0h status demand %0d sent %0d returned %0d", cycle, voq, e.a, e.b, e.c);
      voqs[voq].rep_demand = int'(e.a);
      voqs[voq].rep_sent   = int'(e.b);
      voqs[voq].returned   = int'(e.c);
      if (stress_on && int'(e.c) > v.returned) note_balance(voq);
      if (v.answer_due != 0 && cycle - (v.answer_due - answer_limit()) > longest_answer)
        longest_answer = int'(cycle - (v.answer_due - answer_limit()));
      voqs[voq].answer_due = 0;
      if (v.sent + int'(e.c) > v.recv)
        fail($sformatf("VOQ %0h returned %0d with %0d sent of %0d granted", voq, e.c, v.sent, v.recv
             ));
      status_entries++;
      status_of[voq]++;
    end
    status_cells++;
  endfunction

  function automatic void take_seal_req();
    int   voq = int'(seal_req.voq);
    int   page = int'(seal_req.page);
    voq_t v;
    bit   stale;
    if (!voqs.exists(voq)) fail($sformatf("seal request for VOQ %0h, which has no pages", voq));
    v = voqs[voq];
    stale = !v.has_tail || v.tail_page != page || v.tail_sealed || v.tail_words == Words;
    if (!stale && cycle - v.tail_since < int'(regs.seal_wait))
      fail($sformatf(
           "seal of VOQ %0h page %0d after %0d cycles, SEAL_WAIT is %0d",
           voq,
           page,
           cycle - v.tail_since,
           regs.seal_wait
           ));
    if (stale) stale_seals++;
    seal_requests++;
    if (voq == trace_voq)
      $display("%0d VOQ %0h seal request page %0d stale %0b", cycle, voq, page, stale);
    seal_jobs.push_back('{voq: voq, page: page,
                        due: cycle + pick(seal_delay_min, seal_delay_max), stale: stale});
  endfunction

  int starve_limit = StarveLimit;
  int answer_slack = AnswerSlack;
  int longest_answer = 0;
  int longest_wait = 0;
  int longest_cells = 0;
  int starve_cells = 0;  // cells other VOQs may send while one waits, 0 for no bound
  int cycles_out_of_reset = 0;
  bit trace = 1'b0;
  string test_name;
  string case_name;
  int trace_voq = -1;

  typedef struct {
    int     voq;
    int     sent;
    longint t;
  } claim_t;

  claim_t sent_claims[$];

  typedef struct {
    int     voq;
    int     sent;
    int     returned;
    longint t;
    bit     close;        // flag of the newest grant when the entry left
    longint close_until;
    int     recv;
  } return_claim_t;

  return_claim_t return_claims[$];

  // A return reported ahead of its last cell holds if that cell emptied the
  // VOQ or ended a packet under a closing grant. The cell was decided before
  // the entry left, so the grant of that time counts, not the one taken
  // while the cell waited for the read side.
  function automatic void resolve_returns(int voq, bit ends, longint decided);
    voq_t          v = voqs[voq];
    return_claim_t rest          [$];
    foreach (return_claims[i]) begin
      return_claim_t c = return_claims[i];
      bit            close = c.close || c.close_until >= (decided < c.t ? decided : c.t) - CloseLag;
      if (c.voq != voq || c.sent != v.sent) begin
        rest.push_back(c);
        continue;
      end
      if (v.queue.size() != 0 && v.empty_at != cycle && !(ends && close && c.returned + c.sent <= c.recv) &&
          !(v.stop_seen && c.returned + v.stop_sent <= v.stop_recv))
        fail($sformatf(
             "status of VOQ %0h at cycle %0d returned %0d with %0d cells sent, but cell %0d neither emptied the VOQ nor ended a packet under a closing grant (%0d pages left)",
             voq,
             c.t,
             c.returned,
             c.sent,
             c.sent,
             v.queue.size()
             ));
    end
    return_claims = rest;
  endfunction

  localparam int ClaimLimit = 200;
  int claim_limit = ClaimLimit;

  function automatic void check_claims();
    claim_t rest[$];
    foreach (sent_claims[i]) begin
      claim_t c = sent_claims[i];
      if (!voqs.exists(c.voq) || voqs[c.voq].sent >= c.sent) continue;
      if (cycle - c.t > claim_limit)
        fail($sformatf(
             "status of VOQ %0h reported %0d cells sent at cycle %0d, only %0d were sent by %0d cycles later",
             c.voq,
             c.sent,
             c.t,
             voqs[c.voq].sent,
             claim_limit
             ));
      rest.push_back(c);
    end
    sent_claims = rest;
  endfunction

  task automatic sample ();
    cycles_out_of_reset = rst_n ? cycles_out_of_reset + 1 : 0;
    if (!rst_n) begin
      if (meta_rd_valid || seal_req_valid || grant_ready || rd_req_valid || status_cell_valid)
        fail("a port is active while rst_n is low");
      return;
    end
    check_stable();

    if (rd_req_valid && rd_req_ready) take_cell();
    if (status_cell_valid && status_cell_ready) take_status();
    if (seal_req_valid && seal_req_ready) take_seal_req();
    if (meta_rd_valid) begin
      if (!meta_of.exists(int'(meta_rd_page)))
        fail($sformatf("metadata read of page %0d, which holds no data", meta_rd_page));
      meta_jobs.push_back('{page: int'(meta_rd_page), due: cycle + 2});
      meta_seen[int'(meta_rd_page)] = cycle;
      if (trace_voq >= 0 && voqs.exists(trace_voq))
        foreach (voqs[trace_voq].queue[i])
        if (voqs[trace_voq].queue[i] == int'(meta_rd_page))
          $display("%0d VOQ %0h metadata read page %0d", cycle, trace_voq, meta_rd_page);
    end
    if (grant_valid && grant_ready) begin
      fl_grant_t g = grant_q.pop_front();
      int        voq = grant_voq.pop_front();
      if (stress_on) count_grant(voq, g);
      // grant entries from a card that is not up are dropped
      if (peer.up[voqs[voq].card] && count_after(g.granted, count_t'(voqs[voq].recv))) begin
        if (voqs[voq].close && !g.close) voqs[voq].close_until = cycle;
        voqs[voq].recv        = int'(g.granted);
        voqs[voq].close       = g.close;
        voqs[voq].close_since = cycle;
        voqs[voq].closed      = 1'b0;
        voqs[voq].accept_sent = voqs[voq].sent;
        voqs[voq].pend_recv.push_back(int'(g.granted));
        voqs[voq].pend_close.push_back(g.close);
      end
      if (voq == trace_voq)
        $display("%0d VOQ %0h grant %0d close %0b", cycle, voq, g.granted, g.close);
      if (voqs[voq].answer_due == 0) voqs[voq].answer_due = cycle + answer_limit();
      grant_held = 1'b0;
      grants_given++;
    end

    check_claims();

    // a VOQ with a sendable page, credit and a usable card is served
    foreach (voq_list[i]) begin
      int voq = voq_list[i];
      voq_t v = voqs[voq];
      bit eligible = v.queue.size() != 0 && page_sendable(
          voq, v.queue[0]
      ) && v.recv - v.sent - v.returned > 0 && card_usable(
          v.card
      ) && !(v.close && v.closed);
      if (!eligible || v.last_send > v.eligible_since) begin
        voqs[voq].eligible_since = cycle;
        voqs[voq].cells_waited   = cells;
      end else begin
        if (cycle - v.eligible_since > longest_wait) longest_wait = int'(cycle - v.eligible_since);
        if (cells - v.cells_waited > longest_cells) longest_cells = cells - v.cells_waited;
      end
      if (eligible && starve_cells != 0 && cells - v.cells_waited > starve_cells)
        fail($sformatf(
             "VOQ %0h waited while %0d cells of other VOQs were sent, bound %0d: %0d pages queued, %0d granted, %0d sent, %0d returned",
             voq,
             cells - v.cells_waited,
             starve_cells,
             v.queue.size(),
             v.recv,
             v.sent,
             v.returned
             ));
      if (eligible && cycle - v.eligible_since > starve_limit)
        fail($sformatf(
             "VOQ %0h waited %0d cycles for a cell: %0d pages queued, head %0d, tail %0d with %0d words (sealed %0b), %0d granted, %0d sent, %0d returned",
             voq,
             starve_limit,
             v.queue.size(),
             v.queue[0],
             v.tail_page,
             v.tail_words,
             v.tail_sealed,
             v.recv,
             v.sent,
             v.returned
             ));
    end

    // owed status entries
    foreach (voq_list[i]) begin
      voq_t v = voqs[voq_list[i]];
      if (v.return_due != 0 && cycle > v.return_due && peer.up[v.card])
        fail($sformatf(
             "VOQ %0h stopped by its closing grant at %0d cells sent of %0d granted, no return within %0d cycles",
             voq_list[i],
             v.close_sent,
             v.close_recv,
             answer_limit()
             ));
      if (v.answer_due != 0 && cycle > v.answer_due && peer.up[v.card])
        fail($sformatf(
             "no status entry for VOQ %0h within %0d cycles of its grant or backlog",
             voq_list[i],
             answer_limit()
             ));
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      drive();
      #1;
      sample ();
    end
  end

  // ==========================================================================
  // Reset, peers and drain
  // ==========================================================================

  task automatic clear_models();
    int pages[$];
    voqs.delete();
    voq_list.delete();
    meta_of.delete();
    queued_at.delete();
    meta_seen.delete();
    grant_q.delete();
    grant_voq.delete();
    grant_held = 1'b0;
    seal_jobs.delete();
    meta_jobs.delete();
    recycle_page.delete();
    recycle_due.delete();
    free_pages.delete();
    for (int p = 0; p < PoolPages; p++) pages.push_back(p);
    pages.shuffle();
    free_pages  = pages;
    rd_wait     = 1'b0;
    seal_wait_q = 1'b0;
    status_wait = 1'b0;
    sent_claims.delete();
    return_claims.delete();
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    #2;
    clear_models();
    rst_n = 1'b1;
  endtask

  function automatic void default_regs();
    int value;
    regs = '0;
    for (int c = 0; c < NumClasses; c++) begin
      regs.adm_voq_limit[c]  = 17'd4096;
      regs.adm_pool_limit[c] = 17'(CFG.ext_pages);
    end
    regs.adm_reserve      = 17'd80;
    regs.seal_wait        = 16'(pick(8, 64));
    regs.ctrl_wait        = 16'd64;
    regs.refresh_interval = 20'd4096;
    if ($value$plusargs("seal_wait=%d", value)) regs.seal_wait = 16'(value);
    if ($value$plusargs("ctrl_wait=%d", value)) regs.ctrl_wait = 16'(value);
    if ($value$plusargs("refresh=%d", value)) regs.refresh_interval = 20'(value);
  endfunction

  function automatic void choose_voqs(int count);
    int tries = 0;
    while (voq_list.size() < count &&
    tries++
    < 1000) begin
      int voq = cards[pick(0, Cards-1)] << 6 | pick(0, 63);
      if (!voqs.exists(voq)) add_voq(voq);
    end
  endfunction

  // Stop commits, keep granting until every page is sent, then let the
  // status entries settle and compare them with the model
  task automatic drain(string phase);
    int waited = 0;
    bit busy = 1'b1;
    commits_on = 1'b0;
    while (busy) begin
      busy = 1'b0;
      foreach (voq_list[i]) if (voqs[voq_list[i]].queue.size() != 0) busy = 1'b1;
      @(negedge clk);
      if (++waited > DrainLimit) begin
        foreach (voq_list[i])
        if (voqs[voq_list[i]].queue.size() != 0)
          $display(
              "VOQ %0h: %0d pages left, tail %0d words, sealed %0b, %0d sent, %0d granted, %0d returned",
              voq_list[i],
              voqs[voq_list[i]].queue.size(),
              voqs[voq_list[i]].tail_words,
              voqs[voq_list[i]].tail_sealed,
              voqs[voq_list[i]].sent,
              voqs[voq_list[i]].recv,
              voqs[voq_list[i]].returned
          );
        fail($sformatf("%s: pages still queued after %0d cycles", phase, DrainLimit));
      end
    end
    grants_on = 1'b0;
    while (grant_q.size() != 0 || grant_held) @(negedge clk);
    repeat (answer_limit()) @(negedge clk);
    foreach (voq_list[i]) begin
      voq_t v = voqs[voq_list[i]];
      if (!peer.up[v.card]) continue;
      if (v.rep_sent != v.sent || v.demand_exact && v.rep_demand != v.demand || v.sent + v.returned != v.recv)
        fail($sformatf(
             "%s: VOQ %0h last status demand %0d sent %0d returned %0d; model demand %0d sent %0d granted %0d",
             phase,
             voq_list[i],
             v.rep_demand,
             v.rep_sent,
             v.returned,
             v.demand,
             v.sent,
             v.recv
             ));
    end
    commits_on = 1'b1;
    grants_on  = 1'b1;
    $display(
        "%s: %0d cells, %0d status entries in %0d cells, %0d grants, %0d returns, %0d seals asked (%0d stale, %0d granted) by cycle %0d",
        phase, cells, status_entries, status_cells, grants_given, returns_seen, seal_requests,
        stale_seals, seal_grants, cycle);
  endtask

  // Cells a cycle with long backlogs and credit to spare
  task automatic rate(string phase, int count, real floor);
    int     first;
    int     target;
    int     total = 0;
    longint start;
    real    measured;
    commits_on = 1'b0;
    grants_on  = 1'b0;
    while (grant_q.size() != 0 || grant_held) @(negedge clk);
    choose_voqs(count);
    for (int i = voq_list.size() - count; i < voq_list.size(); i++)
      for (int n = 0; n < 320 / (39 * count) + 1; n++) begin
        commit_q.push_back(voq_list[i]);
        commit_q.push_back(1153);
        total += 38;
      end
    while (commit_q.size() != 0) @(negedge clk);
    for (int i = voq_list.size() - count; i < voq_list.size(); i++) begin
      fl_grant_t g;
      int        voq = voq_list[i];
      voqs[voq].granted += voqs[voq].queue.size() + 8;
      g.card    = card_t'(voqs[voq].card);
      g.port    = port_t'(voq >> 3);
      g.cls     = class_t'(voq);
      g.granted = count_t'(voqs[voq].granted);
      g.close   = 1'b0;
      grant_q.push_back(g);
      grant_voq.push_back(voq);
    end
    first = cells;
    while (cells == first) @(negedge clk);
    start  = cycle;
    first  = cells;
    target = total - 40;
    while (cells - first < target && cycle - start < 20 * target) @(negedge clk);
    measured = real'(cells - first) / real'(cycle - start);
    if (cells - first < target)
      for (int i = voq_list.size() - count; i < voq_list.size(); i++)
        $display(
            "VOQ %0h: %0d pages queued, %0d sent, %0d granted, %0d returned, card up %0b reachable %0b",
            voq_list[i],
            voqs[voq_list[i]].queue.size(),
            voqs[voq_list[i]].sent,
            voqs[voq_list[i]].recv,
            voqs[voq_list[i]].returned,
            peer.up[voqs[voq_list[i]].card],
            dst_reachable[voqs[voq_list[i]].card]
        );
    $display("%s: %0d cells in %0d cycles, %.2f a cycle", phase, cells - first, cycle - start,
             measured);
    grants_on = 1'b1;
    drain(phase);
    if (measured < floor)
      fail($sformatf("%s: %.2f cells a cycle, below %.2f", phase, measured, floor));
  endtask

  // Round robin within one card: VOQs with long backlogs and the same
  // credit each get the same cells within FairBound
  task automatic fairness(int count, int window);
    int card = cards[pick(0, Cards-1)];
    int set[$];
    int base[$];
    int first;
    int low;
    int high;
    commits_on = 1'b0;
    grants_on  = 1'b0;
    while (grant_q.size() != 0 || grant_held) @(negedge clk);
    while (set.size() < count) begin
      int voq = card << 6 | pick(0, 63);
      if (!voqs.exists(voq)) begin
        add_voq(voq);
        set.push_back(voq);
      end
    end
    foreach (set[i])
      for (int n = 0; n < ceil_div(window / count + 400, 38); n++) begin
        commit_q.push_back(set[i]);
        commit_q.push_back(1153);
      end
    while (commit_q.size() != 0) @(negedge clk);
    feed_set = set;
    feed_on  = 1'b1;
    first    = cells;
    while (cells - first < 50 * count) @(negedge clk);
    foreach (set[i]) base.push_back(voqs[set[i]].sent);
    first = cells;
    while (cells - first < window) begin
      @(negedge clk);
      foreach (set[i])
      if (voqs[set[i]].queue.size() < 40)
        fail($sformatf("fairness: VOQ %0h ran short of pages", set[i]));
    end
    low  = 1 << 30;
    high = 0;
    foreach (set[i]) begin
      int got = voqs[set[i]].sent - base[i];
      $display("fairness: VOQ %0h sent %0d cells", set[i], got);
      if (got < low) low = got;
      if (got > high) high = got;
    end
    $display("fairness: %0d VOQs of card %0d, %0d cells, %0d to %0d each", count, card, window,
             low, high);
    if (high - low > FairBound)
      fail($sformatf(
           "fairness: VOQs of card %0d with equal credit got %0d to %0d cells of %0d, bound %0d",
           card,
           low,
           high,
           window,
           FairBound
           ));
    feed_on   = 1'b0;
    grants_on = 1'b1;
    drain("fairness");
  endtask

  // Wait for a VOQ to send a number of cells
  task automatic wait_sent(int voq, int count, int limit);
    int waited = 0;
    while (voqs[voq].sent < count) begin
      @(negedge clk);
      if (++waited > limit)
        fail($sformatf("VOQ %0h sent %0d cells, expected %0d", voq, voqs[voq].sent, count));
    end
  endtask

  task automatic wait_grants();
    while (grant_q.size() != 0 || grant_held) @(negedge clk);
  endtask

  // A VOQ stopped by a closing grant: balance handed back, last cell ends
  // a packet, pages still queued
  task automatic expect_stopped(string phase, int voq, int sent);
    voq_t v;
    repeat (answer_limit() + 50) @(negedge clk);
    v = voqs[voq];
    $display("%s: VOQ %0h sent %0d, %0d returned of %0d granted, %0d pages queued", phase, voq,
             v.sent, v.returned, v.recv, v.queue.size());
    if (v.sent != sent || v.sent + v.returned != v.recv || !v.last_ends || v.queue.size() == 0)
      fail($sformatf(
           "%s: VOQ %0h sent %0d cells (expected %0d) and reported %0d returned of %0d granted, last page ends a packet %0b",
           phase,
           voq,
           v.sent,
           sent,
           v.returned,
           v.recv,
           v.last_ends
           ));
  endtask

  // Closing grants on one VOQ at a time
  task automatic closing();
    int a;
    int b;
    int sent;
    commits_on = 1'b0;
    grants_on  = 1'b0;
    wait_grants();
    a = cards[0] << 6 | 6'h2B;
    b = cards[1] << 6 | 6'h15;
    add_voq(a);
    add_voq(b);

    // records of ten pages: every tenth page ends a packet
    for (int n = 0; n < 6; n++) begin
      commit_q.push_back(a);
      commit_q.push_back(10 * Words);
    end
    while (commit_q.size() != 0) @(negedge clk);

    // closing grant while the VOQ is being served
    voqs[a].granted = 16;
    push_grant(a, 16, 1'b0);
    wait_sent(a, 1, 2000);
    voqs[a].granted = 32;
    push_grant(a, 32, 1'b1);
    wait_grants();
    // the next page ending a packet after the grant was taken
    sent = (voqs[a].accept_sent / 10 + 1) * 10;
    $display("close while served: grant taken after %0d cells, stop expected at %0d",
             voqs[a].accept_sent, sent);
    expect_stopped("close while served", a, sent);

    // refreshed grants, open and closing, leave the VOQ stopped
    push_grant(a, 32, 1'b0);
    wait_grants();
    expect_stopped("refreshed open grant", a, sent);
    push_grant(a, 32, 1'b1);
    wait_grants();
    expect_stopped("refreshed closing grant", a, sent);

    // a newer open grant resumes it, past the next packet end
    voqs[a].granted = 40;
    push_grant(a, 40, 1'b0);
    wait_sent(a, sent + 8, 2000);
    repeat (answer_limit()) @(negedge clk);
    if (voqs[a].sent != sent + 8)
      fail($sformatf("open grant after a stop: VOQ %0h sent %0d of %0d", a, voqs[a].sent, sent + 8
           ));

    // a refreshed closing grant while open does not close it
    voqs[a].granted = 56;
    push_grant(a, 56, 1'b0);
    push_grant(a, 56, 1'b1);
    wait_sent(a, sent + 24, 2000);
    repeat (answer_limit()) @(negedge clk);
    if (voqs[a].sent != sent + 24 || voqs[a].returned + voqs[a].sent != voqs[a].recv)
      fail($sformatf(
           "refreshed closing grant while open: VOQ %0h sent %0d of %0d, %0d returned of %0d",
           a,
           voqs[a].sent,
           sent + 24,
           voqs[a].returned,
           voqs[a].recv
           ));

    // a closing grant that finds the VOQ empty: the VOQ hands it back and
    // later sends only to the next packet end of a newer closing grant
    commit_q.push_back(b);
    commit_q.push_back(Words);
    while (commit_q.size() != 0) @(negedge clk);
    voqs[b].granted = 8;
    push_grant(b, 8, 1'b0);
    wait_sent(b, 1, 2000);
    voqs[b].granted = 16;
    push_grant(b, 16, 1'b1);
    wait_grants();
    repeat (answer_limit() + 50) @(negedge clk);
    if (voqs[b].returned != 15)
      fail($sformatf("empty VOQ %0h under a closing grant returned %0d of 15", b, voqs[b].returned
           ));
    for (int n = 0; n < 4; n++) begin
      commit_q.push_back(b);
      commit_q.push_back(3 * Words / 2);
    end
    while (commit_q.size() != 0) @(negedge clk);
    repeat (300) @(negedge clk);
    if (voqs[b].sent != 1) fail("VOQ sent with no balance after its closing grant");
    voqs[b].granted = 24;
    push_grant(b, 24, 1'b1);
    wait_grants();
    expect_stopped("closing grant after emptying", b, 4);

    // the rest goes with open grants
    grants_on = 1'b1;
    drain("closing grants");
  endtask

  // Counterexample of the protocol model, replayed at the ingress: a grant
  // of the old session lands after a reset, while the card is not up
  task automatic replay_case();
    int    fd = $fopen({"dv/tests/cases/", case_name, ".txt"}, "r");
    string line;
    int    card = cards[0];
    int    voq = card << 6 | 6'h11;
    if (fd == 0) fail($sformatf("case file of %s not found", case_name));
    void'($fgets(line, fd));
    $fclose(fd);
    $display("case %s: %s", case_name, line.substr(0, line.len() - 2));
    if (case_name != "protocol_stale_grant")
      fail($sformatf("case %s does not concern the ingress", case_name));
    commits_on = 1'b0;
    grants_on  = 1'b0;
    add_voq(voq);
    commit_q.push_back(voq);
    commit_q.push_back(Words);
    while (commit_q.size() != 0) @(negedge clk);
    repeat (200) @(negedge clk);

    // the reset clears the VOQ; the card knows no peer afterwards
    peer.up[card] = 1'b0;
    down_since[0] = cycle;
    apply_reset(3);
    add_voq(voq);
    commit_q.push_back(voq);
    commit_q.push_back(Words);
    while (commit_q.size() != 0) @(negedge clk);
    push_grant(voq, 8, 1'b0);
    wait_grants();
    repeat (100) @(negedge clk);
    if (voqs[voq].recv != 0 || voqs[voq].sent != 0) fail("case: the old grant was taken");

    // the handshake completes: no data before a grant of the new session
    peer.up[card] = 1'b1;
    repeat (1000) @(negedge clk);
    if (voqs[voq].sent != 0)
      fail($sformatf(
           "case: VOQ %0h sent %0d cells on a grant of the old session", voq, voqs[voq].sent));
    voqs[voq].granted = 8;
    push_grant(voq, 8, 1'b0);
    wait_sent(voq, 1, 2000);
    $display("case %s: the VOQ sent only after the grant of the new session", case_name);
  endtask

  task automatic traffic(int cycles);
    commits_on = 1'b1;
    grants_on  = 1'b1;
    repeat (cycles) @(negedge clk);
  endtask

  // Take a card down, clear its credit state, bring it back
  task automatic restart_card(int slot);
    int card = cards[slot];
    grants_on = 1'b0;
    while (grant_q.size() != 0 || grant_held) @(negedge clk);
    peer.up[card] = 1'b0;
    down_since[slot] = cycle;
    if (trace)
      $display(
          "%0d card %0d down, status cell valid %0b ready %0b to card %0d",
          cycle,
          card,
          status_cell_valid,
          status_cell_ready,
          status_cell.dst
      );
    foreach (voq_list[i]) if (voqs[voq_list[i]].card == card) voqs[voq_list[i]].answer_due = 0;
    repeat (pick(20, 200)) @(negedge clk);
    peer.clear_valid = 1'b1;
    peer.clear_card  = card_t'(card);
    foreach (voq_list[i])
      if (voqs[voq_list[i]].card == card) begin
        int voq = voq_list[i];
        voqs[voq].recv = 0;
        voqs[voq].sent = 0;
        voqs[voq].returned = 0;
        voqs[voq].granted = 0;
        voqs[voq].rep_sent = 0;
        // the new session starts its demand at the queued pages
        voqs[voq].demand = voqs[voq].queue.size();
        voqs[voq].rep_demand = 0;
        voqs[voq].fcc_known = 1'b0;
        voqs[voq].close = 1'b0;
        voqs[voq].closed = 1'b0;
        voqs[voq].return_due = 0;
        voqs[voq].pend_recv.delete();
        voqs[voq].pend_close.delete();
        voqs[voq].known_recv = 0;
        voqs[voq].known_close = 1'b0;
        voqs[voq].known_at = cycle;
        voqs[voq].stop_open = 1'b0;
      end
    begin
      claim_t rest[$];
      foreach (sent_claims[i])
      if (voqs[sent_claims[i].voq].card != card) rest.push_back(sent_claims[i]);
      sent_claims = rest;
    end
    begin
      return_claim_t rest[$];
      foreach (return_claims[i])
      if (voqs[return_claims[i].voq].card != card) rest.push_back(return_claims[i]);
      return_claims = rest;
    end
    @(negedge clk);
    peer.clear_valid = 1'b0;
    repeat (pick(20, 100)) @(negedge clk);
    peer.up[card] = 1'b1;
    grants_on = 1'b1;
  endtask

  // ==========================================================================
  // Stress traffic
  // ==========================================================================

  typedef struct {
    int paired;      // grant and commit of one VOQ taken in one cycle
    int chained;     // grants of one VOQ taken in consecutive cycles
    int neighbours;  // grants of two VOQs in consecutive cycles, both sending
    int repeats;     // grant entries not newer than the VOQ's count
    int closing;     // newer grant entries with the close flag
    int refills;     // commits to an empty VOQ with a positive balance
    int regrants;    // top-ups within regrant_max of a spent balance
    int stalls;      // cycles with the read side stopped
    int behind;      // entries not newer right behind a newer one of the VOQ
    int cells;
  } stress_count_t;

  stress_count_t tally;
  longint        last_grant_cycle = -10;
  int            last_grant_voq = -1;
  bit            last_grant_newer = 1'b0;

  // A top-up falls due when a backlogged VOQ spends its balance
  function automatic void note_balance(int voq);
    voq_t v = voqs[voq];
    if (v.queue.size() != 0 && v.granted - v.sent - v.returned <= 1 && v.regrant_at == 0)
      voqs[voq].regrant_at = cycle + pick(0, regrant_max);
  endfunction

  function automatic int stress_voq();
    return stress_set[$urandom%stress_set.size()];
  endfunction

  // A VOQ of the set that sent within the last few cycles, so probably
  // holds a slot
  function automatic int serving_voq(int other);
    int start = $urandom % stress_set.size();
    for (int i = 0; i < stress_set.size(); i++) begin
      int voq = stress_set[(start+i)%stress_set.size()];
      if (voq != other && voqs[voq].last_send > cycle - 16) return voq;
    end
    return -1;
  endfunction

  // One grant entry as the egress would send it: a top-up to the cap while
  // the VOQ needs credit, or a repeat of a count already sent
  function automatic void stress_grant(int voq, bit needed);
    voq_t v = voqs[voq];
    int   balance = v.granted - v.sent - v.returned;
    int   amount;
    if (!peer.up[v.card]) return;
    if (v.granted > 3 && chance(repeat_percent)) begin
      int count = chance(older_percent) ? v.granted - pick(1, 3) : v.granted;
      push_grant(voq, count, chance(close_percent));
      return;
    end
    if (balance >= int'(credit_cap)) return;
    if (!needed && v.queue.size() <= balance && !chance(extra_grant_percent)) return;
    amount = chance(50) ? int'(credit_cap) - balance : pick(1, int'(credit_cap) - balance);
    voqs[voq].granted += amount;
    push_grant(voq, voqs[voq].granted, chance(close_percent));
  endfunction

  function automatic void stress_grants();
    int voq = -1;
    int start;
    if (!grants_on || grant_q.size() > 3 || stress_set.size() == 0) return;

    // top-ups due first
    start = $urandom % stress_set.size();
    for (int i = 0; i < stress_set.size(); i++) begin
      int candidate = stress_set[(start+i)%stress_set.size()];
      if (voqs[candidate].regrant_at != 0 && cycle >= voqs[candidate].regrant_at) begin
        voq = candidate;
        voqs[voq].regrant_at = 0;
        tally.regrants++;
        break;
      end
    end
    if (voq >= 0) stress_grant(voq, 1'b1);
    else if (chance(grant_percent)) begin
      voq = stress_voq();
      stress_grant(voq, 1'b0);
    end
    if (voq < 0 || !chance(chain_percent)) return;

    // a second entry right behind, for the same VOQ or one being served
    if (chance(50)) stress_grant(voq, 1'b1);
    else begin
      int other = serving_voq(voq);
      if (other >= 0) stress_grant(other, 1'b1);
    end
  endfunction

  function automatic int stress_record(int voq);
    voq_t v = voqs[voq];
    int   tail = v.has_tail && !v.tail_sealed && v.tail_words < Words ? v.tail_words : 0;
    int   roll = $urandom % 100;
    int   fit;
    if (roll < 30) return 9;
    if (roll < 50) return pick(10, 60);
    // ends exactly at a page end, so the page ends a packet
    if (roll < 65) begin
      fit = Words - tail;
      if (fit < 9) fit += Words;
      return fit + Words * pick(0, 2);
    end
    if (roll < 90) return pick(61, 300 < max_record ? 300 : max_record);
    return pick(61, max_record);
  endfunction

  function automatic void stress_commit();
    int voq = -1;
    if (!commits_on || stress_set.size() == 0 || free_pages.size() < PoolPages - queued_limit)
      return;
    if (grant_q.size() != 0 && chance(pair_percent)) voq = grant_voq[0];
    else if (burst_left > 0) begin
      voq = burst_voq;
      burst_left--;
    end else if (chance(commit_percent)) begin
      if (chance(refill_percent)) begin
        int start = $urandom % stress_set.size();
        for (int i = 0; i < stress_set.size(); i++) begin
          int candidate = stress_set[(start+i)%stress_set.size()];
          if (voqs[candidate].queue.size() <= 1) begin
            voq = candidate;
            break;
          end
        end
      end
      if (voq < 0) voq = stress_voq();
      if (chance(burst_percent)) begin
        burst_voq  = voq;
        burst_left = pick(1, 5);
      end
    end
    if (voq < 0 || voqs[voq].queue.size() > backlog_cap) return;
    if (voqs[voq].queue.size() == 0 && voqs[voq].recv - voqs[voq].sent - voqs[voq].returned > 0)
      tally.refills++;
    issue_commit(voq, stress_record(voq));
  endfunction

  function automatic void count_grant(int voq, fl_grant_t g);
    if (commit_valid && int'(commit.voq) == voq) tally.paired++;
    if (last_grant_cycle == cycle - 1) begin
      if (last_grant_voq == voq) tally.chained++;
      if (last_grant_voq == voq && last_grant_newer && !count_after(
              g.granted, count_t'(voqs[voq].recv)
          ))
        tally.behind++;
      if (last_grant_voq != voq && voqs[voq].last_send > cycle - 16 &&
          voqs[last_grant_voq].last_send > cycle - 16)
        tally.neighbours++;
    end
    if (!count_after(g.granted, count_t'(voqs[voq].recv))) tally.repeats++;
    else if (g.close) tally.closing++;
    last_grant_newer = count_after(g.granted, count_t'(voqs[voq].recv));
    last_grant_cycle = cycle;
    last_grant_voq   = voq;
  endfunction

  always @(negedge clk) if (stress_on && rst_n && !rd_req_ready) tally.stalls++;

  // VOQs over the given number of cards; about a third share their (port,
  // class) with a VOQ of another card
  function automatic void choose_stress(int count, int spread);
    int tries = 0;
    stress_set.delete();
    burst_left = 0;
    while (stress_set.size() < count &&
    tries++
    < 10000) begin
      int pc = pick(0, 63);
      int base = pick(0, spread - 1);
      int copies = spread > 1 && chance(30) ? pick(2, spread) : 1;
      for (int c = 0; c < copies && stress_set.size() < count; c++) begin
        int voq = cards[(base+c)%spread] << 6 | pc;
        bit known = 1'b0;
        foreach (stress_set[i]) if (stress_set[i] == voq) known = 1'b1;
        if (known) continue;
        if (!voqs.exists(voq)) add_voq(voq);
        stress_set.push_back(voq);
      end
    end
  endfunction

  // Eligible VOQs on the card with the most of them
  function automatic int busiest_card();
    int most = 0;
    foreach (cards[i]) begin
      int count = 0;
      foreach (stress_set[k]) if (voqs[stress_set[k]].card == cards[i]) count++;
      if (count > most) most = count;
    end
    return most;
  endfunction

  typedef struct {
    string       name;
    int          count;         // VOQs
    int          spread;        // destination cards
    int unsigned cap;
    int unsigned close;
    int unsigned refresh;       // REFRESH_INTERVAL, 0 turns the sweep off
    int unsigned rd_ready;
    int unsigned stall;
    int unsigned status_ready;
    int unsigned chain;
    int unsigned pair;
    int unsigned refill;
    int unsigned regrant;
    int unsigned repeats;
    int          record;        // longest record in words
    int unsigned commit;
    int unsigned extra;
  } phase_t;

  localparam int Phases = 8;

  function automatic phase_t stress_phase(int index);
    case (index)
      0: return '{"one card", 40, 1, 8, 0, 0, 100, 0, 100, 20, 10, 30, 8, 10, 1153, 30, 3};
      1: return '{"four cards", 96, 4, 8, 20, 64, 70, 1, 60, 20, 10, 30, 8, 10, 1153, 35, 3};
      2: return '{"hot few", 5, 2, 8, 15, 4096, 90, 1, 80, 50, 30, 60, 4, 20, 120, 40, 20};
      3: return '{"one VOQ", 1, 1, 8, 10, 100, 90, 1, 70, 30, 30, 50, 16, 25, 1153, 20, 10};
      4: return '{"closing", 8, 1, 8, 50, 0, 80, 1, 80, 30, 20, 30, 8, 15, 150, 30, 5};
      5: return '{"slots", 6, 4, 16, 25, 200, 50, 2, 50, 40, 20, 40, 6, 15, 400, 30, 5};
      6: return '{"one row", 64, 1, 8, 10, 64, 60, 2, 50, 30, 10, 50, 10, 15, 200, 45, 5};
      default: return '{"stale behind", 48, 4, 8, 30, 64, 80, 1, 60, 70, 10, 30, 8, 50, 300, 35, 3};
    endcase
  endfunction

  task automatic run_phase(phase_t p, int cycles);
    stress_count_t zero = '{default: 0};
    int            first = cells;
    int            least;
    tally                 = zero;
    longest_wait          = 0;
    longest_answer        = 0;
    longest_cells         = 0;
    credit_cap            = p.cap;
    close_percent         = p.close;
    regs.refresh_interval = 20'(p.refresh);
    rd_ready_percent      = p.rd_ready;
    stall_percent         = p.stall;
    status_ready_percent  = p.status_ready;
    chain_percent         = p.chain;
    pair_percent          = p.pair;
    refill_percent        = p.refill;
    regrant_max           = p.regrant;
    repeat_percent        = p.repeats;
    max_record            = p.record;
    commit_percent        = p.commit;
    extra_grant_percent   = p.extra;
    grant_percent         = 30;
    choose_stress(p.count, p.spread);
    starve_cells = Subschedulers * p.spread * busiest_card() * int'(p.cap);
    stress_on = 1'b1;
    commits_on = 1'b1;
    grants_on = 1'b1;
    repeat (cycles) @(negedge clk);
    drain(p.name);
    tally.cells = cells - first;
    $display(
        "%s: %0d VOQs on %0d cards, %0d cells, %0d paired, %0d chained, %0d neighbours, %0d repeats, %0d closing, %0d refills, %0d top-ups, %0d stalled cycles, longest wait %0d cycles and %0d cells (bound %0d), longest answer %0d cycles, %0d stale entries right behind",
        p.name, p.count, p.spread, tally.cells, tally.paired, tally.chained, tally.neighbours,
        tally.repeats, tally.closing, tally.refills, tally.regrants, tally.stalls, longest_wait,
        longest_cells, starve_cells, longest_answer, tally.behind);
    starve_cells = 0;

    // a phase that missed the events it stands for proves nothing
    least = cycles / 2000;
    if (tally.cells < cycles / 10 || p.pair != 0 && tally.paired < least ||
        p.chain != 0 && tally.chained < least || p.close != 0 && tally.closing < least ||
        p.repeats != 0 && tally.repeats < least || tally.regrants < least ||
        p.stall != 0 && tally.stalls < least)
      fail($sformatf("%s: the phase did not produce the events it stresses", p.name));
  endtask

  // Every phase, or the one named by +phase
  task automatic stress();
    int cycles = 6000;
    int only = -1;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("phase=%d", only));
    if (!$test$plusargs("starve=")) starve_limit = StressStarveLimit;
    // decided cells wait out read stalls of up to stall_max cycles, one
    // after another
    claim_limit  = 20 * ClaimLimit;
    answer_slack = StressAnswerSlack;
    for (int i = 0; i < Phases; i++) if (only < 0 || only == i) run_phase(stress_phase(i), cycles);
    stress_on = 1'b0;
  endtask

  // ==========================================================================
  // Close flags of grant entries in quick succession
  // ==========================================================================

  // Records of one size, committed before the task returns
  task automatic commit_packets(int voq, int records, int words);
    for (int n = 0; n < records; n++) begin
      commit_q.push_back(voq);
      commit_q.push_back(words);
    end
    while (commit_q.size() != 0) @(negedge clk);
  endtask

  // A VOQ of records of one word count, served under a first open grant
  task automatic start_served(int voq, int records, int first);
    add_voq(voq);
    commit_packets(voq, records, Words);
    voqs[voq].granted = first;
    push_grant(voq, first, 1'b0);
    wait_sent(voq, 2, 2000);
  endtask

  task automatic expect_returned(string phase, int voq);
    voq_t v;
    repeat (answer_limit() + 50) @(negedge clk);
    v = voqs[voq];
    $display("%s: VOQ %0h sent %0d, %0d returned of %0d granted, %0d pages queued", phase, voq,
             v.sent, v.returned, v.recv, v.queue.size());
    if (v.sent + v.returned != v.recv || !v.last_ends || v.queue.size() == 0)
      fail($sformatf(
           "%s: VOQ %0h did not stop at a packet end under its closing grant: %0d sent and %0d returned of %0d granted, last page ends a packet %0b",
           phase,
           voq,
           v.sent,
           v.returned,
           v.recv,
           v.last_ends
           ));
  endtask

  // Entries that are not newer must leave the close flag alone, and a newer
  // open entry must clear it
  task automatic grant_flags();
    int voq;
    commits_on = 1'b0;
    grants_on = 1'b0;

    // closing entry, then a repeat of its count without the flag
    voq = cards[0] << 6 | 6'h21;
    start_served(voq, 20, 4);
    voqs[voq].granted = 12;
    push_grant(voq, 12, 1'b1);
    push_grant(voq, 12, 1'b0);
    wait_grants();
    expect_returned("repeat right behind", voq);

    // closing entry, then an older one without the flag
    voq = cards[1] << 6 | 6'h22;
    start_served(voq, 20, 4);
    voqs[voq].granted = 12;
    push_grant(voq, 12, 1'b1);
    push_grant(voq, 11, 1'b0);
    wait_grants();
    expect_returned("older right behind", voq);

    // the same two entries far apart
    voq = cards[2] << 6 | 6'h23;
    start_served(voq, 20, 4);
    voqs[voq].granted = 12;
    push_grant(voq, 12, 1'b1);
    repeat (40) @(negedge clk);
    push_grant(voq, 12, 1'b0);
    push_grant(voq, 11, 1'b0);
    wait_grants();
    expect_returned("repeat and older apart", voq);

    // closing entry and its repeat reaching an idle VOQ
    voq = cards[1] << 6 | 6'h26;
    start_served(voq, 20, 2);
    repeat (100) @(negedge clk);
    voqs[voq].granted = 10;
    push_grant(voq, 10, 1'b1);
    push_grant(voq, 10, 1'b0);
    wait_grants();
    expect_returned("repeat to an idle VOQ", voq);

    // three entries back to back while the VOQ is being served
    voq = cards[0] << 6 | 6'h25;
    start_served(voq, 30, 8);
    voqs[voq].granted = 16;
    push_grant(voq, 16, 1'b1);
    push_grant(voq, 15, 1'b0);
    push_grant(voq, 16, 1'b0);
    wait_grants();
    expect_returned("three right behind", voq);

    // balance spent mid-packet under a closing grant, then a newer open
    // grant: the VOQ runs through the packet ends that follow
    voq = cards[3] << 6 | 6'h24;
    add_voq(voq);
    commit_packets(voq, 3, 10 * Words);
    voqs[voq].granted = 4;
    push_grant(voq, 4, 1'b1);
    wait_sent(voq, 4, 2000);
    repeat (100) @(negedge clk);
    voqs[voq].granted = 30;
    push_grant(voq, 30, 1'b0);
    wait_sent(voq, 30, 4000);
    repeat (answer_limit()) @(negedge clk);
    if (voqs[voq].returned != 0)
      fail($sformatf("open grant after a closing one: VOQ %0h returned %0d", voq, voqs[voq].returned
           ));

    grants_on = 1'b1;
    drain("grant flags");
  endtask

  // A newer open entry followed by an older closing one, at every gap and
  // with the VOQ idle or being served: the older entry must change neither
  // count nor flag, so the VOQ sends its whole grant and returns nothing
  task automatic grant_pairs();
    commits_on = 1'b0;
    grants_on  = 1'b0;
    for (int gap = 0; gap < 16; gap++)
      for (int spent = 2; spent <= 4; spent += 2) begin
        int voq = cards[spent/2] << 6 | gap << 1 | spent / 4;
        add_voq(voq);
        commit_packets(voq, 20, Words);
        voqs[voq].granted = 4;
        push_grant(voq, 4, 1'b0);
        wait_sent(voq, spent, 2000);
        repeat (spent == 4 ? 50 : 0) @(negedge clk);
        voqs[voq].granted = 12;
        push_grant(voq, 12, 1'b0);
        wait_grants();
        repeat (gap) @(negedge clk);
        push_grant(voq, 10, 1'b1);
        wait_grants();
        wait_sent(voq, 12, 2000);
        repeat (answer_limit()) @(negedge clk);
        if (voqs[voq].sent != 12 || voqs[voq].returned != 0)
          fail($sformatf(
               "older closing entry %0d cycles behind the newer one after %0d cells: VOQ %0h sent %0d and returned %0d of 12",
               gap,
               spent,
               voq,
               voqs[voq].sent,
               voqs[voq].returned
               ));
      end
    grants_on = 1'b1;
    drain("grant pairs");
  endtask

  // A credited VOQ waits for a slot while four others hold them, and a newer
  // open entry and its closing repeat arrive as the slots free up. The
  // repeat must leave the flag clear, so the VOQ sends its whole balance.
  task automatic load_race();
    int blockers[$];
    commits_on = 1'b0;
    grants_on  = 1'b0;
    for (int i = 0; i < 4; i++) begin
      int voq = cards[1+i%3] << 6 | 6'h30 + i;
      add_voq(voq);
      blockers.push_back(voq);
    end
    for (int delay = 0; delay < 48; delay++) begin
      int voq = cards[0] << 6 | delay;
      int waited;
      add_voq(voq);
      commit_packets(voq, 24, Words);
      foreach (blockers[i])
      if (voqs[blockers[i]].queue.size() < 16) commit_packets(blockers[i], 16, Words);

      // slots fill while the read side is stopped
      read_hold = 1'b1;
      foreach (blockers[i]) begin
        voqs[blockers[i]].granted += 8;
        push_grant(blockers[i], voqs[blockers[i]].granted, 1'b0);
      end
      voqs[voq].granted = 8;
      push_grant(voq, 8, 1'b0);
      wait_grants();
      repeat (60) @(negedge clk);

      read_hold = 1'b0;
      repeat (delay) @(negedge clk);
      voqs[voq].granted = 16;
      push_grant(voq, 16, 1'b0);
      push_grant(voq, 16, 1'b1);
      wait_grants();
      waited = 0;
      while (voqs[voq].sent < 16 && waited++ < 2000) @(negedge clk);
      repeat (answer_limit()) @(negedge clk);
      if (voqs[voq].sent != 16 || voqs[voq].returned != 0)
        fail($sformatf(
             "closing repeat %0d cycles after the read side resumed: VOQ %0h sent %0d and returned %0d of 16",
             delay,
             voq,
             voqs[voq].sent,
             voqs[voq].returned
             ));
    end
    grants_on = 1'b1;
    drain("load race");
  endtask

  // ==========================================================================
  // Status entries only when owed
  // ==========================================================================

  // A VOQ that stays backlogged owes one status entry when its balance
  // reaches zero and none while it waits for more credit after that. Each
  // round grants a few cells and lets them leave far apart, so the answer to
  // the grant and the entry for the spent balance are owed at separate
  // times, and then watches the VOQ through a quiet window. The run is far
  // shorter than REFRESH_INTERVAL, so at most one refresh pass adds an entry.
  task automatic owed_entries();
    localparam int Rounds = 3;
    localparam int Grant = 8;
    int voq = cards[0] << 6 | 6'h15;
    int answered;
    int extra = 0;
    int waited;
    // longer than an entry waits for more, so each owed entry leaves alone
    int spacing = int'(regs.ctrl_wait) + 80;
    logic [19:0] refresh = regs.refresh_interval;
    commits_on = 1'b0;
    grants_on = 1'b0;
    regs.refresh_interval = 20'hFFFFF;
    add_voq(voq);
    commit_packets(voq, 2 * Rounds * Grant, Words);
    repeat (answer_limit() + 50) @(negedge clk);

    // Cells decided while the read side is held can be reported sent for as
    // long as the hold, so the limit on such reports is raised by the holds
    // of the cells queued at once.
    claim_limit = ClaimLimit + 4 * (spacing + 1);
    for (int round = 0; round < Rounds; round++) begin
      int entries;

      // the grant and its answer
      answered = status_of.exists(voq) ? status_of[voq] : 0;
      read_hold = 1'b1;
      voqs[voq].granted += Grant;
      push_grant(voq, voqs[voq].granted, 1'b0);
      wait_grants();
      waited = 0;
      while ((status_of.exists(voq) ? status_of[voq] : 0) == answered) begin
        @(negedge clk);
        if (++waited > answer_limit()) fail($sformatf("owed: grant %0d not answered", round));
      end
      repeat (spacing) @(negedge clk);
      answered = status_of[voq];

      // one cell at a time, then the quiet window
      waited = 0;
      while (voqs[voq].sent < voqs[voq].granted) begin
        read_hold = 1'b0;
        @(negedge clk);
        read_hold = 1'b1;
        repeat (spacing) @(negedge clk);
        if (++waited > 4 * Grant)
          fail($sformatf("owed: VOQ %0h sent %0d of %0d cells", voq, voqs[voq].sent,
                         voqs[voq].granted));
      end
      read_hold = 1'b0;
      waited = 0;
      while (voqs[voq].rep_sent != voqs[voq].granted) begin
        @(negedge clk);
        if (++waited > answer_limit())
          fail($sformatf("owed: VOQ %0h spent its balance and reported %0d sent of %0d", voq,
                         voqs[voq].rep_sent, voqs[voq].granted));
      end
      repeat (answer_limit() + 50) @(negedge clk);
      entries = status_of[voq] - answered;
      $display("owed: round %0d, %0d entries after the answer to %0d granted", round, entries,
               voqs[voq].granted);
      extra += entries - 1;
    end
    claim_limit = ClaimLimit;

    if (voqs[voq].queue.size() == 0) fail("owed: the VOQ emptied");
    if (extra > 1)
      fail($sformatf(
           "owed: VOQ %0h sent %0d status entries beyond the one owed for each spent balance",
           voq,
           extra
           ));
    regs.refresh_interval = refresh;
    grants_on = 1'b1;
    drain("owed");
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    process::self().srandom(seed);
    if ($test$plusargs("trace")) trace = 1'b1;
    void'($value$plusargs("trace_voq=%h", trace_voq));
    void'($value$plusargs("starve=%d", starve_limit));
    void'($value$plusargs("seal_delay_min=%d", seal_delay_min));
    if (seal_delay_max < seal_delay_min) seal_delay_max = seal_delay_min;
    default_regs();
    for (int i = 0; i < Cards; i++) begin
      cards[i] = pick(0, 127);
      for (int k = 0; k < i; k++) if (cards[k] == cards[i]) cards[i] = (cards[i] + 17) % 128;
      unreachable_since[i] = 0;
      down_since[i] = 0;
    end
    card_id       = card_t'(pick(0, 127));
    peer          = '0;
    dst_reachable = '1;
    for (int i = 0; i < Cards; i++) peer.up[cards[i]] = 1'b1;
    clear_models();

    void'($value$plusargs("close=%d", close_percent));
    if ($value$plusargs("case=%s", case_name)) begin
      repeat (4) @(negedge clk);
      #2;
      rst_n = 1'b1;
      replay_case();
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end
    if ($value$plusargs("test=%s", test_name)) begin
      repeat (4) @(negedge clk);
      #2;
      rst_n = 1'b1;
      case (test_name)
        "fair": begin
          fairness(6, 3000);
          fairness(3, 2000);
        end
        "close":  closing();
        "stress": stress();
        "flags":  grant_flags();
        "pairs":  grant_pairs();
        "race":   load_race();
        "owed":   owed_entries();
        default:  fail($sformatf("unknown test %s", test_name));
      endcase
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    // one backlogged VOQ alone, a cell every cycle
    if ($test$plusargs("alone")) begin
      repeat (4) @(negedge clk);
      #2;
      rst_n = 1'b1;
      rate("one VOQ alone", 1, 0.95);
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    // a commit and a grant in the first cycle after reset
    choose_voqs(2);
    commit_q.push_back(voq_list[0]);
    commit_q.push_back(40);
    voqs[voq_list[1]].granted = 8;
    grant_q.push_back('{card: card_t'(voqs[voq_list[1]].card), port: port_t'(voq_list[1] >> 3),
                      cls: class_t'(voq_list[1]), granted: count_t'(8), close: 1'b0});
    grant_voq.push_back(voq_list[1]);
    repeat (4) @(negedge clk);
    #2;
    rst_n = 1'b1;
    traffic(200);
    drain("first cycle");

    // random traffic
    choose_voqs(12);
    traffic(3000);
    drain("random");

    // backpressure on every interface
    rd_ready_percent     = 50;
    status_ready_percent = 40;
    seal_ready_percent   = 50;
    traffic(3000);
    drain("backpressure");
    rd_ready_percent     = 100;
    status_ready_percent = 100;
    seal_ready_percent   = 100;

    // VOQs emptying while credit is in flight
    max_record           = 60;
    extra_grant_percent  = 20;
    grant_percent        = 60;
    commit_percent       = 10;
    traffic(3000);
    drain("credit in flight");
    if (returns_seen == 0) fail("no VOQ returned credit");
    max_record           = 1153;
    extra_grant_percent  = 3;
    grant_percent        = 30;
    commit_percent       = 8;

    // reachability and peer restarts under traffic and backpressure
    rd_ready_percent     = 70;
    status_ready_percent = 50;
    for (int round = 0; round < 3; round++) begin
      int slot = pick(0, Cards - 1);
      traffic(pick(200, 800));
      dst_reachable[cards[slot]] = 1'b0;
      unreachable_since[slot] = cycle;
      traffic(pick(100, 400));
      dst_reachable[cards[slot]] = 1'b1;
      traffic(pick(100, 400));
      restart_card(pick(0, Cards - 1));
    end
    drain("reachability and restarts");
    rd_ready_percent     = 100;
    status_ready_percent = 100;

    // several VOQs share the cell slot
    rate("eight VOQs", 8, 0.95);

    // reset in mid-traffic, with a commit waiting for the first cycle
    for (int round = 0; round < 3; round++) begin
      rd_ready_percent = 70;
      traffic(pick(300, 1500));
      apply_reset(pick(1, 5));
      choose_voqs(6);
      commit_q.push_back(voq_list[0]);
      commit_q.push_back(pick(9, 200));
      traffic(pick(300, 1000));
      drain($sformatf("reset %0d", round));
    end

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
