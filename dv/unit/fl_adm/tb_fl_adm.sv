// ============================================================================
// tb_fl_adm.sv : testbench of the buffer manager
// ============================================================================

module tb_fl_adm;

  timeunit 1ns; timeprecision 1ps;

  import fl_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam int Pages = CFG.ext_pages;
  localparam int PagePayloadWords = PayloadWords;
  localparam longint WatchdogCycles = 1000000;
  localparam int MetaLatency = 2;
  // Pages written with no packet end before the tail is padded
  localparam int PadAfter = 32;

  typedef logic [VoqW-1:0] voq_t;

  // ==========================================================================
  // Clock, reset, run control
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  int     seed;
  longint cycle = 0;
  int     rate_size = 0;
  int     rate_voqs = 0;
  bit     line_paced = 0;
  int     errors_injected = 0;
  int     seals_ok = 0;
  int     seals_refused = 0;
  int     pages_consumed = 0;
  int     commits_seen = 0;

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

  // ==========================================================================
  // Design under test
  // ==========================================================================

  fl_regs_t            regs;
  logic                rx_valid;
  logic                rx_ready;
  fl_rx_beat_t         rx;
  logic          [1:0] wr_req_valid;
  logic          [1:0] wr_req_ready;
  fl_wr_req_t    [1:0] wr_req;
  logic          [1:0] wr_rsp_valid;
  logic          [1:0] wr_rsp_ready;
  fl_wr_rsp_t    [1:0] wr_rsp;
  logic                free_valid;
  logic                free_ready;
  page_t               free_page;
  logic                commit_valid;
  fl_commit_t          commit;
  logic                meta_rd_valid;
  page_t               meta_rd_page;
  fl_page_meta_t       meta_rd_data;
  logic                seal_req_valid;
  logic                seal_req_ready;
  fl_seal_req_t        seal_req;
  logic                seal_rsp_valid;
  fl_seal_rsp_t        seal_rsp;
  fl_adm_stat_t        stat;

  fl_adm #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs          (regs),
      .rx_valid      (rx_valid),
      .rx_ready      (rx_ready),
      .rx            (rx),
      .wr_req_valid  (wr_req_valid),
      .wr_req_ready  (wr_req_ready),
      .wr_req        (wr_req),
      .wr_rsp_valid  (wr_rsp_valid),
      .wr_rsp_ready  (wr_rsp_ready),
      .wr_rsp        (wr_rsp),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_page     (free_page),
      .commit_valid  (commit_valid),
      .commit        (commit),
      .meta_rd_valid (meta_rd_valid),
      .meta_rd_page  (meta_rd_page),
      .meta_rd_data  (meta_rd_data),
      .seal_req_valid(seal_req_valid),
      .seal_req_ready(seal_req_ready),
      .seal_req      (seal_req),
      .seal_rsp_valid(seal_rsp_valid),
      .seal_rsp      (seal_rsp),
      .stat          (stat)
  );

  // ==========================================================================
  // Reference model: VOQ byte streams and page accounting
  // ==========================================================================

  typedef struct {
    logic [63:0] word;
    bit          start;
  } stream_word_t;

  typedef struct {
    voq_t voq;
    int   len;
    bit   err;
    byte  data[];
  } packet_t;

  // per VOQ: expected words, page position and pages held
  stream_word_t stream        [voq_t] [$];
  int           model_pos     [voq_t];
  int           model_alloc   [voq_t];
  int           model_freed   [voq_t];
  int           model_since   [voq_t];
  int           pads_seen = 0;
  typedef struct {
    voq_t voq;
    int   words;
  } admitted_t;

  admitted_t admitted_order       [               $];
  int        predicted_admits = 0;
  bit        offset_seen          [PagePayloadWords];

  function automatic int record_words_of(int len);
    return 1 + (len + 7) / 8;
  endfunction

  function automatic int held_pages(voq_t voq);
    if (!model_alloc.exists(voq)) return 0;
    return model_alloc[voq] - model_freed[voq];
  endfunction

  function automatic int class_pages(int cls);
    int total = 0;
    foreach (model_alloc[v]) begin
      if (int'(v[ClassW-1:0]) == cls) total += held_pages(v);
    end
    return total;
  endfunction

  function automatic int pages_in_use();
    int total = 0;
    foreach (model_alloc[v]) total += held_pages(v);
    return total;
  endfunction

  function automatic bit predict_admit(voq_t voq);
    int cls = int'(voq[ClassW-1:0]);
    return (held_pages(
        voq
    ) < int'(regs.adm_voq_limit[cls])) && (class_pages(
        cls
    ) < int'(regs.adm_pool_limit[cls])) && ((Pages - pages_in_use()) > int'(regs.adm_reserve));
  endfunction

  // Append an admitted packet's record to its VOQ stream
  function automatic void model_append(packet_t pkt);
    fl_delim_t    delim;
    stream_word_t sw;
    int           words;
    delim    = make_delim(len_t'(pkt.len), pkt.err);
    sw.word  = delim;
    sw.start = 1'b1;
    stream[pkt.voq].push_back(sw);
    words = (pkt.len + 7) / 8;
    for (int w = 0; w < words; w++) begin
      sw.word  = '0;
      sw.start = 1'b0;
      for (int b = 0; b < 8; b++) begin
        if (8 * w + b < pkt.len) sw.word[8*b+:8] = pkt.data[8*w+b];
      end
      stream[pkt.voq].push_back(sw);
    end
    admitted_order.push_back('{voq: pkt.voq, words: record_words_of(pkt.len)});
    predicted_admits++;
  endfunction

  // Page accounting follows commits; a granted seal cuts the page there.
  // Returns the words of the padded end page, or 0 when it is not padded.
  function automatic int model_commit(voq_t voq, int words);
    int fills;
    int end_pos;
    if (!model_alloc.exists(voq)) begin
      model_alloc[voq] = 1;
      model_freed[voq] = 0;
      model_pos[voq]   = 0;
      model_since[voq] = 0;
    end
    offset_seen[model_pos[voq]] = 1'b1;
    end_pos = model_pos[voq] + words;
    fills = end_pos / PagePayloadWords;
    for (int i = 0; i < fills; i++) begin
      if (i == fills - 1 && end_pos % PagePayloadWords == 0) model_since[voq] = 0;
      else if (model_since[voq] < PadAfter) model_since[voq]++;
    end
    model_alloc[voq] += fills;
    model_pos[voq] = end_pos % PagePayloadWords;
    if (model_pos[voq] != 0 && model_since[voq] >= PadAfter) begin
      int padded_words = model_pos[voq];
      model_alloc[voq]++;
      model_pos[voq]   = 0;
      model_since[voq] = 0;
      pads_seen++;
      return padded_words;
    end
    return 0;
  endfunction

  // Tail words a commit reports: a padded end page counts as full
  function automatic int model_tail_words(voq_t voq, int padded_words);
    if (padded_words != 0 || model_pos[voq] == 0) return PagePayloadWords;
    return model_pos[voq];
  endfunction

  function automatic void model_reset();
    stream.delete();
    model_pos.delete();
    model_alloc.delete();
    model_freed.delete();
    model_since.delete();
    admitted_order.delete();
  endfunction

  // ==========================================================================
  // Line driver
  // ==========================================================================

  packet_t tx_queue                                                     [$];
  packet_t tx_current;
  bit      tx_busy = 0;
  int      tx_offset = 0;
  int      pack_mode = 0;  // 0 dense, 1 random gaps, 2 one start a beat
  int      idle_percent = 0;
  bit      predict_all = 1;
  int      starts_accepted = 0;
  bit      expect_drop_q                                                [$];

  function automatic packet_t make_packet(voq_t voq, int len, bit err);
    packet_t pkt;
    pkt.voq  = voq;
    pkt.len  = len;
    pkt.err  = err;
    pkt.data = new[len];
    foreach (pkt.data[i]) pkt.data[i] = byte'($urandom);
    return pkt;
  endfunction

  function automatic voq_t make_voq(int card, int port, int cls);
    return {7'(card), 3'(port), 3'(cls)};
  endfunction

  fl_rx_beat_t next_beat;
  bit          next_valid;
  packet_t     next_starts[$];

  // Build one beat from the packet queue
  function automatic void build_beat();
    next_beat  = '0;
    next_valid = 0;
    next_starts.delete();
    if (($urandom % 100) < idle_percent) return;
    for (int s = 0; s < 2; s++) begin
      if (!tx_busy) begin
        if (tx_queue.size() == 0) break;
        if (s == 1 && pack_mode == 2) break;
        if (s == 1 && pack_mode == 1 && ($urandom % 2)) break;
        tx_current = tx_queue.pop_front();
        tx_busy    = 1;
        tx_offset  = 0;
      end
      begin
        int n = tx_current.len - tx_offset;
        if (n > SegBytes) n = SegBytes;
        next_beat.seg[s].valid = 1'b1;
        next_beat.seg[s].sop   = tx_offset == 0;
        next_beat.seg[s].eop   = tx_offset + n == tx_current.len;
        next_beat.seg[s].bytes = 7'(n);
        next_beat.seg[s].err   = next_beat.seg[s].eop && tx_current.err;
        next_beat.seg[s].user  = fl_user_t'(tx_current.voq);
        for (int b = 0; b < SegBytes; b++) begin
          next_beat.seg[s].data[8*b+:8] = (b < n) ? tx_current.data[tx_offset+b] : 8'($urandom);
        end
        if (tx_offset == 0) next_starts.push_back(tx_current);
        tx_offset += n;
        next_valid = 1;
        if (tx_offset == tx_current.len) tx_busy = 0;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
    end else begin
      if (rx_valid && rx_ready) begin
        // arrival: the model decides admission in segment order
        foreach (next_starts[i]) begin
          bit admit;
          admit = predict_all ? 1'b1 : predict_admit(next_starts[i].voq);
          expect_drop_q.push_back(!admit);
          if (admit) model_append(next_starts[i]);
          starts_accepted++;
        end
      end
      if (!rx_valid || rx_ready) begin
        build_beat();
        rx_valid <= next_valid;
        rx       <= next_beat;
      end
    end
  end

  // Admission outcomes against the model, in segment order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < 2; l++) begin
        if (stat.admit[l] || stat.drop[l]) begin
          if (expect_drop_q.size() == 0) fail("admission event without a packet");
          if (expect_drop_q.pop_front() != stat.drop[l]) begin
            fail($sformatf("admission decision differs from the model (drop=%0b)", stat.drop[l]));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Memory responder: byte pages, in-order responses, injected errors
  // ==========================================================================

  byte mem                [int] [256];
  bit  page_err           [int];
  int  err_percent = 0;
  int  ready_percent = 70;
  int  rsp_delay_max = 20;

  // A write becomes visible to the dequeue side only with its response
  typedef struct {
    fl_wr_rsp_t          rsp;
    longint              due;
    logic                half;
    logic [MemBits-1:0]  data;
    logic [MemBytes-1:0] strb;
  } pending_rsp_t;

  pending_rsp_t rsp_queue[2][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready <= '0;
      wr_rsp_valid <= '0;
      rsp_queue[0].delete();
      rsp_queue[1].delete();
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (wr_req_valid[p] && wr_req_ready[p]) begin
          pending_rsp_t pr;
          int           base;
          base = wr_req[p].half ? 128 : 0;
          if (wr_req[p].page[0] != 1'(p)) fail("write on the wrong port");
          if (!wr_req[p].last) fail("write burst longer than one beat without last");
          for (int b = 0; b < MemBytes; b++) begin
            if (wr_req[p].strb[b] && base + b >= 240) fail("write to page bytes 240 to 255");
          end
          pr.rsp.tag  = wr_req[p].tag;
          pr.rsp.page = wr_req[p].page;
          pr.rsp.err  = ($urandom % 1000) < err_percent;
          pr.half     = wr_req[p].half;
          pr.data     = wr_req[p].data;
          pr.strb     = wr_req[p].strb;
          pr.due      = cycle + 1 + ($urandom % (rsp_delay_max + 1));
          if (rsp_queue[p].size() != 0 && rsp_queue[p][$].due > pr.due)
            pr.due = rsp_queue[p][$].due;
          rsp_queue[p].push_back(pr);
        end
        if (wr_rsp_valid[p] && wr_rsp_ready[p]) begin
          pending_rsp_t pr;
          int           page;
          pr   = rsp_queue[p].pop_front();
          page = int'(pr.rsp.page);
          if (!mem.exists(page)) mem[page] = '{default: 0};
          for (int b = 0; b < MemBytes; b++) begin
            if (pr.strb[b]) mem[page][(pr.half?128 : 0)+b] = byte'(pr.data[8*b+:8]);
          end
          if (pr.rsp.err) begin
            page_err[page] = 1;
            errors_injected++;
          end
        end
        wr_req_ready[p] <= ($urandom % 100) < ready_percent;
      end
      for (int p = 0; p < 2; p++) begin
        int keep;
        keep = (wr_rsp_valid[p] && !wr_rsp_ready[p]) ? 1 : 0;
        if (keep == 0) begin
          if (rsp_queue[p].size() != 0 && rsp_queue[p][0].due <= cycle) begin
            wr_rsp_valid[p] <= 1'b1;
            wr_rsp[p]       <= rsp_queue[p][0].rsp;
          end else begin
            wr_rsp_valid[p] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Dequeue stand-in: follows commits, reads metadata and pages, frees
  // ==========================================================================

  typedef struct {
    int queued;
    int head;
    int tail_page;
    int tail_words;
    bit has_tail;
    bit busy;
    bit seal_pending;
  } deq_voq_t;

  deq_voq_t deq                   [voq_t];
  int       sealed                [int];
  int       padded                [int];
  int       committed_words       [int];
  page_t    free_queue            [    $];
  bit       consume_enable = 1;
  int       seal_percent = 0;
  int       free_gap_percent = 20;

  // The committed tail as the read was issued, to tell whether the page
  // after the one read was closed by a commit then
  typedef struct {
    voq_t voq;
    int   page;
    int   due;
    int   tail_page;
    int   tail_words;
  } meta_pending_t;

  // next2 of a page, checked when its successor's own link is read
  typedef struct {
    int page;
    int next2;
    bit ok;
  } skip_check_t;

  skip_check_t skip_due          [int];
  bit          stale_risk        [int];
  bit          seal_exempt       [voq_t];
  int          next2_checked = 0;
  int          next2_unknown = 0;

  // stale entry scenario
  localparam voq_t LoneVoq = {7'd100, 3'd2, 3'd3};

  voq_t          lone_voq = LoneVoq;
  int            lone_page = -1;
  voq_t          reuse_voq;
  int            reuse_stage = 0;

  meta_pending_t meta_pipe          [$];
  int            deq_tick = 0;

  // Seal requests in flight, answered in order
  typedef struct {
    fl_seal_req_t req;
    longint       raised;
    longint       taken;
  } seal_sent_t;

  seal_sent_t   seal_sent     [$];
  fl_seal_req_t seal_next_req;

  // Timed seals: a commit that leaves a partial tail parks the VOQ on that
  // page, and the seal is asked seal_wait cycles later if the VOQ is still
  // parked there, with up to seal_limit requests in flight
  typedef struct {
    voq_t   voq;
    int     page;
    longint due;
  } park_t;

  park_t  parks                  [$];
  bit     seal_timed = 0;
  int     seal_wait = 32;
  int     seal_limit = 8;
  bit     seal_asked             [int];
  longint seal_take_wait_max = 0;
  longint seal_answer_max = 0;
  int     seals_answered = 0;

  function automatic bit page_sendable(voq_t v);
    deq_voq_t d = deq[v];
    if (d.queued == 0 || d.busy) return 0;
    if (d.head != d.tail_page) return 1;
    if (d.tail_words == PagePayloadWords) return 1;
    return sealed.exists(d.head);
  endfunction

  // Check a page against the next words of its VOQ stream
  function automatic void consume_page(voq_t v, int page, fl_page_meta_t meta);
    int fill;
    int first;
    bit ends;
    fill = sealed.exists(page) ? sealed[page] :
        padded.exists(page) ? padded[page] : PagePayloadWords;
    if (int'(meta.fill) != fill) begin
      fail($sformatf("page %0d fill %0d, expected %0d", page, meta.fill, fill));
    end
    if (stream[v].size() < fill) fail($sformatf("page %0d holds more words than were sent", page));
    // the last record of the page ends in it
    ends = sealed.exists(page) || padded.exists(page) || stream[v].size() == fill ||
        stream[v][fill].start;
    if (meta.ends_packet != ends) begin
      fail($sformatf("page %0d ends_packet %0b, expected %0b", page, meta.ends_packet, ends));
    end
    first = NoRecord;
    if (!mem.exists(page)) fail($sformatf("page %0d was never written", page));
    for (int w = 0; w < fill; w++) begin
      logic [63:0] got;
      for (int b = 0; b < 8; b++) got[8*b+:8] = mem[page][8*w+b];
      if (got !== stream[v][w].word) begin
        fail($sformatf(
             "VOQ %0h page %0d word %0d is %h, expected %h", v, page, w, got, stream[v][w].word));
      end
      if (stream[v][w].start && first == NoRecord) first = w;
    end
    if (int'(meta.first_off) != first) begin
      fail($sformatf("page %0d first_off %0d, expected %0d", page, meta.first_off, first));
    end
    if (meta.err != (page_err.exists(page) && page_err[page])) begin
      fail($sformatf("page %0d err flag %0b differs from the write responses", page, meta.err));
    end
    repeat (fill) void'(stream[v].pop_front());
  endfunction

  // The page after next must be the link of the page between whenever a
  // commit had closed that page as the read went out. An entry may be flagged
  // unknown only for a page that was freed while its successor was open.
  function automatic void check_next2(meta_pending_t mp, fl_page_meta_t meta);
    int following;
    bit closed;
    if (skip_due.exists(mp.page)) begin
      skip_check_t due;
      due = skip_due[mp.page];
      skip_due.delete(mp.page);
      if (due.ok) begin
        if (due.next2 != int'(meta.next)) begin
          fail($sformatf(
               "page %0d next2 %0d, expected %0d (the link of page %0d)",
               due.page,
               due.next2,
               meta.next,
               mp.page
               ));
        end
        next2_checked++;
      end else begin
        if (!stale_risk.exists(due.page)) begin
          fail($sformatf(
               "page %0d next2 flagged unknown, with no open successor at a free", due.page));
        end
        next2_unknown++;
      end
    end
    if (mp.page == mp.tail_page) begin
      stale_risk[mp.page] = 1'b1;
      return;
    end
    following = int'(meta.next);
    closed = (mp.tail_page != following) || (mp.tail_words == PagePayloadWords);
    if (closed) begin
      skip_due[following] = '{page: mp.page, next2: int'(meta.next2), ok: meta.next2_ok};
    end
    // the page is freed now, and a later close of a successor still open
    // writes its entry after that
    if (!closed) stale_risk[mp.page] = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_rd_valid  <= 1'b0;
      free_valid     <= 1'b0;
      seal_req_valid <= 1'b0;
      meta_pipe.delete();
      free_queue.delete();
      deq.delete();
      sealed.delete();
      padded.delete();
      committed_words.delete();
      skip_due.delete();
      seal_sent.delete();
      parks.delete();
      seal_asked.delete();
    end else begin

      // commits in arrival order
      if (commit_valid) begin
        voq_t      v;
        admitted_t expected;
        int        padded_words;
        v = voq_t'(commit.voq);
        commits_seen++;
        if (admitted_order.size() == 0) fail("commit without an admitted packet");
        expected = admitted_order.pop_front();
        if (expected.voq != v)
          fail($sformatf("commit of VOQ %0h, expected VOQ %0h", v, expected.voq));
        padded_words = model_commit(v, expected.words);
        if (!deq.exists(v)) deq[v] = '{default: 0};
        if (int'(commit.tail_words) != model_tail_words(v, padded_words)) begin
          fail($sformatf(
               "commit of VOQ %0h with %0d tail words, expected %0d",
               v,
               commit.tail_words,
               model_tail_words(
                   v, padded_words
               )
               ));
        end
        if (padded_words != 0) padded[int'(commit.tail_page)] = padded_words;
        if (deq[v].queued == 0) deq[v].head = int'(commit.first_page);
        deq[v].queued += int'(commit.new_pages);
        deq[v].tail_page = int'(commit.tail_page);
        deq[v].tail_words = int'(commit.tail_words);
        deq[v].has_tail = 1;
        committed_words[int'(commit.tail_page)] = int'(commit.tail_words);
        if (sealed.exists(int'(commit.tail_page))) fail("commit into a sealed page");
        if (seal_timed && int'(commit.tail_words) < PagePayloadWords) begin
          parks.push_back('{voq: v, page: int'(commit.tail_page), due: cycle + seal_wait});
        end
      end

      // metadata returns
      meta_rd_valid <= 1'b0;
      deq_tick++;
      if (meta_pipe.size() != 0 && meta_pipe[0].due == deq_tick) begin
        meta_pending_t mp;
        deq_voq_t      d;
        mp = meta_pipe.pop_front();
        d  = deq[mp.voq];
        consume_page(mp.voq, mp.page, meta_rd_data);
        pages_consumed++;
        check_next2(mp, meta_rd_data);
        if (mp.voq == lone_voq && lone_page < 0) lone_page = mp.page;
        if (mp.page == d.tail_page) begin
          if (d.queued != 1) fail("committed tail page sent with more pages queued");
          deq[mp.voq].has_tail = 0;
        end else begin
          deq[mp.voq].head = int'(meta_rd_data.next);
        end
        deq[mp.voq].queued--;
        deq[mp.voq].busy = 0;
        model_freed[mp.voq]++;
        sealed.delete(mp.page);
        padded.delete(mp.page);
        page_err.delete(mp.page);
        free_queue.push_back(page_t'(mp.page));
      end

      // one metadata read a cycle
      if (consume_enable) begin
        foreach (deq[v]) begin
          if (page_sendable(v)) begin
            meta_pending_t mp;
            mp.voq        = v;
            mp.page       = deq[v].head;
            mp.due        = deq_tick + MetaLatency + 1;
            mp.tail_page  = deq[v].tail_page;
            mp.tail_words = deq[v].tail_words;
            meta_pipe.push_back(mp);
            deq[v].busy = 1;
            meta_rd_valid <= 1'b1;
            meta_rd_page  <= page_t'(deq[v].head);
            break;
          end
        end
      end

      // seal requests on partial committed tails
      if (seal_req_valid && seal_req_ready) begin
        seal_req_valid <= 1'b0;
        seal_sent[$].taken = cycle;
        if (cycle - seal_sent[$].raised > seal_take_wait_max) begin
          seal_take_wait_max = cycle - seal_sent[$].raised;
        end
      end
      if (!seal_timed && seal_sent.size() == 0 && seal_percent != 0 &&
          ($urandom % 100) < seal_percent) begin
        foreach (deq[v]) begin
          if (deq[v].has_tail && deq[v].tail_words < PagePayloadWords && !sealed.exists(
                  deq[v].tail_page
              ) && !seal_exempt.exists(
                  v
              ) && ($urandom % 4) == 0) begin
            seal_next_req.voq  = fl_voq_t'(v);
            seal_next_req.page = page_t'(deq[v].tail_page);
            seal_req_valid <= 1'b1;
            seal_req       <= seal_next_req;
            seal_sent.push_back('{req: seal_next_req, raised: cycle, taken: -1});
            break;
          end
        end
      end
      if (seal_timed && (!seal_req_valid || seal_req_ready) && seal_sent.size() < seal_limit) begin
        while (parks.size() != 0 && parks[0].due <= cycle) begin
          park_t pk;
          pk = parks.pop_front();
          if (deq[pk.voq].has_tail && deq[pk.voq].tail_page == pk.page &&
              deq[pk.voq].tail_words < PagePayloadWords && !sealed.exists(
                  pk.page
              ) && !seal_asked.exists(
                  pk.page
              )) begin
            seal_next_req.voq  = fl_voq_t'(pk.voq);
            seal_next_req.page = page_t'(pk.page);
            seal_req_valid <= 1'b1;
            seal_req       <= seal_next_req;
            seal_sent.push_back('{req: seal_next_req, raised: cycle, taken: -1});
            seal_asked[pk.page] = 1'b1;
            break;
          end
        end
      end
      if (seal_rsp_valid) begin
        seal_sent_t answered;
        if (seal_sent.size() == 0) fail("seal response without a request");
        answered = seal_sent.pop_front();
        if (answered.taken < 0) fail("seal response before its request was taken");
        if (seal_rsp.voq != answered.req.voq || seal_rsp.page != answered.req.page) begin
          fail("seal response for another request");
        end
        if (cycle - answered.raised > seal_answer_max) seal_answer_max = cycle - answered.raised;
        seal_asked.delete(int'(seal_rsp.page));
        seals_answered++;
        if (seal_rsp.ok) begin
          if (!committed_words.exists(
                  int'(seal_rsp.page)
              ) || committed_words[int'(seal_rsp.page)] != int'(seal_rsp.words)) begin
            fail("seal granted with a word count other than the committed one");
          end
          sealed[int'(seal_rsp.page)] = int'(seal_rsp.words);
          model_alloc[voq_t'(seal_rsp.voq)]++;
          model_pos[voq_t'(seal_rsp.voq)]   = 0;
          model_since[voq_t'(seal_rsp.voq)] = 0;
          seals_ok++;
        end else begin
          seals_refused++;
        end
      end

      // page returns
      if (free_valid && free_ready) begin
        void'(free_queue.pop_front());
      end
      if (!free_valid || free_ready) begin
        if (free_queue.size() != 0 && ($urandom % 100) >= free_gap_percent) begin
          free_valid <= 1'b1;
          free_page  <= free_queue[0];
        end else begin
          free_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Stale page-after-next entry
  // ==========================================================================

  // The first page of the lone VOQ is freed while its successor stays the
  // open tail. Once another VOQ has taken that page and closed the page after
  // it, the lone tail is closed, which writes the old entry over the new one.
  always @(posedge clk) begin
    if (rst_n && lone_page >= 0 && dut.u_pages.event_out_valid) begin
      if (reuse_stage == 0 && dut.u_pages.event_head.own &&
          int'(dut.u_pages.event_head.own_page) == lone_page) begin
        reuse_voq   = dut.u_pages.event_head.own_voq;
        reuse_stage = 1;
      end
    end
    if (rst_n && reuse_stage == 1 && dut.u_pages.skip_valid_q &&
        int'(dut.u_pages.skip_page_q) == lone_page &&
        int'(dut.u_pages.skip_entry_q.via) != lone_page) begin
      reuse_stage = 2;
    end
  end

  // ==========================================================================
  // Debug trace
  // ==========================================================================

  bit trace = 0;
  initial trace = $test$plusargs("trace");

  // write beats per port, for the rate report
  longint beats_written[2];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) beats_written[p] += longint'(wr_req_valid[p] && wr_req_ready[p]);
    end
  end

  always @(posedge clk) begin
    if (trace && rst_n) begin
      for (int l = 0; l < 2; l++) begin
        if (dut.u_tail.end_valid[l]) begin
          $display("%0d end lane %0d tag %0d voq %h first %0d tail %0d/%0d new %0d", cycle, l,
                   dut.u_tail.end_tag[l], dut.u_tail.end_info[l].voq,
                   dut.u_tail.end_info[l].first_page, dut.u_tail.end_info[l].tail_page,
                   dut.u_tail.end_info[l].tail_words, dut.u_tail.end_info[l].new_pages);
        end
        if (dut.u_tail.tag_alloc[l]) begin
          $display("%0d alloc %0d tag %0d voq %h", cycle, l, dut.u_tail.tag_next + l,
                   dut.u_tail.tag_alloc_voq[l]);
        end
        if (dut.u_tail.plan[l].valid) begin
          $display(
              "%0d plan %0d page %0d word %0d count %0d spill %0d cmp %0b cross %0b held %0b done %0b acc %0b hld %0b",
              cycle, l, dut.u_tail.plan[l].page, dut.u_tail.plan[l].word, dut.u_tail.plan[l].count,
              dut.u_tail.plan[l].spill, dut.u_tail.plan[l].complete, dut.u_tail.plan[l].page_cross,
              dut.u_tail.plan[l].to_held, dut.u_tail.plan[l].emit_done,
              dut.u_tail.plan[l].emit_acc, dut.u_tail.plan[l].emit_held);
        end
      end
      if (commit_valid) begin
        $display("%0d commit voq %h first %0d tail %0d/%0d new %0d", cycle, commit.voq,
                 commit.first_page, commit.tail_page, commit.tail_words, commit.new_pages);
      end
      for (int p = 0; p < 2; p++) begin
        if (wr_req_valid[p] && wr_req_ready[p]) begin
          $display("%0d write %0d page %0d half %0d tag %0d strb %h", cycle, p, wr_req[p].page,
                   wr_req[p].half, wr_req[p].tag, wr_req[p].strb);
        end
        if (wr_rsp_valid[p] && wr_rsp_ready[p]) begin
          $display("%0d response %0d page %0d tag %0d err %0b", cycle, p, wr_rsp[p].page,
                   wr_rsp[p].tag, wr_rsp[p].err);
        end
      end
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic set_default_regs();
    regs = '0;
    for (int c = 0; c < NumClasses; c++) begin
      regs.adm_voq_limit[c]  = (PageW + 1)'(4096);
      regs.adm_pool_limit[c] = (PageW + 1)'(Pages);
    end
    regs.adm_reserve = (PageW + 1)'(80);
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    model_reset();
    tx_queue.delete();
    tx_busy = 0;
    expect_drop_q.delete();
    page_err.delete();
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    while (tx_queue.size() != 0 || tx_busy || rx_valid) begin
      @(posedge clk);
      if (++waited > limit) fail("line traffic did not drain");
    end
  endtask

  // Seal and send every partial tail until all streams are empty
  task automatic drain(int limit);
    int waited = 0;
    int saved = seal_percent;
    seal_percent   = 100;
    consume_enable = 1;
    forever begin
      bit left = 0;
      foreach (stream[v]) if (stream[v].size() != 0) left = 1;
      if (!left && admitted_order.size() == 0 && free_queue.size() == 0 && !free_valid &&
          meta_pipe.size() == 0)
        break;
      @(posedge clk);
      if (++waited > limit) begin
        foreach (stream[v]) begin
          if (stream[v].size() != 0) begin
            $display("VOQ %0h: %0d words left, queued %0d head %0d tail %0d/%0d", v,
                     stream[v].size(), deq[v].queued, deq[v].head, deq[v].tail_page,
                     deq[v].tail_words);
          end
        end
        fail($sformatf("drain did not finish, %0d commits owed", admitted_order.size()));
      end
    end
    seal_percent = saved;
    repeat (20) @(posedge clk);
  endtask

  // Every VOQ used keeps exactly its empty tail page after a drain
  task automatic check_pages(string where);
    int used = 0;
    foreach (model_alloc[v]) used++;
    if (int'(stat.pages_used) != used) begin
      fail(
          $sformatf(
          "%s: %0d pages in use, expected %0d (one tail page per VOQ)", where, stat.pages_used, used
          ));
    end
    if (pages_in_use() != used) fail($sformatf("%s: model holds %0d pages", where, pages_in_use()));
  endtask

  task automatic random_traffic(int packets, int voqs, int min_len, int max_len);
    for (int i = 0; i < packets; i++) begin
      int   len;
      voq_t v;
      case ($urandom % 4)
        0: len = min_len;
        1: len = min_len + ($urandom % 64);
        default: len = min_len + ($urandom % (max_len - min_len + 1));
      endcase
      if (len > max_len) len = max_len;
      v = make_voq($urandom % voqs, ($urandom % 2) * 5, $urandom % NumClasses);
      tx_queue.push_back(make_packet(v, len, ($urandom % 16) == 0));
    end
  endtask

  // Packet lengths that walk the record start through every word offset
  task automatic offset_walk(voq_t v);
    for (int k = 0; k < 64; k++) begin
      tx_queue.push_back(make_packet(v, 64 + (k % 31) * 8 + (k % 8), 1'b0));
    end
    for (int k = 0; k < 40; k++) begin
      tx_queue.push_back(make_packet(v, 64 + 8 * k + 1, k[0]));
    end
    // a jumbo passes 32 pages, so the tail is padded after it and the
    // records behind it start at words 0, 7, 12 and 22
    tx_queue.push_back(make_packet(v, 9216, 1'b0));
    tx_queue.push_back(make_packet(v, 281, 1'b0));
    tx_queue.push_back(make_packet(v, 265, 1'b0));
    tx_queue.push_back(make_packet(v, 305, 1'b0));
    tx_queue.push_back(make_packet(v, 64, 1'b0));
  endtask

  // One packet at a time against a threshold, decisions from the model
  task automatic send_one(voq_t v, int len);
    int waited = 0;
    predict_all = 0;
    tx_queue.push_back(make_packet(v, len, 1'b0));
    wait_idle(2000);
    while (admitted_order.size() != 0) begin
      @(posedge clk);
      if (++waited > 2000) fail("commit missing");
    end
    repeat (20) @(posedge clk);
    if (expect_drop_q.size() != 0) fail("admission decision missing");
  endtask

  task automatic threshold_tests();
    voq_t a = make_voq(3, 1, 2);
    voq_t b = make_voq(4, 1, 2);
    voq_t c = make_voq(5, 2, 6);
    int   prior;

    consume_enable = 0;
    repeat (50) @(posedge clk);

    // per-VOQ limit: 4 pages; fill to exactly the limit then one more
    regs.adm_voq_limit[2] = (PageW + 1)'(held_pages(a) + 4);
    for (int k = 0; k < 20; k++) send_one(a, 200);
    if (held_pages(a) != int'(regs.adm_voq_limit[2])) fail("VOQ limit was not reached exactly");

    // one under the limit: the next packet is admitted
    regs.adm_voq_limit[2] = (PageW + 1)'(held_pages(a) + 1);
    prior = predicted_admits;
    send_one(a, 64);
    if (predicted_admits != prior + 1) fail("one page under the VOQ limit was not tried");
    while (held_pages(a) < int'(regs.adm_voq_limit[2])) send_one(a, 1500);
    prior = predicted_admits;
    send_one(a, 64);
    if (predicted_admits != prior) fail("VOQ at its limit was not tried");
    regs.adm_voq_limit[2]  = (PageW + 1)'(4096);

    // class pool limit over two VOQs of one class
    regs.adm_pool_limit[2] = (PageW + 1)'(class_pages(2) + 3);
    for (int k = 0; k < 12; k++) send_one((k % 2) ? a : b, 200);
    if (class_pages(2) != int'(regs.adm_pool_limit[2])) fail("pool limit was not reached exactly");
    regs.adm_pool_limit[2] = (PageW + 1)'(Pages);

    // hard reserve: free pages one above, then equal to the reserve
    regs.adm_reserve = (PageW + 1)'(Pages - pages_in_use() - 2);
    for (int k = 0; k < 10; k++) send_one(c, 200);
    if (Pages - pages_in_use() != int'(regs.adm_reserve)) fail("reserve was not reached exactly");
    regs.adm_reserve = (PageW + 1)'(80);

    predict_all    = 1;
    consume_enable = 1;
  endtask

  // Two starts in one beat to one VOQ, and to two VOQs of one bank
  task automatic double_starts();
    voq_t v = make_voq(9, 3, 1);
    int   saved = pack_mode;
    pack_mode = 0;
    for (int k = 0; k < 200; k++) begin
      tx_queue.push_back(make_packet(v, 64, k % 7 == 0));
    end
    for (int k = 0; k < 200; k++) begin
      tx_queue.push_back(make_packet(make_voq(k % 3, 0, (k % 2) * 3), 64, 1'b0));
    end
    wait_idle(20000);
    pack_mode = saved;
  endtask

  // Saturated line, memory always ready: accepted starts per cycle
  task automatic rate_run(int size);
    longint start_cycle;
    int     start_count;
    real    rate;
    int     packets = (size <= 64) ? 12000 : 6000;
    longint start_beats                           [2];
    real    line_rate;
    int     backlog;
    ready_percent    = 100;
    rsp_delay_max    = 4;
    err_percent      = 0;
    free_gap_percent = 0;
    pack_mode        = 0;
    idle_percent     = 0;
    // offered all at once, or paced at the 400 Gb/s line rate
    line_rate        = 400.0e9 / (real'(size + 20) * 8.0) / 600.0e6;
    fork
      begin
        real credit = 0.0;
        for (int i = 0; i < packets;) begin
          if (line_paced) begin
            @(posedge clk);
            credit += line_rate;
          end else begin
            credit = 1.0;
          end
          while (credit >= 1.0 && i < packets) begin
            if (rate_voqs == 1) begin
              tx_queue.push_back(make_packet(make_voq(5, 3, 2), size, 1'b0));
            end else begin
              tx_queue.push_back(make_packet(
                                 make_voq($urandom % 16, $urandom % 2, $urandom % 8), size, 1'b0));
            end
            credit -= 1.0;
            i++;
          end
        end
      end
    join_none
    repeat (500) @(posedge clk);
    start_cycle = cycle;
    start_count = starts_accepted;
    start_beats = beats_written;
    backlog     = 0;
    while (starts_accepted - start_count < packets - 1500) begin
      @(posedge clk);
      if (tx_queue.size() > backlog) backlog = tx_queue.size();
    end
    rate = real'(starts_accepted - start_count) / real'(cycle - start_cycle);
    $display("rate %0d B: %0.3f packet starts per cycle over %0d cycles", size, rate,
             cycle - start_cycle);
    if (line_paced) begin
      $display("rate %0d B: offered at the line rate %0.3f, at most %0d packets waiting", size,
               line_rate, backlog);
    end
    $display(
        "rate %0d B: %0.2f write beats per packet", size,
        real'(beats_written[0] + beats_written[1] - start_beats[0] - start_beats[1]) / real'(starts_accepted - start_count));
    $display("rate %0d B: write beats per cycle %0.3f on port 0, %0.3f on port 1", size,
             real'(beats_written[0] - start_beats[0]) / real'(cycle - start_cycle),
             real'(beats_written[1] - start_beats[1]) / real'(cycle - start_cycle));
    wait_idle(100000);
    drain(100000);
    check_pages("after the rate run");
    if (line_paced) begin
      if (backlog > 64) fail("packets pile up at the line rate");
    end else begin
      if (size == 64 && rate < 0.99) fail("64-byte rate under 0.99 starts per cycle");
      if (size != 64 && rate < line_rate) fail("rate under the 400 Gb/s line rate");
    end
  endtask

  // ==========================================================================
  // Line rate while nearly every tail page is sealed
  // ==========================================================================

  // Three destination cards, every (port, class) of each granted, so every
  // partial tail is sealed seal_wait cycles after its last commit
  localparam int SealCards = 3;
  localparam int SealWarmup = 3000;
  localparam int SealWindow = 20000;

  // The 595.2 Mpps of 64-byte packets at 400 Gb/s are required as 595 Mpps,
  // so the packets taken a cycle may fall short of those offered by 0.0004
  // (0.24 Mpps at 600 MHz) and no more
  localparam real SealRateSlack = 0.0004;

  // Stage 1 lets at most one beat pass a seal, and stage 2 then waits only
  // for a page event entry and a page, each freed one a cycle, so with the
  // memory ready a request is taken within 8 cycles and answered within 32
  localparam int SealTakeBound = 8;
  localparam int SealAnswerBound = 32;

  bit     seal_pacing = 0;
  longint seal_offered = 0;
  string  seal_faults      [$];

  // Line rate runs: settings, a source paced at 400 Gb/s over the sealed
  // VOQs, and the drain and page check that end them
  function automatic real line_rate_setup(int size);
    ready_percent      = 100;
    rsp_delay_max      = 4;
    err_percent        = 0;
    free_gap_percent   = 0;
    idle_percent       = 0;
    pack_mode          = 2;
    seal_percent       = 0;
    seal_timed         = 1;
    seal_take_wait_max = 0;
    seal_answer_max    = 0;
    seal_offered       = 0;
    seal_pacing        = 1;
    starts_accepted    = 0;
    return 400.0e9 / (real'(size + 20) * 8.0) / 600.0e6;
  endfunction

  // The reset run offers in the first cycle, so it adds credit before it waits
  task automatic line_rate_pacer(int size, real rate, bit wait_first);
    fork
      begin
        real credit = 0.0;
        while (seal_pacing) begin
          if (wait_first) @(posedge clk);
          credit += rate;
          while (credit >= 1.0) begin
            tx_queue.push_back(
                make_packet(
                make_voq(1 + $urandom % SealCards, $urandom % 8, $urandom % 8), size, 1'b0));
            seal_offered++;
            credit -= 1.0;
          end
          if (!wait_first) @(posedge clk);
        end
      end
    join_none
  endtask

  task automatic line_rate_finish(string what);
    wait_idle(100000);
    seal_timed = 0;
    parks.delete();
    drain(100000);
    check_pages(what);
  endtask

  task automatic seal_rate_case(int size);
    real    line_rate;
    real    offered_rate;
    real    taken_rate;
    longint offered_start;
    longint taken_start;
    int     granted_start;
    int     answered_start;
    longint beats_start     [2];
    int     ready_low = 0;
    int     low_run = 0;
    int     low_run_max = 0;
    longint backlog_max = 0;
    int     granted;
    longint taken;

    line_rate = line_rate_setup(size);

    // every VOQ takes its first page and is sealed before the line is paced
    for (int card = 1; card <= SealCards; card++) begin
      for (int port = 0; port < 8; port++) begin
        for (int cls = 0; cls < NumClasses; cls++) begin
          tx_queue.push_back(make_packet(make_voq(card, port, cls), size, 1'b0));
        end
      end
    end
    wait_idle(10000);
    repeat (4 * seal_wait) @(posedge clk);
    seal_offered = starts_accepted;

    line_rate_pacer(size, line_rate, 1'b1);

    repeat (SealWarmup) @(posedge clk);
    offered_start  = seal_offered;
    taken_start    = starts_accepted;
    granted_start  = seals_ok;
    answered_start = seals_answered;
    beats_start    = beats_written;
    repeat (SealWindow) begin
      @(posedge clk);
      if (!rx_ready) begin
        ready_low++;
        low_run++;
        if (low_run > low_run_max) low_run_max = low_run;
      end else begin
        low_run = 0;
      end
      if (seal_offered - starts_accepted > backlog_max)
        backlog_max = seal_offered - starts_accepted;
    end
    offered_rate = real'(seal_offered - offered_start) / real'(SealWindow);
    taken        = starts_accepted - taken_start;
    taken_rate   = real'(taken) / real'(SealWindow);
    granted      = seals_ok - granted_start;
    seal_pacing  = 0;

    $display("seal rate %0d B: line rate %0.4f, offered %0.4f, taken %0.4f packets a cycle", size,
             line_rate, offered_rate, taken_rate);
    $display("seal rate %0d B: ready low on %0d of %0d cycles, longest %0d, at most %0d waiting",
             size, ready_low, SealWindow, low_run_max, backlog_max);
    $display("seal rate %0d B: %0d seals answered, %0d granted (%0.3f a packet taken)", size,
             seals_answered - answered_start, granted, real'(granted) / real'(taken));
    $display("seal rate %0d B: longest wait %0d cycles to be taken, %0d to the answer", size,
             seal_take_wait_max, seal_answer_max);
    $display("seal rate %0d B: write beats per cycle %0.3f on port 0, %0.3f on port 1", size,
             real'(beats_written[0] - beats_start[0]) / real'(SealWindow),
             real'(beats_written[1] - beats_start[1]) / real'(SealWindow));

    // both cases run before a fault stops the test
    if (offered_rate < line_rate - 2.0 / real'(SealWindow)) begin
      seal_faults.push_back($sformatf("%0d B: the source offered less than the line rate", size));
    end
    if (real'(granted) < 0.5 * real'(taken)) begin
      seal_faults.push_back($sformatf("%0d B: fewer seals than half the packets", size));
    end
    if (taken_rate < offered_rate - SealRateSlack) begin
      seal_faults.push_back($sformatf("%0d B: packets taken below the line rate", size));
    end
    if (low_run_max > 1) begin
      seal_faults.push_back($sformatf("%0d B: line ready low for more than single cycles", size));
    end
    if (seal_take_wait_max > SealTakeBound) begin
      seal_faults.push_back($sformatf("%0d B: a seal request waited too long to be taken", size));
    end
    if (seal_answer_max > SealAnswerBound) begin
      seal_faults.push_back($sformatf("%0d B: a seal request waited too long for its answer", size
                            ));
    end

    line_rate_finish("after the seal rate run");
  endtask

  // ==========================================================================
  // Line rate with seals from the end of reset
  // ==========================================================================

  // The block leaves reset at the fourth rising edge after rst_n rises, and
  // from then on ready stays high at the line rate, so the window starts there
  // and only the packet offered in its last cycle may still wait
  localparam int ResetWindow = 1000;
  localparam int ResetEdges = 4;

  task automatic reset_rate_case(int size);
    real    line_rate;
    longint offered_start;
    longint taken_start;
    int     ready_low = 0;
    int     low_run = 0;
    int     low_run_max = 0;
    longint offered;
    longint taken;
    int     granted_start;

    do_reset(5);
    granted_start      = seals_ok;
    line_rate = line_rate_setup(size);
    repeat (ResetEdges - 1) @(posedge clk);

    line_rate_pacer(size, line_rate, 1'b0);

    offered_start = seal_offered;
    taken_start   = starts_accepted;
    repeat (ResetWindow) begin
      @(posedge clk);
      if (!rx_ready) begin
        ready_low++;
        low_run++;
        if (low_run > low_run_max) low_run_max = low_run;
      end else begin
        low_run = 0;
      end
    end
    offered     = seal_offered - offered_start;
    taken       = starts_accepted - taken_start;
    seal_pacing = 0;

    $display("reset rate %0d B: %0d packets offered, %0d taken in the first %0d cycles", size,
             offered, taken, ResetWindow);
    $display("reset rate %0d B: ready low on %0d cycles, longest %0d, %0d seals granted", size,
             ready_low, low_run_max, seals_ok - granted_start);
    if (taken < offered - 1) begin
      seal_faults.push_back($sformatf("%0d B: packets taken below the line rate after reset", size
                            ));
    end
    if (low_run_max > 1) begin
      seal_faults.push_back($sformatf(
                            "%0d B: line ready low for more than single cycles after reset", size));
    end

    line_rate_finish("after the reset rate run");
  endtask

  // Reads are held from the reuse until the lone tail has closed, so the
  // new owner reads the page only after the stale write
  int lone_tail;

  task automatic stale_entry_step();
    case (reuse_stage)
      1: begin
        if (consume_enable) begin
          consume_enable = 0;
          tx_queue.push_front(make_packet(reuse_voq, 2000, 1'b0));
        end
      end
      2: begin
        lone_tail = deq[lone_voq].tail_page;
        tx_queue.push_front(make_packet(lone_voq, 300, 1'b0));
        reuse_stage = 3;
      end
      3: begin
        if (deq[lone_voq].tail_page != lone_tail) begin
          consume_enable = 1;
          seal_exempt.delete(lone_voq);
          reuse_stage = 4;
        end
      end
      default: ;
    endcase
  endtask

  // The rate runs read every page as soon as it is complete, so its
  // successor is still open and they check no page after next
  task automatic report_next2(bit required);
    $display("next2 checked on %0d pages, unknown on %0d", next2_checked, next2_unknown);
    if (required && next2_checked == 0) fail("no page after next was checked");
  endtask

  string test_name = "";

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    process::self().srandom(seed);
    void'($value$plusargs("rate=%d", rate_size));
    void'($value$plusargs("voqs=%d", rate_voqs));
    line_paced = $test$plusargs("line");
    set_default_regs();
    rx_valid       = 1'b0;
    rx             = '0;
    wr_req_ready   = '0;
    wr_rsp_valid   = '0;
    wr_rsp         = '0;
    free_valid     = 1'b0;
    free_page      = '0;
    meta_rd_valid  = 1'b0;
    meta_rd_page   = '0;
    seal_req_valid = 1'b0;
    seal_req       = '0;

    do_reset(5);

    // 64-byte packets one start a beat, then 65-byte packets filling both
    // segments of a beat
    if (test_name == "seal_rate") begin
      seal_rate_case(64);
      seal_rate_case(65);
      foreach (seal_faults[i]) $display("FAIL: %s", seal_faults[i]);
      if (seal_faults.size() != 0) fail("line rate with seals missed");
      $display("packets %0d, seals %0d granted %0d refused", commits_seen, seals_ok, seals_refused);
      report_next2(1'b0);
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end else if (test_name == "reset_rate") begin
      reset_rate_case(64);
      reset_rate_case(65);
      foreach (seal_faults[i]) $display("FAIL: %s", seal_faults[i]);
      if (seal_faults.size() != 0) fail("line rate after reset missed");
      $display("packets %0d, seals %0d granted %0d refused", commits_seen, seals_ok, seals_refused);
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end else if (test_name != "") begin
      fail($sformatf("unknown test %s", test_name));
    end

    // every page handed out once by the counter, then taken again from the FIFO
    if ($test$plusargs("wrap")) begin
      ready_percent         = 100;
      rsp_delay_max         = 6;
      free_gap_percent      = 0;
      pack_mode             = 0;
      err_percent           = 2;
      seal_percent          = 2;
      seal_exempt[lone_voq] = 1'b1;
      tx_queue.push_back(make_packet(lone_voq, 300, 1'b0));
      while (pages_consumed < Pages + Pages / 4 || reuse_stage < 4) begin
        if (tx_queue.size() < 200) random_traffic(200, 32, 1000, 2000);
        @(posedge clk);
        stale_entry_step();
        if (pages_consumed > 2 * Pages) fail("the lone VOQ's first page was not reused");
      end
      wait_idle(200000);
      drain(200000);
      check_pages("after the free list wrapped");
      $display("packets %0d, pages read %0d of %0d", starts_accepted, pages_consumed, Pages);
      if (next2_unknown == 0) fail("no stale page-after-next entry reached a read");
      report_next2(1'b1);
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    if (rate_size != 0) begin
      rate_run(rate_size);
      $display("packets %0d, commits %0d, pages read %0d", starts_accepted, commits_seen,
               pages_consumed);
      report_next2(1'b0);
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    // records at every word offset, across beats and pages
    pack_mode = 1;
    offset_walk(make_voq(1, 0, 0));
    offset_walk(make_voq(2, 7, 7));
    wait_idle(50000);
    drain(50000);
    check_pages("after the offset walk");
    foreach (offset_seen[w]) begin
      if (!offset_seen[w]) fail($sformatf("no record started at page word %0d", w));
    end

    // two starts in one beat
    double_starts();
    drain(50000);

    // thresholds
    threshold_tests();
    drain(50000);
    check_pages("after the thresholds");

    // seals racing packet starts on a few VOQs
    seal_percent = 60;
    pack_mode    = 1;
    for (int k = 0; k < 600; k++) begin
      tx_queue.push_back(make_packet(make_voq(k % 2, 1, 4), 64 + ($urandom % 200), 1'b0));
    end
    wait_idle(60000);
    drain(50000);
    check_pages("after the seal race");

    // long runs of pages with no record ending on a page end
    seal_percent = 0;
    for (int k = 0; k < 200; k++) begin
      tx_queue.push_back(make_packet(make_voq(3, 2, 1), 1001, 1'b0));
    end
    wait_idle(100000);
    drain(100000);
    check_pages("after the padded runs");
    if (pads_seen == 0) fail("no tail page was padded");

    // random traffic with backpressure, write errors and seals
    err_percent  = 10;
    seal_percent = 5;
    idle_percent = 10;
    random_traffic(1500, 12, 64, 2000);
    wait_idle(100000);
    drain(100000);
    check_pages("after random traffic");

    // reset in mid-traffic, then a packet in the first cycle after reset
    random_traffic(400, 12, 64, 600);
    repeat (600) @(posedge clk);
    do_reset(3);
    tx_queue.push_back(make_packet(make_voq(6, 6, 6), 64, 1'b0));
    random_traffic(800, 12, 64, 1500);
    wait_idle(100000);
    drain(100000);
    check_pages("after reset in mid-traffic");

    $display(
        "packets %0d, commits %0d, pages read %0d, seals %0d granted %0d refused, %0d write errors, %0d pads",
        starts_accepted, commits_seen, pages_consumed, seals_ok, seals_refused, errors_injected,
        pads_seen);
    if (seals_ok == 0 || seals_refused == 0) fail("seal race did not exercise both outcomes");
    if (errors_injected == 0) fail("no write error was injected");
    report_next2(1'b1);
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
    `FL_DIGEST(rx_valid)
    `FL_DIGEST(rx)
    `FL_DIGEST(wr_req_ready)
    `FL_DIGEST(wr_rsp_valid)
    `FL_DIGEST(wr_rsp)
    `FL_DIGEST(free_valid)
    `FL_DIGEST(free_page)
    `FL_DIGEST(meta_rd_valid)
    `FL_DIGEST(meta_rd_page)
    `FL_DIGEST(seal_req_valid)
    `FL_DIGEST(seal_req)
  end

endmodule
